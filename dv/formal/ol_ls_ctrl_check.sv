// Formal checker of the lockstep recovery controller, with a proof harness at 16 state words

module ol_ls_ctrl_check
  import ol_ls_pkg::*;
#(
    parameter int unsigned STATE_WORDS = 64
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input cfg_t                  cfg_i,
    input cmd_t                  cmd_i,
    input logic                  flag_i,
    input fatal_t                fatal_i,
    input logic                  record_i,
    input logic                  fetch_busy_i,
    input logic                  data_busy_i,
    input logic                  replay_valid_i,
    input mode_e                 mode_o,
    input cause_e                cause_o,
    input logic                  u_run_o,
    input logic                  core_rst_no,
    input logic                  core_live_o,
    input logic                  fetch_en_o,
    input restore_t              restore_o,
    input logic                  restore_read_o,
    input logic     [ INDEX_W:0] restore_index_o,
    input logic     [DATA_W-1:0] restore_data_i,
    input logic                  ckpt_clear_o,
    input logic                  flush_o,
    input logic                  clear_o,
    input logic                  irq_mask_o,
    input logic                  first_capture_o,
    input count_t                count_o,
    input logic                  alarm_rollback_o,
    input logic     [       1:0] alarm_fatal_o
);

  // With the ports idle from the 21st cycle after the flag, the drain ends by then and the
  // restore needs W + 3 more cycles, which is the W + 24 of the specification
  localparam int unsigned BOUND = STATE_WORDS + 24;
  localparam int unsigned QUIET_AGE = 21;
  localparam int unsigned AGE_W = 8;
  localparam int unsigned NEXT_W = INDEX_W + 1;
  localparam logic [NEXT_W-1:0] NEXT_PC = NEXT_W'(STATE_WORDS);
  localparam logic [NEXT_W-1:0] NEXT_DONE = NEXT_W'(STATE_WORDS + 1);

  logic live;
  logic flag_live;
  logic busy;

  assign live      = (mode_o == MODE_RUN) || (mode_o == MODE_RECOVER);
  assign flag_live = flag_i && live;
  assign busy      = fetch_busy_i || data_busy_i;

  // Last cycle
  mode_e  mode_q;
  cause_e cause_q;
  logic   u_run_q;
  logic   fatal_q;
  logic   stop_live_q;
  logic   flag_live_q;
  logic   core_rst_n_q;
  logic   fetch_en_q;
  logic   busy_q;
  logic   read_q;
  logic [INDEX_W:0] read_index_q;
  logic [DATA_W-1:0] read_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mode_q       <= MODE_STOPPED;
      cause_q      <= CAUSE_NONE;
      u_run_q      <= 1'b0;
      fatal_q      <= 1'b0;
      stop_live_q  <= 1'b0;
      flag_live_q  <= 1'b0;
      core_rst_n_q <= 1'b0;
      fetch_en_q   <= 1'b0;
      busy_q       <= 1'b0;
      read_q       <= 1'b0;
      read_index_q <= '0;
      read_data_q  <= '0;
    end else begin
      mode_q       <= mode_o;
      cause_q      <= cause_o;
      u_run_q      <= u_run_o;
      fatal_q      <= fatal_i != '0;
      stop_live_q  <= cmd_i.stop && live;
      flag_live_q  <= flag_live;
      core_rst_n_q <= core_rst_no;
      fetch_en_q   <= fetch_en_o;
      busy_q       <= busy;
      read_q       <= restore_read_o;
      read_index_q <= restore_index_o;
      read_data_q  <= restore_data_i;
    end
  end

  // Cycles in reset in a row, up to three
  logic [1:0] held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= 2'd0;
    end else if (core_rst_no) begin
      held_q <= 2'd0;
    end else if (held_q != 2'd3) begin
      held_q <= held_q + 2'd1;
    end
  end

  // Cycles since the last cycle with the core in reset
  logic [AGE_W-1:0] since_reset_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_reset_q <= AGE_W'(1);
    end else if (!core_rst_no) begin
      since_reset_q <= AGE_W'(1);
    end else if (since_reset_q != '1) begin
      since_reset_q <= since_reset_q + AGE_W'(1);
    end
  end

  // Next restore write since the core left reset: a state word, NEXT_PC for the PC, or NEXT_DONE
  logic [NEXT_W-1:0] next_q;
  logic              pc_written_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_q       <= '0;
      pc_written_q <= 1'b0;
    end else begin
      if (!core_rst_no) begin
        next_q <= '0;
      end else if (restore_o.valid && next_q != NEXT_DONE) begin
        next_q <= next_q + NEXT_W'(1);
      end
      pc_written_q <= restore_o.valid && restore_o.pc;
    end
  end

  logic restore_in_order;
  logic restore_from_read;

  assign restore_in_order = (mode_o == MODE_RECOVER) && core_rst_no && !fetch_en_o &&
      (next_q <= NEXT_PC) && (restore_o.pc == (next_q == NEXT_PC)) &&
      (restore_o.pc || NEXT_W'(restore_o.index) == next_q);
  assign restore_from_read = read_q && restore_o.data == read_data_q &&
      read_index_q == (restore_o.pc ? CKPT_PC_INDEX : {1'b0, restore_o.index});

  // Age of the last rollback while it runs, counted from its flag, and whether a port was still
  // busy at or after QUIET_AGE. A STOP ends the rollback in STOPPED, so it ends the count.
  logic              timing_q;
  logic [AGE_W-1:0]  age_q;
  logic              busy_late_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      timing_q    <= 1'b0;
      age_q       <= '0;
      busy_late_q <= 1'b0;
    end else if (flag_live) begin
      timing_q    <= 1'b1;
      age_q       <= AGE_W'(1);
      busy_late_q <= 1'b0;
    end else if (timing_q && mode_o == MODE_RECOVER && !cmd_i.stop) begin
      if (age_q != '1) begin
        age_q <= age_q + AGE_W'(1);
      end
      if (age_q >= AGE_W'(QUIET_AGE) && busy) begin
        busy_late_q <= 1'b1;
      end
    end else begin
      timing_q    <= 1'b0;
      age_q       <= '0;
      busy_late_q <= 1'b0;
    end
  end

  // Retry counter as the specification keeps it: rollbacks since START or since PROGRESS
  // verified records after the last rollback. A rollback shows as its alarm in the next cycle.
  logic [   RETRY_W:0] rollbacks_q;
  logic [PROGRESS_W:0] records_q;
  logic [   RETRY_W:0] rollbacks;
  logic                start_now;
  logic                progress_done;
  logic [   RETRY_W:0] flag_count_q;
  logic [ RETRY_W-1:0] flag_limit_q;

  assign rollbacks = rollbacks_q + (RETRY_W + 1)'(alarm_rollback_o);
  assign start_now = cmd_i.start && (mode_o == MODE_STOPPED || mode_o == MODE_FATAL);
  assign progress_done = record_i && (records_q + (PROGRESS_W + 1)'(1) >= {1'b0, cfg_i.progress});

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rollbacks_q  <= '0;
      records_q    <= '0;
      flag_count_q <= '0;
      flag_limit_q <= '0;
    end else begin
      if (start_now || progress_done) begin
        rollbacks_q <= '0;
      end else if (rollbacks_q != '1) begin
        rollbacks_q <= rollbacks;
      end
      if (start_now || alarm_rollback_o) begin
        records_q <= '0;
      end else if (record_i && records_q != '1) begin
        records_q <= records_q + (PROGRESS_W + 1)'(1);
      end
      flag_count_q <= rollbacks;
      flag_limit_q <= cfg_i.retry_limit;
    end
  end

  logic below_limit_q;
  logic fatal_entry;

  assign below_limit_q = flag_count_q < (RETRY_W + 1)'(flag_limit_q);
  assign fatal_entry = (mode_o == MODE_FATAL) && (mode_q != MODE_FATAL);

  // Stage U acts in RUN only, and every way out of RUN but a fatal condition closes it first
  a_u_run_closed: assert property (@(posedge clk_i) disable iff (!rst_ni)
      !u_run_o || (mode_o == MODE_RUN && !flag_i && !cmd_i.stop));
  a_u_run_open: assert property (@(posedge clk_i) disable iff (!rst_ni)
      u_run_o || mode_o != MODE_RUN || flag_i || cmd_i.stop);
  a_run_left_closed: assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(mode_q == MODE_RUN && mode_o != MODE_RUN) || !u_run_q || fatal_q);

  // Fetch enable for the whole of RUN and only then
  a_fetch_in_run: assert property (@(posedge clk_i) disable iff (!rst_ni)
      !fetch_en_o || (mode_o == MODE_RUN && core_rst_no));
  a_run_fetches: assert property (@(posedge clk_i) disable iff (!rst_ni)
      mode_o != MODE_RUN || fetch_en_o);

  // RUN starts at least W + 3 cycles after the last cycle of core reset, which is more than a
  // sample takes to reach stage U
  a_run_after_reset: assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(mode_o == MODE_RUN && mode_q != MODE_RUN) || since_reset_q >= AGE_W'(STATE_WORDS + 3));

  // Restore: words 0 to W - 1 and then the PC, each once, from the entry read the cycle before,
  // and fetch enabled in the cycle after the PC
  a_restore_order: assert property (@(posedge clk_i) disable iff (!rst_ni)
      !restore_o.valid || restore_in_order);
  a_restore_data: assert property (@(posedge clk_i) disable iff (!rst_ni)
      !restore_o.valid || restore_from_read);
  a_release_restored: assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(fetch_en_o && !fetch_en_q) || (pc_written_q && next_q == NEXT_DONE));

  // Rollback time with the ports idle from QUIET_AGE on
  a_rollback_time: assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(timing_q && !busy_late_q && mode_o == MODE_RECOVER && age_q > AGE_W'(BOUND)));

  // Retry limit: a flag below it rolls back unless another fatal condition comes first, a flag
  // at it enters FATAL with cause RETRY, and nothing else does
  a_retry_rollback: assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(flag_live_q && below_limit_q) || alarm_rollback_o ||
      (mode_o == MODE_FATAL && cause_o != CAUSE_RETRY));
  a_retry_fatal: assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(flag_live_q && !below_limit_q) ||
      (mode_o == MODE_FATAL && cause_o == CAUSE_RETRY && !alarm_rollback_o));
  a_retry_cause: assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(fatal_entry && cause_o == CAUSE_RETRY) || (flag_live_q && !below_limit_q));
  a_cause_kept: assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(mode_q == MODE_FATAL && mode_o == MODE_FATAL) || cause_o == cause_q);
  a_cause_fatal: assert property (@(posedge clk_i) disable iff (!rst_ni)
      (cause_o != CAUSE_NONE) == (mode_o == MODE_FATAL));

  // Alarms
  a_alarm_pair: assert property (@(posedge clk_i) disable iff (!rst_ni)
      alarm_fatal_o == 2'b01 || alarm_fatal_o == 2'b10);
  a_alarm_fatal: assert property (@(posedge clk_i) disable iff (!rst_ni)
      (alarm_fatal_o == 2'b10) == (mode_o == MODE_FATAL));
  a_alarm_rollback: assert property (@(posedge clk_i) disable iff (!rst_ni)
      !alarm_rollback_o || (flag_live_q && below_limit_q && mode_o == MODE_RECOVER));

  // Core reset: held outside RUN and the restore, taken at once by a flag or STOP, and released
  // only after RESET_CYCLES cycles with both ports idle in the last one
  a_reset_outside: assert property (@(posedge clk_i) disable iff (!rst_ni)
      !core_rst_no || mode_o == MODE_RUN || mode_o == MODE_RECOVER);
  a_reset_in_run: assert property (@(posedge clk_i) disable iff (!rst_ni)
      mode_o != MODE_RUN || core_rst_no);
  a_reset_taken: assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(flag_live_q || stop_live_q) || !core_rst_no);
  a_reset_released: assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(core_rst_no && !core_rst_n_q) ||
      (mode_o == MODE_RECOVER && held_q >= 2'(RESET_CYCLES) && !busy_q));

`ifndef OL_FORMAL
  // The same rules over the past edges, for the simulator
  a_u_run_sva: assert property (@(posedge clk_i) disable iff (!rst_ni)
      u_run_o |-> mode_o == MODE_RUN && !flag_i && !cmd_i.stop);
  a_run_open_sva: assert property (@(posedge clk_i) disable iff (!rst_ni)
      mode_o == MODE_RUN && !flag_i && !cmd_i.stop |-> u_run_o);
  a_run_kept_sva: assert property (@(posedge clk_i) disable iff (!rst_ni)
      u_run_o && fatal_i == '0 |=> mode_o == MODE_RUN);
  a_fetch_sva: assert property (@(posedge clk_i) disable iff (!rst_ni)
      fetch_en_o |-> mode_o == MODE_RUN && core_rst_no);
  a_run_fetches_sva: assert property (@(posedge clk_i) disable iff (!rst_ni)
      mode_o == MODE_RUN |-> fetch_en_o);
  a_run_after_reset_sva: assert property (@(posedge clk_i) disable iff (!rst_ni)
      !core_rst_no ##1 core_rst_no [*1:STATE_WORDS + 2] |-> mode_o != MODE_RUN);
  a_restore_first_sva: assert property (@(posedge clk_i) disable iff (!rst_ni)
      $rose(core_rst_no) |=> !core_rst_no ||
      (restore_o.valid && !restore_o.pc && restore_o.index == '0));
  a_restore_next_sva: assert property (@(posedge clk_i) disable iff (!rst_ni)
      restore_o.valid && !restore_o.pc |=> !core_rst_no ||
      (restore_o.valid && !fetch_en_o && mode_o == MODE_RECOVER &&
       (restore_o.pc ? $past(restore_o.index) == INDEX_W'(STATE_WORDS - 1) :
                       restore_o.index == $past(restore_o.index) + INDEX_W'(1))));
  a_restore_pc_sva: assert property (@(posedge clk_i) disable iff (!rst_ni)
      restore_o.valid && restore_o.pc |=> !restore_o.valid);
  a_restore_data_sva: assert property (@(posedge clk_i) disable iff (!rst_ni)
      restore_o.valid |-> $past(restore_read_o) && restore_o.data == $past(restore_data_i) &&
      $past(restore_index_o) == (restore_o.pc ? CKPT_PC_INDEX : {1'b0, restore_o.index}));
  a_release_sva: assert property (@(posedge clk_i) disable iff (!rst_ni)
      $rose(fetch_en_o) |-> $past(restore_o.valid && restore_o.pc) && next_q == NEXT_DONE);
  a_restore_only_sva: assert property (@(posedge clk_i) disable iff (!rst_ni)
      restore_o.valid |-> restore_in_order);
  a_rollback_time_sva: assert property (@(posedge clk_i) disable iff (!rst_ni)
      flag_live |-> ##[1:BOUND] (mode_o != MODE_RECOVER || flag_live || cmd_i.stop || busy_late_q));
  a_retry_rollback_sva: assert property (@(posedge clk_i) disable iff (!rst_ni)
      flag_live && rollbacks < (RETRY_W + 1)'(cfg_i.retry_limit) |=>
      alarm_rollback_o || (mode_o == MODE_FATAL && cause_o != CAUSE_RETRY));
  a_retry_fatal_sva: assert property (@(posedge clk_i) disable iff (!rst_ni)
      flag_live && rollbacks >= (RETRY_W + 1)'(cfg_i.retry_limit) |=>
      mode_o == MODE_FATAL && cause_o == CAUSE_RETRY && !alarm_rollback_o);
  a_retry_cause_sva: assert property (@(posedge clk_i) disable iff (!rst_ni)
      $rose(mode_o == MODE_FATAL) && cause_o == CAUSE_RETRY |->
      $past(flag_live && rollbacks >= (RETRY_W + 1)'(cfg_i.retry_limit)));
  a_cause_kept_sva: assert property (@(posedge clk_i) disable iff (!rst_ni)
      mode_o == MODE_FATAL |=> mode_o != MODE_FATAL || $stable(cause_o));
  a_alarm_pair_sva: assert property (@(posedge clk_i) disable iff (!rst_ni)
      alarm_fatal_o inside {2'b01, 2'b10} && (alarm_fatal_o[1] == (mode_o == MODE_FATAL)));
  a_alarm_rollback_sva: assert property (@(posedge clk_i) disable iff (!rst_ni)
      alarm_rollback_o |-> $past(flag_live) && mode_o == MODE_RECOVER);
  a_reset_outside_sva: assert property (@(posedge clk_i) disable iff (!rst_ni)
      mode_o == MODE_STOPPED || mode_o == MODE_FATAL |-> !core_rst_no);
  a_reset_taken_sva: assert property (@(posedge clk_i) disable iff (!rst_ni)
      (flag_live || cmd_i.stop && live) |=> !core_rst_no);
  a_reset_released_sva: assert property (@(posedge clk_i) disable iff (!rst_ni)
      $rose(core_rst_no) |-> $past(!core_rst_no, 2) && !$past(busy) &&
      mode_o == MODE_RECOVER);
`endif

endmodule

module ol_ls_ctrl_formal
  import ol_ls_pkg::*;
(
    input logic              clk_i,
    input logic              rst_ni,
    input cfg_t              cfg_i,
    input cmd_t              cmd_i,
    input logic              flag_i,
    input fatal_t            fatal_i,
    input logic              record_i,
    input logic              fetch_busy_i,
    input logic              data_busy_i,
    input logic              replay_valid_i,
    input logic [DATA_W-1:0] restore_data_i
);

  localparam int unsigned STATE_WORDS = 16;

  // Reset in the first cycle
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  m_reset_first: assume property (@(posedge clk_i) !init_q || !rst_ni);

  mode_e                 mode_o;
  cause_e                cause_o;
  logic                  u_run_o;
  logic                  core_rst_no;
  logic                  core_live_o;
  logic                  fetch_en_o;
  restore_t              restore_o;
  logic                  restore_read_o;
  logic     [ INDEX_W:0] restore_index_o;
  logic                  ckpt_clear_o;
  logic                  flush_o;
  logic                  clear_o;
  logic                  irq_mask_o;
  logic                  first_capture_o;
  count_t                count_o;
  logic                  alarm_rollback_o;
  logic     [       1:0] alarm_fatal_o;

  ol_ls_ctrl #(
      .STATE_WORDS(STATE_WORDS)
  ) u_ctrl (
      .*
  );

  ol_ls_ctrl_check #(
      .STATE_WORDS(STATE_WORDS)
  ) u_check (
      .*
  );

  // The registers give one command at a time, and change the configuration only in STOPPED
  // and FATAL, so that it changes only after a cycle in one of them
  cfg_t cfg_q;
  logic cfg_open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q      <= '0;
      cfg_open_q <= 1'b1;
    end else begin
      cfg_q      <= cfg_i;
      cfg_open_q <= mode_o == MODE_STOPPED || mode_o == MODE_FATAL;
    end
  end

  m_one_command: assume property (@(posedge clk_i) disable iff (!rst_ni)
      (cmd_i & (cmd_i - CMD_W'(1))) == '0);
  m_cfg_held: assume property (@(posedge clk_i) disable iff (!rst_ni)
      cfg_open_q || cfg_i == cfg_q);

  // A record is applied only while stage U is open, that is in u_run_o and with no fatal
  // condition
  m_record_open: assume property (@(posedge clk_i) disable iff (!rst_ni)
      !record_i || (u_run_o && fatal_i == '0));

  // The bound is met exactly, a rollback releases the cores, and the retry limit is reached
  c_rollback_bound: cover property (@(posedge clk_i) disable iff (!rst_ni)
      u_check.timing_q && !u_check.busy_late_q && fetch_en_o && !u_check.fetch_en_q &&
      u_check.age_q == 8'(STATE_WORDS + 24));
  c_retry_fatal: cover property (@(posedge clk_i) disable iff (!rst_ni)
      u_check.flag_live_q && !u_check.below_limit_q && u_check.flag_count_q == 5'd2);
  c_release_after_rollback: cover property (@(posedge clk_i) disable iff (!rst_ni)
      u_check.timing_q && fetch_en_o && u_check.rollbacks_q == 5'd2);

  // Invariants for the induction
  localparam int unsigned STEP_W = INDEX_W + 1;

  logic restoring;
  logic draining;
  logic [STEP_W-1:0] step;

  // The controller's phase is 1 while it restores, and its reset count stops at 1
  assign restoring = u_ctrl.mode_q == MODE_RECOVER && u_ctrl.phase_q == 1'b1;
  assign draining = u_ctrl.mode_q == MODE_RECOVER && u_ctrl.phase_q == 1'b0;
  assign step = u_ctrl.step_q;

  // Restore writes trail the steps by one
  l_restore_step: assert property (@(posedge clk_i) disable iff (!rst_ni)
      !restoring || (step == '0 ? u_check.next_q == '0 && !restore_o.valid :
                     u_check.next_q == step - STEP_W'(1) && restore_o.valid));
  l_restore_idle: assert property (@(posedge clk_i) disable iff (!rst_ni)
      restoring || !restore_o.valid);
  l_restore_since: assert property (@(posedge clk_i) disable iff (!rst_ni)
      !restoring || u_check.since_reset_q == 8'(step) + 8'd1);
  l_run_since: assert property (@(posedge clk_i) disable iff (!rst_ni)
      u_ctrl.mode_q != MODE_RUN || u_check.since_reset_q >= 8'(STATE_WORDS + 3));
  l_run_restored: assert property (@(posedge clk_i) disable iff (!rst_ni)
      u_ctrl.mode_q != MODE_RUN || u_check.next_q == STEP_W'(STATE_WORDS + 1));

  // Retry and progress counters as the model keeps them, outside FATAL
  l_retry: assert property (@(posedge clk_i) disable iff (!rst_ni)
      u_ctrl.mode_q == MODE_FATAL || {1'b0, u_ctrl.retry_q} == u_check.rollbacks);
  // The model's record count saturates where the controller's wraps, which it does only after
  // any PROGRESS setting has cleared the retries
  l_progress: assert property (@(posedge clk_i) disable iff (!rst_ni)
      u_ctrl.mode_q == MODE_FATAL || alarm_rollback_o ||
      (u_check.records_q[PROGRESS_W] ? u_ctrl.retry_q == '0 :
                                       u_ctrl.progress_q == u_check.records_q[PROGRESS_W-1:0]));

  // A timed rollback holds the cores in reset from its first cycle, drains by QUIET_AGE and
  // restores one step per cycle
  l_timed_drain: assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(u_check.timing_q && draining) ||
      (!u_ctrl.core_rst_n_q && (u_check.age_q < 8'd2 || u_ctrl.held_q == 2'd1) &&
       (u_check.busy_late_q || u_check.age_q <= 8'd21)));
  l_timed_restore: assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(u_check.timing_q && restoring && !u_check.busy_late_q) ||
      u_check.age_q <= 8'd22 + 8'(step));
  l_timed_age: assert property (@(posedge clk_i) disable iff (!rst_ni)
      !u_check.timing_q || u_check.age_q != '0);

endmodule
