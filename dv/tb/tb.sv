// Top-level testbench of ol_mbist

module tb #(
  parameter int unsigned NUM_MEMS = 16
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

  // Clocks and resets
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic mem_rst_n = 1'b0;
  logic [1:0] strap = 2'b00;
  realtime tck_period = 62.5ns;
  realtime tck_phase = 0.0ns;
  bit tck_running;

  initial forever begin
    #(CLK_LOW) clk = 1'b1;
    #(CLK_HIGH) clk = 1'b0;
  end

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

  initial begin
    jtag_if.tck = 1'b0;
    jtag_if.tms = 1'b1;
    jtag_if.tdi = 1'b0;
    jtag_if.trst_n = 1'b0;
    apb_if.psel = 1'b0;
    apb_if.penable = 1'b0;
    apb_if.pwrite = 1'b0;
    apb_if.paddr = '0;
    apb_if.pwdata = '0;
    apb_if.pstrb = '0;
    apb_if.pprot = '0;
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

  // The fuse box is reset with the controller, which is the only way a request can drop before
  // its acknowledge. It follows the internal reset as the specification times it: the fourth
  // rising edge after rst_ni falls alone, at once when both core resets fall together, and the
  // third edge after the release.
  logic fuse_rst_n = 1'b0;

  initial forever begin
    wait (rst_n);
    repeat (3) @(posedge clk);
    #1ps fuse_rst_n = 1'b1;
    @(negedge rst_n);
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

  // Watchdog
  longint watchdog_limit = 3_000_000;

  initial forever begin
    #(CLK_PERIOD * 1000);
    if (cycle_now() > watchdog_limit) begin
      tb_fail($sformatf("watchdog: test still running after %0d cycles", watchdog_limit));
      $finish;
    end
  end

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

  // Test selection
  initial begin
    string test_name;

    if (!$value$plusargs("test=%s", test_name)) test_name = "march_cm_basic";
    if (!$value$plusargs("seed=%d", test_seed)) test_seed = 1;
    void'($urandom(test_seed));
    $display("test %s, seed %0d, NUM_MEMS %0d", test_name, test_seed, NUM_MEMS);

    #1ns;
    tb_setup();
    run_test(test_name);

    if (fail_count == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d failures", fail_count);
    $finish;
  end

endmodule
