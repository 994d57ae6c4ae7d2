// Reset from unknown state for the synthesized netlist: every control output must be known
// from the last cycle of reset on, with the registers starting at x. OL_GATE_MEMS is the
// NUM_MEMS of the netlist, defined by the build.

module ol_mbist_reset_tb;
  import ol_pkg::*;

  localparam int unsigned NUM_MEMS = `OL_GATE_MEMS;
  localparam int unsigned RESET_CYCLES = 16;
  localparam int unsigned CHECK_CYCLES = 400;

  logic clk = 1'b0;
  logic tck = 1'b0;
  logic rst_n = 1'b0;
  logic mem_rst_n = 1'b0;
  logic trst_n = 1'b0;

  always #7.8125 clk = ~clk;
  always #31.25 tck = ~tck;

  // Outputs
  logic                                                  tdo;
  logic                                                  tdo_en;
  logic                                                  pready;
  logic [ REG_DATA_W-1:0]                                prdata;
  logic                                                  pslverr;
  logic                                                  irq_done;
  logic                                                  irq_fail;
  logic                                                  irq_repair;
  logic                                                  fuse_req;
  logic [FUSE_ADDR_W-1:0]                                fuse_addr;
  logic [   NUM_MEMS-1:0]                                func_ready;
  logic [   NUM_MEMS-1:0]                                func_rvalid;
  logic [   NUM_MEMS-1:0]                                func_err;
  logic [   NUM_MEMS-1:0][MAX_DATA_W-1:0]                func_rdata;
  logic [   NUM_MEMS-1:0]                                mem_men;
  logic [   NUM_MEMS-1:0]                                mem_wen;
  logic [   NUM_MEMS-1:0]                                mem_ren;
  logic [   NUM_MEMS-1:0][MAX_ADDR_W-1:0]                mem_addr;
  logic [   NUM_MEMS-1:0][MAX_DATA_W-1:0]                mem_din;
  logic [   NUM_MEMS-1:0][MAX_DATA_W-1:0]                mem_bm;
  logic [   NUM_MEMS-1:0][SPARE_ROWS-1:0]                rep_row_en;
  logic [   NUM_MEMS-1:0][SPARE_ROWS-1:0][MAX_ROW_W-1:0] rep_row;
  logic [   NUM_MEMS-1:0]                                rep_io_en;
  logic [   NUM_MEMS-1:0][  IO_IDX_W-1:0]                rep_io;

  ol_mbist u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .mem_rst_ni      (mem_rst_n),
      .tck_i           (tck),
      .trst_ni         (trst_n),
      .tms_i           (1'b1),
      .tdi_i           (1'b0),
      .tdo_o           (tdo),
      .tdo_en_o        (tdo_en),
      .strap_i         (2'b00),
      .psel_i          (1'b0),
      .penable_i       (1'b0),
      .pwrite_i        (1'b0),
      .paddr_i         ('0),
      .pwdata_i        ('0),
      .pstrb_i         ('0),
      .pprot_i         ('0),
      .pready_o        (pready),
      .prdata_o        (prdata),
      .pslverr_o       (pslverr),
      .irq_done_o      (irq_done),
      .irq_fail_o      (irq_fail),
      .irq_repair_o    (irq_repair),
      .fuse_req_o      (fuse_req),
      .fuse_addr_o     (fuse_addr),
      .fuse_ack_i      (1'b0),
      .fuse_data_i     ('0),
      .func_req_i      ('0),
      .func_we_i       ('0),
      .func_addr_i     ('0),
      .func_wdata_i    ('0),
      .func_bmask_i    ('0),
      .func_ready_o    (func_ready),
      .func_rvalid_o   (func_rvalid),
      .func_err_o      (func_err),
      .func_rdata_o    (func_rdata),
      .mem_men_o       (mem_men),
      .mem_wen_o       (mem_wen),
      .mem_ren_o       (mem_ren),
      .mem_addr_o      (mem_addr),
      .mem_din_o       (mem_din),
      .mem_bm_o        (mem_bm),
      .mem_dout_i      ('0),
      .mem_rep_row_en_o(rep_row_en),
      .mem_rep_row_o   (rep_row),
      .mem_rep_io_en_o (rep_io_en),
      .mem_rep_io_o    (rep_io)
  );

  // Control outputs
  localparam int unsigned CONTROL_W = 7 + NUM_MEMS * (7 + SPARE_ROWS);

  logic [CONTROL_W-1:0] controls;

  assign controls = {
    tdo_en,
    pready,
    pslverr,
    irq_done,
    irq_fail,
    irq_repair,
    fuse_req,
    func_ready,
    func_rvalid,
    func_err,
    mem_men,
    mem_wen,
    mem_ren,
    rep_row_en,
    rep_io_en
  };

  int unsigned errors = 0;

  initial begin
    repeat (RESET_CYCLES) @(posedge clk);
    for (int unsigned cycle = 0; cycle < CHECK_CYCLES; cycle++) begin
      @(negedge clk);
      if (cycle == 1) begin
        rst_n = 1'b1;
        mem_rst_n = 1'b1;
        trst_n = 1'b1;
      end
      if ($isunknown(controls)) begin
        errors++;
        $error("cycle %0d after reset: unknown control output %b", cycle, controls);
      end
    end
    if (errors == 0) begin
      $display("TEST PASSED: control outputs known for %0d cycles from the end of reset",
               CHECK_CYCLES);
    end
    $finish;
  end

endmodule
