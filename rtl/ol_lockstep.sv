// Olivenite lockstep and rollback top for one pair of DSP cores.
// The primary core drives the SoC through the block, and the shadow core gets every input of the
// primary DELAY cycles later. Both cores' outputs are compared flop to flop, a verified record
// moves the checkpoint and releases held stores, and a mismatch resets both cores and restores
// them from the checkpoint.

`include "ol_assert.svh"

module ol_lockstep
  import ol_ls_pkg::*;
#(
    parameter int unsigned DELAY        = 2,
    parameter int unsigned STATE_WORDS  = 64,
    parameter int unsigned COMMIT_DEPTH = 8,
    parameter int unsigned OUTSTANDING  = 4,
    parameter int unsigned IRQS         = 8
) (
    // Clock and reset
    input logic clk_i,
    input logic rst_ni,

    // Primary core
    output logic                    p_rst_no,
    output logic                    p_fetch_en_o,
    output restore_t                p_restore_o,
    input  fetch_req_t              p_fetch_req_i,
    output logic                    p_fetch_ready_o,
    output rsp_t                    p_fetch_rsp_o,
    input  data_req_t               p_data_req_i,
    output logic                    p_data_ready_o,
    output rsp_t                    p_data_rsp_o,
    input  retire_t                 p_retire_i,
    input  core_status_t            p_status_i,
    output logic         [IRQS-1:0] p_irq_o,

    // Shadow core
    output logic                    s_rst_no,
    output logic                    s_fetch_en_o,
    output restore_t                s_restore_o,
    input  fetch_req_t              s_fetch_req_i,
    output logic                    s_fetch_ready_o,
    output rsp_t                    s_fetch_rsp_o,
    input  data_req_t               s_data_req_i,
    output logic                    s_data_ready_o,
    output rsp_t                    s_data_rsp_o,
    input  retire_t                 s_retire_i,
    input  core_status_t            s_status_i,
    output logic         [IRQS-1:0] s_irq_o,

    // SoC fetch port
    output fetch_req_t soc_fetch_req_o,
    input  logic       soc_fetch_ready_i,
    input  rsp_t       soc_fetch_rsp_i,

    // SoC data port
    output soc_req_t soc_data_req_o,
    input  logic     soc_data_ready_i,
    input  rsp_t     soc_data_rsp_i,

    // Interrupt lines from the SoC
    input logic [IRQS-1:0] irq_i,

    // APB4 slave, PCLK is clk_i and PRESETn is rst_ni
    input  logic                 psel_i,
    input  logic                 penable_i,
    input  logic                 pwrite_i,
    input  logic [LS_ADDR_W-1:0] paddr_i,
    input  logic [LS_DATA_W-1:0] pwdata_i,
    input  logic [LS_STRB_W-1:0] pstrb_i,
    input  logic [          2:0] pprot_i,
    output logic                 pready_o,
    output logic [LS_DATA_W-1:0] prdata_o,
    output logic                 pslverr_o,

    // Interrupt and alarms
    output logic       irq_o,
    output logic       alarm_rollback_o,
    output logic [1:0] alarm_fatal_o
);

  // Elaboration checks
  if (DELAY < 1 || DELAY > MAX_DELAY) begin : g_bad_delay
    $error("ol_lockstep: DELAY must be 1 to 4");
  end

  if (STATE_WORDS != 16 && STATE_WORDS != 32 && STATE_WORDS != 64) begin : g_bad_words
    $error("ol_lockstep: STATE_WORDS must be 16, 32 or 64");
  end

  if (COMMIT_DEPTH != 4 && COMMIT_DEPTH != 8 && COMMIT_DEPTH != 16) begin : g_bad_depth
    $error("ol_lockstep: COMMIT_DEPTH must be 4, 8 or 16");
  end

  if (OUTSTANDING < 1 || OUTSTANDING > MAX_OUTSTANDING) begin : g_bad_outstanding
    $error("ol_lockstep: OUTSTANDING must be 1 to 8");
  end

  if (IRQS < 1 || IRQS > MAX_IRQS) begin : g_bad_irqs
    $error("ol_lockstep: IRQS must be 1 to 32");
  end

  // Reset
  logic rst_n;

  ol_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // Shared signals
  cfg_t                        cfg;
  cmd_t                        cmd;
  inject_t                     inject;
  mode_e                       mode;
  cause_e                      cause;
  fatal_t                      fatal;
  fatal_t                      commit_fatal;
  logic                        ckpt_parity_err;
  count_t                      count;

  sample_t                     primary_sample_q;
  core_out_t                   shadow_out_q;
  logic                        reset_seen_q;
  sample_t                     primary_delayed;
  sample_t                     stage_u;
  logic                        flag;
  group_mask_t                 flag_mask;
  logic                        u_run;
  logic                        u_open;
  logic                        verify_fetch;
  logic                        apply_record;

  logic                        flush;
  logic                        clear;
  logic                        ckpt_clear;
  logic                        core_live;
  logic                        irq_mask;
  logic                        first_capture;
  logic                        fetch_busy;
  logic                        data_busy;
  logic                        replay_valid;
  logic                        bus_error;
  logic        [   ADDR_W-1:0] bus_error_addr;

  logic        [    INDEX_W:0] restore_index;
  logic                        restore_read;
  logic        [   DATA_W-1:0] restore_data;
  logic        [   ADDR_W-1:0] ckpt_pc;
  logic        [    INDEX_W:0] window_index;
  logic        [   DATA_W-1:0] window_data;

  logic                        inject_done;
  group_mask_t                 inject_mask;
  logic                        first_valid;
  group_mask_t                 first_mask;
  logic        [COUNTER_W-1:0] first_cycle;
  logic        [   ADDR_W-1:0] first_pc;

  logic        [     IRQS-1:0] irq_q;
  core_in_t                    primary_in;
  core_in_t                    shadow_in;

  // Inputs of the primary, and the same DELAY cycles later for the shadow
  assign primary_in = '{
          rst_n: p_rst_no,
          fetch_en: p_fetch_en_o,
          restore: p_restore_o,
          fetch_ready: p_fetch_ready_o,
          fetch_rsp: p_fetch_rsp_o,
          data_ready: p_data_ready_o,
          data_rsp: p_data_rsp_o
      };

  ol_ls_delay #(
      .STAGES(DELAY),
      .T     (core_in_t)
  ) u_shadow_in (
      .clk_i (clk_i),
      .rst_ni(rst_n),
      .d_i   (primary_in),
      .q_o   (shadow_in)
  );

  assign s_rst_no        = shadow_in.rst_n;
  assign s_fetch_en_o    = shadow_in.fetch_en;
  assign s_restore_o     = shadow_in.restore;
  assign s_fetch_ready_o = shadow_in.fetch_ready;
  assign s_fetch_rsp_o   = shadow_in.fetch_rsp;
  assign s_data_ready_o  = shadow_in.data_ready;
  assign s_data_rsp_o    = shadow_in.data_rsp;

  // Interrupt lines, masked while the replay register waits for its load
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      irq_q <= '0;
    end else begin
      irq_q <= irq_i & {IRQS{!irq_mask}};
    end
  end

  assign p_irq_o = irq_q;

  ol_ls_delay #(
      .STAGES(DELAY),
      .T     (logic [IRQS-1:0])
  ) u_shadow_irq (
      .clk_i (clk_i),
      .rst_ni(rst_n),
      .d_i   (irq_q),
      .q_o   (s_irq_o)
  );

  // Output samples: the primary's through DELAY more stages, beside the shadow's
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      primary_sample_q <= '0;
      shadow_out_q     <= '0;
      reset_seen_q     <= 1'b0;
    end else begin
      primary_sample_q <= '{
          out: '{
              fetch: p_fetch_req_i,
              data: p_data_req_i,
              retire: p_retire_i,
              status: p_status_i
          },
          fetch_ready: p_fetch_ready_o,
          data_ready: p_data_ready_o,
          under_reset: reset_seen_q
      };
      shadow_out_q <= '{
          fetch: s_fetch_req_i,
          data: s_data_req_i,
          retire: s_retire_i,
          status: s_status_i
      };
      reset_seen_q <= !p_rst_no;
    end
  end

  ol_ls_delay #(
      .STAGES(DELAY),
      .T     (sample_t)
  ) u_primary_out (
      .clk_i (clk_i),
      .rst_ni(rst_n),
      .d_i   (primary_sample_q),
      .q_o   (primary_delayed)
  );

  // Compare (stage C) and the primary's sample of stage U
  ol_ls_cmp u_cmp (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .primary_i      (primary_delayed),
      .shadow_i       (shadow_out_q),
      .inject_i       (inject),
      .stage_u_o      (stage_u),
      .flag_o         (flag),
      .mask_o         (flag_mask),
      .inject_done_o  (inject_done),
      .inject_mask_o  (inject_mask),
      .first_capture_i(first_capture),
      .first_clear_i  (cmd.clear),
      .ckpt_pc_i      (ckpt_pc),
      .first_valid_o  (first_valid),
      .first_mask_o   (first_mask),
      .first_cycle_o  (first_cycle),
      .first_pc_o     (first_pc)
  );

  // Stage U: acts in RUN only, and not in a cycle that raises a fatal condition
  assign fatal = commit_fatal | fatal_t'{ckpt_parity: ckpt_parity_err, default: '0};

  assign u_open = u_run && (fatal == '0);
  assign verify_fetch = u_open && stage_u.out.fetch.valid && stage_u.fetch_ready;
  assign apply_record = u_open && stage_u.out.retire.valid;

  // Checkpoint
  ol_ls_ckpt #(
      .STATE_WORDS(STATE_WORDS)
  ) u_ckpt (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .clear_i     (ckpt_clear),
      .boot_addr_i (cfg.boot_addr),
      .record_i    (stage_u.out.retire),
      .apply_i     (apply_record),
      .rd_en_i     (restore_read),
      .rd_index_i  (restore_index),
      .rd_data_o   (restore_data),
      .parity_err_o(ckpt_parity_err),
      .pc_o        (ckpt_pc),
      .sw_index_i  (window_index),
      .sw_data_o   (window_data)
  );

  // Fetch port
  ol_ls_fetch #(
      .OUTSTANDING(OUTSTANDING)
  ) u_fetch (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .p_req_i    (p_fetch_req_i),
      .p_ready_o  (p_fetch_ready_o),
      .p_rsp_o    (p_fetch_rsp_o),
      .soc_req_o  (soc_fetch_req_o),
      .soc_ready_i(soc_fetch_ready_i),
      .soc_rsp_i  (soc_fetch_rsp_i),
      .regions_i  (cfg.regions),
      .core_live_i(core_live),
      .verify_i   (verify_fetch),
      .flush_i    (flush),
      .busy_o     (fetch_busy)
  );

  // Data port
  ol_ls_commit #(
      .COMMIT_DEPTH(COMMIT_DEPTH),
      .OUTSTANDING (OUTSTANDING)
  ) u_commit (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .p_req_i         (p_data_req_i),
      .p_ready_o       (p_data_ready_o),
      .p_rsp_o         (p_data_rsp_o),
      .soc_req_o       (soc_data_req_o),
      .soc_ready_i     (soc_data_ready_i),
      .soc_rsp_i       (soc_data_rsp_i),
      .regions_i       (cfg.regions),
      .core_live_i     (core_live),
      .stage_u_i       (stage_u),
      .u_run_i         (u_run),
      .u_open_i        (u_open),
      .flush_i         (flush),
      .clear_i         (clear),
      .replay_valid_o  (replay_valid),
      .fatal_o         (commit_fatal),
      .bus_error_o     (bus_error),
      .bus_error_addr_o(bus_error_addr),
      .busy_o          (data_busy)
  );

  // Modes and the rollback sequence
  ol_ls_ctrl #(
      .STATE_WORDS(STATE_WORDS)
  ) u_ctrl (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .cfg_i           (cfg),
      .cmd_i           (cmd),
      .flag_i          (flag),
      .fatal_i         (fatal),
      .record_i        (apply_record),
      .fetch_busy_i    (fetch_busy),
      .data_busy_i     (data_busy),
      .replay_valid_i  (replay_valid),
      .mode_o          (mode),
      .cause_o         (cause),
      .u_run_o         (u_run),
      .core_rst_no     (p_rst_no),
      .core_live_o     (core_live),
      .fetch_en_o      (p_fetch_en_o),
      .restore_o       (p_restore_o),
      .restore_read_o  (restore_read),
      .restore_index_o (restore_index),
      .restore_data_i  (restore_data),
      .ckpt_clear_o    (ckpt_clear),
      .flush_o         (flush),
      .clear_o         (clear),
      .irq_mask_o      (irq_mask),
      .first_capture_o (first_capture),
      .count_o         (count),
      .alarm_rollback_o(alarm_rollback_o),
      .alarm_fatal_o   (alarm_fatal_o)
  );

  // Registers
  ol_ls_regs #(
      .STATE_WORDS(STATE_WORDS)
  ) u_regs (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .psel_i          (psel_i),
      .penable_i       (penable_i),
      .pwrite_i        (pwrite_i),
      .paddr_i         (paddr_i),
      .pwdata_i        (pwdata_i),
      .pstrb_i         (pstrb_i),
      .pprot_i         (pprot_i),
      .pready_o        (pready_o),
      .prdata_o        (prdata_o),
      .pslverr_o       (pslverr_o),
      .cfg_o           (cfg),
      .cmd_o           (cmd),
      .inject_o        (inject),
      .mode_i          (mode),
      .cause_i         (cause),
      .busy_i          (fetch_busy || data_busy),
      .replay_valid_i  (replay_valid),
      .count_i         (count),
      .bus_error_i     (bus_error),
      .bus_error_addr_i(bus_error_addr),
      .inject_done_i   (inject_done),
      .inject_mask_i   (inject_mask),
      .first_valid_i   (first_valid),
      .first_mask_i    (first_mask),
      .first_cycle_i   (first_cycle),
      .first_pc_i      (first_pc),
      .ckpt_index_o    (window_index),
      .ckpt_data_i     (window_data),
      .irq_o           (irq_o)
  );

  // Assertions
`ifndef SYNTHESIS
  // Samples of the cores from before their last reset must have left stage U before it opens
  logic [INDEX_W+1:0] since_reset_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      since_reset_q <= '0;
    end else if (!p_rst_no) begin
      since_reset_q <= '0;
    end else if (since_reset_q != '1) begin
      since_reset_q <= since_reset_q + 1'b1;
    end
  end

  `OL_ASSERT(a_no_stale_sample, !u_run || since_reset_q > (INDEX_W + 2)'(DELAY + 2), clk_i, rst_n)
`endif

  `OL_ASSERT(a_stage_u_run, !u_open || mode == MODE_RUN, clk_i, rst_n)
  `OL_ASSERT(a_stage_u_flag, !(u_open && flag), clk_i, rst_n)
  `OL_ASSERT(a_flag_group, !flag || flag_mask != '0, clk_i, rst_n)
  `OL_ASSERT(a_alarm_pair, alarm_fatal_o == 2'b01 || alarm_fatal_o == 2'b10, clk_i, rst_n)
  `OL_ASSERT(a_alarm_fatal, (alarm_fatal_o == 2'b10) == (mode == MODE_FATAL), clk_i, rst_n)
  `OL_ASSERT(a_cores_held, mode == MODE_RUN || mode == MODE_RECOVER || !p_rst_no, clk_i, rst_n)
  `OL_ASSERT(a_no_fetch_in_reset, p_rst_no || !p_fetch_en_o, clk_i, rst_n)
  `OL_ASSERT_KNOWN(a_soc_fetch_known, soc_fetch_req_o.valid, clk_i, rst_n)
  `OL_ASSERT_KNOWN(a_soc_data_known, soc_data_req_o.valid, clk_i, rst_n)
  `OL_ASSERT_KNOWN(a_core_reset_known, p_rst_no, clk_i, rst_n)

endmodule
