// Recovery controller of the lockstep pair. A mismatch flag in RUN or RECOVER resets the cores,
// waits for the core reset and for both ports to drain, writes the checkpoint back one entry per
// cycle and enables fetch again, unless the retry limit, a fatal condition or a drain time-out
// sends the block to FATAL. STOP drains like a rollback and ends in STOPPED, and START and RESUME
// take the same drain and restore path from STOPPED or FATAL.

`include "ol_assert.svh"

module ol_ls_ctrl
  import ol_ls_pkg::*;
#(
    parameter int unsigned STATE_WORDS = 64
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  cfg_t                  cfg_i,
    input  cmd_t                  cmd_i,
    input  logic                  flag_i,
    input  fatal_t                fatal_i,
    input  logic                  record_i,
    input  logic                  fetch_busy_i,
    input  logic                  data_busy_i,
    input  logic                  replay_valid_i,
    output mode_e                 mode_o,
    output cause_e                cause_o,
    output logic                  u_run_o,
    output logic                  core_rst_no,
    output logic                  core_live_o,
    output logic                  fetch_en_o,
    output restore_t              restore_o,
    output logic                  restore_read_o,
    output logic     [ INDEX_W:0] restore_index_o,
    input  logic     [DATA_W-1:0] restore_data_i,
    output logic                  ckpt_clear_o,
    output logic                  flush_o,
    output logic                  clear_o,
    output logic                  irq_mask_o,
    output logic                  first_capture_o,
    output count_t                count_o,
    output logic                  alarm_rollback_o,
    output logic     [       1:0] alarm_fatal_o
);

  localparam int unsigned STEP_W = INDEX_W + 1;
  localparam logic [STEP_W-1:0] PC_STEP = STEP_W'(STATE_WORDS);
  localparam logic [STEP_W-1:0] RELEASE_STEP = STEP_W'(STATE_WORDS + 1);
  localparam int unsigned HELD_W = $clog2(RESET_CYCLES + 1);
  localparam logic [HELD_W-1:0] HELD_ENOUGH = HELD_W'(RESET_CYCLES - 1);

  typedef enum logic {
    PHASE_DRAIN   = 1'b0,
    PHASE_RESTORE = 1'b1
  } phase_e;

  // State
  mode_e                     mode_q;
  mode_e                     mode_d;
  phase_e                    phase_q;
  phase_e                    phase_d;
  logic                      stop_pending_q;
  logic                      stop_pending_d;
  logic     [    STEP_W-1:0] step_q;
  logic     [    STEP_W-1:0] step_d;
  logic     [ TIMEOUT_W-1:0] drain_q;
  logic     [ TIMEOUT_W-1:0] drain_d;
  logic     [    HELD_W-1:0] held_q;
  logic     [    HELD_W-1:0] held_d;
  logic     [   RETRY_W-1:0] retry_q;
  logic     [   RETRY_W-1:0] retry_d;
  logic     [PROGRESS_W-1:0] progress_q;
  logic     [PROGRESS_W-1:0] progress_d;
  cause_e                    cause_q;
  cause_e                    cause_d;
  logic                      armed_q;
  logic                      armed_d;

  // Output flops
  logic                      core_rst_n_q;
  logic                      core_rst_n_d;
  logic                      fetch_en_q;
  logic                      fetch_en_d;
  restore_t                  restore_q;
  restore_t                  restore_d;
  logic     [           1:0] alarm_fatal_q;
  logic     [           1:0] alarm_fatal_d;
  logic                      alarm_rollback_q;
  count_t                    count_q;
  logic                      start_pulse_q;

  // Events of this cycle
  logic                      fatal_any;
  cause_e                    fatal_cause;
  logic                      live;
  logic                      draining;
  logic                      restoring;
  logic                      held_enough;
  logic                      drain_done;
  logic                      drain_expired;
  logic                      flag_take;
  logic                      retry_spent;
  logic                      retry_fatal;
  logic                      rollback;
  logic                      stop_leave;
  logic                      start_take;
  logic                      resume_take;
  logic                      progress_reached;
  logic                      port_wait;
  logic                      release_now;

  always_comb begin
    unique casez (fatal_i)
      7'b1??????: fatal_cause = CAUSE_CKPT_PARITY;
      7'b01?????: fatal_cause = CAUSE_QUEUE_PARITY;
      7'b001????: fatal_cause = CAUSE_REPLAY_PARITY;
      7'b0001???: fatal_cause = CAUSE_REPLAY_MISMATCH;
      7'b00001??: fatal_cause = CAUSE_CONFIG;
      7'b000001?: fatal_cause = CAUSE_STORE_UNPAIRED;
      7'b0000001: fatal_cause = CAUSE_DEVICE_RECORD;
      default:    fatal_cause = CAUSE_NONE;
    endcase
  end

  assign fatal_any = (fatal_i != '0) && (mode_q != MODE_FATAL);
  assign live = (mode_q == MODE_RUN) || (mode_q == MODE_RECOVER);
  assign draining = (mode_q == MODE_RECOVER) && (phase_q == PHASE_DRAIN);
  assign restoring = (mode_q == MODE_RECOVER) && (phase_q == PHASE_RESTORE);

  assign held_enough = (held_q == HELD_ENOUGH);
  assign drain_done = held_enough && !fetch_busy_i && !data_busy_i;
  assign drain_expired = draining && !drain_done &&
      (({1'b0, drain_q} + 1'b1) >= {1'b0, cfg_i.drain_timeout});

  // A mismatch at the retry limit is acted on beside any other fatal condition, because RETRY
  // has the lowest cause code. Any other mismatch gives way to them.
  assign retry_spent = (retry_q >= cfg_i.retry_limit);
  assign retry_fatal = flag_i && live && retry_spent;
  assign flag_take = flag_i && live && (retry_spent || (!fatal_any && !drain_expired));
  assign rollback = flag_take && !retry_spent;
  assign stop_leave = cmd_i.stop && ((mode_q == MODE_RUN) || restoring);

  // The fatal condition wins over START in STOPPED, so that its cause is not lost
  assign start_take = cmd_i.start && (mode_q == MODE_FATAL || (mode_q == MODE_STOPPED && !fatal_any));
  assign resume_take = cmd_i.resume && (mode_q == MODE_STOPPED) && !fatal_any;

  assign progress_reached = ({1'b0, progress_q} + 1'b1) >= {1'b0, cfg_i.progress};

  // Only for assertions and cover points
  assign port_wait = draining && held_enough && (fetch_busy_i || data_busy_i);
  assign release_now = (mode_q == MODE_RECOVER) && (mode_d == MODE_RUN);

  // Next state
  always_comb begin
    mode_d         = mode_q;
    phase_d        = phase_q;
    stop_pending_d = stop_pending_q;
    step_d         = step_q;
    drain_d        = drain_q;
    retry_d        = retry_q;
    progress_d     = progress_q;
    cause_d        = cause_q;

    // The progress count may wrap past the top value, because by then it has reached the progress
    // setting and cleared the retries, and only a rollback, which restarts it, raises them again
    if (record_i) begin
      progress_d = progress_q + 1'b1;
      if (progress_reached) begin
        retry_d = '0;
      end
    end

    if (fatal_any || drain_expired || retry_fatal) begin
      mode_d         = MODE_FATAL;
      phase_d        = PHASE_DRAIN;
      stop_pending_d = 1'b0;
      step_d         = '0;
      drain_d        = '0;
      if (retry_fatal) begin
        cause_d = CAUSE_RETRY;
      end else if (fatal_any) begin
        cause_d = fatal_cause;
      end else begin
        cause_d = CAUSE_DRAIN_TIMEOUT;
      end
    end else if (rollback || stop_leave) begin
      mode_d         = MODE_RECOVER;
      phase_d        = PHASE_DRAIN;
      stop_pending_d = stop_pending_q || cmd_i.stop;
      step_d         = '0;
      drain_d        = '0;
      if (rollback) begin
        retry_d    = retry_q + 1'b1;
        progress_d = '0;
      end
    end else begin
      unique case (mode_q)
        MODE_STOPPED, MODE_FATAL: begin
          if (start_take || resume_take) begin
            mode_d         = MODE_RECOVER;
            phase_d        = PHASE_DRAIN;
            stop_pending_d = 1'b0;
            drain_d        = '0;
          end
          if (start_take) begin
            retry_d    = '0;
            progress_d = '0;
            cause_d    = CAUSE_NONE;
          end
        end

        MODE_RECOVER: begin
          if (phase_q == PHASE_DRAIN) begin
            stop_pending_d = stop_pending_q || cmd_i.stop;
            if (!drain_done) begin
              drain_d = drain_q + 1'b1;
            end else if (stop_pending_d) begin
              mode_d         = MODE_STOPPED;
              stop_pending_d = 1'b0;
              drain_d        = '0;
            end else begin
              phase_d = PHASE_RESTORE;
              step_d  = '0;
              drain_d = '0;
            end
          end else if (step_q == RELEASE_STEP) begin
            mode_d  = MODE_RUN;
            phase_d = PHASE_DRAIN;
            step_d  = '0;
          end else begin
            step_d = step_q + 1'b1;
          end
        end

        default: begin
        end
      endcase
    end
  end

  // Cycles of core reset in a row
  always_comb begin
    if (core_rst_n_q) begin
      held_d = '0;
    end else if (held_enough) begin
      held_d = held_q;
    end else begin
      held_d = held_q + 1'b1;
    end
  end

  // First flag after each release
  always_comb begin
    armed_d = armed_q;
    if (mode_q != MODE_RUN && mode_d == MODE_RUN) begin
      armed_d = 1'b1;
    end else if (flag_take) begin
      armed_d = 1'b0;
    end
  end

  // Restore reads
  assign restore_read_o  = restoring && (step_q != RELEASE_STEP);
  assign restore_index_o = (step_q == PC_STEP) ? CKPT_PC_INDEX : step_q;

  always_comb begin
    restore_d = '0;
    if (restore_read_o && mode_d == MODE_RECOVER && phase_d == PHASE_RESTORE) begin
      restore_d = '{
          valid: 1'b1,
          pc: (step_q == PC_STEP),
          index: restore_index_o[INDEX_W-1:0],
          data: restore_data_i
      };
    end
  end

  // Outputs follow the next mode, so they change with mode_o
  assign core_rst_n_d = (mode_d == MODE_RUN) || (mode_d == MODE_RECOVER && phase_d == PHASE_RESTORE);
  assign fetch_en_d = (mode_d == MODE_RUN);
  assign alarm_fatal_d = (mode_d == MODE_FATAL) ? 2'b10 : 2'b01;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mode_q           <= MODE_STOPPED;
      phase_q          <= PHASE_DRAIN;
      stop_pending_q   <= 1'b0;
      step_q           <= '0;
      drain_q          <= '0;
      held_q           <= '0;
      retry_q          <= '0;
      progress_q       <= '0;
      cause_q          <= CAUSE_NONE;
      armed_q          <= 1'b0;
      core_rst_n_q     <= 1'b0;
      fetch_en_q       <= 1'b0;
      restore_q        <= '0;
      alarm_fatal_q    <= 2'b01;
      alarm_rollback_q <= 1'b0;
      count_q          <= '0;
      start_pulse_q    <= 1'b0;
    end else begin
      mode_q           <= mode_d;
      phase_q          <= phase_d;
      stop_pending_q   <= stop_pending_d;
      step_q           <= step_d;
      drain_q          <= drain_d;
      held_q           <= held_d;
      retry_q          <= retry_d;
      progress_q       <= progress_d;
      cause_q          <= cause_d;
      armed_q          <= armed_d;
      core_rst_n_q     <= core_rst_n_d;
      fetch_en_q       <= fetch_en_d;
      restore_q        <= restore_d;
      alarm_fatal_q    <= alarm_fatal_d;
      alarm_rollback_q <= rollback;
      count_q          <= '{mismatch: flag_take, rollback: rollback, record: record_i};
      start_pulse_q    <= start_take;
    end
  end

  // Outputs
  assign mode_o           = mode_q;
  assign cause_o          = cause_q;
  assign u_run_o          = (mode_q == MODE_RUN) && !flag_i && !cmd_i.stop;
  assign core_rst_no      = core_rst_n_q;
  assign core_live_o      = core_rst_n_q;
  assign flush_o          = !core_rst_n_q;
  assign fetch_en_o       = fetch_en_q;
  assign restore_o        = restore_q;
  assign ckpt_clear_o     = start_pulse_q;
  assign clear_o          = start_pulse_q;
  assign irq_mask_o       = replay_valid_i;
  assign first_capture_o  = armed_q && flag_take;
  assign count_o          = count_q;
  assign alarm_rollback_o = alarm_rollback_q;
  assign alarm_fatal_o    = alarm_fatal_q;

  // Inject, counter clear, the boot address and the regions belong to other units
  logic unused_inputs;
  assign unused_inputs = ^{cmd_i.inject, cmd_i.clear, cfg_i.boot_addr, cfg_i.regions};

`ifndef SYNTHESIS
  // Rollback time, from the flag to the release, without drain cycles that only wait for the
  // ports to answer what was in flight
  localparam int unsigned ROLLBACK_BOUND = STATE_WORDS + 24;
  localparam int unsigned TIMER_W = 8;

  logic [TIMER_W-1:0] rollback_cycles_q;
  logic               rollback_timed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rollback_cycles_q <= '0;
      rollback_timed_q  <= 1'b0;
    end else if (rollback) begin
      rollback_cycles_q <= TIMER_W'(1);
      rollback_timed_q  <= 1'b1;
    end else if (mode_q == MODE_RECOVER && mode_d == MODE_RECOVER) begin
      if (!port_wait && rollback_cycles_q != '1) begin
        rollback_cycles_q <= rollback_cycles_q + 1'b1;
      end
    end else begin
      rollback_cycles_q <= '0;
      rollback_timed_q  <= 1'b0;
    end
  end

  `OL_ASSERT(a_rollback_time,
             release_now && rollback_timed_q |-> rollback_cycles_q < TIMER_W'(ROLLBACK_BOUND),
             clk_i, rst_ni)
`endif

  // Commands and inputs
  `OL_ASSERT(a_one_command, $onehot0(cmd_i), clk_i, rst_ni)
  `OL_ASSERT(a_record_in_run, record_i |-> u_run_o, clk_i, rst_ni)
  `OL_ASSERT(a_capture_on_flag, first_capture_o |-> flag_i, clk_i, rst_ni)
  `OL_ASSERT_KNOWN(a_flag_known, flag_i, clk_i, rst_ni)
  `OL_ASSERT_KNOWN(a_cmd_known, cmd_i, clk_i, rst_ni)
  `OL_ASSERT_KNOWN(a_fatal_known, fatal_i, clk_i, rst_ni)

  // Modes and phases
  `OL_ASSERT_KNOWN(a_mode_known, mode_q, clk_i, rst_ni)
  `OL_ASSERT(a_phase_legal, phase_q == PHASE_DRAIN || mode_q == MODE_RECOVER, clk_i, rst_ni)
  `OL_ASSERT(a_stop_pending_legal, !stop_pending_q || draining, clk_i, rst_ni)
  `OL_ASSERT(a_step_legal, step_q <= RELEASE_STEP && (restoring || step_q == '0), clk_i, rst_ni)
  `OL_ASSERT(a_cause_fatal, (cause_q != CAUSE_NONE) == (mode_q == MODE_FATAL), clk_i, rst_ni)

  // Core controls
  `OL_ASSERT(a_cores_held,
             (mode_q == MODE_STOPPED || mode_q == MODE_FATAL || draining) == !core_rst_no, clk_i,
             rst_ni)
  `OL_ASSERT(a_fetch_in_run, fetch_en_o == (mode_q == MODE_RUN), clk_i, rst_ni)
  `OL_ASSERT(a_restore_in_restore, restore_o.valid |-> restoring, clk_i, rst_ni)
  `OL_ASSERT(a_read_in_restore, restore_read_o |-> restoring, clk_i, rst_ni)
  `OL_ASSERT_KNOWN(a_core_reset_known, core_rst_no, clk_i, rst_ni)
  `OL_ASSERT_KNOWN(a_fetch_en_known, fetch_en_o, clk_i, rst_ni)

  // Alarms
  `OL_ASSERT(a_alarm_pair, alarm_fatal_o == 2'b01 || alarm_fatal_o == 2'b10, clk_i, rst_ni)
  `OL_ASSERT(a_alarm_fatal, (alarm_fatal_o == 2'b10) == (mode_q == MODE_FATAL), clk_i, rst_ni)
  `OL_ASSERT(a_alarm_rollback, alarm_rollback_o == count_o.rollback, clk_i, rst_ni)

  // Ways into and out of STOPPED
  `OL_COVER(c_stopped_start, mode_q == MODE_STOPPED && start_take, clk_i, rst_ni)
  `OL_COVER(c_stopped_resume, mode_q == MODE_STOPPED && resume_take, clk_i, rst_ni)
  `OL_COVER(c_stopped_fatal, mode_q == MODE_STOPPED && fatal_any, clk_i, rst_ni)
  `OL_COVER(c_stopped_fatal_start, mode_q == MODE_STOPPED && fatal_any && cmd_i.start, clk_i,
            rst_ni)
  `OL_COVER(c_drain_stopped, draining && mode_d == MODE_STOPPED, clk_i, rst_ni)

  // Ways into and out of RUN
  `OL_COVER(c_release, release_now, clk_i, rst_ni)
  `OL_COVER(c_run_rollback, mode_q == MODE_RUN && rollback, clk_i, rst_ni)
  `OL_COVER(c_run_rollback_stop, mode_q == MODE_RUN && rollback && cmd_i.stop, clk_i, rst_ni)
  `OL_COVER(c_run_stop, mode_q == MODE_RUN && stop_leave && !flag_take, clk_i, rst_ni)
  `OL_COVER(c_run_retry, mode_q == MODE_RUN && retry_fatal, clk_i, rst_ni)
  `OL_COVER(c_run_retry_fatal, mode_q == MODE_RUN && retry_fatal && fatal_any, clk_i, rst_ni)
  `OL_COVER(c_run_fatal, mode_q == MODE_RUN && fatal_any, clk_i, rst_ni)
  `OL_COVER(c_run_fatal_flag, mode_q == MODE_RUN && fatal_any && flag_i, clk_i, rst_ni)

  // Ways through and out of RECOVER
  `OL_COVER(c_drain_rollback, draining && rollback, clk_i, rst_ni)
  `OL_COVER(c_restore_rollback, restoring && rollback, clk_i, rst_ni)
  `OL_COVER(c_drain_stop, draining && cmd_i.stop && !flag_take, clk_i, rst_ni)
  `OL_COVER(c_restore_stop, restoring && stop_leave && !flag_take, clk_i, rst_ni)
  `OL_COVER(c_drain_wait, port_wait, clk_i, rst_ni)
  `OL_COVER(c_drain_timeout, drain_expired, clk_i, rst_ni)
  `OL_COVER(c_recover_retry, mode_q == MODE_RECOVER && retry_fatal, clk_i, rst_ni)
  `OL_COVER(c_timeout_retry, drain_expired && retry_fatal, clk_i, rst_ni)
  `OL_COVER(c_recover_fatal, mode_q == MODE_RECOVER && fatal_any, clk_i, rst_ni)
  `OL_COVER(c_restore_parity, restoring && fatal_i.ckpt_parity, clk_i, rst_ni)

  // Ways out of FATAL, and progress
  `OL_COVER(c_fatal_start, mode_q == MODE_FATAL && start_take, clk_i, rst_ni)
  `OL_COVER(c_progress_clear, record_i && progress_reached && retry_q != '0, clk_i, rst_ni)
  `OL_COVER(c_first_capture, first_capture_o, clk_i, rst_ni)

endmodule
