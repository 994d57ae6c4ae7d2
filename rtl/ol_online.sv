// In-field window walk. We take the in-field group's memories one at a time in index order and
// slide an eight-word window over each one in steps of four, running the active algorithm on
// every window with the engine while the collar keeps serving functional traffic. Window commands
// and fences enter through the engine's injection port while the engine is idle, and a slide or
// close waits for the window's fence beat and an idle comparator, so every compare of a window
// has reached the records before its words go back to service. With soft repair on, the failing
// rows of a window get spare rows from the repair controller while they are still redirected, and
// the window runs once more. Software repairs of memories in service run here too, as repair
// windows over one row, at a window boundary or with no run at all.

`include "ol_assert.svh"

module ol_online
  import ol_pkg::*;
#(
    parameter int unsigned NUM_MEMS = MAX_MEMS,
    parameter geom_t [MAX_MEMS-1:0] GEOM = GEOM_MIXED
) (
    input logic clk_i,
    input logic rst_ni,
    input logic mem_rst_ni,

    // Scheduler
    input  logic                    start_i,
    input  logic                    log_i,
    input  logic                    abort_i,
    input  cfg_t                    cfg_i,
    input  apply_t                  pending_i,
    input  logic     [MAX_MEMS-1:0] in_service_i,
    output apply_t                  apply_o,
    output logic                    busy_o,
    output logic                    done_o,
    output logic                    fail_o,
    output logic     [MAX_MEMS-1:0] window_mem_o,
    output logic     [MAX_MEMS-1:0] verdict_we_o,
    output verdict_e                verdict_o,

    // Records
    output logic                       run_begin_o,
    output logic                       run_start_o,
    output logic        [MAX_MEMS-1:0] run_mask_o,
    input  first_fail_t [MAX_MEMS-1:0] first_fail_i,

    // Engine
    output logic       march_start_o,
    output march_run_t march_run_o,
    output logic       march_abort_o,
    input  logic       march_busy_i,
    input  logic       march_done_i,
    input  logic       march_credits_home_i,
    output logic       inj_valid_o,
    output test_op_t   inj_op_o,
    input  logic       inj_ready_i,
    input  test_op_t   op_i,

    // Comparators
    input logic        [MAX_MEMS-1:0] fence_i,
    input logic        [MAX_MEMS-1:0] resp_idle_i,
    input cmp_t        [MAX_MEMS-1:0] cmp_i,

    // Repair controller
    output row_req_t                   row_req_o,
    output logic                       row_svc_o,
    input  logic                       row_done_i,
    input  row_result_e                row_result_i,
    input  row_req_t                   svc_req_i,
    input  logic                       svc_grant_i,
    output logic                       svc_done_o,
    output logic                       svc_active_o,
    output logic        [MAX_MEMS-1:0] soft_repaired_o,
    output logic        [MAX_MEMS-1:0] soft_exhausted_o,
    output logic                       repair_event_o
);

  localparam logic [MAX_MEMS-1:0] MEMS_USED = {MAX_MEMS{1'b1}} >> (MAX_MEMS - NUM_MEMS);
  localparam logic [MAX_ADDR_W-1:0] WIN_SPAN = MAX_ADDR_W'(WIN_WORDS - 1);

  localparam int unsigned ROWS_W = WIN_WORDS / 2;

  typedef enum logic [4:0] {
    OL_IDLE,
    OL_SELECT,
    OL_OPEN,
    OL_START,
    OL_RUN,
    OL_FENCE,
    OL_WAIT,
    OL_SLIDE,
    OL_CLOSE,
    OL_CLOSING,
    OL_APPLY,
    OL_REOPEN,
    OL_VERDICT,
    OL_END,
    OL_BOUNDARY,
    OL_REPAIR,
    OL_SVC_ROW,
    SV_OPEN,
    SV_FENCE,
    SV_WAIT,
    SV_UPDATE,
    SV_CLOSE,
    SV_CLOSING
  } state_e;

  // Where the walk goes on after a repair window
  typedef enum logic [1:0] {
    SVC_TO_IDLE,
    SVC_TO_BOUNDARY,
    SVC_TO_REOPEN
  } svc_return_e;

  // Group and budget view
  logic [MAX_MEMS-1:0] in_group;
  logic [MAX_MEMS-1:0] over_budget;

  always_comb begin
    for (int unsigned mem = 0; mem < MAX_MEMS; mem++) begin
      in_group[mem] = MEMS_USED[mem] & (cfg_i.group[mem] == cfg_i.infield_group);
      over_budget[mem] = BUDGET_W'(cfg_i.weight[mem]) > cfg_i.budget;
    end
  end

  // Registers
  typedef struct packed {
    logic [MEM_IDX_W-1:0] mem;
    logic [MAX_ADDR_W-1:0] base;
    logic first;
    logic open;
    logic fence_seen;
    logic abort_held;
    logic cancel;
    logic reopen;
    logic any_fail;
    alg_sel_e alg;
    bg_e background;
    logic either_down;
    logic log;
    logic soft_enable;
  } walk_state_t;

  typedef struct packed {
    logic [ROWS_W-1:0] fail_rows;
    logic rerun;
    logic taken;
    logic [MAX_MEMS-1:0] repaired;
    logic [MAX_MEMS-1:0] exhausted;
    logic repair_event;
    svc_return_e svc_return;
    logic svc_close;
    logic svc_inside;
    logic svc_landed;
  } soft_state_t;

  state_e state_d, state_q;
  walk_state_t walk_d, walk_q;
  soft_state_t soft_d, soft_q;

  geom_t                 mem_geom;
  logic [  MAX_MEMS-1:0] mem_mask;
  logic                  mem_in_group;
  logic                  mem_over_budget;
  logic [MAX_ADDR_W-1:0] last_base;
  logic                  last_window;
  logic                  abort_now;

  assign mem_geom = ol_geom(GEOM, NUM_MEMS, walk_q.mem);
  assign mem_mask = MAX_MEMS'(1) << walk_q.mem;
  assign mem_in_group = in_group[walk_q.mem];
  assign mem_over_budget = over_budget[walk_q.mem];
  assign abort_now = abort_i || walk_q.abort_held;

  // Base of the memory's last window: its word count less the window size
  assign last_base = ({MAX_ADDR_W{1'b1}} >> (MAX_ADDR_W - int'(mem_geom.addr_bits))) & ~WIN_SPAN;
  assign last_window = walk_q.base == last_base;

  // Rows of the window, and the software request's row
  geom_t                 svc_geom;
  logic [MAX_ADDR_W-1:0] fail_offset;
  logic [    ROWS_W-1:0] fail_row_bit;
  logic [    ROWS_W-1:0] next_row_bit;
  logic [MAX_ROW_W-1:0] next_row;
  logic [MAX_ADDR_W-1:0] svc_addr;
  logic [MAX_ADDR_W-1:0] svc_offset;
  logic                  svc_same_mem;
  logic                  svc_in_window;
  logic                  svc_leaving;
  logic [  MAX_MEMS-1:0] svc_mask;
  logic                  svc_state;

  assign svc_geom = ol_geom(GEOM, NUM_MEMS, svc_req_i.mem);
  assign fail_offset = (cmp_i[walk_q.mem].addr - walk_q.base) >> mem_geom.col_bits;
  assign fail_row_bit = ROWS_W'(1) << fail_offset[1:0];
  assign next_row_bit = soft_q.fail_rows & -soft_q.fail_rows;

  always_comb begin
    next_row = MAX_ROW_W'(walk_q.base >> mem_geom.col_bits);
    for (int unsigned offset = 0; offset < ROWS_W; offset++) begin
      if (next_row_bit[offset]) begin
        next_row = next_row + MAX_ROW_W'(offset);
      end
    end
  end

  assign svc_addr = MAX_ADDR_W'(svc_req_i.row) << svc_geom.col_bits;
  assign svc_offset = svc_addr - walk_q.base;
  assign svc_same_mem = svc_req_i.mem == walk_q.mem;
  assign svc_in_window = svc_same_mem && svc_addr >= walk_q.base && svc_offset < MAX_ADDR_W'(WIN_WORDS);
  assign svc_leaving = svc_offset < MAX_ADDR_W'(WIN_SLIDE);
  assign svc_mask = MAX_MEMS'(1) << svc_req_i.mem;
  assign svc_state = state_q inside {SV_OPEN, SV_FENCE, SV_WAIT, SV_UPDATE, SV_CLOSE, SV_CLOSING};

  // A request whose memory is over the budget is refused by the repair controller while it waits
  logic svc_over_budget;
  logic svc_serve;

  assign svc_over_budget = over_budget[svc_req_i.mem];
  assign svc_serve = svc_req_i.valid && !soft_q.svc_inside && !abort_now && !svc_over_budget;

  // The window's own soft-repair enable is the one active at its open or slide
  logic repair_due;

  assign repair_due = !soft_q.rerun && walk_q.soft_enable && soft_q.fail_rows != '0 && !abort_now;

  // Window command toward the engine
  always_comb begin
    inj_op_o = '0;
    inj_op_o.valid = 1'b1;
    inj_op_o.index = svc_state ? svc_addr : walk_q.base;
    inj_op_o.addr_mode = ADDR_COL_FAST;
    inj_op_o.mask = svc_state ? svc_mask : mem_mask;
    unique case (state_q)
      OL_OPEN: inj_op_o.kind = OP_WIN_OPEN;
      OL_SLIDE: inj_op_o.kind = OP_WIN_SLIDE;
      OL_CLOSE, SV_CLOSE: inj_op_o.kind = OP_WIN_CLOSE;
      SV_OPEN: inj_op_o.kind = OP_ROW_OPEN;
      default: inj_op_o.kind = OP_FENCE;
    endcase
  end

  assign inj_valid_o = (state_q inside {OL_OPEN, OL_FENCE, OL_CLOSE, SV_OPEN, SV_FENCE, SV_CLOSE})
      || (state_q == OL_SLIDE && !abort_now);

  // Row repairs toward the repair controller
  always_comb begin
    row_req_o = '0;
    row_svc_o = 1'b0;
    if (state_q == OL_REPAIR) begin
      row_req_o.valid = 1'b1;
      row_req_o.mem = walk_q.mem;
      row_req_o.row = next_row;
    end else if (state_q inside {OL_SVC_ROW, SV_UPDATE}) begin
      row_req_o = svc_req_i;
      row_svc_o = 1'b1;
    end
  end

  // Walk
  always_comb begin
    state_d = state_q;
    walk_d = walk_q;
    walk_d.fence_seen = walk_q.fence_seen |
        (svc_state ? fence_i[svc_req_i.mem] : fence_i[walk_q.mem]);
    soft_d = soft_q;
    soft_d.repair_event = 1'b0;
    svc_done_o = 1'b0;
    verdict_we_o = '0;
    verdict_o = VERDICT_NONE;
    done_o = 1'b0;
    run_begin_o = 1'b0;

    if (state_q != OL_IDLE && abort_i) begin
      walk_d.abort_held = 1'b1;
    end

    // A window runs with the configuration active at its open or slide
    if (state_q == OL_OPEN || (state_q == OL_SLIDE && !abort_now)) begin
      walk_d.alg = cfg_i.alg;
      walk_d.background = cfg_i.background;
      walk_d.either_down = cfg_i.either_down;
      walk_d.soft_enable = cfg_i.soft_repair;
    end

    unique case (state_q)
      OL_IDLE: begin
        if (start_i) begin
          verdict_we_o = in_group;
          run_begin_o = 1'b1;
          walk_d.mem = '0;
          walk_d.abort_held = 1'b0;
          walk_d.any_fail = 1'b0;
          soft_d.repaired = soft_q.repaired & ~in_group;
          walk_d.log = log_i;
          soft_d.exhausted = soft_q.exhausted & ~in_group;
          state_d = OL_SELECT;
        end else if (svc_req_i.valid && svc_grant_i && !svc_over_budget) begin
          soft_d.svc_return = SVC_TO_IDLE;
          state_d = SV_OPEN;
        end
      end

      // One memory per cycle, skipping those that are out of the group, over the budget or not in
      // service. A pending power commit applies here first, with no window open.
      OL_SELECT: begin
        if (abort_now) begin
          state_d = OL_END;
        end else if (!pending_i.power) begin
          if (mem_in_group && !mem_over_budget && in_service_i[walk_q.mem]) begin
            walk_d.base = '0;
            walk_d.first = 1'b1;
            walk_d.cancel = 1'b0;
            walk_d.reopen = 1'b0;
            state_d = OL_OPEN;
          end else begin
            if (mem_in_group && mem_over_budget && in_service_i[walk_q.mem]) begin
              verdict_we_o = mem_mask;
              verdict_o = VERDICT_SKIPPED;
            end
            if (walk_q.mem == MEM_IDX_W'(NUM_MEMS - 1)) begin
              state_d = OL_END;
            end else begin
              walk_d.mem = walk_q.mem + 1'b1;
            end
          end
        end
      end

      OL_OPEN: begin
        if (inj_ready_i) begin
          walk_d.open = 1'b1;
          state_d = OL_START;
        end
      end

      OL_START: begin
        soft_d.fail_rows = '0;
        state_d = abort_now ? OL_FENCE : OL_RUN;
      end

      OL_RUN: begin
        if (march_done_i) begin
          state_d = OL_FENCE;
        end
      end

      OL_FENCE: begin
        if (inj_ready_i) begin
          walk_d.fence_seen = 1'b0;
          state_d = OL_WAIT;
        end
      end

      // Window boundary. The algorithm and window groups move in OL_BOUNDARY once the window's
      // repair and rerun are done, so the rerun still finds its own microcode bank. A power
      // commit could take the memory out of the budget with the window open, so we close the
      // window, apply it with nothing in flight and open the next window afresh.
      OL_WAIT: begin
        if (walk_q.fence_seen && resp_idle_i[walk_q.mem]) begin
          state_d = OL_BOUNDARY;
        end
      end

      // Every compare of the window is in. We repair its failing rows first, then serve a
      // software repair, and then slide or close.
      OL_BOUNDARY: begin
        soft_d.fail_rows = '0;
        if (soft_q.rerun) begin
          soft_d.rerun = 1'b0;
          if (soft_q.fail_rows != '0) begin
            soft_d.exhausted[walk_q.mem] = 1'b1;
            soft_d.repair_event = 1'b1;
          end
        end
        if (repair_due) begin
          soft_d.fail_rows = soft_q.fail_rows;
          soft_d.taken = 1'b0;
          state_d = OL_REPAIR;
        end else if (svc_serve && !svc_same_mem) begin
          soft_d.svc_return = SVC_TO_BOUNDARY;
          state_d = SV_OPEN;
        end else if (svc_serve && svc_in_window) begin
          state_d = OL_SVC_ROW;
        end else if (svc_serve) begin
          soft_d.svc_close = 1'b1;
          walk_d.reopen = !last_window;
          state_d = OL_CLOSE;
        end else if (last_window || abort_now) begin
          state_d = OL_CLOSE;
        end else if (pending_i.power) begin
          walk_d.reopen = 1'b1;
          state_d = OL_CLOSE;
        end else begin
          state_d = OL_SLIDE;
        end
      end

      // One failing row per update, lowest first. An abort lets the update in progress finish.
      OL_REPAIR: begin
        if (row_done_i) begin
          soft_d.fail_rows = soft_q.fail_rows & ~next_row_bit;
          unique case (row_result_i)
            ROW_TAKEN: begin
              soft_d.taken = 1'b1;
              soft_d.repaired[walk_q.mem] = 1'b1;
            end
            ROW_NO_FREE, ROW_IN_SPARE: begin
              soft_d.exhausted[walk_q.mem] = 1'b1;
              soft_d.repair_event = 1'b1;
            end
            default: ;
          endcase
          if (soft_d.fail_rows == '0 || abort_now) begin
            soft_d.fail_rows = '0;
            if (soft_d.taken && !abort_now) begin
              soft_d.rerun = 1'b1;
              state_d = OL_START;
            end else begin
              state_d = OL_BOUNDARY;
            end
          end
        end
      end

      // A software repair of a row inside the live window changes the register now, and the
      // slide or close that restores the row finishes the request.
      OL_SVC_ROW: begin
        if (row_done_i) begin
          soft_d.svc_inside = 1'b1;
          state_d = OL_BOUNDARY;
        end
      end

      // Repair window over one row: save, fence, update, restore
      SV_OPEN: begin
        if (inj_ready_i) begin
          state_d = SV_FENCE;
        end
      end

      SV_FENCE: begin
        if (inj_ready_i) begin
          walk_d.fence_seen = 1'b0;
          state_d = SV_WAIT;
        end
      end

      SV_WAIT: begin
        if (walk_q.fence_seen) begin
          state_d = SV_UPDATE;
        end
      end

      SV_UPDATE: begin
        if (row_done_i) begin
          state_d = SV_CLOSE;
        end
      end

      SV_CLOSE: begin
        if (inj_ready_i) begin
          state_d = SV_CLOSING;
        end
      end

      SV_CLOSING: begin
        if (march_credits_home_i) begin
          svc_done_o = 1'b1;
          unique case (soft_q.svc_return)
            SVC_TO_BOUNDARY: state_d = OL_BOUNDARY;
            SVC_TO_REOPEN: state_d = walk_q.reopen && !abort_now ? OL_REOPEN : OL_VERDICT;
            default: state_d = OL_IDLE;
          endcase
        end
      end

      OL_SLIDE: begin
        if (abort_now) begin
          state_d = OL_CLOSE;
        end else if (inj_ready_i) begin
          soft_d.svc_landed = soft_q.svc_landed | (soft_q.svc_inside & svc_leaving);
          walk_d.base = walk_q.base + MAX_ADDR_W'(WIN_SLIDE);
          walk_d.first = 1'b0;
          state_d = OL_START;
        end
      end

      OL_CLOSE: begin
        if (inj_ready_i) begin
          walk_d.open = 1'b0;
          soft_d.svc_landed = soft_q.svc_landed | soft_q.svc_inside;
          state_d = OL_CLOSING;
        end
      end

      // The close has left the collar queue once its credit is home
      OL_CLOSING: begin
        if (march_credits_home_i) begin
          if (soft_q.svc_close) begin
            soft_d.svc_close = 1'b0;
            soft_d.svc_return = SVC_TO_REOPEN;
            state_d = SV_OPEN;
          end else begin
            state_d = (walk_q.reopen && !abort_now) ? OL_APPLY : OL_VERDICT;
          end
        end
      end

      OL_APPLY: begin
        state_d = OL_REOPEN;
      end

      OL_REOPEN: begin
        walk_d.reopen = 1'b0;
        if (mem_in_group && !mem_over_budget && !abort_now) begin
          walk_d.base = walk_q.base + MAX_ADDR_W'(WIN_SLIDE);
          state_d = OL_OPEN;
        end else begin
          walk_d.cancel = !abort_now;
          state_d = OL_VERDICT;
        end
      end

      OL_VERDICT: begin
        verdict_we_o = mem_mask;
        if (abort_now) begin
          verdict_o = VERDICT_ABORTED;
        end else if (walk_q.cancel) begin
          verdict_o = VERDICT_CANCELLED;
        end else if (first_fail_i[walk_q.mem].valid) begin
          verdict_o = VERDICT_FAIL;
          walk_d.any_fail = 1'b1;
        end else begin
          verdict_o = VERDICT_PASS;
        end
        if (abort_now || walk_q.mem == MEM_IDX_W'(NUM_MEMS - 1)) begin
          state_d = OL_END;
        end else begin
          walk_d.mem = walk_q.mem + 1'b1;
          state_d = OL_SELECT;
        end
      end

      OL_END: begin
        done_o = 1'b1;
        state_d = OL_IDLE;
      end

      default: begin
        state_d = OL_IDLE;
      end
    endcase

    // Failing rows of the window under test
    if (walk_q.open && cmp_i[walk_q.mem].valid && cmp_i[walk_q.mem].fail) begin
      soft_d.fail_rows = soft_d.fail_rows | fail_row_bit;
    end

    // A software repair inside the live window is done once the row is back in service
    if (soft_q.svc_landed && ((state_q == OL_WAIT && walk_q.fence_seen) ||
                         (state_q == OL_CLOSING && march_credits_home_i))) begin
      svc_done_o = 1'b1;
      soft_d.svc_inside = 1'b0;
      soft_d.svc_landed = 1'b0;
    end

    // The collar queues are flushed by a collar reset, so the walk ends at once and the collar
    // drops its window without a restore.
    if (!mem_rst_ni) begin
      soft_d.rerun = 1'b0;
      soft_d.fail_rows = '0;
      soft_d.svc_close = 1'b0;
      soft_d.svc_inside = 1'b0;
      soft_d.svc_landed = 1'b0;
      svc_done_o = svc_state;
    end
    if (!mem_rst_ni && state_q != OL_IDLE) begin
      if (!(state_q inside {OL_SELECT, OL_END})) begin
        verdict_we_o = mem_mask;
        verdict_o = VERDICT_ABORTED;
      end
      done_o = 1'b0;
      walk_d.open = 1'b0;
      state_d = OL_IDLE;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= OL_IDLE;
      walk_q <= '0;
      soft_q <= '0;
    end else begin
      state_q <= state_d;
      walk_q <= walk_d;
      soft_q <= soft_d;
    end
  end

  // Engine run of one window
  always_comb begin
    march_run_o = '0;
    march_run_o.mask = mem_mask;
    march_run_o.base_index = walk_q.base;
    march_run_o.last_index = walk_q.base + WIN_SPAN;
    march_run_o.alg = walk_q.alg;
    march_run_o.background = walk_q.background;
    march_run_o.either_down = walk_q.either_down;
    march_run_o.addr_mode = ADDR_COL_FAST;
    march_run_o.log = walk_q.log;
  end

  assign march_start_o = (state_q == OL_START) && !abort_now && mem_rst_ni;
  assign march_abort_o = ((state_q == OL_RUN) && abort_now) || (!mem_rst_ni && march_busy_i);

  // The first window of a memory clears its first-fail record, later windows and reruns keep it
  assign run_start_o = march_start_o && walk_q.first && !soft_q.rerun;
  assign run_mask_o = run_start_o ? mem_mask : '0;

  always_comb begin
    apply_o = '0;
    apply_o.power = state_q inside {OL_SELECT, OL_APPLY};
    apply_o.alg = state_q == OL_BOUNDARY && !repair_due;
    apply_o.window = state_q == OL_BOUNDARY && !repair_due;
  end

  // A repair window with no run leaves the walk idle
  logic walk_active;

  assign walk_active = state_q != OL_IDLE && !(svc_state && soft_q.svc_return == SVC_TO_IDLE);
  assign busy_o = walk_active;
  assign fail_o = done_o && walk_q.any_fail;
  assign window_mem_o = (!walk_active || state_q inside {OL_SELECT, OL_END}) ? '0 : mem_mask;
  assign svc_active_o = svc_state || soft_q.svc_close || soft_q.svc_inside || state_q == OL_SVC_ROW;
  assign soft_repaired_o = soft_q.repaired;
  assign soft_exhausted_o = soft_q.exhausted;
  assign repair_event_o = soft_q.repair_event;

  logic unused_inputs;
  assign unused_inputs = ^{cfg_i.addr_mode, cfg_i.retention_delay, op_i, pending_i.alg,
                           pending_i.run, pending_i.window, cmp_i, fail_offset, mem_geom, svc_geom};

  // Window protocol
  logic inj_issue;
  logic indexed_op;

  assign inj_issue = inj_valid_o && inj_ready_i;
  assign indexed_op = op_i.valid && (op_i.kind inside {OP_WRITE, OP_READ, OP_READ_RAW});

  `OL_ASSERT(a_open_once, inj_issue && inj_op_o.kind == OP_WIN_OPEN |-> !walk_q.open, clk_i, rst_ni)
  `OL_ASSERT(a_cmd_in_window, inj_issue && !svc_state &&
             inj_op_o.kind inside {OP_WIN_SLIDE, OP_WIN_CLOSE, OP_FENCE} |-> walk_q.open, clk_i, rst_ni)
  `OL_ASSERT(a_slide_after_fence, inj_issue && !svc_state &&
             inj_op_o.kind inside {OP_WIN_SLIDE, OP_WIN_CLOSE} |->
             walk_q.fence_seen && resp_idle_i[walk_q.mem], clk_i, rst_ni)
  `OL_ASSERT(a_inject_idle, inj_valid_o |-> !march_busy_i, clk_i, rst_ni)
  `OL_ASSERT(a_ops_one_mem, busy_o && op_i.valid |-> op_i.mask == mem_mask || op_i.mask == svc_mask,
             clk_i, rst_ni)
  `OL_ASSERT(a_ops_in_window,
             busy_o && indexed_op |-> op_i.index >= walk_q.base && op_i.index <= walk_q.base + WIN_SPAN,
             clk_i, rst_ni)
  `OL_ASSERT(a_start_range,
             march_start_o |-> march_run_o.last_index <= (last_base | WIN_SPAN) &&
             march_run_o.last_index == march_run_o.base_index + WIN_SPAN, clk_i, rst_ni)
  `OL_ASSERT(a_start_open, march_start_o |-> walk_q.open && !march_busy_i, clk_i, rst_ni)
  `OL_ASSERT(a_mem_used, busy_o |-> MEMS_USED[walk_q.mem], clk_i, rst_ni)
  `OL_ASSERT(a_window_in_service, walk_q.open |-> in_service_i[walk_q.mem], clk_i, rst_ni)
  `OL_ASSERT(a_done_pulse, done_o |=> !done_o, clk_i, rst_ni)
  `OL_ASSERT_KNOWN(a_known_state, state_q, clk_i, rst_ni)
  `OL_COVER(c_slide, inj_issue && inj_op_o.kind == OP_WIN_SLIDE, clk_i, rst_ni)
  `OL_COVER(c_abort_window, state_q == OL_RUN && abort_now, clk_i, rst_ni)
  `OL_ASSERT(a_power_closed, apply_o.power |-> !walk_q.open && march_credits_home_i, clk_i, rst_ni)
  `OL_COVER(c_reopen, state_q == OL_REOPEN && mem_in_group && !mem_over_budget, clk_i, rst_ni)
  `OL_COVER(c_cancel, state_q == OL_REOPEN && !(mem_in_group && !mem_over_budget), clk_i, rst_ni)

  // Soft repair and repair windows
  `OL_ASSERT(a_repair_boundary, state_q == OL_REPAIR |-> walk_q.open && !march_busy_i &&
             resp_idle_i[walk_q.mem], clk_i, rst_ni)
  `OL_ASSERT(a_repair_rows, state_q == OL_REPAIR |-> soft_q.fail_rows != '0, clk_i, rst_ni)
  `OL_ASSERT(a_rerun_after_update, march_start_o && soft_q.rerun |-> $past(row_done_i), clk_i, rst_ni)
  `OL_ASSERT(a_close_after_update, inj_issue && inj_op_o.kind == OP_WIN_CLOSE && !svc_state |->
             state_q != OL_REPAIR && !row_req_o.valid, clk_i, rst_ni)
  `OL_ASSERT(a_svc_update_redirected, state_q == SV_UPDATE |-> walk_q.fence_seen, clk_i, rst_ni)
  `OL_ASSERT(a_svc_inside_open, state_q == OL_SVC_ROW |-> walk_q.open && svc_in_window, clk_i, rst_ni)
  `OL_ASSERT(a_row_req_reset, !mem_rst_ni |=> !row_req_o.valid, clk_i, rst_ni)
  `OL_ASSERT(a_svc_alone, svc_state && soft_q.svc_return == SVC_TO_IDLE |-> !march_busy_i, clk_i,
             rst_ni)
  `OL_COVER(c_soft_taken, row_done_i && state_q == OL_REPAIR && row_result_i == ROW_TAKEN, clk_i,
            rst_ni)
  `OL_COVER(c_soft_two_rows, state_q == OL_REPAIR && !$onehot(soft_q.fail_rows), clk_i, rst_ni)
  `OL_COVER(c_rerun_fail, state_q == OL_BOUNDARY && soft_q.rerun && soft_q.fail_rows != '0, clk_i, rst_ni)
  `OL_COVER(c_svc_other, svc_state && soft_q.svc_return == SVC_TO_BOUNDARY, clk_i, rst_ni)
  `OL_COVER(c_svc_reopen, svc_state && soft_q.svc_return == SVC_TO_REOPEN, clk_i, rst_ni)
  `OL_COVER(c_svc_inside, state_q == OL_SVC_ROW && row_done_i, clk_i, rst_ni)

endmodule
