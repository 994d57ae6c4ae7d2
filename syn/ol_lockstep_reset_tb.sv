// Reset from unknown state for the synthesized netlist of ol_lockstep

module ol_lockstep_reset_tb;
  import ol_ls_pkg::*;

  localparam int unsigned DELAY = `OL_GATE_DELAY;
  localparam int unsigned STATE_WORDS = `OL_GATE_STATE_WORDS;
  localparam int unsigned IRQS = `OL_GATE_IRQS;
  localparam int unsigned RESET_CYCLES = 16;
  localparam int unsigned CHECK_CYCLES = 400;
  localparam int unsigned START_CYCLE = 20;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #7.8125 clk = ~clk;

  // Outputs
  logic p_rst_n, s_rst_n;
  logic p_fetch_en, s_fetch_en;
  restore_t p_restore, s_restore;
  logic p_fetch_ready, s_fetch_ready;
  rsp_t p_fetch_rsp, s_fetch_rsp;
  logic p_data_ready, s_data_ready;
  rsp_t p_data_rsp, s_data_rsp;
  logic [IRQS-1:0] p_irq, s_irq;
  fetch_req_t soc_fetch_req;
  soc_req_t soc_data_req;
  logic pready;
  logic [LS_DATA_W-1:0] prdata;
  logic pslverr;
  logic irq;
  logic alarm_rollback;
  logic [1:0] alarm_fatal;

  // APB
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [LS_ADDR_W-1:0] paddr = '0;
  logic [LS_DATA_W-1:0] pwdata = '0;
  logic [LS_STRB_W-1:0] pstrb = '0;

  // Both cores stay silent with every output at zero, so they always agree, and the SoC takes
  // every request at once.
  ol_lockstep u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .p_rst_no         (p_rst_n),
      .p_fetch_en_o     (p_fetch_en),
      .p_restore_o      (p_restore),
      .p_fetch_req_i    ('0),
      .p_fetch_ready_o  (p_fetch_ready),
      .p_fetch_rsp_o    (p_fetch_rsp),
      .p_data_req_i     ('0),
      .p_data_ready_o   (p_data_ready),
      .p_data_rsp_o     (p_data_rsp),
      .p_retire_i       ('0),
      .p_status_i       ('0),
      .p_irq_o          (p_irq),
      .s_rst_no         (s_rst_n),
      .s_fetch_en_o     (s_fetch_en),
      .s_restore_o      (s_restore),
      .s_fetch_req_i    ('0),
      .s_fetch_ready_o  (s_fetch_ready),
      .s_fetch_rsp_o    (s_fetch_rsp),
      .s_data_req_i     ('0),
      .s_data_ready_o   (s_data_ready),
      .s_data_rsp_o     (s_data_rsp),
      .s_retire_i       ('0),
      .s_status_i       ('0),
      .s_irq_o          (s_irq),
      .soc_fetch_req_o  (soc_fetch_req),
      .soc_fetch_ready_i(1'b1),
      .soc_fetch_rsp_i  ('0),
      .soc_data_req_o   (soc_data_req),
      .soc_data_ready_i (1'b1),
      .soc_data_rsp_i   ('0),
      .irq_i            ('0),
      .psel_i           (psel),
      .penable_i        (penable),
      .pwrite_i         (pwrite),
      .paddr_i          (paddr),
      .pwdata_i         (pwdata),
      .pstrb_i          (pstrb),
      .pprot_i          ('0),
      .pready_o         (pready),
      .prdata_o         (prdata),
      .pslverr_o        (pslverr),
      .irq_o            (irq),
      .alarm_rollback_o (alarm_rollback),
      .alarm_fatal_o    (alarm_fatal)
  );

  // Outputs under check
  logic [19:0] controls;
  logic [2*IRQS-1:0] irq_lines;

  assign controls = {
    p_rst_n, s_rst_n, p_fetch_en, s_fetch_en, p_restore.valid, s_restore.valid,
    p_fetch_ready, s_fetch_ready, p_data_ready, s_data_ready,
    p_fetch_rsp.valid, s_fetch_rsp.valid, p_data_rsp.valid, s_data_rsp.valid,
    soc_fetch_req.valid, soc_data_req.valid, irq, alarm_rollback, pready, pslverr
  };
  assign irq_lines = {p_irq, s_irq};

  int unsigned errors = 0;

  task automatic check(int unsigned cycle, string phase);
    if ($isunknown(controls) || $isunknown(irq_lines) || $isunknown(alarm_fatal)) begin
      errors++;
      $error("cycle %0d after reset, clock %s: unknown output, controls %b, irq lines %b, alarm_fatal %b",
             cycle, phase, controls, irq_lines, alarm_fatal);
    end
  endtask

  // In reset every control is low but alarm_fatal_o, which reads 01.
  task automatic check_reset_values();
    if (controls !== '0 || irq_lines !== '0 || alarm_fatal !== 2'b01) begin
      errors++;
      $error("in reset: controls %b, irq lines %b, alarm_fatal %b", controls, irq_lines,
             alarm_fatal);
    end
  endtask

  // START, so that the restore and the release also run from the unknown state
  task automatic write_start();
    @(negedge clk);
    psel = 1'b1;
    pwrite = 1'b1;
    paddr = LS_REG_CMD;
    pwdata = 32'h1;
    pstrb = 4'h1;
    @(negedge clk);
    penable = 1'b1;
    do @(posedge clk); while (pready !== 1'b1);
    if (pslverr !== 1'b0) begin
      errors++;
      $error("START was refused");
    end
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
  endtask

  int unsigned fetch_en_cycle = 0;
  int unsigned cycle;

  initial begin
    repeat (RESET_CYCLES) @(posedge clk);
    @(negedge clk);
    check_reset_values();
    fork
      for (cycle = 0; cycle < CHECK_CYCLES; cycle++) begin
        @(negedge clk);
        if (cycle == 1) rst_n = 1'b1;
        check(cycle, "low");
        @(posedge clk);
        #1;
        check(cycle, "high");
        if (fetch_en_cycle == 0 && p_fetch_en === 1'b1 && s_fetch_en === 1'b1) fetch_en_cycle = cycle;
      end
      begin
        repeat (START_CYCLE) @(posedge clk);
        write_start();
      end
    join

    // After START both cores are restored and released, the shadow DELAY cycles after the
    // primary.
    if (fetch_en_cycle == 0) begin
      errors++;
      $error("the cores were not released within %0d cycles", CHECK_CYCLES);
    end
    if (errors == 0) begin
      $display("TEST PASSED: outputs known for %0d cycles from the end of reset, release at cycle %0d",
               CHECK_CYCLES, fetch_en_cycle);
    end
    $finish;
  end

endmodule
