// Olivenite-MBIST top: one controller, one collar per SRAM macro.
// The controller broadcasts one test op per cycle to the collars through 0 to 2 request stages
// per memory, with the collar controls beside it, and takes read data and status back through as
// many return stages. Every signal between the two sides reaches a flop, and all but the credit
// and the test read data also leave one. The isolation of each side closes the receiving flops'
// inputs before its reset asserts.

`include "ol_assert.svh"

module ol_mbist
  import ol_pkg::*;
#(
    parameter int unsigned NUM_MEMS = MAX_MEMS,
    parameter geom_t [MAX_MEMS-1:0] GEOM = GEOM_MIXED
) (
    // Clocks and resets
    input logic clk_i,
    input logic rst_ni,
    input logic mem_rst_ni,

    // JTAG
    input  logic       tck_i,
    input  logic       trst_ni,
    input  logic       tms_i,
    input  logic       tdi_i,
    output logic       tdo_o,
    output logic       tdo_en_o,
    input  logic [1:0] strap_i,

    // APB4 slave, PCLK is clk_i and PRESETn is rst_ni
    input  logic                  psel_i,
    input  logic                  penable_i,
    input  logic                  pwrite_i,
    input  logic [REG_ADDR_W-1:0] paddr_i,
    input  logic [REG_DATA_W-1:0] pwdata_i,
    input  logic [REG_STRB_W-1:0] pstrb_i,
    input  logic [           2:0] pprot_i,
    output logic                  pready_o,
    output logic [REG_DATA_W-1:0] prdata_o,
    output logic                  pslverr_o,

    // Interrupts
    output logic irq_done_o,
    output logic irq_fail_o,
    output logic irq_repair_o,

    // Fuse box
    output logic                   fuse_req_o,
    output logic [FUSE_ADDR_W-1:0] fuse_addr_o,
    input  logic                   fuse_ack_i,
    input  logic [FUSE_DATA_W-1:0] fuse_data_i,

    // Functional ports
    input  logic [NUM_MEMS-1:0]                 func_req_i,
    input  logic [NUM_MEMS-1:0]                 func_we_i,
    input  logic [NUM_MEMS-1:0][MAX_ADDR_W-1:0] func_addr_i,
    input  logic [NUM_MEMS-1:0][MAX_DATA_W-1:0] func_wdata_i,
    input  logic [NUM_MEMS-1:0][MAX_DATA_W-1:0] func_bmask_i,
    output logic [NUM_MEMS-1:0]                 func_ready_o,
    output logic [NUM_MEMS-1:0]                 func_rvalid_o,
    output logic [NUM_MEMS-1:0]                 func_err_o,
    output logic [NUM_MEMS-1:0][MAX_DATA_W-1:0] func_rdata_o,

    // Macro ports
    output logic [NUM_MEMS-1:0]                                mem_men_o,
    output logic [NUM_MEMS-1:0]                                mem_wen_o,
    output logic [NUM_MEMS-1:0]                                mem_ren_o,
    output logic [NUM_MEMS-1:0][MAX_ADDR_W-1:0]                mem_addr_o,
    output logic [NUM_MEMS-1:0][MAX_DATA_W-1:0]                mem_din_o,
    output logic [NUM_MEMS-1:0][MAX_DATA_W-1:0]                mem_bm_o,
    input  logic [NUM_MEMS-1:0][MAX_DATA_W-1:0]                mem_dout_i,
    output logic [NUM_MEMS-1:0][SPARE_ROWS-1:0]                mem_rep_row_en_o,
    output logic [NUM_MEMS-1:0][SPARE_ROWS-1:0][MAX_ROW_W-1:0] mem_rep_row_o,
    output logic [NUM_MEMS-1:0]                                mem_rep_io_en_o,
    output logic [NUM_MEMS-1:0][  IO_IDX_W-1:0]                mem_rep_io_o
);

  // Elaboration checks
  // Each collar checks its own geometry.
  if (NUM_MEMS < 1 || NUM_MEMS > MAX_MEMS) begin : g_bad_num_mems
    $error("ol_mbist: NUM_MEMS must be 1 to %0d", MAX_MEMS);
  end

  // Resets and isolation
  logic ctrl_rst_n;
  logic mem_rst_n;
  logic por_rst_n;
  logic ctrl_iso;
  logic mem_iso;
  logic ctrl_busy;
  logic mem_busy;

  ol_rst_ctrl u_rst_ctrl (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .mem_rst_ni (mem_rst_ni),
      .ctrl_rst_no(ctrl_rst_n),
      .mem_rst_no (mem_rst_n),
      .por_rst_no (por_rst_n),
      .ctrl_iso_o (ctrl_iso),
      .mem_iso_o  (mem_iso),
      .ctrl_busy_o(ctrl_busy),
      .mem_busy_o (mem_busy)
  );

  // Host access
  host_req_t tap_req;
  host_rsp_t tap_rsp;

  ol_tap u_tap (
      .tck_i     (tck_i),
      .trst_ni   (trst_ni),
      .tms_i     (tms_i),
      .tdi_i     (tdi_i),
      .tdo_o     (tdo_o),
      .tdo_en_o  (tdo_en_o),
      .strap_i   (strap_i),
      .clk_i     (clk_i),
      .rst_ni    (ctrl_rst_n),
      .host_req_o(tap_req),
      .host_rsp_i(tap_rsp)
  );

  // Register file
  cfg_t                                         cfg;
  apply_t                                       apply;
  apply_t                                       cfg_pending;
  run_cmd_t                                     run_cmd;
  logic                                         run_abort;
  logic        [  MAX_MEMS-1:0]                 mem_release;
  logic                                         run_active;
  run_e                                         run_type;
  logic        [           2:0]                 run_pending;
  verdict_e    [  MAX_MEMS-1:0]                 verdict;
  mem_state_e  [  MAX_MEMS-1:0]                 mem_state;
  logic        [  MAX_MEMS-1:0]                 func_refused;
  logic                                         ucode_we;
  logic                                         ucode_bank;
  logic        [    ELEM_W-1:0]                 ucode_addr;
  ucode_t                                       ucode_wdata;
  ucode_t                                       ucode_rdata;
  first_fail_t [  MAX_MEMS-1:0]                 first_fail;
  logic                                         first_mem_valid;
  logic        [ MEM_IDX_W-1:0]                 first_mem;
  fifo_entry_t                                  fifo_head;
  logic                                         fifo_empty;
  logic        [FIFO_CNT_W-1:0]                 fifo_count;
  logic        [FIFO_CNT_W-1:0]                 fifo_free;
  logic                                         fifo_pop;
  logic                                         cmd_fifo_clear;
  logic        [  MAX_MEMS-1:0][MAX_DATA_W-1:0] misr;
  logic        [  MAX_MEMS-1:0][MAX_DATA_W-1:0] misr_expected;
  logic        [  MAX_MEMS-1:0]                 misr_match;
  sw_repair_t                                   sw_repair;
  rep_status_e                                  sw_repair_status;
  repair_t     [  MAX_MEMS-1:0]                 repair_image;
  logic        [  MAX_MEMS-1:0]                 fuse_error;
  bira_stat_t  [  MAX_MEMS-1:0]                 bira_status;
  logic        [  MAX_MEMS-1:0]                 soft_repaired;
  logic        [  MAX_MEMS-1:0]                 soft_exhausted;
  logic                                         done_event;
  logic                                         fail_event;
  logic                                         repair_event;

  // The ports stop accepting transfers as soon as their reset input asserts, while the
  // internal resets follow the isolation step a few cycles later.
  logic                                         apb_pready;

  assign pready_o = apb_pready & ~ctrl_busy;

  ol_apb u_apb (
      .clk_i             (clk_i),
      .rst_ni            (ctrl_rst_n),
      .psel_i            (psel_i),
      .penable_i         (penable_i),
      .pwrite_i          (pwrite_i),
      .paddr_i           (paddr_i),
      .pwdata_i          (pwdata_i),
      .pstrb_i           (pstrb_i),
      .pprot_i           (pprot_i),
      .pready_o          (apb_pready),
      .prdata_o          (prdata_o),
      .pslverr_o         (pslverr_o),
      .tap_req_i         (tap_req),
      .tap_rsp_o         (tap_rsp),
      .cfg_o             (cfg),
      .apply_i           (apply),
      .pending_o         (cfg_pending),
      .cmd_o             (run_cmd),
      .abort_o           (run_abort),
      .release_o         (mem_release),
      .run_active_i      (run_active),
      .run_type_i        (run_type),
      .run_pending_i     (run_pending),
      .verdict_i         (verdict),
      .mem_state_i       (mem_state),
      .func_refused_i    (func_refused),
      .ucode_we_o        (ucode_we),
      .ucode_bank_o      (ucode_bank),
      .ucode_addr_o      (ucode_addr),
      .ucode_wdata_o     (ucode_wdata),
      .ucode_rdata_i     (ucode_rdata),
      .first_fail_i      (first_fail),
      .first_mem_valid_i (first_mem_valid),
      .first_mem_i       (first_mem),
      .fifo_head_i       (fifo_head),
      .fifo_empty_i      (fifo_empty),
      .fifo_count_i      (fifo_count),
      .fifo_pop_o        (fifo_pop),
      .fifo_clear_o      (cmd_fifo_clear),
      .misr_i            (misr),
      .misr_match_i      (misr_match),
      .misr_expected_o   (misr_expected),
      .sw_repair_o       (sw_repair),
      .sw_repair_status_i(sw_repair_status),
      .repair_image_i    (repair_image),
      .fuse_error_i      (fuse_error),
      .bira_status_i     (bira_status),
      .soft_repaired_i   (soft_repaired),
      .soft_exhausted_i  (soft_exhausted),
      .done_event_i      (done_event),
      .fail_event_i      (fail_event),
      .repair_event_i    (repair_event),
      .irq_done_o        (irq_done_o),
      .irq_fail_o        (irq_fail_o),
      .irq_repair_o      (irq_repair_o)
  );

  // Scheduler
  apply_t                      sched_apply;
  logic                        sched_run_start;
  logic                        sched_run_begin;
  logic                        sched_fifo_clear;
  logic         [MAX_MEMS-1:0] sched_run_mask;
  logic                        sched_march_start;
  march_run_t                  sched_march_run;
  logic                        sched_march_abort;
  logic                        infield_start;
  logic                        infield_log;
  logic                        infield_abort;
  logic                        infield_done;
  logic                        infield_fail;
  logic         [MAX_MEMS-1:0] infield_mem;
  logic         [MAX_MEMS-1:0] infield_verdict_we;
  verdict_e                    infield_verdict;
  collar_ctrl_t [MAX_MEMS-1:0] collar_ctrl;
  collar_stat_t [MAX_MEMS-1:0] collar_stat;
  logic                        resync;
  logic         [MAX_MEMS-1:0] mem_in_service;
  logic         [MAX_MEMS-1:0] mem_offline;
  logic         [MAX_MEMS-1:0] repair_loaded;
  logic                        view_valid;
  logic                        march_start;
  march_run_t                  march_run;
  logic                        march_abort;
  logic                        march_hold;
  logic                        march_mask_we;
  logic         [MAX_MEMS-1:0] march_mask;
  logic                        march_busy;
  logic                        march_done;
  logic                        march_at_boundary;
  logic                        march_credits_home;
  logic         [MAX_MEMS-1:0] resp_idle;
  logic         [MAX_MEMS-1:0] inflight;
  logic                        run_start;
  logic                        run_begin;
  logic                        fifo_clear;
  logic         [MAX_MEMS-1:0] run_mask;
  logic                        boot_req;
  logic                        boot_busy;
  logic                        boot_done;
  logic                        bira_start;
  logic                        bira_analyze;
  logic                        bira_busy;
  logic                        bira_done;
  repair_t      [MAX_MEMS-1:0] bira_result;
  logic         [MAX_MEMS-1:0] bira_repairable;
  logic         [MAX_MEMS-1:0] bira_overflow;
  logic                        bira_load;
  logic         [MAX_MEMS-1:0] bira_load_mask;
  logic                        bira_load_done;
  logic                        bira_unrepairable;
  logic                        image_valid;
  row_req_t                    svc_req;
  logic                        svc_grant;
  cmp_t         [MAX_MEMS-1:0] cmp;

  ol_sched #(
      .NUM_MEMS(NUM_MEMS),
      .GEOM    (GEOM)
  ) u_sched (
      .clk_i               (clk_i),
      .rst_ni              (ctrl_rst_n),
      .mem_rst_ni          (mem_rst_n),
      .mem_iso_i           (mem_iso),
      .cfg_i               (cfg),
      .apply_o             (sched_apply),
      .pending_i           (cfg_pending),
      .cmd_i               (run_cmd),
      .abort_i             (run_abort),
      .release_i           (mem_release),
      .run_active_o        (run_active),
      .run_type_o          (run_type),
      .run_pending_o       (run_pending),
      .verdict_o           (verdict),
      .mem_state_o         (mem_state),
      .func_refused_o      (func_refused),
      .collar_ctrl_o       (collar_ctrl),
      .collar_stat_i       (collar_stat),
      .resync_o            (resync),
      .in_service_o        (mem_in_service),
      .offline_o           (mem_offline),
      .loaded_o            (repair_loaded),
      .view_valid_o        (view_valid),
      .run_start_o         (sched_run_start),
      .run_begin_o         (sched_run_begin),
      .fifo_clear_o        (sched_fifo_clear),
      .run_mask_o          (sched_run_mask),
      .march_start_o       (sched_march_start),
      .march_run_o         (sched_march_run),
      .march_abort_o       (sched_march_abort),
      .march_hold_o        (march_hold),
      .march_mask_we_o     (march_mask_we),
      .march_mask_o        (march_mask),
      .march_busy_i        (march_busy),
      .march_done_i        (march_done),
      .march_at_boundary_i (march_at_boundary),
      .march_credits_home_i(march_credits_home),
      .inflight_i          (inflight),
      .resp_idle_i         (resp_idle),
      .first_fail_i        (first_fail),
      .misr_match_i        (misr_match),
      .boot_req_o          (boot_req),
      .boot_busy_i         (boot_busy),
      .boot_done_i         (boot_done),
      .image_valid_i       (image_valid),
      .svc_pending_i       (svc_req.valid),
      .svc_grant_o         (svc_grant),
      .bira_start_o        (bira_start),
      .bira_analyze_o      (bira_analyze),
      .bira_busy_i         (bira_busy),
      .bira_done_i         (bira_done),
      .bira_repairable_i   (bira_repairable),
      .bira_overflow_i     (bira_overflow),
      .bira_load_o         (bira_load),
      .bira_load_mask_o    (bira_load_mask),
      .bira_load_done_i    (bira_load_done),
      .bira_status_o       (bira_status),
      .infield_start_o     (infield_start),
      .infield_log_o       (infield_log),
      .infield_abort_o     (infield_abort),
      .infield_done_i      (infield_done),
      .infield_fail_i      (infield_fail),
      .infield_mem_i       (infield_mem),
      .infield_verdict_we_i(infield_verdict_we),
      .infield_verdict_i   (infield_verdict),
      .done_event_o        (done_event),
      .fail_event_o        (fail_event),
      .repair_event_o      (bira_unrepairable)
  );

  // In-field walk
  test_op_t                   op_issue;
  logic                       infield_busy;
  apply_t                     infield_apply;
  logic                       infield_run_start;
  logic                       infield_run_begin;
  logic        [MAX_MEMS-1:0] infield_run_mask;
  logic                       infield_march_start;
  march_run_t                 infield_march_run;
  logic                       infield_march_abort;
  logic                       inj_valid;
  test_op_t                   inj_op;
  logic                       inj_ready;
  logic        [MAX_MEMS-1:0] resp_fence;
  row_req_t                   row_req;
  logic                       row_svc;
  logic                       row_done;
  row_result_e                row_result;
  logic                       svc_done;
  logic                       svc_active;
  logic        [MAX_MEMS-1:0] mem_over_budget;
  logic                       soft_repair_event;

  always_comb begin
    for (int unsigned idx = 0; idx < MAX_MEMS; idx++) begin
      mem_over_budget[idx] = BUDGET_W'(cfg.weight[idx]) > cfg.budget;
    end
  end

  ol_online #(
      .NUM_MEMS(NUM_MEMS),
      .GEOM    (GEOM)
  ) u_online (
      .clk_i               (clk_i),
      .rst_ni              (ctrl_rst_n),
      .mem_rst_ni          (mem_rst_n),
      .start_i             (infield_start),
      .log_i               (infield_log),
      .abort_i             (infield_abort),
      .cfg_i               (cfg),
      .pending_i           (cfg_pending),
      .in_service_i        (mem_in_service),
      .apply_o             (infield_apply),
      .busy_o              (infield_busy),
      .done_o              (infield_done),
      .fail_o              (infield_fail),
      .window_mem_o        (infield_mem),
      .verdict_we_o        (infield_verdict_we),
      .verdict_o           (infield_verdict),
      .run_begin_o         (infield_run_begin),
      .run_start_o         (infield_run_start),
      .run_mask_o          (infield_run_mask),
      .first_fail_i        (first_fail),
      .march_start_o       (infield_march_start),
      .march_run_o         (infield_march_run),
      .march_abort_o       (infield_march_abort),
      .march_busy_i        (march_busy),
      .march_done_i        (march_done),
      .march_credits_home_i(march_credits_home),
      .inj_valid_o         (inj_valid),
      .inj_op_o            (inj_op),
      .inj_ready_i         (inj_ready),
      .op_i                (op_issue),
      .fence_i             (resp_fence),
      .resp_idle_i         (resp_idle),
      .cmp_i               (cmp),
      .row_req_o           (row_req),
      .row_svc_o           (row_svc),
      .row_done_i          (row_done),
      .row_result_i        (row_result),
      .svc_req_i           (svc_req),
      .svc_grant_i         (svc_grant),
      .svc_done_o          (svc_done),
      .svc_active_o        (svc_active),
      .soft_repaired_o     (soft_repaired),
      .soft_exhausted_o    (soft_exhausted),
      .repair_event_o      (soft_repair_event)
  );

  // The walk drives the engine and the records while it is busy, the scheduler otherwise
  assign apply = sched_apply | infield_apply;
  assign march_start = sched_march_start | infield_march_start;
  assign march_run = infield_busy ? infield_march_run : sched_march_run;
  assign march_abort = sched_march_abort | infield_march_abort;
  assign run_start = sched_run_start | infield_run_start;
  assign run_begin = sched_run_begin | infield_run_begin;
  assign run_mask = sched_run_mask | infield_run_mask;

  // March engine
  logic [MAX_MEMS-1:0] credit;
  logic                read_retire;
  logic                march_pause;
  logic [  ELEM_W-1:0] march_element;

  ol_march #(
      .NUM_MEMS(NUM_MEMS)
  ) u_march (
      .clk_i         (clk_i),
      .rst_ni        (ctrl_rst_n),
      .start_i       (march_start),
      .run_i         (march_run),
      .abort_i       (march_abort),
      .hold_i        (march_hold),
      .pause_i       (march_pause),
      .resync_i      (resync),
      .mask_we_i     (march_mask_we),
      .mask_i        (march_mask),
      .credit_i      (credit),
      .fifo_free_i   (fifo_free),
      .read_retire_i (read_retire),
      .inj_valid_i   (inj_valid),
      .inj_op_i      (inj_op),
      .inj_ready_o   (inj_ready),
      .ucode_we_i    (ucode_we),
      .ucode_bank_i  (ucode_bank),
      .ucode_addr_i  (ucode_addr),
      .ucode_wdata_i (ucode_wdata),
      .ucode_rdata_o (ucode_rdata),
      .op_o          (op_issue),
      .busy_o        (march_busy),
      .done_o        (march_done),
      .at_boundary_o (march_at_boundary),
      .credits_home_o(march_credits_home),
      .inflight_o    (inflight),
      .element_o     (march_element)
  );

  // Retention pauses
  // In-field windows run the retention program without pauses, so the pause unit sees another
  // program during a walk and neither pauses nor checks the delay.
  alg_sel_e retain_alg;

  assign retain_alg = infield_busy ? ALG_ROM : march_run.alg;

  ol_retain u_retain (
      .clk_i         (clk_i),
      .rst_ni        (ctrl_rst_n),
      .alg_i         (retain_alg),
      .delay_i       (cfg.retention_delay),
      .abort_i       (march_abort),
      .busy_i        (march_busy),
      .element_i     (march_element),
      .credits_home_i(march_credits_home),
      .op_valid_i    (op_issue.valid),
      .op_element_i  (op_issue.element),
      .pause_o       (march_pause)
  );

  // Per-memory path: request, chain and status stages, collar, return stages, comparator
  logic        [  MAX_MEMS:0] chain_link;
  chain_ctrl_t                chain_ctrl;
  logic        [MAX_MEMS-1:0] chain_update;
  repair_t     [MAX_MEMS-1:0] mem_repair;

  for (genvar mem = 0; mem < MAX_MEMS; mem++) begin : g_mem
    if (mem < NUM_MEMS) begin : g_used
      collar_req_t        req_sent;
      collar_req_t        req_staged;
      collar_ret_t        ret_collar;
      collar_ret_t        ret_isolated;
      collar_ret_t        ret_staged;
      collar_stat_t       stat_collar;
      collar_stat_t       stat_isolated;
      logic         [2:0] strobe_sent;
      logic         [2:0] strobe_staged;
      chain_ctrl_t        chain_collar;
      logic               collar_ready;

      // Ops and controls toward the collar
      // The stages clear while the collar is isolated, so nothing in flight when a collar reset
      // starts reaches the collar after its release. The collar closes its own inputs on ctrl_iso.
      assign req_sent.op   = op_issue;
      assign req_sent.ctrl = collar_ctrl[mem];

      ol_stage #(
          .WIDTH ($bits(collar_req_t)),
          .STAGES(int'(GEOM[mem].req_stages))
      ) u_req_stage (
          .clk_i  (clk_i),
          .rst_ni (ctrl_rst_n),
          .clear_i(mem_iso),
          .data_i (req_sent),
          .data_o (req_staged)
      );

      // Chain strobes, the same depth for every collar so that all of them shift together
      assign strobe_sent = {chain_ctrl.capture, chain_ctrl.shift, chain_update[mem]};

      ol_stage #(
          .WIDTH (3),
          .STAGES(CHAIN_STAGES)
      ) u_chain_stage (
          .clk_i  (clk_i),
          .rst_ni (ctrl_rst_n),
          .clear_i(mem_iso),
          .data_i (strobe_sent),
          .data_o (strobe_staged)
      );

      always_comb begin
        chain_collar = '0;
        chain_collar.capture = strobe_staged[2];
        chain_collar.shift = strobe_staged[1];
      end

      ol_collar #(
          .MEM_INDEX(mem),
          .GEOM     (GEOM[mem])
      ) u_collar (
          .clk_i         (clk_i),
          .rst_ni        (mem_rst_n),
          .ctrl_reset_i  (ctrl_iso),
          .func_req_i    (func_req_i[mem] & ~mem_busy),
          .func_we_i     (func_we_i[mem]),
          .func_addr_i   (func_addr_i[mem]),
          .func_wdata_i  (func_wdata_i[mem]),
          .func_bmask_i  (func_bmask_i[mem]),
          .func_ready_o  (collar_ready),
          .func_rvalid_o (func_rvalid_o[mem]),
          .func_err_o    (func_err_o[mem]),
          .func_rdata_o  (func_rdata_o[mem]),
          .mem_men_o     (mem_men_o[mem]),
          .mem_wen_o     (mem_wen_o[mem]),
          .mem_ren_o     (mem_ren_o[mem]),
          .mem_addr_o    (mem_addr_o[mem]),
          .mem_din_o     (mem_din_o[mem]),
          .mem_bm_o      (mem_bm_o[mem]),
          .mem_dout_i    (mem_dout_i[mem]),
          .mem_repair_o  (mem_repair[mem]),
          .op_i          (req_staged.op),
          .ret_o         (ret_collar),
          .ctrl_i        (req_staged.ctrl),
          .stat_o        (stat_collar),
          .chain_i       (chain_collar),
          .chain_data_i  (chain_link[mem]),
          .chain_data_o  (chain_link[mem+1]),
          .chain_update_i(strobe_staged[0])
      );

      assign func_ready_o[mem] = collar_ready & ~mem_busy;

      // Isolation toward the controller, at the first flop of each path
      // The status stages need no clear, because their input reads zero for the whole isolation,
      // which outlasts two stages, and the view clears its flags itself.
      assign ret_isolated = mem_iso ? '0 : ret_collar;
      assign stat_isolated = mem_iso ? '0 : stat_collar;

      ol_stage #(
          .WIDTH ($bits(collar_stat_t)),
          .STAGES(int'(GEOM[mem].rsp_stages))
      ) u_stat_stage (
          .clk_i  (clk_i),
          .rst_ni (ctrl_rst_n),
          .clear_i(1'b0),
          .data_i (stat_isolated),
          .data_o (collar_stat[mem])
      );

      ol_stage #(
          .WIDTH ($bits(collar_ret_t)),
          .STAGES(int'(GEOM[mem].rsp_stages))
      ) u_rsp_stage (
          .clk_i  (clk_i),
          .rst_ni (ctrl_rst_n),
          .clear_i(resync | mem_iso),
          .data_i (ret_isolated),
          .data_o (ret_staged)
      );

      assign credit[mem] = ret_staged.credit;

      ol_resp #(
          .MEM_INDEX(mem),
          .GEOM     (GEOM[mem])
      ) u_resp (
          .clk_i       (clk_i),
          .rst_ni      (ctrl_rst_n),
          .resync_i    (resync),
          .run_start_i (run_start & run_mask[mem]),
          .op_i        (op_issue),
          .ret_i       (ret_staged),
          .misr_exp_i  (misr_expected[mem]),
          .cmp_o       (cmp[mem]),
          .misr_o      (misr[mem]),
          .misr_match_o(misr_match[mem]),
          .fence_o     (resp_fence[mem]),
          .idle_o      (resp_idle[mem])
      );

      assign mem_rep_row_en_o[mem] = {mem_repair[mem].row1_en, mem_repair[mem].row0_en};
      assign mem_rep_row_o[mem][0] = mem_repair[mem].row0;
      assign mem_rep_row_o[mem][1] = mem_repair[mem].row1;
      assign mem_rep_io_en_o[mem] = mem_repair[mem].io_en;
      assign mem_rep_io_o[mem] = mem_repair[mem].io_idx;
    end else begin : g_unused
      logic unused_slot;

      assign unused_slot = ^{misr_expected[mem], collar_ctrl[mem], chain_update[mem], mem_repair[mem]};
      assign credit[mem] = 1'b0;
      assign cmp[mem] = '0;
      assign misr[mem] = '0;
      assign misr_match[mem] = 1'b0;
      assign resp_idle[mem] = 1'b1;
      assign resp_fence[mem] = 1'b0;
      assign collar_stat[mem] = '0;
      assign chain_link[mem+1] = chain_link[mem];
      assign mem_repair[mem] = '0;
    end
  end

  // Fail records and the fail FIFO
  assign fifo_clear = sched_fifo_clear | cmd_fifo_clear;

  ol_diag #(
      .NUM_MEMS(NUM_MEMS),
      .GEOM    (GEOM)
  ) u_diag (
      .clk_i            (clk_i),
      .rst_ni           (ctrl_rst_n),
      .resync_i         (resync),
      .run_start_i      (run_start),
      .run_begin_i      (run_begin),
      .fifo_clear_i     (fifo_clear),
      .run_mask_i       (run_mask),
      .log_en_i         (march_run.log),
      .cmp_i            (cmp),
      .first_fail_o     (first_fail),
      .first_mem_valid_o(first_mem_valid),
      .first_mem_o      (first_mem),
      .fifo_head_o      (fifo_head),
      .fifo_empty_o     (fifo_empty),
      .fifo_count_o     (fifo_count),
      .fifo_free_o      (fifo_free),
      .fifo_pop_i       (fifo_pop),
      .read_retire_o    (read_retire)
  );

  // Redundancy analysis, fed by every comparator and started only by BIRA runs
  ol_bira #(
      .NUM_MEMS(NUM_MEMS),
      .GEOM    (GEOM)
  ) u_bira (
      .clk_i       (clk_i),
      .rst_ni      (ctrl_rst_n),
      .run_start_i (bira_start),
      .run_mask_i  (run_mask),
      .cmp_i       (cmp),
      .analyze_i   (bira_analyze),
      .busy_o      (bira_busy),
      .done_o      (bira_done),
      .result_o    (bira_result),
      .repairable_o(bira_repairable),
      .overflow_o  (bira_overflow)
  );

  // Fuse reload and the repair chain
  logic repair_exhausted;

  ol_repair #(
      .NUM_MEMS(NUM_MEMS),
      .GEOM    (GEOM)
  ) u_repair (
      .clk_i         (clk_i),
      .rst_ni        (ctrl_rst_n),
      .por_rst_ni    (por_rst_n),
      .mem_iso_i     (mem_iso),
      .fuse_req_o    (fuse_req_o),
      .fuse_addr_o   (fuse_addr_o),
      .fuse_ack_i    (fuse_ack_i),
      .fuse_data_i   (fuse_data_i),
      .boot_req_i    (boot_req),
      .loaded_i      (repair_loaded),
      .boot_busy_o   (boot_busy),
      .boot_done_o   (boot_done),
      .bira_load_i   (bira_load),
      .bira_mask_i   (bira_load_mask),
      .bira_result_i (bira_result),
      .bira_done_o   (bira_load_done),
      .row_req_i     (row_req),
      .row_svc_i     (row_svc),
      .row_done_o    (row_done),
      .row_result_o  (row_result),
      .svc_req_o     (svc_req),
      .svc_done_i    (svc_done),
      .chain_o       (chain_ctrl),
      .chain_data_i  (chain_link[MAX_MEMS]),
      .chain_update_o(chain_update),
      .fuse_error_o  (fuse_error),
      .image_o       (repair_image),
      .image_valid_o (image_valid),
      .sw_repair_i   (sw_repair),
      .sw_status_o   (sw_repair_status),
      .view_valid_i  (view_valid),
      .mem_busy_i    (run_mask & {MAX_MEMS{run_active}}),
      .mem_offline_i (mem_offline),
      .over_budget_i (mem_over_budget),
      .svc_active_i  (svc_active),
      .repair_event_o(repair_exhausted)
  );

  assign chain_link[0] = chain_ctrl.data;
  assign repair_event  = repair_exhausted | bira_unrepairable | soft_repair_event;

  // Engine sharing between the scheduler and the walk
  `OL_ASSERT(a_one_engine_start, !(sched_march_start && infield_march_start), clk_i, ctrl_rst_n)
  `OL_ASSERT(a_batch_outside_walk, sched_march_start |-> !infield_busy, clk_i, ctrl_rst_n)
  `OL_ASSERT(a_no_pause_in_walk, infield_busy |-> !march_pause, clk_i, ctrl_rst_n)

endmodule
