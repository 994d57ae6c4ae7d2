// Scheduler: keeps the run requests, picks boot, production or in-field in that order, and steps
// a production run through its batches. A batch is the group's untested memories in index order
// within the power budget. We claim their collars, start the March engine once all are owned, and
// turn the compare results into verdicts when the engine and the comparators are done. With the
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

  typedef enum logic [3:0] {
    ST_IDLE,
    ST_BOOT,
    ST_START,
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
  state_e state_d, state_q;
  logic [GROUP_W-1:0] run_group_d, run_group_q;
  run_opt_t run_opt_d, run_opt_q;
  logic run_fail_d, run_fail_q;
  logic abort_req_d, abort_req_q;
  logic aborting_d, aborting_q;
  logic march_ended_d, march_ended_q;
  logic retention_pass_d, retention_pass_q;
  logic [DELAY_W-1:0] delay_d, delay_q;
  logic [MAX_MEMS-1:0] todo_d, todo_q;
  logic [MAX_MEMS-1:0] batch_d, batch_q;
  logic [MAX_MEMS-1:0] bypass_d, bypass_q;
  logic [MAX_MEMS-1:0] run_mask_d, run_mask_q;
  verdict_e [MAX_MEMS-1:0] verdict_d, verdict_q;
  logic [MAX_MEMS-1:0] claim_d, claim_q;
  logic [MAX_MEMS-1:0] finish_d, finish_q;
  march_run_t march_run_d, march_run_q;
  logic march_start_d, march_start_q;
  logic march_abort_d, march_abort_q;
  logic hold_d, hold_q;
  logic mask_we_d, mask_we_q;
  logic [MAX_MEMS-1:0] march_mask_d, march_mask_q;
  logic done_event_d, done_event_q;
  logic fail_event_d, fail_event_q;
  logic repair_event_d, repair_event_q;
  logic bira_analyze_d, bira_analyze_q;
  logic [MAX_MEMS-1:0] bira_mask_d, bira_mask_q;
  logic [MAX_MEMS-1:0] bira_analysed_d, bira_analysed_q;
  logic [MAX_MEMS-1:0] bira_overflow_d, bira_overflow_q;
  logic infield_start_d, infield_start_q;

  // Run requests
  logic               pend_prod_q;
  logic               pend_infield_q;
  logic [GROUP_W-1:0] pend_group_q;
  run_opt_t           pend_opt_q;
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
      .pend_prod_o   (pend_prod_q),
      .pend_infield_o(pend_infield_q),
      .pend_group_o  (pend_group_q),
      .pend_opt_o    (pend_opt_q),
      .infield_log_o (infield_log_o),
      .cmd_refused_o (cmd_refused_o)
  );

  // Collar status, resynchronization and collar controls
  logic [MAX_MEMS-1:0] mode_claimed;
  logic [MAX_MEMS-1:0] owned;
  logic                resync_last;
  logic                ready;
  logic                need_boot;
  logic                boot_want;

  ol_sched_collars #(
      .NUM_MEMS(NUM_MEMS)
  ) u_collars (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .mem_rst_ni    (mem_rst_ni),
      .collar_stat_i (collar_stat_i),
      .collar_ctrl_o (collar_ctrl_o),
      .claim_i       (claim_q),
      .claim_next_i  (claim_d),
      .finish_i      (finish_q),
      .bypass_i      (bypass_q),
      .batch_i       (batch_q),
      .release_i     (release_i),
      .infield_mem_i (infield_mem_i),
      .mode_claimed_o(mode_claimed),
      .owned_o       (owned),
      .refused_o     (func_refused_o),
      .resync_o      (resync_o),
      .resync_last_o (resync_last),
      .ready_o       (ready),
      .need_boot_o   (need_boot),
      .boot_want_o   (boot_want),
      .mem_state_o   (mem_state_o)
  );

  // Batch fit
  // The fit is registered, so each state that uses it is preceded by one that offers the same
  // candidates. ST_START offers the whole group, which todo_q holds from ST_FORM on, and
  // ST_REFIT offers the batch under the power fields that ST_APPLY has just committed.
  logic [MAX_MEMS-1:0] in_group;
  logic [MAX_MEMS-1:0] over_budget;
  logic [MAX_MEMS-1:0] fit_cand;
  logic [MAX_MEMS-1:0] fit;
  logic [MAX_MEMS-1:0] fit_reached;

  always_comb begin
    for (int unsigned mem = 0; mem < MAX_MEMS; mem++) begin
      in_group[mem] = MEMS_USED[mem] & (cfg_i.group[mem] == run_group_q);
      over_budget[mem] = BUDGET_W'(cfg_i.weight[mem]) > cfg_i.budget;
    end
    if (state_q == ST_START) begin
      fit_cand = in_group & ~over_budget;
    end else if (state_q == ST_REFIT) begin
      fit_cand = batch_q & in_group;
    end else begin
      fit_cand = todo_q & in_group & ~over_budget;
    end
  end

  ol_sched_fit u_fit (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .cand_i   (fit_cand),
      .weight_i (cfg_i.weight),
      .budget_i (cfg_i.budget),
      .single_i (run_opt_q.log),
      .fit_o    (fit),
      .reached_o(fit_reached)
  );

  // Batch results
  logic [MAX_MEMS-1:0] batch_fail;
  logic [MAX_MEMS-1:0] batch_idle;
  logic                march_live;

  always_comb begin
    for (int unsigned mem = 0; mem < MAX_MEMS; mem++) begin
      batch_fail[mem] = first_fail_i[mem].valid |
          (run_opt_q.misr & run_opt_q.misr_check & ~misr_match_i[mem]);
    end
  end

  assign batch_idle = resp_idle_i | ~batch_q;
  assign march_live = !march_ended_q && (state_q inside {ST_MARCH, ST_HOLD, ST_APPLY, ST_REFIT,
                                                         ST_RECALC, ST_DRAIN});

  // Run control
  logic abort_now;
  logic retention_due;
  logic bira_run;
  logic bira_due;

  assign abort_now = abort_i || abort_req_q;

  // A selected retention pass is not run a second time
  assign retention_due = run_opt_q.retention && !retention_pass_q && !aborting_q && !abort_now &&
      batch_q != '0 && march_run_q.alg != ALG_RETENTION;

  // MISR mode compares nothing, so the analysis would find every memory fault-free and clear its
  // repair. A run with both options therefore analyses nothing.
  assign bira_run = run_opt_q.bira && !run_opt_q.misr;
  assign bira_due = bira_run && !aborting_q && !abort_now && batch_q != '0;

  always_comb begin
    state_d = state_q;
    run_group_d = run_group_q;
    run_opt_d = run_opt_q;
    run_fail_d = run_fail_q;
    abort_req_d = abort_req_q;
    aborting_d = aborting_q;
    march_ended_d = march_ended_q | march_done_i;
    retention_pass_d = retention_pass_q;
    delay_d = '0;
    todo_d = todo_q;
    batch_d = batch_q;
    bypass_d = bypass_q;
    run_mask_d = run_mask_q;
    verdict_d = verdict_q;
    claim_d = '0;
    finish_d = '0;
    march_run_d = march_run_q;
    march_start_d = 1'b0;
    march_abort_d = 1'b0;
    hold_d = hold_q;
    mask_we_d = 1'b0;
    march_mask_d = march_mask_q;
    done_event_d = 1'b0;
    fail_event_d = 1'b0;
    repair_event_d = 1'b0;
    bira_analyze_d = 1'b0;
    bira_mask_d = bira_mask_q;
    bira_analysed_d = bira_analysed_q;
    bira_overflow_d = bira_overflow_q;
    infield_start_d = 1'b0;

    take_prod = 1'b0;
    take_infield = 1'b0;

    // An abort before the start only clears the requests
    if (abort_i && !(state_q inside {ST_IDLE, ST_BOOT})) begin
      abort_req_d = 1'b1;
    end

    // Claimed collars left over from a controller reset become dirty
    if (resync_last) begin
      finish_d = mode_claimed;
    end

    unique case (state_q)
      ST_IDLE: begin
        if (ready && !march_busy_i && !boot_busy_i) begin
          if (need_boot) begin
            state_d = ST_BOOT;
          end else if (!image_valid_i || svc_pending_i) begin
            state_d = ST_IDLE;
          end else if (pend_prod_q && !abort_i && !bira_busy_i) begin
            state_d = ST_START;
            take_prod = 1'b1;
            run_group_d = pend_group_q;
            run_opt_d = pend_opt_q;
          end else if (pend_infield_q && !abort_i) begin
            state_d = ST_INFIELD;
            take_infield = 1'b1;
            infield_start_d = 1'b1;
            run_fail_d = 1'b0;
          end
        end
      end

      // The walk takes the configuration that the idle state has just applied
      ST_INFIELD: begin
        if (infield_done_i) begin
          run_fail_d = infield_fail_i;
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
        for (int unsigned mem = 0; mem < MAX_MEMS; mem++) begin
          if (in_group[mem]) begin
            verdict_d[mem] = VERDICT_NONE;
          end
        end
        if (bira_run) begin
          bira_analysed_d = bira_analysed_q & ~in_group;
        end
        todo_d = in_group;
        run_fail_d = 1'b0;
        aborting_d = 1'b0;
        state_d = ST_FORM;
      end

      // A repair window of a memory in service runs here, before the next claim
      ST_FORM: begin
        if (abort_now) begin
          state_d = ST_IDLE;
        end else if (!svc_pending_i) begin
          for (int unsigned mem = 0; mem < MAX_MEMS; mem++) begin
            if (todo_q[mem] && in_group[mem] && over_budget[mem] && fit_reached[mem]) begin
              verdict_d[mem] = VERDICT_SKIPPED;
              todo_d[mem] = 1'b0;
            end
          end
          if (fit == '0) begin
            state_d = ST_IDLE;
          end else begin
            todo_d = todo_d & ~fit;
            batch_d = fit;
            run_mask_d = fit;
            claim_d = fit;
            if (run_opt_q.bira) begin
              bypass_d = bypass_q | fit;
            end
            state_d = ST_CLAIM;
          end
        end
      end

      ST_CLAIM: begin
        if (abort_now) begin
          // Finish only once every claim has taken effect
          if ((batch_q & ~mode_claimed) == '0) begin
            for (int unsigned mem = 0; mem < MAX_MEMS; mem++) begin
              if (batch_q[mem]) begin
                verdict_d[mem] = VERDICT_ABORTED;
              end
            end
            finish_d = batch_q;
            batch_d = '0;
            run_mask_d = '0;
            state_d = ST_IDLE;
          end
        end else if ((batch_q & ~owned) == '0) begin
          march_start_d = 1'b1;
          march_run_d.mask = batch_q;
          march_run_d.last_index = last_index(batch_q);
          march_run_d.base_index = '0;
          march_run_d.alg = cfg_i.alg;
          march_run_d.background = cfg_i.background;
          march_run_d.either_down = cfg_i.either_down;
          march_run_d.addr_mode = cfg_i.addr_mode;
          march_run_d.misr = run_opt_q.misr;
          march_run_d.log = run_opt_q.log;
          march_mask_d = batch_q;
          march_ended_d = 1'b0;
          retention_pass_d = 1'b0;
          state_d = ST_MARCH;
        end
      end

      // The hold is released one cycle after a mask write, while at_boundary is still high
      ST_MARCH: begin
        hold_d = 1'b0;
        if (abort_now) begin
          march_abort_d = !march_ended_q;
          aborting_d = 1'b1;
          state_d = ST_DRAIN;
        end else if (march_ended_q) begin
          state_d = ST_DRAIN;
        end else if (pending_i.power) begin
          hold_d  = 1'b1;
          state_d = ST_HOLD;
        end
      end

      ST_HOLD: begin
        if (abort_now) begin
          march_abort_d = !march_ended_q;
          aborting_d = 1'b1;
          hold_d = 1'b0;
          state_d = ST_DRAIN;
        end else if (march_ended_q) begin
          hold_d  = 1'b0;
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
        state_d = ST_RECALC;
      end

      ST_RECALC: begin
        for (int unsigned mem = 0; mem < MAX_MEMS; mem++) begin
          if (batch_q[mem] && !fit[mem]) begin
            verdict_d[mem] = VERDICT_CANCELLED;
          end
        end
        finish_d = batch_q & ~fit;
        batch_d = fit;
        march_mask_d = fit;
        mask_we_d = 1'b1;
        if (fit == '0) begin
          march_abort_d = 1'b1;
          state_d = ST_DRAIN;
        end else begin
          state_d = ST_MARCH;
        end
      end

      ST_DRAIN: begin
        hold_d = 1'b0;
        if (abort_now) begin
          aborting_d = 1'b1;
        end
        if (march_ended_q && batch_idle == '1) begin
          delay_d = delay_q + 1'b1;
          if (delay_q == DELAY_W'(VERDICT_DELAY - 1)) begin
            if (retention_due) begin
              state_d = ST_RETAIN;
            end else if (bira_due) begin
              bira_analyze_d = 1'b1;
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
          aborting_d = 1'b1;
          state_d = ST_VERDICT;
        end else begin
          march_start_d = 1'b1;
          march_run_d.mask = batch_q;
          march_run_d.last_index = last_index(batch_q);
          march_run_d.alg = ALG_RETENTION;
          march_mask_d = batch_q;
          march_ended_d = 1'b0;
          retention_pass_d = 1'b1;
          state_d = ST_MARCH;
        end
      end

      // The search always runs to its end, and an abort meanwhile drops its result
      ST_ANALYZE: begin
        if (bira_done_i) begin
          if (abort_now) begin
            aborting_d = 1'b1;
            state_d = ST_VERDICT;
          end else begin
            bira_mask_d = batch_q & bira_repairable_i;
            bira_overflow_d = (bira_overflow_q & ~batch_q) | (bira_overflow_i & batch_q);
            repair_event_d = (batch_q & ~bira_repairable_i) != '0;
            if (bira_mask_d != '0) begin
              state_d = ST_LOAD;
            end else begin
              bira_analysed_d = bira_analysed_q | batch_q;
              state_d = ST_VERDICT;
            end
          end
        end
      end

      // A requested load always completes, so an abort here only changes the verdicts
      ST_LOAD: begin
        if (abort_now) begin
          aborting_d = 1'b1;
        end
        if (bira_load_done_i) begin
          bira_analysed_d = bira_analysed_q | batch_q;
          state_d = ST_VERDICT;
        end
      end

      ST_VERDICT: begin
        for (int unsigned mem = 0; mem < MAX_MEMS; mem++) begin
          if (batch_q[mem]) begin
            if (aborting_q) begin
              verdict_d[mem] = VERDICT_ABORTED;
            end else if (batch_fail[mem]) begin
              verdict_d[mem] = VERDICT_FAIL;
              run_fail_d = 1'b1;
            end else begin
              verdict_d[mem] = VERDICT_PASS;
            end
          end
        end
        finish_d = batch_q;
        batch_d = '0;
        run_mask_d = '0;
        retention_pass_d = 1'b0;
        state_d = aborting_q ? ST_IDLE : ST_FORM;
      end

      default: begin
        state_d = ST_IDLE;
      end
    endcase

    // In-field verdicts
    for (int unsigned mem = 0; mem < MAX_MEMS; mem++) begin
      if (infield_verdict_we_i[mem]) begin
        verdict_d[mem] = infield_verdict_i;
      end
    end

    // Collar reset during a production run: the queues are gone, so end the run at once
    if (!mem_rst_ni && !(state_q inside {ST_IDLE, ST_BOOT})) begin
      for (int unsigned mem = 0; mem < MAX_MEMS; mem++) begin
        if (batch_q[mem]) begin
          verdict_d[mem] = VERDICT_ABORTED;
        end
      end
      march_abort_d = march_live;
      finish_d = '0;
      claim_d = '0;
      march_start_d = 1'b0;
      mask_we_d = 1'b0;
      hold_d = 1'b0;
      batch_d = '0;
      run_mask_d = '0;
      state_d = ST_IDLE;
    end

    // A finished memory gets its repair back at once, since software may release it mid-run
    bypass_d = bypass_d & ~finish_d;

    // Run end
    if (state_q != ST_IDLE && state_q != ST_BOOT && state_d == ST_IDLE) begin
      done_event_d = 1'b1;
      fail_event_d = run_fail_d;
      todo_d = '0;
      bypass_d = '0;
      abort_req_d = 1'b0;
      aborting_d = 1'b0;
      retention_pass_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= ST_IDLE;
      run_group_q <= '0;
      run_opt_q <= '0;
      run_fail_q <= 1'b0;
      abort_req_q <= 1'b0;
      aborting_q <= 1'b0;
      march_ended_q <= 1'b0;
      retention_pass_q <= 1'b0;
      delay_q <= '0;
      todo_q <= '0;
      batch_q <= '0;
      bypass_q <= '0;
      run_mask_q <= '0;
      verdict_q <= {MAX_MEMS{VERDICT_NONE}};
      claim_q <= '0;
      finish_q <= '0;
      march_run_q <= '0;
      march_start_q <= 1'b0;
      march_abort_q <= 1'b0;
      hold_q <= 1'b0;
      mask_we_q <= 1'b0;
      march_mask_q <= '0;
      done_event_q <= 1'b0;
      fail_event_q <= 1'b0;
      repair_event_q <= 1'b0;
      bira_analyze_q <= 1'b0;
      bira_mask_q <= '0;
      bira_analysed_q <= '0;
      bira_overflow_q <= '0;
      infield_start_q <= 1'b0;
    end else begin
      state_q <= state_d;
      run_group_q <= run_group_d;
      run_opt_q <= run_opt_d;
      run_fail_q <= run_fail_d;
      abort_req_q <= abort_req_d;
      aborting_q <= aborting_d;
      march_ended_q <= march_ended_d;
      retention_pass_q <= retention_pass_d;
      delay_q <= delay_d;
      todo_q <= todo_d;
      batch_q <= batch_d;
      bypass_q <= bypass_d;
      run_mask_q <= run_mask_d;
      verdict_q <= verdict_d;
      claim_q <= claim_d;
      finish_q <= finish_d;
      march_run_q <= march_run_d;
      march_start_q <= march_start_d;
      march_abort_q <= march_abort_d;
      hold_q <= hold_d;
      mask_we_q <= mask_we_d;
      march_mask_q <= march_mask_d;
      done_event_q <= done_event_d;
      fail_event_q <= fail_event_d;
      repair_event_q <= repair_event_d;
      bira_analyze_q <= bira_analyze_d;
      bira_mask_q <= bira_mask_d;
      bira_analysed_q <= bira_analysed_d;
      bira_overflow_q <= bira_overflow_d;
      infield_start_q <= infield_start_d;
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
  assign run_pending_o = {pend_infield_q, pend_prod_q, boot_want};
  assign verdict_o = verdict_q;
  assign boot_req_o = state_q == ST_BOOT;
  assign svc_grant_o = (state_q == ST_IDLE && ready && !march_busy_i && !boot_busy_i && !need_boot &&
                        image_valid_i) || (state_q == ST_FORM && !abort_now);
  // The retention pass is no new run start, so the first-fail records, the signatures and the
  // fail FIFO carry over from the batch's first pass.
  assign run_start_o = march_start_q && !retention_pass_q;

  // Run-wide records clear once per run, not per batch
  assign run_begin_o = state_q == ST_START;
  assign fifo_clear_o = (state_q == ST_START) && run_opt_q.log;
  assign run_mask_o = run_mask_q;
  assign march_start_o = march_start_q;
  assign march_run_o = march_run_q;
  assign march_abort_o = march_abort_q;
  assign march_hold_o = hold_q;
  assign march_mask_we_o = mask_we_q;
  assign march_mask_o = march_mask_q;
  assign done_event_o = done_event_q;
  assign fail_event_o = fail_event_q;
  assign repair_event_o = repair_event_q;
  assign infield_start_o = infield_start_q;
  assign infield_abort_o = (state_q == ST_INFIELD) && abort_now;

  // The analysis follows the batch starts of BIRA runs only, so its results and our status
  // describe the last BIRA run of each memory.
  assign bira_start_o = run_start_o && bira_run;
  assign bira_analyze_o = bira_analyze_q;
  assign bira_load_o = state_q == ST_LOAD;
  assign bira_load_mask_o = bira_mask_q;

  always_comb begin
    for (int unsigned mem = 0; mem < MAX_MEMS; mem++) begin
      bira_status_o[mem].analysed   = bira_analysed_q[mem];
      bira_status_o[mem].repairable = bira_analysed_q[mem] & bira_repairable_i[mem];
      bira_status_o[mem].overflow   = bira_analysed_q[mem] & bira_overflow_q[mem];
    end
  end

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

  assign fit_cand_now = (state_q == ST_RECALC) ? batch_q & in_group :
      todo_q & in_group & ~over_budget;
  assign fit_power = {cfg_i.budget, cfg_i.weight, run_opt_q.log};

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
  `OL_ASSERT(a_start_owned, march_start_o |-> (march_run_o.mask & ~owned) == '0, clk_i, rst_ni)
  `OL_ASSERT(a_start_ready, march_start_o |-> !march_busy_i && !boot_busy_i && !resync_o, clk_i,
             rst_ni)
  `OL_ASSERT(a_one_run, !(boot_busy_i && march_busy_i), clk_i, rst_ni)
  `OL_ASSERT(a_boot_alone, boot_req_o |-> !march_busy_i, clk_i, rst_ni)
  `OL_ASSERT(a_mask_within_run, (run_mask_o & ~MEMS_USED) == '0 && (batch_q & ~run_mask_o) == '0,
             clk_i, rst_ni)
  `OL_ASSERT(a_mask_we_boundary, march_mask_we_o |-> march_at_boundary_i && march_credits_home_i,
             clk_i, rst_ni)
  `OL_ASSERT(a_mask_we_shrinks, march_mask_we_o |-> (march_mask_o & ~march_run_o.mask) == '0,
             clk_i, rst_ni)
  `OL_ASSERT(a_fit_cand, state_q inside {ST_FORM, ST_RECALC} |-> $past(fit_cand) == fit_cand_now,
             clk_i, rst_ni)
  `OL_ASSERT(a_fit_power, state_q inside {ST_FORM, ST_RECALC} |-> $stable(fit_power), clk_i, rst_ni)
  `OL_ASSERT(a_hold_in_batch, march_hold_o |-> run_type_o == RUN_PROD, clk_i, rst_ni)
  `OL_ASSERT(a_apply_idle, !run_active_o && !svc_pending_i |-> apply_o == '1, clk_i, rst_ni)
  `OL_ASSERT(a_done_ends_run, done_event_o |-> !run_active_o, clk_i, rst_ni)
  `OL_ASSERT(a_fail_with_done, fail_event_o |-> done_event_o, clk_i, rst_ni)
  `OL_ASSERT(a_run_after_image, march_start_o |-> image_valid_i, clk_i, rst_ni)
  `OL_ASSERT_KNOWN(a_known_state, state_q, clk_i, rst_ni)
  `OL_ASSERT_KNOWN(a_known_march, {march_start_o, march_abort_o, march_hold_o, march_mask_we_o},
                   clk_i, rst_ni)
  `OL_ASSERT(a_retention_opt, retention_pass_q |-> run_opt_q.retention, clk_i, rst_ni)
  `OL_ASSERT(a_retention_alg,
             march_start_o && retention_pass_q |-> march_run_o.alg == ALG_RETENTION, clk_i, rst_ni)
  `OL_ASSERT(a_retention_batch,
             march_start_o && retention_pass_q |-> march_run_o.mask == batch_q && !run_start_o,
             clk_i, rst_ni)

  // BIRA handshakes
  logic compares_idle;

  assign compares_idle = march_ended_q && (resp_idle_i | ~run_mask_q) == '1;

  `OL_ASSERT(a_bira_start_opt, bira_start_o |-> run_opt_q.bira, clk_i, rst_ni)
  `OL_ASSERT(a_bira_analyze_idle, bira_analyze_o |-> bira_run && compares_idle && !bira_busy_i,
             clk_i, rst_ni)
  `OL_ASSERT(a_bira_wait_done,
             state_q == ST_ANALYZE && !bira_analyze_o |-> bira_busy_i || bira_done_i, clk_i, rst_ni)
  `OL_ASSERT(a_bira_load_batch,
             bira_load_o |-> bira_load_mask_o != '0 && (bira_load_mask_o & ~batch_q) == '0, clk_i,
             rst_ni)
  `OL_ASSERT(a_bira_load_repairable, bira_load_o |-> (bira_load_mask_o & ~bira_repairable_i) == '0,
             clk_i, rst_ni)
  `OL_ASSERT(a_bira_load_after_search, $rose(bira_load_o) |-> $past(bira_done_i), clk_i, rst_ni)
  `OL_ASSERT(a_bira_load_held, bira_load_o && !bira_load_done_i && mem_rst_ni |=> bira_load_o,
             clk_i, rst_ni)
  `OL_ASSERT(a_bira_load_one, bira_load_done_i |-> bira_load_o, clk_i, rst_ni)
  `OL_ASSERT(a_bira_status, (bira_analysed_q & ~MEMS_USED) == '0, clk_i, rst_ni)
  `OL_COVER(c_power_recalc, state_q == ST_RECALC && fit != batch_q, clk_i, rst_ni)
  `OL_COVER(c_abort_march, march_abort_o, clk_i, rst_ni)
  `OL_COVER(c_retention_pass, march_start_o && retention_pass_q, clk_i, rst_ni)
  `OL_COVER(c_bira_load, bira_load_o && bira_load_done_i, clk_i, rst_ni)
  `OL_COVER(c_bira_abort_search, state_q == ST_ANALYZE && bira_done_i && abort_now, clk_i, rst_ni)
  `OL_COVER(c_bira_unrepairable, repair_event_o, clk_i, rst_ni)

endmodule
