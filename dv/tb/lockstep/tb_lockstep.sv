// Top-level testbench of ol_lockstep

module tb_lockstep
  import ol_ls_pkg::*;
#(
    parameter int unsigned DELAY        = 2,
    parameter int unsigned STATE_WORDS  = 64,
    parameter int unsigned COMMIT_DEPTH = 8,
    parameter int unsigned OUTSTANDING  = 4,
    parameter int unsigned IRQS         = 8
);
  timeunit 1ns;
  timeprecision 1ps;

  localparam realtime CLK_PERIOD = 15.625ns;
  localparam realtime CLK_HIGH = 7.812ns;
  localparam realtime CLK_LOW = 7.813ns;

  // Clock and reset. rst_n falls from X at time zero, so the asynchronous resets see an edge.
  logic clk = 1'b0;
  logic rst_n;

  initial rst_n = 1'b0;

  initial forever begin
    #(CLK_LOW) clk = 1'b1;
    #(CLK_HIGH) clk = 1'b0;
  end

  // Primary core
  logic p_rst_n;
  logic p_fetch_en;
  restore_t p_restore;
  fetch_req_t p_fetch_req;
  logic p_fetch_ready;
  rsp_t p_fetch_rsp;
  data_req_t p_data_req;
  logic p_data_ready;
  rsp_t p_data_rsp;
  retire_t p_retire;
  core_status_t p_status;
  logic [IRQS-1:0] p_irq;

  // Shadow core
  logic s_rst_n;
  logic s_fetch_en;
  restore_t s_restore;
  fetch_req_t s_fetch_req;
  logic s_fetch_ready;
  rsp_t s_fetch_rsp;
  data_req_t s_data_req;
  logic s_data_ready;
  rsp_t s_data_rsp;
  retire_t s_retire;
  core_status_t s_status;
  logic [IRQS-1:0] s_irq;

  // SoC ports
  fetch_req_t soc_fetch_req;
  logic soc_fetch_ready;
  rsp_t soc_fetch_rsp;
  soc_req_t soc_data_req;
  logic soc_data_ready;
  rsp_t soc_data_rsp;
  logic [IRQS-1:0] soc_irq;

  // APB and alarms
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [LS_ADDR_W-1:0] paddr = '0;
  logic [LS_DATA_W-1:0] pwdata = '0;
  logic [LS_STRB_W-1:0] pstrb = '0;
  logic [2:0] pprot = '0;
  logic pready;
  logic [LS_DATA_W-1:0] prdata;
  logic pslverr;
  logic irq;
  logic alarm_rollback;
  logic [1:0] alarm_fatal;

  ol_lockstep #(
      .DELAY       (DELAY),
      .STATE_WORDS (STATE_WORDS),
      .COMMIT_DEPTH(COMMIT_DEPTH),
      .OUTSTANDING (OUTSTANDING),
      .IRQS        (IRQS)
  ) u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .p_rst_no         (p_rst_n),
      .p_fetch_en_o     (p_fetch_en),
      .p_restore_o      (p_restore),
      .p_fetch_req_i    (p_fetch_req),
      .p_fetch_ready_o  (p_fetch_ready),
      .p_fetch_rsp_o    (p_fetch_rsp),
      .p_data_req_i     (p_data_req),
      .p_data_ready_o   (p_data_ready),
      .p_data_rsp_o     (p_data_rsp),
      .p_retire_i       (p_retire),
      .p_status_i       (p_status),
      .p_irq_o          (p_irq),
      .s_rst_no         (s_rst_n),
      .s_fetch_en_o     (s_fetch_en),
      .s_restore_o      (s_restore),
      .s_fetch_req_i    (s_fetch_req),
      .s_fetch_ready_o  (s_fetch_ready),
      .s_fetch_rsp_o    (s_fetch_rsp),
      .s_data_req_i     (s_data_req),
      .s_data_ready_o   (s_data_ready),
      .s_data_rsp_o     (s_data_rsp),
      .s_retire_i       (s_retire),
      .s_status_i       (s_status),
      .s_irq_o          (s_irq),
      .soc_fetch_req_o  (soc_fetch_req),
      .soc_fetch_ready_i(soc_fetch_ready),
      .soc_fetch_rsp_i  (soc_fetch_rsp),
      .soc_data_req_o   (soc_data_req),
      .soc_data_ready_i (soc_data_ready),
      .soc_data_rsp_i   (soc_data_rsp),
      .irq_i            (soc_irq),
      .psel_i           (psel),
      .penable_i        (penable),
      .pwrite_i         (pwrite),
      .paddr_i          (paddr),
      .pwdata_i         (pwdata),
      .pstrb_i          (pstrb),
      .pprot_i          (pprot),
      .pready_o         (pready),
      .prdata_o         (prdata),
      .pslverr_o        (pslverr),
      .irq_o            (irq),
      .alarm_rollback_o (alarm_rollback),
      .alarm_fatal_o    (alarm_fatal)
  );

  ol_ls_core #(
      .STATE_WORDS(STATE_WORDS),
      .IRQS       (IRQS)
  ) u_primary (
      .clk_i        (clk),
      .rst_ni       (p_rst_n),
      .fetch_en_i   (p_fetch_en),
      .restore_i    (p_restore),
      .fetch_req_o  (p_fetch_req),
      .fetch_ready_i(p_fetch_ready),
      .fetch_rsp_i  (p_fetch_rsp),
      .data_req_o   (p_data_req),
      .data_ready_i (p_data_ready),
      .data_rsp_i   (p_data_rsp),
      .retire_o     (p_retire),
      .status_o     (p_status),
      .irq_i        (p_irq)
  );

  ol_ls_core #(
      .STATE_WORDS(STATE_WORDS),
      .IRQS       (IRQS)
  ) u_shadow (
      .clk_i        (clk),
      .rst_ni       (s_rst_n),
      .fetch_en_i   (s_fetch_en),
      .restore_i    (s_restore),
      .fetch_req_o  (s_fetch_req),
      .fetch_ready_i(s_fetch_ready),
      .fetch_rsp_i  (s_fetch_rsp),
      .data_req_o   (s_data_req),
      .data_ready_i (s_data_ready),
      .data_rsp_i   (s_data_rsp),
      .retire_o     (s_retire),
      .status_o     (s_status),
      .irq_i        (s_irq)
  );

  ol_ls_soc_model #(
      .IRQS       (IRQS),
      .OUTSTANDING(OUTSTANDING)
  ) u_soc (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .fetch_req_i  (soc_fetch_req),
      .fetch_ready_o(soc_fetch_ready),
      .fetch_rsp_o  (soc_fetch_rsp),
      .data_req_i   (soc_data_req),
      .data_ready_o (soc_data_ready),
      .data_rsp_o   (soc_data_rsp),
      .irq_o        (soc_irq)
  );

  longint watchdog_limit = 2_000_000;
  int unsigned test_seed = 1;
  string test_name;

  `include "ol_ls_host.svh"
  `include "ol_ls_checks.svh"
  `include "ol_ls_run_tests.svh"
  `include "ol_ls_port_tests.svh"
  `include "ol_ls_fault_tests.svh"
  `include "ol_ls_control_tests.svh"
  `include "ol_ls_target_tests.svh"
  `include "ol_ls_campaign_tests.svh"

  // Watchdog
  initial forever begin
    #(CLK_PERIOD * 1000);
    if (cycle_now() > watchdog_limit) begin
      tb_fail($sformatf("watchdog: test still running after %0d cycles", watchdog_limit));
      final_report();
      $finish;
    end
  end

  // Test selection
  initial begin
    bit found;

    if (!$value$plusargs("test=%s", test_name)) test_name = "boot";
    if (!$value$plusargs("seed=%d", test_seed)) test_seed = 1;
    void'($urandom(test_seed));
    $display("test %s, seed %0d, DELAY %0d, STATE_WORDS %0d, COMMIT_DEPTH %0d, OUTSTANDING %0d",
             test_name, test_seed, DELAY, STATE_WORDS, COMMIT_DEPTH, OUTSTANDING);

    #1ns;
    found = 1'b0;
    run_run_test(test_name, found);
    if (!found) run_port_test(test_name, found);
    if (!found) run_fault_test(test_name, found);
    if (!found) run_control_test(test_name, found);
    if (!found) run_target_test(test_name, found);
    if (!found) run_campaign_test(test_name, found);
    if (!found) tb_fail($sformatf("unknown test %s", test_name));

    final_report();
    $finish;
  end

endmodule
