// Scheduler: keeps the run requests, picks boot, production or in-field in that order, and steps
// a production run through its batches. A batch is the group's untested memories in index order
// within the power budget. We claim their collars and start the March engine in the next cycle,
// since the claim reaches each collar ahead of the ops, and turn the compare results into verdicts when the engine and the comparators are done. With the
// retention option the engine then runs the retention pass on the same batch before we take the
// verdicts, and with BIRA we then have the batch analysed and its repair loaded. Power commits are
// taken at element boundaries, and after either core reset nothing starts until the collars have
// resynchronized and report idle.

`include "ol_assert.svh"

module ol_sched
  import ol_pkg::*;
#(
    parameter int unsigned NUM_MEMS = MAX_MEMS,
    parameter geom_t [MAX_MEMS-1:0] GEOM = GEOM_MIXED
) (
    input logic clk_i,
    input logic rst_ni,
    input logic mem_rst_ni,
    input logic mem_iso_i,

    // Register file
    input  cfg_t                      cfg_i,
    output apply_t                    apply_o,
    input  apply_t                    pending_i,
    input  run_cmd_t                  cmd_i,
    input  logic                      abort_i,
    input  logic       [MAX_MEMS-1:0] release_i,
    output logic                      cmd_refused_o,
    output logic                      run_active_o,
    output run_e                      run_type_o,
    output logic       [         2:0] run_pending_o,
    output verdict_e   [MAX_MEMS-1:0] verdict_o,
    output mem_state_e [MAX_MEMS-1:0] mem_state_o,
    output logic       [MAX_MEMS-1:0] func_refused_o,

    // Collars
    output collar_ctrl_t [MAX_MEMS-1:0] collar_ctrl_o,
    input  collar_stat_t [MAX_MEMS-1:0] collar_stat_i,
    output logic                        resync_o,
    output logic         [MAX_MEMS-1:0] in_service_o,
    output logic         [MAX_MEMS-1:0] offline_o,
    output logic         [MAX_MEMS-1:0] loaded_o,
    output logic                        view_valid_o,

    // Engine
    output logic                       run_start_o,
    output logic                       run_begin_o,
    output logic                       fifo_clear_o,
    output logic        [MAX_MEMS-1:0] run_mask_o,
    output logic                       march_start_o,
    output march_run_t                 march_run_o,
    output logic                       march_abort_o,
    output logic                       march_hold_o,
    output logic                       march_mask_we_o,
    output logic        [MAX_MEMS-1:0] march_mask_o,
    input  logic                       march_busy_i,
    input  logic                       march_done_i,
    input  logic                       march_at_boundary_i,
    input  logic                       march_credits_home_i,
    input  logic        [MAX_MEMS-1:0] inflight_i,
    input  logic        [MAX_MEMS-1:0] resp_idle_i,
    input  first_fail_t [MAX_MEMS-1:0] first_fail_i,
    input  logic        [MAX_MEMS-1:0] misr_match_i,

    // Boot
    output logic boot_req_o,
    input  logic boot_busy_i,
    input  logic boot_done_i,

    // Repair image and software repairs of memories in service
    input  logic image_valid_i,
    input  logic svc_pending_i,
    output logic svc_grant_o,

    // Redundancy analysis and its repair load
    output logic                      bira_start_o,
    output logic                      bira_analyze_o,
    input  logic                      bira_busy_i,
    input  logic                      bira_done_i,
    input  logic       [MAX_MEMS-1:0] bira_repairable_i,
    input  logic       [MAX_MEMS-1:0] bira_overflow_i,
    output logic                      bira_load_o,
    output logic       [MAX_MEMS-1:0] bira_load_mask_o,
    input  logic                      bira_load_done_i,
    output bira_stat_t [MAX_MEMS-1:0] bira_status_o,

    // In-field walk
    output logic                      infield_start_o,
    output logic                      infield_log_o,
    output logic                      infield_abort_o,
    input  logic                      infield_done_i,
    input  logic                      infield_fail_i,
    input  logic       [MAX_MEMS-1:0] infield_mem_i,
    input  logic       [MAX_MEMS-1:0] infield_verdict_we_i,
    input  verdict_e                  infield_verdict_i,

    // Events
    output logic done_event_o,
    output logic fail_event_o,
    output logic repair_event_o
);

  localparam logic [MAX_MEMS-1:0] MEMS_USED = {MAX_MEMS{1'b1}} >> (MAX_MEMS - NUM_MEMS);

  // The first-fail record and the signature are registered after the comparator, so the
  // verdict is taken this many cycles after the last expectation has left the queue.
  localparam int unsigned VERDICT_DELAY = 2;
  localparam int unsigned DELAY_W = $clog2(VERDICT_DELAY + 1);

  typedef enum logic [4:0] {
    ST_IDLE,
    ST_BOOT,
    ST_START,
    ST_FIT,
    ST_FORM,
    ST_CLAIM,
    ST_MARCH,
    ST_HOLD,
    ST_APPLY,
    ST_REFIT,
    ST_RECALC,
    ST_DRAIN,
    ST_RETAIN,
    ST_ANALYZE,
    ST_LOAD,
    ST_VERDICT,
    ST_INFIELD
  } state_e;

  // Largest index of the memories in a mask. Word counts are powers of two, so the largest
  // last index is the OR of the members' last indices.
  function automatic logic [MAX_ADDR_W-1:0] last_index(input logic [MAX_MEMS-1:0] mask);
    logic [MAX_ADDR_W-1:0] index;
    index = '0;
    for (int unsigned mem = 0; mem < NUM_MEMS; mem++) begin
      if (mask[mem]) begin
        index |= {MAX_ADDR_W{1'b1}} >> (MAX_ADDR_W - int'(GEOM[mem].addr_bits));
      end
    end
    return index;
  endfunction

  // Registers
  // Run state holds its value, and the pulses toward other units last one cycle unless set again.
  typedef struct packed {
    logic [GROUP_W-1:0] run_group;
    run_opt_t run_opt;
    logic run_fail;
    logic abort_req;
    logic aborting;
    logic march_ended;
    logic retention_pass;
    logic [MAX_MEMS-1:0] todo;
    logic [MAX_MEMS-1:0] batch;
    logic [MAX_MEMS-1:0] bypass;
    logic [MAX_MEMS-1:0] run_mask;
    march_run_t march_run;
    logic hold;
    logic [MAX_MEMS-1:0] march_mask;
  } run_state_t;

  typedef struct packed {
    logic [DELAY_W-1:0] delay;
    logic [MAX_MEMS-1:0] claim;
    logic [MAX_MEMS-1:0] finish;
    logic march_start;
    logic march_abort;
    logic mask_we;
    logic done_event;
    logic fail_event;
    logic repair_event;
    logic bira_analyze;
    logic infield_start;
  } pulses_t;

  state_e state_d, state_q;
  run_state_t run_d, run_q;
  pulses_t pulse_d, pulse_q;

  // Run requests
  logic               pend_prod;
  logic               pend_infield;
  logic [GROUP_W-1:0] pend_group;
  run_opt_t           pend_opt;
  logic               take_prod;
  logic               take_infield;

  ol_sched_requests u_requests (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .cmd_i         (cmd_i),
      .abort_i       (abort_i),
      .idle_i        (state_q inside {ST_IDLE, ST_BOOT}),
      .take_prod_i   (take_prod),
      .take_infield_i(take_infield),
      .pend_prod_o   (pend_prod),
      .pend_infield_o(pend_infield),
      .pend_group_o  (pend_group),
      .pend_opt_o    (pend_opt),
      .infield_log_o (infield_log_o),
      .cmd_refused_o (cmd_refused_o)
  );

  // Collar status, resynchronization and collar controls
  logic [MAX_MEMS-1:0] mode_claimed;
  logic                resync_last;
  logic                ready;
  logic                need_boot;
  logic                boot_want;

  ol_sched_collars #(
      .NUM_MEMS(NUM_MEMS),
      .GEOM    (GEOM)
  ) u_collars (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .mem_rst_ni    (mem_rst_ni),
      .mem_iso_i     (mem_iso_i),
      .collar_stat_i (collar_stat_i),
      .collar_ctrl_o (collar_ctrl_o),
      .claim_i       (pulse_q.claim),
      .claim_next_i  (pulse_d.claim),
      .finish_i      (pulse_q.finish),
      .bypass_i      (run_q.bypass),
      .batch_i       (run_q.batch),
      .release_i     (release_i),
      .infield_mem_i (infield_mem_i),
      .mode_claimed_o(mode_claimed),
      .refused_o     (func_refused_o),
      .in_service_o  (in_service_o),
      .offline_o     (offline_o),
      .loaded_o      (loaded_o),
      .view_valid_o  (view_valid_o),
      .resync_o      (resync_o),
      .resync_last_o (resync_last),
      .ready_o       (ready),
      .need_boot_o   (need_boot),
      .boot_want_o   (boot_want),
      .mem_state_o   (mem_state_o)
  );

  // Batch fit
  // The fit has two register stages, so each state that uses it follows two cycles that offer the
  // same candidates. ST_START and ST_FIT offer the whole group, which run_q.todo holds from
  // ST_FIT on, and ST_REFIT offers the batch for two cycles under the power fields that ST_APPLY
  // has just committed.
  localparam int unsigned FIT_LATENCY = 2;

  logic [MAX_MEMS-1:0] in_group;
  logic [MAX_MEMS-1:0] over_budget;
  logic [MAX_MEMS-1:0] fit_cand;
  logic [MAX_MEMS-1:0] fit;
  logic [MAX_MEMS-1:0] fit_reached;

  always_comb begin
    for (int unsigned mem = 0; mem < MAX_MEMS; mem++) begin
      in_group[mem] = MEMS_USED[mem] & (cfg_i.group[mem] == run_q.run_group);
      over_budget[mem] = BUDGET_W'(cfg_i.weight[mem]) > cfg_i.budget;
    end
    if (state_q == ST_START) begin
      fit_cand = in_group & ~over_budget;
    end else if (state_q == ST_REFIT) begin
      fit_cand = run_q.batch & in_group;
    end else begin
      fit_cand = run_q.todo & in_group & ~over_budget;
    end
  end

  ol_sched_fit u_fit (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .cand_i   (fit_cand),
      .weight_i (cfg_i.weight),
      .budget_i (cfg_i.budget),
      .single_i (run_q.run_opt.log),
      .fit_o    (fit),
      .reached_o(fit_reached)
  );

  // Batch results
  logic [MAX_MEMS-1:0] batch_idle;
  logic                march_live;

  assign batch_idle = resp_idle_i | ~run_q.batch;
  assign march_live = !run_q.march_ended && (state_q inside {ST_MARCH, ST_HOLD, ST_APPLY, ST_REFIT,
                                                         ST_RECALC, ST_DRAIN});

  // Run control
  logic abort_now;
  logic retention_due;
  logic bira_run;
  logic bira_due;

  assign abort_now = abort_i || run_q.abort_req;

  // A selected retention pass is not run a second time
  assign retention_due = run_q.run_opt.retention && !run_q.retention_pass && !run_q.aborting && !abort_now &&
      run_q.batch != '0 && run_q.march_run.alg != ALG_RETENTION;

  // MISR mode compares nothing, so the analysis would find every memory fault-free and clear its
  // repair. A run with both options therefore analyses nothing.
  assign bira_run = run_q.run_opt.bira && !run_q.run_opt.misr;
  assign bira_due = bira_run && !run_q.aborting && !abort_now && run_q.batch != '0;

  // Verdicts and BIRA bookkeeping
  logic [MAX_MEMS-1:0] verdict_clear;
  logic [MAX_MEMS-1:0] verdict_skip;
  logic [MAX_MEMS-1:0] verdict_cancel;
  logic [MAX_MEMS-1:0] verdict_abort;
  logic [MAX_MEMS-1:0] verdict_judge;
  logic [MAX_MEMS-1:0] verdict_reset_abort;
  logic                judge_fail;
  logic                analysis_done;

  ol_sched_results #(
      .NUM_MEMS(NUM_MEMS)
  ) u_results (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .clear_i          (verdict_clear),
      .skip_i           (verdict_skip),
      .cancel_i         (verdict_cancel),
      .abort_i          (verdict_abort),
      .judge_i          (verdict_judge),
      .reset_abort_i    (verdict_reset_abort),
      .infield_we_i     (infield_verdict_we_i),
      .infield_verdict_i(infield_verdict_i),
      .first_fail_i     (first_fail_i),
      .misr_match_i     (misr_match_i),
      .misr_check_i     (run_q.run_opt.misr & run_q.run_opt.misr_check),
      .verdict_o        (verdict_o),
      .judge_fail_o     (judge_fail),
      .bira_clear_i     (state_q == ST_START && bira_run),
      .group_i          (in_group),
      .batch_i          (run_q.batch),
      .analysis_done_i  (analysis_done),
      .load_done_i      (state_q == ST_LOAD && bira_load_done_i),
      .repairable_i     (bira_repairable_i),
      .overflow_i       (bira_overflow_i),
      .load_mask_o      (bira_load_mask_o),
      .bira_status_o    (bira_status_o)
  );

  always_comb begin
    state_d = state_q;
    run_d = run_q;
    run_d.march_ended = run_q.march_ended | march_done_i;
    pulse_d = '0;
    verdict_clear = '0;
    verdict_skip = '0;
    verdict_cancel = '0;
    verdict_abort = '0;
    verdict_judge = '0;
    verdict_reset_abort = '0;
    analysis_done = 1'b0;

    take_prod = 1'b0;
    take_infield = 1'b0;

    // An abort before the start only clears the requests
    if (abort_i && !(state_q inside {ST_IDLE, ST_BOOT})) begin
      run_d.abort_req = 1'b1;
    end

    // Claimed collars left over from a controller reset become dirty
    if (resync_last) begin
      pulse_d.finish = mode_claimed;
    end

    unique case (state_q)
      ST_IDLE: begin
        if (ready && !march_busy_i && !boot_busy_i) begin
          if (need_boot) begin
            state_d = ST_BOOT;
          end else if (!image_valid_i || svc_pending_i) begin
            state_d = ST_IDLE;
          end else if (pend_prod && !abort_i && !bira_busy_i) begin
            state_d = ST_START;
            take_prod = 1'b1;
            run_d.run_group = pend_group;
            run_d.run_opt = pend_opt;
          end else if (pend_infield && !abort_i) begin
            state_d = ST_INFIELD;
            take_infield = 1'b1;
            pulse_d.infield_start = 1'b1;
            run_d.run_fail = 1'b0;
          end
        end
      end

      // The walk takes the configuration that the idle state has just applied
      ST_INFIELD: begin
        if (infield_done_i) begin
          run_d.run_fail = infield_fail_i;
          state_d = ST_IDLE;
        end
      end

      ST_BOOT: begin
        if (boot_done_i || !mem_rst_ni) begin
          state_d = ST_IDLE;
        end
      end

      // Run start boundary: the algorithm and run fields commit in this cycle
      ST_START: begin
        verdict_clear = in_group;
        run_d.todo = in_group;
        run_d.run_fail = 1'b0;
        run_d.aborting = 1'b0;
        state_d = ST_FIT;
      end

      ST_FIT: begin
        state_d = ST_FORM;
      end

      // A repair window of a memory in service runs here, before the next claim
      ST_FORM: begin
        if (abort_now) begin
          state_d = ST_IDLE;
        end else if (!svc_pending_i) begin
          verdict_skip = run_q.todo & in_group & over_budget & fit_reached;
          run_d.todo = run_q.todo & ~verdict_skip;
          if (fit == '0) begin
            state_d = ST_IDLE;
          end else begin
            run_d.todo = run_d.todo & ~fit;
            run_d.batch = fit;
            run_d.run_mask = fit;
            pulse_d.claim = fit;
            if (run_q.run_opt.bira) begin
              run_d.bypass = run_q.bypass | fit;
            end
            state_d = ST_CLAIM;
          end
        end
      end

      // One cycle. The finish of an abort follows the claim through the same stages.
      ST_CLAIM: begin
        if (abort_now) begin
          verdict_abort = run_q.batch;
          pulse_d.finish = run_q.batch;
          run_d.batch = '0;
          run_d.run_mask = '0;
          state_d = ST_IDLE;
        end else begin
          pulse_d.march_start = 1'b1;
          run_d.march_run.mask = run_q.batch;
          run_d.march_run.last_index = last_index(run_q.batch);
          run_d.march_run.base_index = '0;
          run_d.march_run.alg = cfg_i.alg;
          run_d.march_run.background = cfg_i.background;
          run_d.march_run.either_down = cfg_i.either_down;
          run_d.march_run.addr_mode = cfg_i.addr_mode;
          run_d.march_run.misr = run_q.run_opt.misr;
          run_d.march_run.log = run_q.run_opt.log;
          run_d.march_mask = run_q.batch;
          run_d.march_ended = 1'b0;
          run_d.retention_pass = 1'b0;
          state_d = ST_MARCH;
        end
      end

      // The hold is released one cycle after a mask write, while at_boundary is still high
      ST_MARCH: begin
        run_d.hold = 1'b0;
        if (abort_now) begin
          pulse_d.march_abort = !run_q.march_ended;
          run_d.aborting = 1'b1;
          state_d = ST_DRAIN;
        end else if (run_q.march_ended) begin
          state_d = ST_DRAIN;
        end else if (pending_i.power) begin
          run_d.hold  = 1'b1;
          state_d = ST_HOLD;
        end
      end

      ST_HOLD: begin
        if (abort_now) begin
          pulse_d.march_abort = !run_q.march_ended;
          run_d.aborting = 1'b1;
          run_d.hold = 1'b0;
          state_d = ST_DRAIN;
        end else if (run_q.march_ended) begin
          run_d.hold = 1'b0;
          state_d = ST_DRAIN;
        end else if (march_at_boundary_i) begin
          state_d = ST_APPLY;
        end
      end

      // Power boundary: budget, weights and groups commit in this cycle
      ST_APPLY: begin
        state_d = ST_REFIT;
      end

      ST_REFIT: begin
        pulse_d.delay = pulse_q.delay + 1'b1;
        if (pulse_q.delay == DELAY_W'(FIT_LATENCY - 1)) begin
          state_d = ST_RECALC;
        end
      end

      ST_RECALC: begin
        verdict_cancel = run_q.batch & ~fit;
        pulse_d.finish = run_q.batch & ~fit;
        run_d.batch = fit;
        run_d.march_mask = fit;
        pulse_d.mask_we = 1'b1;
        if (fit == '0) begin
          pulse_d.march_abort = 1'b1;
          state_d = ST_DRAIN;
        end else begin
          state_d = ST_MARCH;
        end
      end

      ST_DRAIN: begin
        run_d.hold = 1'b0;
        if (abort_now) begin
          run_d.aborting = 1'b1;
        end
        if (run_q.march_ended && batch_idle == '1) begin
          pulse_d.delay = pulse_q.delay + 1'b1;
          if (pulse_q.delay == DELAY_W'(VERDICT_DELAY - 1)) begin
            if (retention_due) begin
              state_d = ST_RETAIN;
            end else if (bira_due) begin
              pulse_d.bira_analyze = 1'b1;
              state_d = ST_ANALYZE;
            end else begin
              state_d = ST_VERDICT;
            end
          end
        end
      end

      // Retention pass on the same batch and claim. The engine clears its count of compared
      // reads in flight at every start, so we come here only once the comparators are idle.
      ST_RETAIN: begin
        if (abort_now) begin
          run_d.aborting = 1'b1;
          state_d = ST_VERDICT;
        end else begin
          pulse_d.march_start = 1'b1;
          run_d.march_run.mask = run_q.batch;
          run_d.march_run.last_index = last_index(run_q.batch);
          run_d.march_run.alg = ALG_RETENTION;
          run_d.march_mask = run_q.batch;
          run_d.march_ended = 1'b0;
          run_d.retention_pass = 1'b1;
          state_d = ST_MARCH;
        end
      end

      // The search always runs to its end, and an abort meanwhile drops its result
      ST_ANALYZE: begin
        if (bira_done_i) begin
          if (abort_now) begin
            run_d.aborting = 1'b1;
            state_d = ST_VERDICT;
          end else begin
            analysis_done = 1'b1;
            pulse_d.repair_event = (run_q.batch & ~bira_repairable_i) != '0;
            state_d = (run_q.batch & bira_repairable_i) != '0 ? ST_LOAD : ST_VERDICT;
          end
        end
      end

      // A requested load always completes, so an abort here only changes the verdicts
      ST_LOAD: begin
        if (abort_now) begin
          run_d.aborting = 1'b1;
        end
        if (bira_load_done_i) begin
          state_d = ST_VERDICT;
        end
      end

      ST_VERDICT: begin
        if (run_q.aborting) begin
          verdict_abort = run_q.batch;
        end else begin
          verdict_judge = run_q.batch;
          run_d.run_fail = run_q.run_fail | judge_fail;
        end
        pulse_d.finish = run_q.batch;
        run_d.batch = '0;
        run_d.run_mask = '0;
        run_d.retention_pass = 1'b0;
        state_d = run_q.aborting ? ST_IDLE : ST_FORM;
      end

      default: begin
        state_d = ST_IDLE;
      end
    endcase

    // Collar reset during a production run: the queues are gone, so end the run at once
    if (!mem_rst_ni && !(state_q inside {ST_IDLE, ST_BOOT})) begin
      verdict_reset_abort = run_q.batch;
      pulse_d.march_abort = march_live;
      pulse_d.finish = '0;
      pulse_d.claim = '0;
      pulse_d.march_start = 1'b0;
      pulse_d.mask_we = 1'b0;
      run_d.hold = 1'b0;
      run_d.batch = '0;
      run_d.run_mask = '0;
      state_d = ST_IDLE;
    end

    // A finished memory gets its repair back at once, since software may release it mid-run
    run_d.bypass = run_d.bypass & ~pulse_d.finish;

    // Run end
    if (state_q != ST_IDLE && state_q != ST_BOOT && state_d == ST_IDLE) begin
      pulse_d.done_event = 1'b1;
      pulse_d.fail_event = run_d.run_fail;
      run_d.todo = '0;
      run_d.bypass = '0;
      run_d.abort_req = 1'b0;
      run_d.aborting = 1'b0;
      run_d.retention_pass = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= ST_IDLE;
      run_q <= '0;
      pulse_q <= '0;
    end else begin
      state_q <= state_d;
      run_q <= run_d;
      pulse_q <= pulse_d;
    end
  end

  // Outputs
  always_comb begin
    if (state_q == ST_IDLE || state_q == ST_BOOT) begin
      // A repair window counts under the budget, so a power commit waits for its end
      apply_o = '1;
      apply_o.power = !svc_pending_i;
    end else begin
      apply_o = '0;
      apply_o.alg = state_q == ST_START;
      apply_o.run = state_q == ST_START;
      apply_o.power = state_q == ST_APPLY;
    end
  end

  always_comb begin
    unique case (state_q)
      ST_IDLE: run_type_o = RUN_NONE;
      ST_BOOT: run_type_o = RUN_BOOT;
      ST_INFIELD: run_type_o = RUN_INFIELD;
      default: run_type_o = RUN_PROD;
    endcase
  end

  assign run_active_o = state_q != ST_IDLE;
  assign run_pending_o = {pend_infield, pend_prod, boot_want};
  assign boot_req_o = state_q == ST_BOOT;
  assign svc_grant_o = (state_q == ST_IDLE && ready && !march_busy_i && !boot_busy_i && !need_boot &&
                        image_valid_i) || (state_q == ST_FORM && !abort_now);
  // The retention pass is no new run start, so the first-fail records, the signatures and the
  // fail FIFO carry over from the batch's first pass.
  assign run_start_o = pulse_q.march_start && !run_q.retention_pass;

  // Run-wide records clear once per run, not per batch
  assign run_begin_o = state_q == ST_START;
  assign fifo_clear_o = (state_q == ST_START) && run_q.run_opt.log;
  assign run_mask_o = run_q.run_mask;
  assign march_start_o = pulse_q.march_start;
  assign march_run_o = run_q.march_run;
  assign march_abort_o = pulse_q.march_abort;
  assign march_hold_o = run_q.hold;
  assign march_mask_we_o = pulse_q.mask_we;
  assign march_mask_o = run_q.march_mask;
  assign done_event_o = pulse_q.done_event;
  assign fail_event_o = pulse_q.fail_event;
  assign repair_event_o = pulse_q.repair_event;
  assign infield_start_o = pulse_q.infield_start;
  assign infield_abort_o = (state_q == ST_INFIELD) && abort_now;

  // The analysis follows the batch starts of BIRA runs only, so its results and our status
  // describe the last BIRA run of each memory.
  assign bira_start_o = run_start_o && bira_run;
  assign bira_analyze_o = pulse_q.bira_analyze;
  assign bira_load_o = state_q == ST_LOAD;


  // Fields this unit does not use
  logic unused_inputs;
  assign unused_inputs = ^{pending_i.alg, pending_i.run, pending_i.window, cfg_i.infield_group,
                           cfg_i.soft_repair, cfg_i.retention_delay, first_fail_i,
                           collar_stat_i, march_credits_home_i};

  // Assertions
  function automatic int unsigned weight_sum(input logic [MAX_MEMS-1:0] mask,
                                             input logic [MAX_MEMS-1:0][WEIGHT_W-1:0] weight);
    int unsigned sum;
    sum = 0;
    for (int unsigned mem = 0; mem < MAX_MEMS; mem++) begin
      if (mask[mem]) begin
        sum += int'(weight[mem]);
      end
    end
    return sum;
  endfunction

  logic [MAX_MEMS-1:0] claim_vec;

  // Candidates and fit inputs of the state that takes the registered fit
  logic [MAX_MEMS-1:0] fit_cand_now;
  logic [BUDGET_W+MAX_MEMS*WEIGHT_W:0] fit_power;

  assign fit_cand_now = (state_q == ST_RECALC) ? run_q.batch & in_group :
      run_q.todo & in_group & ~over_budget;
  assign fit_power = {cfg_i.budget, cfg_i.weight, run_q.run_opt.log};

  always_comb begin
    for (int unsigned mem = 0; mem < MAX_MEMS; mem++) begin
      claim_vec[mem] = collar_ctrl_o[mem].claim;
    end
  end

  // A collar reset leaves credits out until the resynchronization reloads them, so the budget
  // is checked once the collars are back and idle.
  `OL_ASSERT(a_budget, !ready || !mem_rst_ni || weight_sum(inflight_i & MEMS_USED, cfg_i.weight
             ) <= int'(cfg_i.budget), clk_i, rst_ni)
  `OL_ASSERT(a_claim_in_run, claim_vec != '0 |-> run_type_o == RUN_PROD, clk_i, rst_ni)
  `OL_ASSERT(a_claim_one_cycle, state_q == ST_CLAIM |=> state_q != ST_CLAIM, clk_i, rst_ni)
  `OL_ASSERT(a_start_after_claim, march_start_o && !run_q.retention_pass |->
             $past(state_q == ST_CLAIM, 1), clk_i, rst_ni)
  `OL_ASSERT(a_start_ready, march_start_o |-> !march_busy_i && !boot_busy_i && !resync_o, clk_i,
             rst_ni)
  `OL_ASSERT(a_one_run, !(boot_busy_i && march_busy_i), clk_i, rst_ni)
  `OL_ASSERT(a_boot_alone, boot_req_o |-> !march_busy_i, clk_i, rst_ni)
  `OL_ASSERT(a_mask_within_run, (run_mask_o & ~MEMS_USED) == '0 && (run_q.batch & ~run_mask_o) == '0,
             clk_i, rst_ni)
  `OL_ASSERT(a_mask_we_boundary, march_mask_we_o |-> march_at_boundary_i && march_credits_home_i,
             clk_i, rst_ni)
  `OL_ASSERT(a_mask_we_shrinks, march_mask_we_o |-> (march_mask_o & ~march_run_o.mask) == '0,
             clk_i, rst_ni)
  `OL_ASSERT(a_fit_cand, state_q inside {ST_FORM, ST_RECALC} |->
             $past(fit_cand, FIT_LATENCY) == fit_cand_now, clk_i, rst_ni)
  `OL_ASSERT(a_fit_power, state_q inside {ST_FORM, ST_RECALC} |->
             $stable(fit_power) && $past(fit_power, FIT_LATENCY) == fit_power, clk_i, rst_ni)
  `OL_ASSERT(a_hold_in_batch, march_hold_o |-> run_type_o == RUN_PROD, clk_i, rst_ni)
  `OL_ASSERT(a_apply_idle, !run_active_o && !svc_pending_i |-> apply_o == '1, clk_i, rst_ni)
  `OL_ASSERT(a_done_ends_run, done_event_o |-> !run_active_o, clk_i, rst_ni)
  `OL_ASSERT(a_fail_with_done, fail_event_o |-> done_event_o, clk_i, rst_ni)
  `OL_ASSERT(a_run_after_image, march_start_o |-> image_valid_i, clk_i, rst_ni)
  `OL_ASSERT_KNOWN(a_known_state, state_q, clk_i, rst_ni)
  `OL_ASSERT_KNOWN(a_known_march, {march_start_o, march_abort_o, march_hold_o, march_mask_we_o},
                   clk_i, rst_ni)
  `OL_ASSERT(a_retention_opt, run_q.retention_pass |-> run_q.run_opt.retention, clk_i, rst_ni)
  `OL_ASSERT(a_retention_alg,
             march_start_o && run_q.retention_pass |-> march_run_o.alg == ALG_RETENTION, clk_i, rst_ni)
  `OL_ASSERT(a_retention_batch,
             march_start_o && run_q.retention_pass |-> march_run_o.mask == run_q.batch && !run_start_o,
             clk_i, rst_ni)

  // BIRA handshakes
  logic compares_idle;

  assign compares_idle = run_q.march_ended && (resp_idle_i | ~run_q.run_mask) == '1;

  `OL_ASSERT(a_bira_start_opt, bira_start_o |-> run_q.run_opt.bira, clk_i, rst_ni)
  `OL_ASSERT(a_bira_analyze_idle, bira_analyze_o |-> bira_run && compares_idle && !bira_busy_i,
             clk_i, rst_ni)
  `OL_ASSERT(a_bira_wait_done,
             state_q == ST_ANALYZE && !bira_analyze_o |-> bira_busy_i || bira_done_i, clk_i, rst_ni)
  `OL_ASSERT(a_bira_load_batch,
             bira_load_o |-> bira_load_mask_o != '0 && (bira_load_mask_o & ~run_q.batch) == '0, clk_i,
             rst_ni)
  `OL_ASSERT(a_bira_load_repairable, bira_load_o |-> (bira_load_mask_o & ~bira_repairable_i) == '0,
             clk_i, rst_ni)
  `OL_ASSERT(a_bira_load_after_search, $rose(bira_load_o) |-> $past(bira_done_i), clk_i, rst_ni)
  `OL_ASSERT(a_bira_load_held, bira_load_o && !bira_load_done_i && mem_rst_ni |=> bira_load_o,
             clk_i, rst_ni)
  `OL_ASSERT(a_bira_load_one, bira_load_done_i |-> bira_load_o, clk_i, rst_ni)
  `OL_COVER(c_power_recalc, state_q == ST_RECALC && fit != run_q.batch, clk_i, rst_ni)
  `OL_COVER(c_abort_march, march_abort_o, clk_i, rst_ni)
  `OL_COVER(c_retention_pass, march_start_o && run_q.retention_pass, clk_i, rst_ni)
  `OL_COVER(c_bira_load, bira_load_o && bira_load_done_i, clk_i, rst_ni)
  `OL_COVER(c_bira_abort_search, state_q == ST_ANALYZE && bira_done_i && abort_now, clk_i, rst_ni)
  `OL_COVER(c_bira_unrepairable, repair_event_o, clk_i, rst_ni)

endmodule
