// ol_lbist on the JTAG chain, with its CUT, the SoC handshakes and an APB master

module ol_tb_lbist_node #(
  parameter int unsigned CHAINS = 64,
  parameter int unsigned CHANNELS = 4
) (
  input  logic clk_i,
  input  logic tck_i,
  input  logic tms_i,
  input  logic tdi_i,
  output logic tdo_o,
  output logic tdo_en_o
);
  timeunit 1ns;
  timeprecision 1ps;

  import ol_tb_pkg::ol_apb_driver;
  import ol_tb_pkg::cycle_now;
  import ol_tb_pkg::tb_fail;
  import ol_tb_pkg::tb_check;

  // Reference model
  import "DPI-C" function int lbm_configure(input int chains, input int channels,
                                            input int length, input int pulses,
                                            input int settle, input int divide,
                                            input int unsigned mask0, input int unsigned mask1,
                                            input int unsigned mask2, input int unsigned mask3,
                                            input int unsigned cut_seed);
  import "DPI-C" function void lbm_fault_clear();
  import "DPI-C" function int lbm_fault_add(input int kind, input int chain, input int position);
  import "DPI-C" function int lbm_cut_gate(input int chain, input int position, output int kind,
                                           output int a, output int b, output int d);
  import "DPI-C" function int lbm_set_interval(input int interval, input int unsigned seed,
                                               input int count, input int unsigned expected);
  import "DPI-C" function int lbm_run(input int first, input int last);
  import "DPI-C" function int lbm_verdict();
  import "DPI-C" function int lbm_fail_interval();
  import "DPI-C" function int unsigned lbm_actual(input int interval);
  import "DPI-C" function int lbm_actual_unknown(input int interval);

  // Register map
  localparam bit [11:0] REG_ID = 12'h000;
  localparam bit [11:0] REG_CTRL = 12'h004;
  localparam bit [11:0] REG_STATUS = 12'h008;
  localparam bit [11:0] REG_IRQ_STATUS = 12'h00C;
  localparam bit [11:0] REG_IRQ_ENABLE = 12'h010;
  localparam bit [11:0] REG_EXT = 12'h014;
  localparam bit [11:0] REG_CFG = 12'h018;
  localparam bit [11:0] REG_RANGE = 12'h01C;
  localparam bit [11:0] REG_ISO_TIMEOUT = 12'h020;
  localparam bit [11:0] REG_RST_TIMEOUT = 12'h024;

  localparam bit [31:0] ID_VALUE = 32'h4C42_0101;
  localparam bit [31:0] CFG_RESET = 32'h0122_0080;
  localparam bit [31:0] CTRL_START = 32'h1;
  localparam bit [31:0] IRQ_DONE = 32'h1;
  localparam bit [31:0] IRQ_FAIL = 32'h2;
  localparam bit [31:0] EXT_ENABLE = 32'h1;

  localparam int VERDICT_PASS = 1;
  localparam int VERDICT_FAIL = 2;

  localparam int STUCK_AT_0 = 0;
  localparam int STUCK_AT_1 = 1;

  function automatic bit [11:0] reg_mask(int word);
    return 12'h030 + 12'(4 * word);
  endfunction

  function automatic bit [11:0] reg_seed(int interval);
    return 12'h100 + 12'(16 * interval);
  endfunction

  function automatic bit [11:0] reg_count(int interval);
    return 12'h104 + 12'(16 * interval);
  endfunction

  function automatic bit [11:0] reg_expected(int interval);
    return 12'h108 + 12'(16 * interval);
  endfunction

  function automatic bit [11:0] reg_actual(int interval);
    return 12'h10C + 12'(16 * interval);
  endfunction

  function automatic bit [31:0] cfg_word(int chain_length, int capture_pulses, int settle_cycles,
                                         int shift_divide);
    return {4'd0, 4'(shift_divide), 1'b0, 3'(settle_cycles), 1'b0, 3'(capture_pulses), 3'd0,
            13'(chain_length)};
  endfunction

  // Bits of a MASK word that hold chains of this build
  function automatic bit [31:0] mask_valid(int word);
    return (32 * word >= CHAINS) ? 32'h0 : 32'hFFFF_FFFF;
  endfunction

  // Pins
  logic clk;
  logic rst_n;
  logic trst_n;
  logic [1:0] strap = 2'b00;

  logic irq_done;
  logic irq_fail;
  logic [CHANNELS-1:0] channel_out;
  logic cut_clk;
  logic cut_scan_en;
  logic [CHAINS-1:0] chain_si;
  logic [CHAINS-1:0] chain_so;
  logic iso_req;
  logic iso_ack;
  logic cut_rst_req;
  logic cut_rst_ack;
  logic cut_reset;

  assign clk = clk_i;

  ol_apb_if apb_if (.clk(clk));

  // Both resets fall at time zero, so that the flops leave their random start values before
  // the first edge of TCK
  initial begin
    rst_n = 1'b0;
    trst_n = 1'b0;
    apb_if.psel = 1'b0;
    apb_if.penable = 1'b0;
    apb_if.pwrite = 1'b0;
    apb_if.paddr = '0;
    apb_if.pwdata = '0;
    apb_if.pstrb = '0;
    apb_if.pprot = '0;
  end

  // The chip is in functional mode, so the tester pins rest
  ol_lbist #(
    .CHAINS(CHAINS),
    .CHANNELS(CHANNELS)
  ) dut (
    .clk_i(clk),
    .rst_ni(rst_n),
    .tck_i(tck_i),
    .trst_ni(trst_n),
    .tms_i(tms_i),
    .tdi_i(tdi_i),
    .tdo_o(tdo_o),
    .tdo_en_o(tdo_en_o),
    .strap_i(strap),
    .psel_i(apb_if.psel),
    .penable_i(apb_if.penable),
    .pwrite_i(apb_if.pwrite),
    .paddr_i(apb_if.paddr),
    .pwdata_i(apb_if.pwdata),
    .pstrb_i(apb_if.pstrb),
    .pprot_i(apb_if.pprot),
    .pready_o(apb_if.pready),
    .prdata_o(apb_if.prdata),
    .pslverr_o(apb_if.pslverr),
    .irq_done_o(irq_done),
    .irq_fail_o(irq_fail),
    .test_mode_i(1'b0),
    .scan_clk_i(1'b0),
    .scan_en_i(1'b0),
    .channel_in_i('0),
    .channel_out_o(channel_out),
    .cut_clk_o(cut_clk),
    .cut_scan_en_o(cut_scan_en),
    .chain_si_o(chain_si),
    .chain_so_i(chain_so),
    .iso_req_o(iso_req),
    .iso_ack_i(iso_ack),
    .cut_rst_req_o(cut_rst_req),
    .cut_rst_ack_i(cut_rst_ack)
  );

  ol_lbist_cut_model #(
    .CHAINS(CHAINS)
  ) cut (
    .clk_i(clk),
    .rst_ni(rst_n),
    .cut_clk_i(cut_clk),
    .cut_scan_en_i(cut_scan_en),
    .chain_si_i(chain_si),
    .chain_so_o(chain_so),
    .iso_req_i(iso_req),
    .iso_ack_i(iso_ack),
    .cut_rst_req_i(cut_rst_req),
    .cut_rst_ack_i(cut_rst_ack),
    .cut_reset_i(cut_reset),
    .external_i(1'b0)
  );

  ol_lbist_soc_model soc (
    .clk_i(clk),
    .rst_ni(rst_n),
    .iso_req_i(iso_req),
    .iso_ack_o(iso_ack),
    .cut_rst_req_i(cut_rst_req),
    .cut_rst_ack_o(cut_rst_ack),
    .cut_reset_o(cut_reset)
  );

  // Edge at which irq_done_o was last seen rising, -1 before any
  longint irq_done_rise = -1;
  logic irq_done_before = 1'b0;

  always @(posedge clk) begin
    if (irq_done === 1'b1 && irq_done_before !== 1'b1) irq_done_rise = cycle_now();
    irq_done_before = irq_done;
  end

  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  // APB
  ol_apb_driver apb;

  task automatic reg_write(bit [11:0] addr, bit [31:0] data, bit expect_err = 1'b0);
    bit [31:0] rdata;
    bit err;
    apb.access(1'b1, addr, data, 4'hF, rdata, err);
    if (err != expect_err)
      tb_fail($sformatf("ol_lbist: APB write 0x%08h to 0x%03h, pslverr %0d, expected %0d", data,
                        addr, err, expect_err));
  endtask

  task automatic reg_read(bit [11:0] addr, output bit [31:0] data);
    bit err;
    apb.access(1'b0, addr, 32'h0, 4'h0, data, err);
    if (err) tb_fail($sformatf("ol_lbist: APB read of 0x%03h refused", addr));
  endtask

  task automatic reg_expect(bit [11:0] addr, bit [31:0] expected, string what);
    bit [31:0] data;
    reg_read(addr, data);
    if (data !== expected)
      tb_fail($sformatf("ol_lbist %s: 0x%03h reads 0x%08h over APB, expected 0x%08h", what, addr,
                        data, expected));
  endtask

  // Resets. Each edge comes at a random point of the clk_i cycle, away from its edges.
  task automatic set_trst(bit value);
    trst_n = value;
  endtask

  task automatic hold_rst();
    @(posedge clk);
    #($urandom_range(1_000, 14_000) * 1ps);
    rst_n = 1'b0;
    $display("ol_lbist: rst_ni low at cycle %0d", cycle_now());
  endtask

  task automatic release_rst();
    @(posedge clk);
    #($urandom_range(1_000, 14_000) * 1ps);
    rst_n = 1'b1;
  endtask

  // pready_o comes up at the second rising edge after the release
  task automatic check_pready_rise();
    @(posedge clk);
    #1ns;
    tb_check(apb_if.pready === 1'b0, "ol_lbist: pready_o high after the first edge of the release");
    @(posedge clk);
    #1ns;
    tb_check(apb_if.pready === 1'b1, "ol_lbist: pready_o low after the second edge of the release");
  endtask

  // Until the reset sequence or the last run has finished its handshakes
  task automatic wait_idle(int limit = 20_000);
    bit [31:0] status;
    longint deadline;
    deadline = cycle_now() + limit;
    forever begin
      reg_read(REG_STATUS, status);
      if (status[1:0] == 2'b00) break;
      if (cycle_now() > deadline) begin
        tb_fail($sformatf("ol_lbist: STATUS 0x%08h, still busy or pending after %0d cycles",
                          status, limit));
        break;
      end
      wait_cycles(8);
    end
  endtask

  task automatic setup();
    apb = new(apb_if);
    strap = 2'($urandom);
  endtask

  // rst_ni and trst_ni are low from time zero
  task automatic power_up();
    wait_cycles($urandom_range(3, 12));
    fork
      begin
        release_rst();
        check_pready_rise();
      end
      begin
        wait_cycles($urandom_range(1, 8));
        #($urandom_range(1_000, 14_000) * 1ps);
        trst_n = 1'b1;
      end
    join
    reg_expect(REG_ID, ID_VALUE, "after power-up");
    wait_idle();
  endtask

  task automatic end_rst();
    release_rst();
    $display("ol_lbist: rst_ni high at cycle %0d", cycle_now());
    check_pready_rise();
    wait_idle();
  endtask

  // Read-write registers that no run reads here. Every bit outside a field reads 0.
  localparam int NUM_PLAIN = 8;

  int plain_interval = 0;
  bit [31:0] plain[NUM_PLAIN];

  function automatic bit [11:0] plain_addr(int index);
    case (index)
      0: return REG_IRQ_ENABLE;
      1: return REG_CFG;
      2: return REG_RANGE;
      3: return REG_ISO_TIMEOUT;
      4: return reg_mask(1);
      5: return reg_mask(3);
      6: return reg_seed(plain_interval);
      default: return reg_count(plain_interval);
    endcase
  endfunction

  function automatic bit [31:0] plain_mask(int index);
    case (index)
      0: return 32'h0000_0003;
      1: return 32'h0F77_1FFF;
      2: return 32'h0000_0F0F;
      3: return 32'h00FF_FFFF;
      4: return mask_valid(1);
      5: return mask_valid(3);
      6: return 32'hFFFF_FFFF;
      default: return 32'h0000_FFFF;
    endcase
  endfunction

  task automatic write_plain();
    plain_interval = $urandom_range(15);
    for (int i = 0; i < NUM_PLAIN; i++) begin
      plain[i] = $urandom;
      reg_write(plain_addr(i), plain[i]);
    end
  endtask

  task automatic check_plain(string what);
    for (int i = 0; i < NUM_PLAIN; i++)
      reg_expect(plain_addr(i), plain[i] & plain_mask(i), what);
  endtask

  // Pin checks of the CUT and SoC models
  function automatic void check_models(string what);
    tb_check(cut.errors == 0, $sformatf("ol_lbist %s: %0d CUT pin errors", what, cut.errors));
    tb_check(soc.errors == 0, $sformatf("ol_lbist %s: %0d handshake errors", what, soc.errors));
  endfunction

  // Self-test run
  int length;
  int pulses;
  int settle;
  int divide;
  int first;
  int last;
  int unsigned cut_seed;
  bit [31:0] mask[4];
  int unsigned seed[16];
  int count[16];
  bit [31:0] expected[16];
  int fault_kind[$];
  int fault_chain[$];
  int fault_cell[$];

  int verdict;
  int fail_interval;
  bit [31:0] actual[16];

  function automatic int patterns();
    int total;
    total = 0;
    for (int i = first; i <= last; i++) total += count[i];
    return total;
  endfunction

  function automatic string settings();
    return $sformatf("L %0d P %0d S %0d D %0d intervals %0d..%0d T %0d CUT seed 0x%08h", length,
                     pulses, settle, divide, first, last, patterns(), cut_seed);
  endfunction

  // Cycles of the run at shift divide D, the handshake waits not counted
  function automatic longint run_bound();
    return longint'(patterns()) * (length * divide + pulses + 2 * settle + 2) +
           length * divide + 64;
  endfunction

  // Settings, table, mask and stuck-at faults from the seed, about `total` patterns in all
  function automatic void draw_run(int total);
    int span;
    length = $urandom_range(32, 128);
    pulses = $urandom_range(1, 4);
    settle = $urandom_range(1, 7);
    divide = $urandom_range(0, 3) == 0 ? 2 : 1;
    do cut_seed = $urandom; while (cut_seed == 0);
    span = $urandom_range(1, 4);
    first = $urandom_range(0, 16 - span);
    last = first + span - 1;
    for (int i = 0; i < 16; i++) begin
      do seed[i] = $urandom; while (seed[i] == 0);
      count[i] = $urandom_range(total / span / 2, total / span);
      expected[i] = $urandom;
    end
    for (int w = 0; w < 4; w++) begin
      mask[w] = 32'h0;
      for (int b = 0; b < 32; b++) mask[w][b] = $urandom_range(9) == 0;
      mask[w] &= mask_valid(w);
    end
    fault_kind.delete();
    fault_chain.delete();
    fault_cell.delete();
    repeat ($urandom_range(0, 2)) begin
      int chain;
      int position;
      bit taken;
      do begin
        chain = $urandom_range(CHAINS - 1);
        position = $urandom_range(length - 1);
        taken = 1'b0;
        foreach (fault_chain[f])
          if (fault_chain[f] == chain && fault_cell[f] == position) taken = 1'b1;
      end while (taken);
      fault_kind.push_back($urandom_range(1) ? STUCK_AT_1 : STUCK_AT_0);
      fault_chain.push_back(chain);
      fault_cell.push_back(position);
    end
    $display("ol_lbist run: %s, %0d faults", settings(), fault_kind.size());
  endfunction

  function automatic bit configure_model();
    int status;
    status = lbm_configure(CHAINS, CHANNELS, length, pulses, settle, divide, mask[0], mask[1],
                           mask[2], mask[3], cut_seed);
    if (status != 0) tb_fail($sformatf("ol_lbist model refused %s (%0d)", settings(), status));
    return status == 0;
  endfunction

  function automatic bit model_run(string what);
    int status;
    status = lbm_run(first, last);
    if (status != 0) tb_fail($sformatf("ol_lbist model run %s returned %0d", what, status));
    return status == 0;
  endfunction

  // The testbench CUT takes the model's capture logic, checked on a sample of its cells
  function automatic void build_cut();
    int cells;
    int mismatches;
    if (cut.configure(length, cut_seed) != 0)
      tb_fail($sformatf("testbench CUT refused L %0d seed 0x%08h", length, cut_seed));
    cut.clear_faults();
    foreach (fault_kind[f])
      if (cut.add_fault(fault_kind[f], fault_chain[f], fault_cell[f]) != 0)
        tb_fail($sformatf("testbench CUT refused fault %0d", f));
    cut.set_timing(pulses, settle);
    if (!configure_model()) return;
    cells = CHAINS * length;
    mismatches = 0;
    for (int g = $urandom_range(0, 15); g < cells; g += 16) begin
      int kind_tb, a_tb, b_tb, d_tb;
      int kind_model, a_model, b_model, d_model;
      void'(cut.lbc_gate(g / length, g % length, kind_tb, a_tb, b_tb, d_tb));
      void'(lbm_cut_gate(g / length, g % length, kind_model, a_model, b_model, d_model));
      if (kind_tb != kind_model || a_tb != a_model || b_tb != b_model ||
          (kind_tb >= 6 && d_tb != d_model))
        mismatches++;
    end
    tb_check(mismatches == 0,
             $sformatf("ol_lbist: %0d capture gates of the testbench CUT differ from the model's",
                       mismatches));
  endfunction

  // EXPECTED of each interval is its fault-free signature, its faulty one or neither, and the
  // model gives the verdict and the signatures of that table
  function automatic void predict();
    bit [31:0] clean[16];
    int fail_first;
    if (!configure_model()) return;
    for (int i = 0; i < 16; i++) void'(lbm_set_interval(i, seed[i], count[i], 32'h0));
    if (!model_run("fault-free")) return;
    for (int i = first; i <= last; i++) clean[i] = lbm_actual(i);

    foreach (fault_kind[f])
      if (lbm_fault_add(fault_kind[f], fault_chain[f], fault_cell[f]) != 0)
        tb_fail($sformatf("ol_lbist model refused fault %0d", f));
    if (!model_run("faulty")) return;

    fail_first = -1;
    for (int i = first; i <= last; i++) begin
      int pick;
      pick = $urandom_range(99);
      if (pick < 60) expected[i] = clean[i];
      else if (pick < 85) expected[i] = lbm_actual(i);
      else expected[i] = lbm_actual(i) ^ (32'h1 << $urandom_range(31));
      if (expected[i] != lbm_actual(i) && fail_first < 0) fail_first = i;
    end
    for (int i = 0; i < 16; i++) void'(lbm_set_interval(i, seed[i], count[i], expected[i]));
    if (!model_run("with EXPECTED")) return;

    verdict = lbm_verdict();
    fail_interval = lbm_fail_interval();
    for (int i = first; i <= last; i++) begin
      actual[i] = lbm_actual(i);
      tb_check(lbm_actual_unknown(i) == 0,
               $sformatf("ol_lbist model: an X reached the signature of interval %0d", i));
    end
    tb_check(verdict == (fail_first < 0 ? VERDICT_PASS : VERDICT_FAIL) &&
             fail_interval == fail_first,
             $sformatf("ol_lbist model: verdict %0d first fail %0d, its signatures give %0d",
                       verdict, fail_interval, fail_first));
    $display("ol_lbist model: verdict %0d, first failing interval %0d", verdict, fail_interval);
  endfunction

endmodule
