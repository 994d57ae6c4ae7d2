// Four instances of ol_mbist and one ol_lbist on one JTAG chain

module tb_chain #(
  parameter int unsigned NUM_MEMS = 2
);
  timeunit 1ns;
  timeprecision 1ps;

  import ol_tb_pkg::*;

  // The ol_mbist instances are TAPs 0 to 3 from TDI, and ol_lbist is TAP 4, next to TDO
  localparam int NODES = 4;
  localparam int TAPS = NODES + 1;
  localparam int LBIST_TAP = NODES;

  // Clocks
  logic clk = 1'b0;

  initial forever begin
    #(CLK_LOW) clk = 1'b1;
    #(CLK_HIGH) clk = 1'b0;
  end

  ol_jtag_if jtag_if ();

  initial begin
    jtag_if.tck = 1'b0;
    jtag_if.tms = 1'b1;
    jtag_if.tdi = 1'b0;
    jtag_if.trst_n = 1'b1;
  end

  initial begin
    #1ns;
    #($urandom_range(0, 62_000) * 1ps);
    forever begin
      #(TCK_PERIOD_MIN / 2) jtag_if.tck = 1'b1;
      #(TCK_PERIOD_MIN / 2) jtag_if.tck = 1'b0;
    end
  end

  // Chain
  // TDO is driven only while a TAP shifts. Board pull-ups hold the next TDI high otherwise.
  logic [TAPS-1:0] tdi;
  logic [TAPS-1:0] tdo;
  logic [TAPS-1:0] tdo_en;

  for (genvar i = 0; i < TAPS; i++) begin : g_link
    if (i == 0) begin : g_first
      assign tdi[i] = jtag_if.tdi;
    end else begin : g_next
      assign tdi[i] = tdo_en[i-1] ? tdo[i-1] : 1'b1;
    end
  end

  assign jtag_if.tdo = tdo_en[TAPS-1] ? tdo[TAPS-1] : 1'b1;
  assign jtag_if.tdo_en = &tdo_en;

  ol_tb_node #(.NUM_MEMS(NUM_MEMS), .INDEX(0)) node0 (
    .clk_i(clk),
    .tck_i(jtag_if.tck),
    .tms_i(jtag_if.tms),
    .tdi_i(tdi[0]),
    .tdo_o(tdo[0]),
    .tdo_en_o(tdo_en[0])
  );

  ol_tb_node #(.NUM_MEMS(NUM_MEMS), .INDEX(1)) node1 (
    .clk_i(clk),
    .tck_i(jtag_if.tck),
    .tms_i(jtag_if.tms),
    .tdi_i(tdi[1]),
    .tdo_o(tdo[1]),
    .tdo_en_o(tdo_en[1])
  );

  ol_tb_node #(.NUM_MEMS(NUM_MEMS), .INDEX(2)) node2 (
    .clk_i(clk),
    .tck_i(jtag_if.tck),
    .tms_i(jtag_if.tms),
    .tdi_i(tdi[2]),
    .tdo_o(tdo[2]),
    .tdo_en_o(tdo_en[2])
  );

  ol_tb_node #(.NUM_MEMS(NUM_MEMS), .INDEX(3)) node3 (
    .clk_i(clk),
    .tck_i(jtag_if.tck),
    .tms_i(jtag_if.tms),
    .tdi_i(tdi[3]),
    .tdo_o(tdo[3]),
    .tdo_en_o(tdo_en[3])
  );

  ol_tb_lbist_node lbist (
    .clk_i(clk),
    .tck_i(jtag_if.tck),
    .tms_i(jtag_if.tms),
    .tdi_i(tdi[LBIST_TAP]),
    .tdo_o(tdo[LBIST_TAP]),
    .tdo_en_o(tdo_en[LBIST_TAP])
  );

  // A call on the ol_mbist instance with a run-time index
  `define ON_NODE(index, call) \
    case (index) \
      0: node0.call; \
      1: node1.call; \
      2: node2.call; \
      3: node3.call; \
      default: tb_fail($sformatf("no ol_mbist instance %0d", index)); \
    endcase

  // Chain host
  // Bit 0 of a scan reaches the TAP next to TDO, so the TAP with the highest index takes the
  // first bits in and gives the first bits out.
  class ol_chain_host extends ol_jtag_driver;
    bit [3:0] irs[TAPS];

    function new(virtual ol_jtag_if vif);
      super.new(vif);
      foreach (irs[i]) irs[i] = IR_IDCODE;
    endfunction

    // From Run-Test/Idle through Capture, Shift and Update back to Run-Test/Idle
    task scan(bit instruction, bit data[$], output bit out[$], input int rti = 1);
      bit tdo;
      out.delete();
      step(1'b1, 1'b0, tdo);
      if (instruction) step(1'b1, 1'b0, tdo);
      step(1'b0, 1'b0, tdo);
      step(1'b0, 1'b0, tdo);
      foreach (data[i]) begin
        step_shift(i == data.size() - 1, data[i], tdo);
        out.push_back(tdo);
      end
      step(1'b1, 1'b0, tdo);
      @(negedge vif.tck);
      if (!instruction) ->update_dr;
      vif.tms = 1'b0;
      @(posedge vif.tck);
      for (int i = 1; i < rti; i++) step(1'b0, 1'b0, tdo);
    endtask

    task reset_all();
      reset_tap();
      foreach (irs[i]) irs[i] = IR_IDCODE;
    endtask

    // After trst_ni every TAP sits in Test-Logic-Reset
    task leave_all_reset();
      leave_reset();
      foreach (irs[i]) irs[i] = IR_IDCODE;
    endtask

    task load_irs(bit [3:0] codes[TAPS]);
      bit data[$];
      bit out[$];
      for (int n = TAPS - 1; n >= 0; n--)
        for (int b = 0; b < 4; b++) data.push_back(codes[n][b]);
      scan(1'b1, data, out);
      foreach (out[i])
        if (out[i] !== IR_CAPTURE[i % 4]) begin
          tb_fail($sformatf("Capture-IR bit %0d of the chain is %b", i, out[i]));
          break;
        end
      irs = codes;
    endtask

    // ACCESS on one TAP, BYPASS on the others
    task target(int node);
      bit [3:0] codes[TAPS];
      foreach (codes[n]) codes[n] = (n == node) ? IR_ACCESS : IR_BYPASS;
      if (codes != irs) load_irs(codes);
    endtask

    task access_scan(int node, bit [63:0] word, output jtag_result_t result, input int rti);
      bit data[$];
      bit out[$];
      bit [63:0] captured;
      target(node);
      for (int n = TAPS - 1; n >= 0; n--) begin
        if (n != node) data.push_back(1'b0);
        else for (int b = 0; b < ACCESS_BITS; b++) data.push_back(word[b]);
      end
      scan(1'b0, data, out, rti);
      captured = '0;
      for (int b = 0; b < ACCESS_BITS; b++) captured[b] = out[TAPS - 1 - node + b];
      result = decode(captured);
    endtask

    task chain_access(int node, bit write, bit [11:0] addr, bit [31:0] wdata,
                      output jtag_result_t result);
      access_scan(node, access_word(1'b1, write, addr, wdata), result, rti_cycles);
      access_scan(node, access_word(1'b0, 1'b0, 12'h0, $urandom), result, 1);
    endtask

    function void check(jtag_result_t result, bit expect_error, string what);
      if (!result.ready) tb_fail({what, ": not ready at the capture"});
      if (result.overrun) tb_fail({what, ": overrun"});
      if (result.in_reset) tb_fail({what, ": reset flag"});
      if (result.zero != 0) tb_fail({what, ": bits 45:36 not zero"});
      if (result.error != expect_error)
        tb_fail($sformatf("%s: error flag %0d, expected %0d", what, result.error, expect_error));
    endfunction
  endclass

  // Reads for the instances' own checks
  class ol_chain_link extends ol_chain_port;
    ol_chain_host host;

    function new(ol_chain_host host);
      this.host = host;
    endfunction

    task read(int node, int unsigned addr, output bit [31:0] data);
      jtag_result_t result;
      host.chain_access(node, 1'b0, 12'(addr), $urandom, result);
      host.check(result, 1'b0, $sformatf("instance %0d: TAP read of 0x%03h", node, addr));
      data = result.rdata;
    endtask

    task poll(int node, output jtag_result_t result);
      host.access_scan(node, ol_jtag_driver::access_word(1'b0, 1'b0, 12'h0, $urandom), result, 1);
      host.check(result, 1'b0, $sformatf("instance %0d: poll", node));
    endtask
  endclass

  ol_chain_host host;
  ol_chain_link link;

  task automatic chain_write(int node, int unsigned addr, bit [31:0] data,
                             bit expect_error = 1'b0);
    jtag_result_t result;
    // the instance's functional monitor follows production starts
    if (addr == node0.ra("CMD")) `ON_NODE(node, note_command(data))
    host.chain_access(node, 1'b1, 12'(addr), data, result);
    host.check(result, expect_error, $sformatf("instance %0d: TAP write 0x%08h to 0x%03h", node,
                                               data, addr));
  endtask

  task automatic chain_read(int node, int unsigned addr, output bit [31:0] data,
                            input bit expect_error = 1'b0);
    jtag_result_t result;
    host.chain_access(node, 1'b0, 12'(addr), $urandom, result);
    host.check(result, expect_error, $sformatf("instance %0d: TAP read of 0x%03h", node, addr));
    data = result.rdata;
  endtask

  task automatic chain_poll(int node, output jtag_result_t result);
    link.poll(node, result);
  endtask

  // Register access to ol_lbist through the chain
  task automatic lbist_write(bit [11:0] addr, bit [31:0] data, bit expect_error = 1'b0);
    jtag_result_t result;
    host.chain_access(LBIST_TAP, 1'b1, addr, data, result);
    host.check(result, expect_error, $sformatf("ol_lbist: TAP write 0x%08h to 0x%03h", data,
                                               addr));
  endtask

  task automatic lbist_read(bit [11:0] addr, output bit [31:0] data,
                            input bit expect_error = 1'b0);
    jtag_result_t result;
    host.chain_access(LBIST_TAP, 1'b0, addr, $urandom, result);
    host.check(result, expect_error, $sformatf("ol_lbist: TAP read of 0x%03h", addr));
    data = result.rdata;
  endtask

  task automatic lbist_expect(bit [11:0] addr, bit [31:0] expected, string what);
    bit [31:0] data;
    lbist_read(addr, data);
    if (data !== expected)
      tb_fail($sformatf("ol_lbist %s: 0x%03h reads 0x%08h through the TAP, expected 0x%08h",
                        what, addr, data, expected));
  endtask

  task automatic set_trst_of(int tap, bit value);
    if (tap == LBIST_TAP) lbist.set_trst(value);
    else `ON_NODE(tap, set_trst(value))
  endtask

  function automatic string tap_name(int tap);
    return (tap == LBIST_TAP) ? "ol_lbist" : $sformatf("instance %0d", tap);
  endfunction

  function automatic bit [31:0] idcode_of(int tap);
    if (tap == LBIST_TAP) return {4'h1, 12'hB16, 2'b00, lbist.strap, 11'h000, 1'b1};
    return {4'h1, 12'hB15, 2'b00, 2'(tap), 11'h000, 1'b1};
  endfunction

  // IDCODE scan with IDCODE selected everywhere: five IDCODEs, then the bits shifted in
  task automatic check_idcodes(string what);
    bit data[$];
    bit out[$];
    bit [31:0] pattern;
    pattern = $urandom;
    for (int b = 0; b < 32 * (TAPS + 1); b++) data.push_back(b < 32 ? pattern[b] : 1'b0);
    host.scan(1'b0, data, out);
    for (int n = 0; n < TAPS; n++) begin
      bit [31:0] idcode;
      for (int b = 0; b < 32; b++) idcode[b] = out[32 * (TAPS - 1 - n) + b];
      if (idcode !== idcode_of(n))
        tb_fail($sformatf("%s: IDCODE of %s is 0x%08h, expected 0x%08h", what, tap_name(n),
                          idcode, idcode_of(n)));
    end
    for (int b = 0; b < 32; b++)
      if (out[32 * TAPS + b] !== pattern[b]) begin
        tb_fail($sformatf("%s: the IDCODE chain is not %0d bits long", what, 32 * TAPS));
        break;
      end
  endtask

  // IR chain length from Capture-IR, which leaves every TAP in BYPASS, then the DR length
  task automatic check_lengths(string what);
    bit data[$];
    bit out[$];
    bit [15:0] pattern;
    int ir_bits;
    int dr_bits;
    ir_bits = 4 * TAPS;
    pattern = $urandom;
    for (int b = 0; b < 16 + ir_bits; b++) data.push_back(b < 16 ? pattern[b] : 1'b1);
    host.scan(1'b1, data, out);
    for (int b = 0; b < ir_bits; b++)
      if (out[b] !== IR_CAPTURE[b % 4]) begin
        tb_fail($sformatf("%s: Capture-IR bit %0d is %b", what, b, out[b]));
        break;
      end
    for (int b = 0; b < 16; b++)
      if (out[ir_bits + b] !== pattern[b]) begin
        tb_fail($sformatf("%s: the instruction chain is not %0d bits long", what, ir_bits));
        break;
      end
    foreach (host.irs[n]) host.irs[n] = IR_BYPASS;

    dr_bits = TAPS;
    data.delete();
    for (int b = 0; b < 16 + dr_bits; b++) data.push_back(b < 16 ? pattern[b] : 1'b0);
    host.scan(1'b0, data, out);
    for (int b = 0; b < dr_bits; b++)
      if (out[b] !== 1'b0) tb_fail($sformatf("%s: BYPASS bit %0d captured %b", what, b, out[b]));
    for (int b = 0; b < 16; b++)
      if (out[dr_bits + b] !== pattern[b]) begin
        tb_fail($sformatf("%s: the BYPASS chain is not %0d bits long", what, dr_bits));
        break;
      end
  endtask

  // Setup and power-up
  // The model calls of the four ol_mbist setups must not interleave, so the setups run one by
  // one.
  task automatic chain_setup(int unsigned seed);
    host = new(jtag_if);
    link = new(host);
    lbist.setup();
    node0.chain = link;
    node1.chain = link;
    node2.chain = link;
    node3.chain = link;
    node0.chain_setup(seed);
    node1.chain_setup(seed);
    node2.chain_setup(seed);
    node3.chain_setup(seed);
  endtask

  task automatic chain_power_up();
    fork
      node0.power_up();
      node1.power_up();
      node2.power_up();
      node3.power_up();
      lbist.power_up();
    join
    fork
      node0.finish_bring_up();
      node1.finish_bring_up();
      node2.finish_bring_up();
      node3.finish_bring_up();
    join
    host.leave_all_reset();
  endtask

  task automatic all_traffic(real load);
    for (int n = 0; n < NODES; n++) `ON_NODE(n, traffic_except(0, load))
  endtask

  task automatic finish_all_traffic();
    fork
      node0.finish_traffic();
      node1.finish_traffic();
      node2.finish_traffic();
      node3.finish_traffic();
    join
  endtask

  task automatic check_all_plain(string what);
    for (int n = 0; n < NODES; n++) `ON_NODE(n, check_plain(what))
    lbist.check_plain(what);
  endtask

  function automatic int fifo_left_of(int node);
    case (node)
      0: return node0.fifo_left();
      1: return node1.fifo_left();
      2: return node2.fifo_left();
      3: return node3.fifo_left();
      default: begin
        tb_fail($sformatf("no ol_mbist instance %0d", node));
        return 0;
      end
    endcase
  endfunction

  function automatic longint done_rise_of(int node);
    case (node)
      0: return node0.irq_done_rise;
      1: return node1.irq_done_rise;
      2: return node2.irq_done_rise;
      3: return node3.irq_done_rise;
      default: begin
        tb_fail($sformatf("no ol_mbist instance %0d", node));
        return -1;
      end
    endcase
  endfunction

  function automatic int other_node(int node);
    int pick;
    do pick = $urandom_range(NODES - 1); while (pick == node);
    return pick;
  endfunction

  `include "ol_tb_chain_tests.svh"

  // Watchdog
  longint watchdog_limit = 3_000_000;

  initial forever begin
    #(CLK_PERIOD * 1000);
    if (cycle_now() > watchdog_limit) begin
      tb_fail($sformatf("watchdog: test still running after %0d cycles", watchdog_limit));
      $finish;
    end
  end

  // Test selection
  initial begin
    string test_name;
    int unsigned seed;

    if (!$value$plusargs("test=%s", test_name)) test_name = "chain_idcode";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("test %s, seed %0d, %0d instances of NUM_MEMS %0d and ol_lbist", test_name, seed,
             NODES, NUM_MEMS);

    #1ns;
    chain_setup(seed);
    run_chain_test(test_name);
    lbist.check_models("at the end");

    if (fail_count == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d failures", fail_count);
    $finish;
  end

endmodule
