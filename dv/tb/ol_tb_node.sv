// One instance of ol_mbist with its models, the tests and their helpers

module ol_tb_node #(
  parameter int unsigned NUM_MEMS = 2,
  parameter int unsigned INDEX = 0,
  parameter bit CHAINED = 1'b1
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

  import ol_pkg::geom_t;
  import ol_pkg::GEOM_MIXED;
  import ol_pkg::MAX_MEMS;
  import ol_pkg::MAX_ADDR_W;
  import ol_pkg::MAX_DATA_W;
  import ol_pkg::MAX_ROW_W;
  import ol_pkg::IO_IDX_W;
  import ol_pkg::SPARE_ROWS;
  import ol_pkg::FUSE_ADDR_W;
  import ol_pkg::FUSE_DATA_W;
  import ol_pkg::NUM_ELEMS;
  import ol_pkg::RESYNC_CYCLES;
  import ol_tb_pkg::*;

  localparam geom_t [MAX_MEMS-1:0] GEOM = GEOM_MIXED;

  // Resets and strap
  // The clock comes from the parent. In a chain so does TCK, and chain_setup sets the strap
  // that tb_setup drew back to the instance number.
  logic clk;
  logic rst_n = 1'b0;
  logic mem_rst_n = 1'b0;
  logic [1:0] strap = 2'(INDEX);
  realtime tck_period = 62.5ns;
  realtime tck_phase = 0.0ns;
  bit tck_running;

  assign clk = clk_i;

  // DUT signals
  logic fuse_req;
  logic [FUSE_ADDR_W-1:0] fuse_addr;
  logic fuse_ack;
  logic [FUSE_DATA_W-1:0] fuse_data;
  logic irq_done;
  logic irq_fail;
  logic irq_repair;

  logic [NUM_MEMS-1:0] func_req;
  logic [NUM_MEMS-1:0] func_we;
  logic [NUM_MEMS-1:0][MAX_ADDR_W-1:0] func_addr;
  logic [NUM_MEMS-1:0][MAX_DATA_W-1:0] func_wdata;
  logic [NUM_MEMS-1:0][MAX_DATA_W-1:0] func_bmask;
  logic [NUM_MEMS-1:0] func_ready;
  logic [NUM_MEMS-1:0] func_rvalid;
  logic [NUM_MEMS-1:0] func_err;
  logic [NUM_MEMS-1:0][MAX_DATA_W-1:0] func_rdata;
  logic [NUM_MEMS-1:0] mem_men;
  logic [NUM_MEMS-1:0] mem_wen;
  logic [NUM_MEMS-1:0] mem_ren;
  logic [NUM_MEMS-1:0][MAX_ADDR_W-1:0] mem_addr;
  logic [NUM_MEMS-1:0][MAX_DATA_W-1:0] mem_din;
  logic [NUM_MEMS-1:0][MAX_DATA_W-1:0] mem_bm;
  logic [NUM_MEMS-1:0][MAX_DATA_W-1:0] mem_dout;
  logic [NUM_MEMS-1:0][SPARE_ROWS-1:0] mem_rep_row_en;
  logic [NUM_MEMS-1:0][SPARE_ROWS-1:0][MAX_ROW_W-1:0] mem_rep_row;
  logic [NUM_MEMS-1:0] mem_rep_io_en;
  logic [NUM_MEMS-1:0][IO_IDX_W-1:0] mem_rep_io;

  ol_apb_if apb_if (.clk(clk));
  ol_jtag_if jtag_if ();

  assign tdo_o = jtag_if.tdo;
  assign tdo_en_o = jtag_if.tdo_en;

  // JTAG pins
  if (CHAINED) begin : g_chain_jtag
    assign jtag_if.tck = tck_i;
    assign jtag_if.tms = tms_i;
    assign jtag_if.tdi = tdi_i;
  end else begin : g_own_jtag
    initial begin
      jtag_if.tck = 1'b0;
      jtag_if.tms = 1'b1;
      jtag_if.tdi = 1'b0;
    end

    // TCK free-runs once the seed has set its period and phase
    initial begin
      wait (tck_running);
      #(tck_phase);
      forever begin
        #(tck_period / 2) jtag_if.tck = 1'b1;
        #(tck_period / 2) jtag_if.tck = 1'b0;
      end
    end
  end

  initial begin
    jtag_if.trst_n = 1'b0;
    apb_if.psel = 1'b0;
    apb_if.penable = 1'b0;
    apb_if.pwrite = 1'b0;
    apb_if.paddr = '0;
    apb_if.pwdata = '0;
    apb_if.pstrb = '0;
    apb_if.pprot = '0;
  end

  ol_mbist #(
    .NUM_MEMS(NUM_MEMS),
    .GEOM(GEOM)
  ) dut (
    .clk_i(clk),
    .rst_ni(rst_n),
    .mem_rst_ni(mem_rst_n),
    .tck_i(jtag_if.tck),
    .trst_ni(jtag_if.trst_n),
    .tms_i(jtag_if.tms),
    .tdi_i(jtag_if.tdi),
    .tdo_o(jtag_if.tdo),
    .tdo_en_o(jtag_if.tdo_en),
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
    .irq_repair_o(irq_repair),
    .fuse_req_o(fuse_req),
    .fuse_addr_o(fuse_addr),
    .fuse_ack_i(fuse_ack),
    .fuse_data_i(fuse_data),
    .func_req_i(func_req),
    .func_we_i(func_we),
    .func_addr_i(func_addr),
    .func_wdata_i(func_wdata),
    .func_bmask_i(func_bmask),
    .func_ready_o(func_ready),
    .func_rvalid_o(func_rvalid),
    .func_err_o(func_err),
    .func_rdata_o(func_rdata),
    .mem_men_o(mem_men),
    .mem_wen_o(mem_wen),
    .mem_ren_o(mem_ren),
    .mem_addr_o(mem_addr),
    .mem_din_o(mem_din),
    .mem_bm_o(mem_bm),
    .mem_dout_i(mem_dout),
    .mem_rep_row_en_o(mem_rep_row_en),
    .mem_rep_row_o(mem_rep_row),
    .mem_rep_io_en_o(mem_rep_io_en),
    .mem_rep_io_o(mem_rep_io)
  );

  // By default the fuse box is reset with the controller. It follows the internal reset as the
  // specification times it: the fourth rising edge after rst_ni falls alone, at once when both
  // core resets fall together, and the third edge after the release. A test that clears
  // fuse_reset_with_rst before power-up gets a box that only both core resets low together
  // reset, which is all the specification asks of a fuse box.
  logic fuse_rst_n = 1'b0;
  bit fuse_reset_with_rst = 1'b1;

  initial forever begin
    wait (rst_n);
    repeat (3) @(posedge clk);
    #1ps fuse_rst_n = 1'b1;
    if (fuse_reset_with_rst) @(negedge rst_n);
    else wait (!rst_n && !mem_rst_n);
    if (mem_rst_n) begin
      repeat (4) @(posedge clk);
      #1ps;
    end
    fuse_rst_n = 1'b0;
  end

  ol_fuse_model u_fuse (
    .clk_i(clk),
    .rst_ni(fuse_rst_n),
    .req_i(fuse_req),
    .addr_i(fuse_addr),
    .ack_o(fuse_ack),
    .data_o(fuse_data)
  );

  // Fuse box handshake
  a_fuse_req_held: assert property (@(posedge clk) disable iff (!fuse_rst_n)
      fuse_req && !fuse_ack |=> fuse_req && $stable(fuse_addr))
    else tb_fail("fuse request dropped or address changed before the acknowledge");
  a_fuse_req_gap: assert property (@(posedge clk) disable iff (!fuse_rst_n) fuse_ack |=> !fuse_req)
    else tb_fail("fuse request did not drop after the acknowledge");

  // Interrupt outputs follow IRQ_STATUS and IRQ_ENABLE, checked where the tests read them
  clocking tb_cb @(posedge clk);
    default input #1step;
    input irq_done, irq_fail, irq_repair, fuse_req, fuse_ack, func_ready;
    input pready = apb_if.pready;
  endclocking

  // Macro command service, one per memory, for the tasks of the behavioural models
  localparam int MACRO_PRELOAD = 0;
  localparam int MACRO_POKE = 1;
  localparam int MACRO_PEEK = 2;
  localparam int MACRO_LOAD = 3;
  localparam int MACRO_CLEAR = 4;

  bit macro_req[NUM_MEMS];
  int macro_kind;
  int macro_addr;
  longint unsigned macro_data;
  string macro_path;

  ol_func_scoreboard scoreboards[NUM_MEMS];
  ol_func_monitor monitors[NUM_MEMS];
  ol_func_traffic traffic[NUM_MEMS];
  virtual ol_func_if func_vifs[NUM_MEMS];

  for (genvar m = 0; m < NUM_MEMS; m++) begin : g_mem
    ol_func_if u_func (
      .clk(clk),
      .rst_n(mem_rst_n)
    );

    assign func_req[m] = u_func.req;
    assign func_we[m] = u_func.we;
    assign func_addr[m] = u_func.addr;
    assign func_wdata[m] = u_func.wdata;
    assign func_bmask[m] = u_func.bmask;
    assign u_func.ready = func_ready[m];
    assign u_func.rvalid = func_rvalid[m];
    assign u_func.err = func_err[m];
    assign u_func.rdata = func_rdata[m];
    assign u_func.men = mem_men[m];
    assign u_func.wen = mem_wen[m];
    assign u_func.ren = mem_ren[m];
    assign u_func.mem_addr = mem_addr[m];
    assign u_func.din = mem_din[m];
    assign u_func.bm = mem_bm[m];
    assign u_func.rep_row_en = mem_rep_row_en[m];
    assign u_func.rep_row0 = mem_rep_row[m][0];
    assign u_func.rep_row1 = mem_rep_row[m][1];
    assign u_func.rep_io_en = mem_rep_io_en[m];
    assign u_func.rep_io = mem_rep_io[m];

    initial begin
      u_func.req = 1'b0;
      u_func.we = 1'b0;
      u_func.addr = '0;
      u_func.wdata = '0;
      u_func.bmask = '0;
      func_vifs[m] = u_func;
    end

    ol_mem_model #(
      .MEM_INDEX(m),
      .ADDR_BITS(GEOM[m].addr_bits),
      .WIDTH(GEOM[m].data_width),
      .COL_BITS(GEOM[m].col_bits)
    ) u_macro (
      .clk_i(clk),
      .men_i(mem_men[m]),
      .wen_i(mem_wen[m]),
      .ren_i(mem_ren[m]),
      .addr_i(mem_addr[m]),
      .din_i(mem_din[m]),
      .bm_i(mem_bm[m]),
      .dout_o(mem_dout[m]),
      .rep_row_en_i(mem_rep_row_en[m]),
      .rep_row_i(mem_rep_row[m]),
      .rep_io_en_i(mem_rep_io_en[m]),
      .rep_io_i(mem_rep_io[m])
    );

    initial forever begin
      wait (macro_req[m]);
      case (macro_kind)
        MACRO_PRELOAD: begin
          for (int addr = 0; addr < scoreboards[m].words; addr++)
            u_macro.poke(addr, scoreboards[m].value[addr]);
        end
        MACRO_POKE: u_macro.poke(macro_addr, macro_data);
        MACRO_PEEK: macro_data = u_macro.peek(macro_addr);
        MACRO_LOAD: u_macro.load_faults(macro_path);
        MACRO_CLEAR: u_macro.clear_faults();
        default: ;
      endcase
      macro_req[m] = 1'b0;
    end
  end

  task automatic macro_command(int mem, int kind, int addr = 0, longint unsigned data = 0,
                               string path = "");
    /*verilator no_inline_task*/
    macro_kind = kind;
    macro_addr = addr;
    macro_data = data;
    macro_path = path;
    macro_req[mem] = 1'b1;
    wait (!macro_req[mem]);
  endtask

  // The parent's watchdog ends the run
  longint watchdog_limit = 3_000_000;
  int unsigned test_seed;

  `include "ol_tb_lib.svh"
  `include "ol_tb_tests.svh"
  `include "ol_tb_infield_tests.svh"
  `include "ol_tb_extra_tests.svh"
  `include "ol_tb_repair_tests.svh"
  `include "ol_tb_bira_tests.svh"
  `include "ol_tb_mutant_tests.svh"
  `include "ol_tb_soak_tests.svh"
  `include "ol_tb_collar_if_tests.svh"
  `include "ol_tb_cov_tests.svh"
  `include "ol_tb_reset_port_tests.svh"
  `include "ol_tb_swrepair_tests.svh"

  // Chain tests
  // The reference model keeps one state per instance. Every stretch of model calls starts with
  // use_model, and stretches of different instances never overlap in time: either they hold no
  // timing control, or the chain test runs them one instance after the other.
  import "DPI-C" function int olm_select(input int index);

  function automatic void use_model();
    if (olm_select(INDEX) != 0) tb_fail($sformatf("instance %0d: no model state", INDEX));
  endfunction

  task automatic chain_setup(int unsigned seed);
    test_seed = seed;
    use_model();
    tb_setup();
    strap = 2'(INDEX);
  endtask

  task automatic set_trst(bit value);
    jtag_if.trst_n = value;
  endtask

  task automatic hold_rst();
    assert_at_random_phase(rst_n);
    $display("instance %0d: rst_ni low at cycle %0d", INDEX, cycle_now());
  endtask

  task automatic end_rst();
    release_at_random_phase(rst_n);
    $display("instance %0d: rst_ni high at cycle %0d", INDEX, cycle_now());
    check_pready_rise();
    after_controller_reset();
    reg_write(ra("IRQ_ENABLE"), IRQ_DONE | IRQ_FAIL | IRQ_REPAIR);
  endtask

  // Registers that hold what they are written and that no run here reads. Bank 1 of the
  // microcode stays out of the model, since no test of the chain selects it.
  localparam int NUM_PLAIN = 4;

  function automatic int unsigned plain_addr(int index);
    case (index)
      0: return ra("RET_DELAY");
      1: return ra_ucode(1, 1);
      2: return ra_ucode(1, 6);
      default: return ra_ucode(1, NUM_ELEMS - 1);
    endcase
  endfunction

  function automatic bit [31:0] plain_mask(int index);
    return (index == 0) ? 32'hFFFF_FFFF : 32'h1FFF;
  endfunction

  function automatic bit [31:0] plain_value(int index);
    return $urandom;
  endfunction

  bit [31:0] plain[NUM_PLAIN];

  task automatic write_plain();
    for (int i = 0; i < NUM_PLAIN; i++) begin
      plain[i] = plain_value(i);
      reg_write(plain_addr(i), plain[i]);
    end
  endtask

  task automatic check_plain(string what);
    for (int i = 0; i < NUM_PLAIN; i++)
      reg_expect(plain_addr(i), plain[i], plain_mask(i),
                 $sformatf("instance %0d %s: register 0x%03h", INDEX, what, plain_addr(i)));
  endtask

  // A logged run of the small memory that leaves one FIFO entry per failing word
  task automatic fill_fifo();
    int m;
    m = small_mem();
    traffic_except(1 << m, 0.3);
    use_model();
    isolate(m);
    commit_idle();
    preload_pattern(m, 0, 1'b0);
    repeat ($urandom_range(6, 12))
      preload_word(m, $urandom_range(mem_words(m) - 1), random_word(mem_width(m)) | 1);
    load_program(0, '{uc_word(UC_ORDER_UP, '{OP_R0}, 1'b1)});
    set_alg(ALG_RAM0);
    commit_idle();
    use_model();
    predict_prod(1, CMD_LOG);
    tb_check(expect_log.size() > 0 && expect_log.size() <= 12,
             $sformatf("instance %0d: model log of %0d entries", INDEX, expect_log.size()));
    popped_log.delete();
    clear_irq();
    start_prod(1, CMD_LOG);
    wait_done(run_budget_cycles);
    scoreboards[m].expect_refused_reads = 1'b1;
  endtask

  function automatic int fifo_left();
    return expect_log.size() - popped_log.size();
  endfunction

  task automatic check_fifo_count(string what);
    bit [31:0] status;
    reg_read(ra("STATUS"), status);
    if (((status >> STATUS_FIFO_COUNT_SHIFT) & 5'h1F) != fifo_left())
      tb_fail($sformatf("instance %0d %s: FIFO count %0d, expected %0d", INDEX, what,
                        (status >> STATUS_FIFO_COUNT_SHIFT) & 5'h1F, fifo_left()));
  endtask

  ol_chain_port chain;

  // One pop through the chain, with polls that must repeat the result and pop nothing
  task automatic pop_through_chain();
    tb_log_t popped;
    tb_log_t expected;
    bit [31:0] entry;
    bit [31:0] mask_lo;
    bit [31:0] mask_hi;
    chain.read(INDEX, ra("FIFO_POP"), entry);
    repeat ($urandom_range(1, 2)) begin
      jtag_result_t result;
      chain.poll(INDEX, result);
      if (result.rdata != entry)
        tb_fail($sformatf("instance %0d: a poll of FIFO_POP read 0x%08h after 0x%08h", INDEX,
                          result.rdata, entry));
    end
    if (fifo_left() == 0) begin
      if (entry != 0) tb_fail($sformatf("instance %0d: empty FIFO_POP read 0x%08h", INDEX, entry));
      return;
    end
    chain.read(INDEX, ra("FIFO_MASK_LO"), mask_lo);
    chain.read(INDEX, ra("FIFO_MASK_HI"), mask_hi);
    popped.addr = entry[12:0];
    popped.element = entry[16:13];
    popped.step = entry[18:17];
    popped.mem = entry[23:20];
    popped.mask = {mask_hi, mask_lo};
    expected = expect_log[popped_log.size()];
    if (!entry[31] || popped.mem != expected.mem || popped.addr != expected.addr ||
        popped.element != expected.element || popped.step != expected.step ||
        popped.mask != expected.mask)
      tb_fail($sformatf("instance %0d: FIFO entry %0d popped as 0x%08h (%s), model %s", INDEX,
                        popped_log.size(), entry, log_text(popped), log_text(expected)));
    popped_log.push_back(expected);
    check_fifo_count($sformatf("after pop %0d", popped_log.size()));
  endtask

  // A pop whose result the TAP reset threw away still counts
  function automatic void pop_lost();
    popped_log.push_back(expect_log[popped_log.size()]);
  endfunction

  task automatic finish_fifo();
    check_run(CMD_LOG);
    release_mems(1 << small_mem());
    set_traffic(small_mem(), 0.3);
  endtask

  // Offline run of one memory, started over APB or by the chain
  task automatic prepare_offline(int m, string faults);
    if (faults != "") begin
      use_model();
      load_faults(case_path(faults));
    end
    traffic_except(1 << m, 0.3);
    isolate(m);
    commit_idle();
  endtask

  task automatic predict_offline();
    use_model();
    predict_prod(1, 0);
    clear_irq();
  endtask

  task automatic start_offline();
    predict_offline();
    start_prod(1, 0);
  endtask

  task automatic finish_offline(int m);
    wait_done(run_budget_cycles);
    if (irq_done_rise >= 0) scoreboards[m].expect_refused_reads = 1'b1;
    check_run(0);
    release_mems(1 << m);
    set_traffic(m, 0.3);
  endtask

  // In-field run of one memory under random traffic
  task automatic prepare_infield(int m);
    watch_members(1 << m);
    isolate(m);
    set_infield_group(1);
    set_traffic(m, 0.5);
  endtask

  task automatic start_infield_run();
    use_model();
    predict_infield();
    clear_irq();
    start_infield();
  endtask

  task automatic finish_infield(int m);
    wait_done(run_budget_cycles);
    check_run(0);
    check_service_state(m, $sformatf("instance %0d after the in-field run", INDEX));
    tb_check(traffic[m].max_wait <= 4,
             $sformatf("instance %0d: a functional request waited %0d cycles", INDEX,
                       traffic[m].max_wait));
  endtask

  task automatic finish_traffic();
    wait_cycles(300);
    stop_traffic();
    check_traffic_seen(all_mems_mask());
  endtask

endmodule
