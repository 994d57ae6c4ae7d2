// Formal checker of the collar's queue order, port ownership and window restore, in every mode

module ol_collar_order_check
  import ol_pkg::*;
#(
    parameter int unsigned MEM_INDEX = 0,
    parameter geom_t GEOM = GEOM_MIXED[0],
    // Cycles in a row that a restore may go without a write, the collar's steal limit
    parameter int unsigned STALL_LIMIT = 2,
    localparam int unsigned COUNT_W = $clog2(QUEUE_DEPTH + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic ctrl_reset_i,

    input logic                  func_req_i,
    input logic                  func_we_i,
    input logic [MAX_ADDR_W-1:0] func_addr_i,
    input logic                  func_ready_o,

    input logic                  mem_men_o,
    input logic                  mem_wen_o,
    input logic                  mem_ren_o,
    input logic [MAX_ADDR_W-1:0] mem_addr_o,
    input logic [MAX_DATA_W-1:0] mem_bm_o,

    input test_op_t     op_i,
    input collar_ret_t  ret_o,
    input collar_ctrl_t ctrl_i,

    // Internal state of the collar
    input collar_stat_t       stat_now_i,
    input logic [COUNT_W-1:0] queue_count_i,
    input logic               func_access_i,
    input logic               test_access_i,
    input logic               win_access_i,
    input logic               restoring_i,
    input logic               close_head_i,
    input logic               slide_restore_i,
    input logic [WIN_IDX_W:0] live_count_i,

    // Picks the op that is followed to the port
    input logic track_i
);

  localparam int unsigned ADDR_W = int'(GEOM.addr_bits);
  localparam int unsigned COL_W = int'(GEOM.col_bits);
  localparam int unsigned DATA_W = int'(GEOM.data_width);
  localparam logic [MAX_ADDR_W-1:0] ADDR_MASK = {MAX_ADDR_W{1'b1}} >> (MAX_ADDR_W - ADDR_W);
  localparam logic [MAX_DATA_W-1:0] DATA_MASK = {MAX_DATA_W{1'b1}} >> (MAX_DATA_W - DATA_W);
  localparam logic [COUNT_W-1:0] DEPTH = COUNT_W'(QUEUE_DEPTH);
  localparam int unsigned STALL_W = $clog2(STALL_LIMIT + 2);
  // Cycles that a restore of a full window may take
  localparam int unsigned RESTORE_LIMIT = (STALL_LIMIT + 1) * WIN_WORDS;
  localparam int unsigned RESTORE_W = $clog2(RESTORE_LIMIT + 2);

  // Written without the package's map, so the check does not share its code with the collar
  function automatic logic [MAX_ADDR_W-1:0] phys_addr(input logic [MAX_ADDR_W-1:0] index,
                                                      input addr_mode_e mode);
    logic [ADDR_W-1:0] low;
    low = index[ADDR_W-1:0];
    if (mode == ADDR_ROW_FAST) begin
      low = {low[ADDR_W-COL_W-1:0], low[ADDR_W-1:ADDR_W-COL_W]};
    end
    return MAX_ADDR_W'(low);
  endfunction

  // The collar takes its controls and the controller reset through registers of its own
  collar_ctrl_t ctrl_seen_q;
  logic         reset_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_seen_q  <= '0;
      reset_seen_q <= 1'b0;
    end else begin
      ctrl_seen_q  <= ctrl_reset_i ? '0 : ctrl_i;
      reset_seen_q <= ctrl_reset_i;
    end
  end

  logic flush;
  logic enqueue;
  logic service;

  assign flush = reset_seen_q || ctrl_seen_q.resync;
  assign enqueue = op_i.valid && op_i.mask[MEM_INDEX] && !flush && !ctrl_reset_i;
  assign service = stat_now_i.mode == CM_SERVICE;

  // Ops queued and not yet credited
  logic [COUNT_W-1:0] pending_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
    end else if (flush) begin
      pending_q <= '0;
    end else begin
      pending_q <= pending_q + COUNT_W'(enqueue) - COUNT_W'(ret_o.credit);
    end
  end

  // One op followed from its enqueue to its credit
  logic               tracking_q;
  logic [COUNT_W-1:0] ahead_q;
  op_kind_e           kind_q;
  logic [MAX_ADDR_W-1:0] addr_q;
  logic               in_range_q;
  logic               turn;

  assign turn = tracking_q && ahead_q == '0 && ret_o.credit;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tracking_q <= 1'b0;
      ahead_q    <= '0;
      kind_q     <= OP_WRITE;
      addr_q     <= '0;
      in_range_q <= 1'b0;
    end else if (flush) begin
      tracking_q <= 1'b0;
    end else if (!tracking_q || turn) begin
      tracking_q <= enqueue && track_i;
      ahead_q    <= pending_q - COUNT_W'(ret_o.credit);
      kind_q     <= op_i.kind;
      addr_q     <= phys_addr(op_i.index, op_i.addr_mode);
      in_range_q <= (op_i.index & ~ADDR_MASK) == '0;
    end else if (ret_o.credit) begin
      ahead_q <= ahead_q - 1'b1;
    end
  end

  // Length of a restore, from a close or the first half of a slide at the queue head, or the own
  // restore after a flush
  logic                   restore_pending;
  logic                   restore_write;
  logic [  STALL_W-1:0]   stall_q;
  logic [RESTORE_W-1:0]   restore_q;
  logic [WIN_IDX_W:0]     restored_q;

  assign restore_pending = service && !flush && stat_now_i.window_open &&
      (restoring_i || close_head_i || slide_restore_i);
  assign restore_write = restore_pending && win_access_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stall_q    <= '0;
      restore_q  <= '0;
      restored_q <= '0;
    end else if (!restore_pending) begin
      stall_q    <= '0;
      restore_q  <= '0;
      restored_q <= '0;
    end else begin
      if (restore_q != RESTORE_W'(RESTORE_LIMIT + 1)) begin
        restore_q <= restore_q + 1'b1;
      end
      if (restore_write) begin
        stall_q    <= '0;
        restored_q <= restored_q + 1'b1;
      end else if (stall_q != STALL_W'(STALL_LIMIT + 1)) begin
        stall_q <= stall_q + 1'b1;
      end
    end
  end

  // The proofs take these groups one job at a time.
`ifndef OL_FORMAL_SKIP_ORDER
  // Port ownership
  a_port_exclusive: assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(func_access_i) + 32'(test_access_i) + 32'(win_access_i) <= 1);
  a_port_enable: assert property (@(posedge clk_i) disable iff (!rst_ni)
      mem_men_o == (func_access_i || test_access_i || win_access_i));
  a_port_func: assert property (@(posedge clk_i) disable iff (!rst_ni)
      !func_access_i || (func_req_i && func_ready_o && mem_wen_o == func_we_i &&
                         mem_addr_o == (func_addr_i & ADDR_MASK)));
  a_port_test_claimed: assert property (@(posedge clk_i) disable iff (!rst_ni)
      !test_access_i || service || (stat_now_i.mode == CM_CLAIMED && stat_now_i.owned));
  a_port_window: assert property (@(posedge clk_i) disable iff (!rst_ni)
      !win_access_i || (service && !test_access_i));
  a_port_claimed: assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(stat_now_i.mode == CM_CLAIMED && stat_now_i.owned && func_access_i));

  // Queue order and credits
  a_credit_queued: assert property (@(posedge clk_i) disable iff (!rst_ni)
      !ret_o.credit || pending_q != '0);
  a_queue_count: assert property (@(posedge clk_i) disable iff (!rst_ni)
      queue_count_i == pending_q);
  a_idle_empty: assert property (@(posedge clk_i) disable iff (!rst_ni)
      !stat_now_i.test_idle || pending_q == '0);
  a_order_access: assert property (@(posedge clk_i) disable iff (!rst_ni)
      !turn || test_access_i == (in_range_q && kind_q inside {OP_WRITE, OP_READ, OP_READ_RAW}));
  a_order_addr: assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(turn && test_access_i) || (mem_addr_o == addr_q && mem_wen_o == (kind_q == OP_WRITE) &&
                                   mem_bm_o == (kind_q == OP_WRITE ? DATA_MASK : '0)));

`endif

`ifndef OL_FORMAL_SKIP_PROGRESS
  // Progress of a restore
  a_restore_stall: assert property (@(posedge clk_i) disable iff (!rst_ni)
      stall_q <= STALL_LIMIT);
  a_restore_pace: assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(restore_q) <= (STALL_LIMIT + 1) * 32'(restored_q) + 32'(stall_q));
  a_restore_words: assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(restored_q) + 32'(live_count_i) <= WIN_WORDS);
  a_restore_length: assert property (@(posedge clk_i) disable iff (!rst_ni)
      !restore_pending || restore_q < RESTORE_LIMIT);
`endif

  c_restore_stolen: cover property (@(posedge clk_i) disable iff (!rst_ni)
      restore_write && func_req_i && stall_q == STALL_W'(2));
  c_own_restore: cover property (@(posedge clk_i) disable iff (!rst_ni)
      restoring_i && win_access_i && func_req_i);
  c_restore_full: cover property (@(posedge clk_i) disable iff (!rst_ni)
      restore_write && restored_q == WIN_IDX_W'(WIN_WORDS - 1));
  c_order_window: cover property (@(posedge clk_i) disable iff (!rst_ni)
      turn && test_access_i && service);

endmodule

module ol_collar_order_formal
  import ol_pkg::*;
(
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  ctrl_reset_i,
    input logic                  func_req_i,
    input logic                  func_we_i,
    input logic [MAX_ADDR_W-1:0] func_addr_i,
    input logic [MAX_DATA_W-1:0] func_wdata_i,
    input logic [MAX_DATA_W-1:0] func_bmask_i,
    input logic [MAX_DATA_W-1:0] mem_dout_i,
    input test_op_t              op_i,
    input collar_ctrl_t          ctrl_i,
    input chain_ctrl_t           chain_i,
    input logic                  chain_data_i,
    input logic                  chain_update_i,
    input logic                  track_i,
    input logic [MAX_ADDR_W-1:0] watch_i
);

  localparam geom_t GEOM = '{
      addr_bits: 4'd4,
      data_width: 7'd2,
      col_bits: 2'd1,
      req_stages: 2'd0,
      rsp_stages: 2'd0
  };
  localparam int unsigned ADDR_W = int'(GEOM.addr_bits);
  localparam int unsigned DATA_W = int'(GEOM.data_width);
  localparam int unsigned COL_W = int'(GEOM.col_bits);
  localparam int unsigned ROW_W = ADDR_W - COL_W;
  localparam int unsigned ROW_WORDS = 1 << COL_W;
  localparam int unsigned WORDS = 1 << ADDR_W;
  localparam int unsigned COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam logic [MAX_ADDR_W-1:0] ADDR_MASK = {MAX_ADDR_W{1'b1}} >> (MAX_ADDR_W - ADDR_W);

  logic                  func_ready_o;
  logic                  func_rvalid_o;
  logic                  func_err_o;
  logic [MAX_DATA_W-1:0] func_rdata_o;
  logic                  mem_men_o;
  logic                  mem_wen_o;
  logic                  mem_ren_o;
  logic [MAX_ADDR_W-1:0] mem_addr_o;
  logic [MAX_DATA_W-1:0] mem_din_o;
  logic [MAX_DATA_W-1:0] mem_bm_o;
  repair_t               mem_repair_o;
  collar_ret_t           ret_o;
  collar_stat_t          stat_o;
  logic                  chain_data_o;

  // Reset in the first cycle
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  m_reset_first: assume property (@(posedge clk_i) !init_q || !rst_ni);

  // The progress and data jobs send ops on the memory's own addresses with one test pattern,
  // which keeps the queue small. Where a test write lands matters to them, not what it writes.
  test_op_t op;

  always_comb begin
    op = op_i;
`ifdef OL_FORMAL_SMALL_OPS
    op.index = MAX_ADDR_W'(op_i.index[ADDR_W-1:0]);
    op.background = BG_SOLID;
    op.polarity = 1'b0;
    op.element = '0;
    op.step = '0;
    op.retention = 1'b0;
`endif
  end

  // The progress job keeps the repair register empty, since no property reads it.
  chain_ctrl_t chain;
  logic        chain_data;

`ifdef OL_FORMAL_NO_REPAIR
  assign chain = '0;
  assign chain_data = 1'b0;
`else
  assign chain = chain_i;
  assign chain_data = chain_data_i;
`endif

  ol_collar #(
      .MEM_INDEX(0),
      .GEOM     (GEOM)
  ) u_collar (
      .op_i        (op),
      .chain_i     (chain),
      .chain_data_i(chain_data),
      .*
  );

  // The loose bound counts closes and the own restore only, as its k-induction needs.
  logic slide_restore;

  assign slide_restore = u_collar.head_valid && u_collar.head_flags_q.slide &&
      u_collar.u_window.step_q < WIN_IDX_W'(WIN_SLIDE);

`ifdef OL_FORMAL_LOOSE_BOUND
  localparam int unsigned STALL_LIMIT = 3;
  localparam logic COUNT_SLIDES = 1'b0;
`else
  localparam int unsigned STALL_LIMIT = 2;
  localparam logic COUNT_SLIDES = 1'b1;
`endif

  ol_collar_order_check #(
      .MEM_INDEX  (0),
      .GEOM       (GEOM),
      .STALL_LIMIT(STALL_LIMIT)
  ) u_check (
      .stat_now_i     (u_collar.stat_d),
      .queue_count_i  (u_collar.count_q),
      .func_access_i  (u_collar.func_access),
      .test_access_i  (u_collar.test_access),
      .win_access_i   (u_collar.win_access),
      .restoring_i    (u_collar.restoring),
      .close_head_i   (u_collar.head_valid && u_collar.head_flags_q.close),
      .slide_restore_i(slide_restore && COUNT_SLIDES),
      .live_count_i   ((WIN_IDX_W + 1)'($countones(u_collar.u_window.live))),
      .op_i           (op),
      .*
  );

  // The controller's view of the window
  logic                  flush;
  logic                  enqueue;
  logic                  window_q;
  logic                  row_q;
  logic [MAX_ADDR_W-1:0] base_q;
  logic [MAX_ADDR_W-1:0] row_base_q;
  logic                  settle_q;
  logic [COUNT_W-1:0]    pending;
  logic [MAX_ADDR_W-1:0] target;
  logic                  indexed;
  logic                  in_range;
  logic                  in_window;
  logic                  in_row;

  collar_ctrl_t          ctrl_seen;

  assign ctrl_seen = u_check.ctrl_seen_q;
  assign flush = u_check.flush;
  assign enqueue = u_check.enqueue;
  assign pending = u_check.pending_q;
  assign target = u_check.phys_addr(op.index, op.addr_mode);
  assign indexed = op.kind inside {OP_WRITE, OP_READ, OP_READ_RAW};
  assign in_range = (op.index >> ADDR_W) == '0;
  assign in_window = in_range && target >= base_q && target < base_q + MAX_ADDR_W'(WIN_WORDS);
  assign in_row = in_range && target >= row_base_q &&
      target < row_base_q + MAX_ADDR_W'(ROW_WORDS);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_q   <= 1'b0;
      row_q      <= 1'b0;
      base_q     <= '0;
      row_base_q <= '0;
      settle_q   <= 1'b0;
    end else if (flush) begin
      window_q <= 1'b0;
      row_q    <= 1'b0;
      settle_q <= 1'b1;
    end else begin
      if (settle_q && u_collar.stat_d.test_idle) begin
        settle_q <= 1'b0;
      end
      if (enqueue && op.kind == OP_WIN_OPEN) begin
        window_q <= 1'b1;
        base_q   <= op.index;
      end else if (enqueue && op.kind == OP_ROW_OPEN) begin
        window_q   <= 1'b1;
        row_q      <= 1'b1;
        row_base_q <= op.index;
      end else if (enqueue && op.kind == OP_WIN_SLIDE) begin
        base_q <= base_q + MAX_ADDR_W'(WIN_SLIDE);
      end else if (enqueue && op.kind == OP_WIN_CLOSE) begin
        window_q <= 1'b0;
        row_q    <= 1'b0;
      end
    end
  end

  // Controller
  m_op_credit: assume property (@(posedge clk_i) disable iff (!rst_ni)
      !enqueue || pending < COUNT_W'(QUEUE_DEPTH));
  m_op_settle: assume property (@(posedge clk_i) disable iff (!rst_ni) !enqueue || !settle_q);
  m_op_quiet: assume property (@(posedge clk_i) disable iff (!rst_ni)
      !enqueue || !(ctrl_seen.claim || ctrl_seen.finish || ctrl_seen.release_svc));
  m_op_mode: assume property (@(posedge clk_i) disable iff (!rst_ni)
      !enqueue || u_collar.stat_d.mode == CM_SERVICE || (u_collar.stat_d.mode == CM_CLAIMED &&
                                                         op.kind inside {OP_WRITE, OP_READ,
                                                                   OP_READ_RAW, OP_FENCE}));
  m_op_open: assume property (@(posedge clk_i) disable iff (!rst_ni)
      !(enqueue && op.kind == OP_WIN_OPEN) || (!window_q && op.index[1:0] == '0 &&
                                                  op.index <= MAX_ADDR_W'(WORDS - WIN_WORDS)));
  m_op_row_open: assume property (@(posedge clk_i) disable iff (!rst_ni)
      !(enqueue && op.kind == OP_ROW_OPEN) ||
      (!window_q && in_range && op.index[COL_W-1:0] == '0));
  m_op_slide: assume property (@(posedge clk_i) disable iff (!rst_ni)
      !(enqueue && op.kind == OP_WIN_SLIDE) ||
      (window_q && !row_q && base_q <= MAX_ADDR_W'(WORDS - WIN_WORDS - WIN_SLIDE)));
  m_op_close: assume property (@(posedge clk_i) disable iff (!rst_ni)
      !(enqueue && op.kind == OP_WIN_CLOSE) || window_q);
  m_op_in_window: assume property (@(posedge clk_i) disable iff (!rst_ni)
      !(enqueue && u_collar.stat_d.mode == CM_SERVICE && (indexed || op.kind == OP_FENCE)) ||
      (window_q && (op.kind == OP_FENCE || (row_q ? in_row : in_window))));
  m_ctrl_pulse: assume property (@(posedge clk_i) disable iff (!rst_ni)
      32'(ctrl_seen.claim) + 32'(ctrl_seen.finish) + 32'(ctrl_seen.release_svc) <= 1);
  m_claim_idle: assume property (@(posedge clk_i) disable iff (!rst_ni)
      !ctrl_seen.claim || (u_collar.stat_d.test_idle && !window_q && pending == '0));
  m_finish_idle: assume property (@(posedge clk_i) disable iff (!rst_ni)
      !ctrl_seen.finish || pending == '0);
  l_ctrl_seen: assert property (@(posedge clk_i) disable iff (!rst_ni)
      u_collar.ctrl_q == ctrl_seen && u_collar.ctrl_reset_q == u_check.reset_seen_q);

  c_row_restore: cover property (@(posedge clk_i) disable iff (!rst_ni)
      u_check.restore_write && row_q && u_collar.head_flags_q.close && u_check.restored_q == 1);
  c_slide_stolen: cover property (@(posedge clk_i) disable iff (!rst_ni)
      u_check.restore_write && u_collar.head_flags_q.slide && u_check.stall_q == 2'd2);

  // Queue and window invariants that every job uses
  // The order job proves them, and the progress and data jobs, whose harnesses only narrow the
  // inputs, take them as given.
`ifdef OL_FORMAL_QUEUE_PROVED
`define OL_QUEUE_INVARIANT assume
`else
`define OL_QUEUE_INVARIANT assert
`endif
  localparam int unsigned PTR_W = $clog2(QUEUE_DEPTH);

  op_kind_e head_kind;

  assign head_kind = u_collar.head_q.kind;

  l_count: `OL_QUEUE_INVARIANT property (@(posedge clk_i) disable iff (!rst_ni)
      u_collar.count_q == pending && pending <= COUNT_W'(QUEUE_DEPTH) &&
      PTR_W'(u_collar.wr_ptr_q - u_collar.rd_ptr_q) == PTR_W'(pending));
  l_head: `OL_QUEUE_INVARIANT property (@(posedge clk_i) disable iff (!rst_ni)
      u_collar.head_q == u_collar.queue_q[u_collar.rd_ptr_q]);
  l_head_flags: `OL_QUEUE_INVARIANT property (@(posedge clk_i) disable iff (!rst_ni)
      u_collar.head_flags_q.open == (head_kind inside {OP_WIN_OPEN, OP_ROW_OPEN}) &&
      u_collar.head_flags_q.row == (head_kind == OP_ROW_OPEN) &&
      u_collar.head_flags_q.slide == (head_kind == OP_WIN_SLIDE) &&
      u_collar.head_flags_q.close == (head_kind == OP_WIN_CLOSE) &&
      u_collar.head_flags_q.window == (head_kind inside {OP_WIN_OPEN, OP_ROW_OPEN, OP_WIN_SLIDE,
                                                         OP_WIN_CLOSE}) &&
      u_collar.head_flags_q.indexed == (head_kind inside {OP_WRITE, OP_READ, OP_READ_RAW}) &&
      u_collar.head_flags_q.access == (u_collar.head_flags_q.indexed &&
                                       u_collar.head_q.in_range) &&
      u_collar.head_flags_q.write == (head_kind == OP_WRITE) &&
      u_collar.head_flags_q.fence == (head_kind == OP_FENCE));
  logic [WIN_WORDS-1:0] live;
  logic [WIN_WORDS-1:0] saving;

  assign live = u_collar.u_window.live;
  assign saving = u_collar.u_window.saving;

  l_window: `OL_QUEUE_INVARIANT property (@(posedge clk_i) disable iff (!rst_ni)
      !(u_collar.window_open || u_collar.u_window.restoring_q) || u_collar.mode_q == CM_SERVICE);
  logic word_states_ok;

  always_comb begin
    word_states_ok = 1'b1;
    for (int unsigned entry = 0; entry < WIN_WORDS; entry++) begin
      if (u_collar.u_window.state_q[entry] == 2'd3) begin
        word_states_ok = 1'b0;
      end
    end
  end

  l_word_state: `OL_QUEUE_INVARIANT property (@(posedge clk_i) disable iff (!rst_ni) word_states_ok);

`ifndef OL_FORMAL_SKIP_SAVE_ORDER
  // Save order and live words of the window, which the restore bound and the window data need
  // A word is saved only above every other live word, so the lowest live word, which a restore
  // takes first, has its save data unless it is the first word of an open still at the head.
  localparam logic [WIN_IDX_W-1:0] SECOND_STEP = WIN_IDX_W'(1);

  logic                 first_save;

  assign first_save = u_collar.head_valid && u_collar.head_flags_q.open &&
      u_collar.u_window.step_q == SECOND_STEP && !u_collar.u_window.restoring_q;

  logic span_ok;
  logic save_top_ok;
  logic save_alone_ok;

  always_comb begin
    span_ok = 1'b1;
    save_top_ok = 1'b1;
    save_alone_ok = 1'b1;
    for (int unsigned entry = 0; entry < WIN_WORDS; entry++) begin
      if (live[entry] && u_collar.u_window.live_offset[entry] >= ADDR_W'(WIN_WORDS)) begin
        span_ok = 1'b0;
      end
      if (saving[entry] && (live & ~(WIN_WORDS'(1) << entry)) == '0 && !first_save) begin
        save_alone_ok = 1'b0;
      end
      for (int unsigned other = 0; other < WIN_WORDS; other++) begin
        if (other != entry && saving[entry] && live[other] &&
            u_collar.u_window.live_offset[other] >= u_collar.u_window.live_offset[entry]) begin
          save_top_ok = 1'b0;
        end
      end
    end
  end

  l_span: assert property (@(posedge clk_i) disable iff (!rst_ni) span_ok);
  l_save_top: assert property (@(posedge clk_i) disable iff (!rst_ni) save_top_ok);
  l_save_alone: assert property (@(posedge clk_i) disable iff (!rst_ni) save_alone_ok);

  l_restore_ready: assert property (@(posedge clk_i) disable iff (!rst_ni)
      !u_check.restore_pending || u_collar.candidate_ready);

  // Own restore, step count and mode
  l_settle_empty: assert property (@(posedge clk_i) disable iff (!rst_ni)
      !settle_q || (pending == '0 && !window_q));
  l_mode: assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!window_q || u_collar.mode_q == CM_SERVICE) &&
      (!u_collar.owned_q || u_collar.mode_q == CM_CLAIMED));
  l_own_restore: assert property (@(posedge clk_i) disable iff (!rst_ni)
      !u_collar.u_window.restoring_q || (settle_q && u_collar.u_window.step_q == '0));
  l_step_head: assert property (@(posedge clk_i) disable iff (!rst_ni)
      u_collar.u_window.step_q == '0 ||
      (u_collar.head_valid && (u_collar.head_flags_q.open || u_collar.head_flags_q.slide ||
                               u_collar.head_flags_q.close)));

  // Live words at every step of the window command at the queue head
  // The live words sit on one run of offsets from the base. An open has saved the words below
  // its step, a slide has restored the words below its step and then saved up to it, and a
  // close or the collar's own restore takes the run from the bottom. Between commands the run is
  // the window that the controller last opened: none, all eight words or one row.
  typedef enum logic [1:0] {
    KIND_NONE,
    KIND_FULL,
    KIND_ROW
  } window_kind_e;

  function automatic window_kind_e kind_after(input window_kind_e previous, input op_kind_e kind);
    unique case (kind)
      OP_WIN_OPEN: return KIND_FULL;
      OP_ROW_OPEN: return KIND_ROW;
      OP_WIN_CLOSE: return KIND_NONE;
      default: return previous;
    endcase
  endfunction

  function automatic logic [WIN_WORDS-1:0] run(input int lo, input int hi);
    return WIN_WORDS'(((1 << hi) - 1) & ~((1 << lo) - 1));
  endfunction

  function automatic logic row_run(input logic [WIN_WORDS-1:0] words, input int count);
    return words == run(0, count) || words == run(2 - count, 2) || words == run(4 - count, 4);
  endfunction

  window_kind_e [QUEUE_DEPTH-1:0] kind_before_q;
  window_kind_e                   window_kind;

  assign window_kind = !window_q ? KIND_NONE : row_q ? KIND_ROW : KIND_FULL;

  always_ff @(posedge clk_i) begin
    if (enqueue) begin
      kind_before_q[u_collar.wr_ptr_q] <= window_kind;
    end
  end

  logic [WIN_WORDS-1:0] live_run;
  logic [WIN_WORDS-1:0] low_run;
  logic                 run_ok;
  logic                 kinds_ok;
  int                   step;
  int                   row_low;
  window_kind_e         head_before;
  window_kind_e         idle_kind;

  always_comb begin
    for (int unsigned offset = 0; offset < WIN_WORDS; offset++) begin
      live_run[offset] = live[WIN_IDX_W'({u_collar.u_window.base_q, 2'b00} + offset)];
    end
    step = int'(u_collar.u_window.step_q);
    row_low = int'(u_collar.head_q.addr[1:0]);
    head_before = kind_before_q[u_collar.rd_ptr_q];
    idle_kind = u_collar.head_valid ? head_before : window_kind;
    // One run, of any length, at any place
    low_run = live_run & ~(live_run - 1'b1);
    run_ok = ((live_run + low_run) & live_run) == '0;
    if (flush || u_collar.u_window.restoring_q) begin
      // the run only
    end else if (u_collar.head_valid && u_collar.head_flags_q.open) begin
      run_ok = head_before == KIND_NONE &&
          live_run == (u_collar.head_flags_q.row ? run(row_low, row_low + step) : run(0, step)) &&
          (step == 0 || u_collar.u_window.base_q == u_collar.head_q.addr[ADDR_W-1:2]) &&
          (!u_collar.head_flags_q.row || step < ROW_WORDS);
    end else if (u_collar.head_valid && u_collar.head_flags_q.slide) begin
      run_ok = head_before == KIND_FULL &&
          live_run == (step < WIN_SLIDE ? run(step, WIN_WORDS) : run(0, step));
    end else if (u_collar.head_valid && u_collar.head_flags_q.close) begin
      run_ok = (head_before == KIND_FULL && live_run == run(step, WIN_WORDS)) ||
          (head_before == KIND_ROW && step < 2 && row_run(live_run, 2 - step));
    end else begin
      run_ok = idle_kind == KIND_NONE ? live_run == '0 :
               idle_kind == KIND_FULL ? live_run == '1 : row_run(live_run, 2);
    end
    // The window before each queued op follows from the one before it, and the last queued op
    // leaves the controller's own view.
    kinds_ok = window_q || !row_q;
    for (int unsigned ahead = 0; ahead < QUEUE_DEPTH; ahead++) begin
      logic [PTR_W-1:0]      slot;
      window_kind_e          prior;
      window_kind_e          next_kind;
      logic [MAX_ADDR_W-1:0] queued_addr;
      logic                  window_cmd;
      slot = u_collar.rd_ptr_q + PTR_W'(ahead);
      prior = kind_before_q[slot];
      queued_addr = u_collar.queue_q[slot].addr;
      window_cmd = u_collar.queue_q[slot].kind inside {OP_WIN_OPEN, OP_ROW_OPEN, OP_WIN_SLIDE,
                                                       OP_WIN_CLOSE};
      next_kind = kind_after(prior, u_collar.queue_q[slot].kind);
      if (ahead < int'(pending)) begin
        // Each command as the controller may send it
        if (!(prior inside {KIND_NONE, KIND_FULL, KIND_ROW}) ||
            (window_cmd && (u_collar.mode_q != CM_SERVICE || (queued_addr >> ADDR_W) != '0))) begin
          kinds_ok = 1'b0;
        end
        unique case (u_collar.queue_q[slot].kind)
          OP_WIN_OPEN:
          kinds_ok &= prior == KIND_NONE && queued_addr[1:0] == '0 &&
              queued_addr <= MAX_ADDR_W'(WORDS - WIN_WORDS);
          OP_ROW_OPEN: kinds_ok &= prior == KIND_NONE && queued_addr[COL_W-1:0] == '0;
          OP_WIN_SLIDE: kinds_ok &= prior == KIND_FULL;
          OP_WIN_CLOSE: kinds_ok &= prior != KIND_NONE;
          default: ;
        endcase
        if (ahead + 1 < int'(pending)) begin
          if (kind_before_q[PTR_W'(slot + 1'b1)] != next_kind) begin
            kinds_ok = 1'b0;
          end
        end else if (window_kind != next_kind) begin
          kinds_ok = 1'b0;
        end
      end
    end
  end

  l_live_run: assert property (@(posedge clk_i) disable iff (!rst_ni) run_ok);
  l_kinds: assert property (@(posedge clk_i) disable iff (!rst_ni) flush || kinds_ok);

  // Window address before each queued op
  // The data job needs the words that the controller believes open to be the live ones, so we
  // follow the address through the queue as we follow the kind.
  function automatic logic [ADDR_W-1:0] base_after(input logic [ADDR_W-1:0] previous,
                                                   input op_kind_e kind,
                                                   input logic [ADDR_W-1:0] addr);
    unique case (kind)
      OP_WIN_OPEN, OP_ROW_OPEN: return addr;
      OP_WIN_SLIDE: return previous + ADDR_W'(WIN_SLIDE);
      default: return previous;
    endcase
  endfunction

  logic [QUEUE_DEPTH-1:0][ADDR_W-1:0] base_before_q;
  logic [ADDR_W-1:0]                  view_base;

  assign view_base = ADDR_W'(row_q ? row_base_q : base_q);

  always_ff @(posedge clk_i) begin
    if (enqueue) begin
      base_before_q[u_collar.wr_ptr_q] <= view_base;
    end
  end

  logic              bases_ok;
  logic              window_at_base;
  logic [ADDR_W-1:0] head_base;
  logic [ADDR_W-1:0] idle_base;
  int                row_offset;

  always_comb begin
    head_base = base_before_q[u_collar.rd_ptr_q];
    idle_base = u_collar.head_valid ? head_base : view_base;
    bases_ok = (!window_q || row_q ||
                (base_q[1:0] == '0 && base_q <= MAX_ADDR_W'(WORDS - WIN_WORDS))) &&
        (!row_q || (row_base_q[COL_W-1:0] == '0 && (row_base_q >> ADDR_W) == '0));
    for (int unsigned ahead = 0; ahead < QUEUE_DEPTH; ahead++) begin
      logic [PTR_W-1:0]  slot;
      logic [ADDR_W-1:0] next_base;
      window_kind_e      next_kind;
      slot = u_collar.rd_ptr_q + PTR_W'(ahead);
      next_base = base_after(base_before_q[slot], u_collar.queue_q[slot].kind,
                             ADDR_W'(u_collar.queue_q[slot].addr));
      next_kind = kind_after(kind_before_q[slot], u_collar.queue_q[slot].kind);
      if (ahead < int'(pending) &&
          ((kind_before_q[slot] == KIND_FULL && base_before_q[slot][1:0] != '0) ||
           (kind_before_q[slot] == KIND_ROW && base_before_q[slot][COL_W-1:0] != '0))) begin
        bases_ok = 1'b0;
      end
      if (ahead < int'(pending) && next_kind != KIND_NONE) begin
        if (ahead + 1 < int'(pending)) begin
          bases_ok &= base_before_q[PTR_W'(slot + 1'b1)] == next_base;
        end else begin
          bases_ok &= view_base == next_base;
        end
      end
    end
    // The window part keeps the base of the row or window, and a slide moves it at step 4.
    row_offset = int'(idle_base[1:0]);
    window_at_base = 1'b1;
    if (flush || u_collar.u_window.restoring_q ||
        (u_collar.head_valid && u_collar.head_flags_q.open)) begin
      // checked by l_live_run
    end else if (u_collar.head_valid && u_collar.head_flags_q.slide) begin
      window_at_base = u_collar.u_window.base_q ==
          head_base[ADDR_W-1:2] + (ADDR_W - 2)'(step >= WIN_SLIDE);
    end else if (u_collar.head_valid && u_collar.head_flags_q.close) begin
      window_at_base = u_collar.u_window.base_q == head_base[ADDR_W-1:2] &&
          (head_before != KIND_ROW || live_run == run(row_offset + step, row_offset + 2));
    end else if (idle_kind == KIND_FULL) begin
      window_at_base = u_collar.u_window.base_q == idle_base[ADDR_W-1:2];
    end else if (idle_kind == KIND_ROW) begin
      window_at_base = u_collar.u_window.base_q == idle_base[ADDR_W-1:2] &&
          live_run == run(row_offset, row_offset + 2);
    end
  end

  l_bases: assert property (@(posedge clk_i) disable iff (!rst_ni) flush || bases_ok);
  l_window_base: assert property (@(posedge clk_i) disable iff (!rst_ni) window_at_base);
`endif

`ifndef OL_FORMAL_SKIP_ORDER
  // Induction invariants that tie the checker to the tracked op
  logic [PTR_W-1:0] tracked_slot;
  logic tracked_indexed;

  assign tracked_slot = u_collar.rd_ptr_q + PTR_W'(u_check.ahead_q);
  assign tracked_indexed = u_check.kind_q inside {OP_WRITE, OP_READ, OP_READ_RAW};

  l_tracked: assert property (@(posedge clk_i) disable iff (!rst_ni)
      !u_check.tracking_q || (u_check.ahead_q < pending &&
                              u_collar.queue_q[tracked_slot].kind == u_check.kind_q &&
                              u_collar.queue_q[tracked_slot].in_range == u_check.in_range_q &&
                              (!tracked_indexed ||
                               (u_collar.queue_q[tracked_slot].addr & ADDR_MASK) ==
                               u_check.addr_q)));
`endif

`ifdef OL_FORMAL_DATA
  // Functional data through windows and repairs
  // The macro is modelled only where the watched word can live: its array word and the word of
  // its column in each spare row. Reads elsewhere return free data.
  typedef enum logic [1:0] {
    CELL_NONE,
    CELL_ARRAY,
    CELL_SPARE0,
    CELL_SPARE1
  } cell_e;

  function automatic cell_e cell_of(input logic [ADDR_W-1:0] addr, input repair_t repair,
                                    input logic [ADDR_W-1:0] watch);
    logic [ROW_W-1:0] row;
    row = addr[ADDR_W-1:COL_W];
    if (addr[COL_W-1:0] != watch[COL_W-1:0]) begin
      return CELL_NONE;
    end else if (repair.row0_en && row == repair.row0[ROW_W-1:0]) begin
      return CELL_SPARE0;
    end else if (repair.row1_en && row == repair.row1[ROW_W-1:0]) begin
      return CELL_SPARE1;
    end else if (addr == watch) begin
      return CELL_ARRAY;
    end
    return CELL_NONE;
  endfunction

  logic [ADDR_W-1:0] watch_q;

  always_ff @(posedge clk_i) begin
    if (init_q) begin
      watch_q <= watch_i[ADDR_W-1:0];
    end
  end

  logic  [3:0][DATA_W-1:0] cell_q;
  cell_e                   access_cell;
  cell_e                   read_cell_q;
  logic                    macro_write;
  logic  [DATA_W-1:0]      write_mask;

  assign access_cell = cell_of(mem_addr_o[ADDR_W-1:0], mem_repair_o, watch_q);
  assign macro_write = mem_men_o && mem_wen_o && access_cell != CELL_NONE;
  assign write_mask = mem_bm_o[DATA_W-1:0];

  always_ff @(posedge clk_i) begin
    if (macro_write) begin
      cell_q[access_cell] <= (cell_q[access_cell] & ~write_mask) |
          (mem_din_o[DATA_W-1:0] & write_mask);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_cell_q <= CELL_NONE;
    end else begin
      read_cell_q <= (mem_men_o && mem_ren_o) ? access_cell : CELL_NONE;
    end
  end

  m_macro_read: assume property (@(posedge clk_i)
      read_cell_q == CELL_NONE || mem_dout_i[DATA_W-1:0] == cell_q[read_cell_q]);

  // Repair updates as the controller makes them. In service one free row entry is taken for a
  // row of the window, or nothing changes. Any other update voids the data.
  repair_t               repair_now;
  repair_t               repair_new;
  logic [ROW_W-1:0]      new_row;
  logic [MAX_ADDR_W-1:0] row_first;
  logic                  row_redirected;
  logic                  take_entry0;
  logic                  take_entry1;
  logic                  service_update;

  assign repair_now = u_collar.repair_q;
  assign repair_new = repair_t'(u_collar.segment_q);
  assign take_entry0 = !repair_now.row0_en && repair_new.row0_en &&
      repair_new[$bits(repair_t)-1:MAX_ROW_W+1] == repair_now[$bits(repair_t)-1:MAX_ROW_W+1];
  assign take_entry1 = !repair_now.row1_en && repair_new.row1_en &&
      repair_new.io_en == repair_now.io_en && repair_new.io_idx == repair_now.io_idx &&
      repair_new.row0_en == repair_now.row0_en && repair_new.row0 == repair_now.row0;
  assign new_row = take_entry0 ? repair_new.row0[ROW_W-1:0] : repair_new.row1[ROW_W-1:0];

  // The controller remaps only a row of its open window, once every op it sent has left the queue
  // (after the fence beat), and before it sends the slide or close.
  assign row_first = MAX_ADDR_W'({new_row, COL_W'(0)});
  assign row_redirected = window_q && pending == '0 && !flush &&
      (row_q ? row_first == row_base_q :
               row_first >= base_q && row_first + MAX_ADDR_W'(ROW_WORDS) <=
                                      base_q + MAX_ADDR_W'(WIN_WORDS));

  assign service_update = u_collar.stat_d.mode == CM_SERVICE && u_collar.stat_d.repair_loaded &&
      (repair_new == repair_now || ((take_entry0 || take_entry1) && row_redirected));

  // Last functional write of the watched word, bit by bit
  logic              watch_func;
  logic              watch_write;
  logic [DATA_W-1:0] expect_q;
  logic [DATA_W-1:0] known_q;
  logic              check_q;
  logic [DATA_W-1:0] check_expect_q;
  logic [DATA_W-1:0] check_known_q;

  assign watch_func = func_req_i && func_ready_o && (func_addr_i & ADDR_MASK) == MAX_ADDR_W'(watch_q);
  assign watch_write = watch_func && func_we_i && u_collar.stat_d.mode != CM_CLAIMED;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expect_q       <= '0;
      known_q        <= '0;
      check_q        <= 1'b0;
      check_expect_q <= '0;
      check_known_q  <= '0;
    end else begin
      if (ctrl_seen.claim || (chain_update_i && !ctrl_reset_i && !service_update)) begin
        known_q <= '0;
      end else if (watch_write) begin
        expect_q <= (expect_q & ~func_bmask_i[DATA_W-1:0]) |
            (func_wdata_i[DATA_W-1:0] & func_bmask_i[DATA_W-1:0]);
        known_q  <= known_q | func_bmask_i[DATA_W-1:0];
      end
      check_q        <= watch_func && !func_we_i && u_collar.stat_d.mode == CM_SERVICE;
      check_expect_q <= expect_q;
      check_known_q  <= known_q;
    end
  end

`ifndef OL_FORMAL_SKIP_SAVE_ORDER
  // Where the watched word is kept
  // A word in the window has its data in the shadow buffer, or in the save read in flight while
  // it is saving. Any other word has its data in the cell that the repair selects.
  logic [WIN_IDX_W-1:0] watch_entry;
  logic                 watch_held;
  logic                 watch_redirected;
  logic                 watch_saving;
  cell_e                watch_cell;

  assign watch_entry = watch_q[WIN_IDX_W-1:0];
  assign watch_held = u_collar.u_window.live[watch_entry] &&
      u_collar.u_window.high_q[watch_entry] == watch_q[ADDR_W-1:WIN_IDX_W];
  assign watch_redirected = watch_held && !u_collar.u_window.saving[watch_entry];
  assign watch_saving = watch_held && u_collar.u_window.saving[watch_entry];
  assign watch_cell = cell_of(watch_q, mem_repair_o, watch_q);

  l_data_claimed: assert property (@(posedge clk_i) disable iff (!rst_ni)
      u_collar.mode_q != CM_CLAIMED || known_q == '0);
  l_data_shadow: assert property (@(posedge clk_i) disable iff (!rst_ni)
      !watch_redirected ||
      ((u_collar.u_window.shadow_q[watch_entry] ^ expect_q) & known_q) == '0);
  l_data_saving: assert property (@(posedge clk_i) disable iff (!rst_ni)
      !watch_saving || (read_cell_q != CELL_NONE &&
                        ((cell_q[read_cell_q] ^ expect_q) & known_q) == '0));
  l_data_cell: assert property (@(posedge clk_i) disable iff (!rst_ni)
      watch_held || u_collar.mode_q == CM_CLAIMED ||
      ((cell_q[watch_cell] ^ expect_q) & known_q) == '0);
`endif

  a_data_read: assert property (@(posedge clk_i) disable iff (!rst_ni)
      !check_q || ((func_rdata_o[DATA_W-1:0] ^ check_expect_q) & check_known_q) == '0);

  c_data_spare: cover property (@(posedge clk_i) disable iff (!rst_ni)
      check_q && check_known_q == '1 && u_collar.rsp_data_q &&
      cell_of(watch_q, mem_repair_o, watch_q) inside {CELL_SPARE0, CELL_SPARE1});
  c_data_update: cover property (@(posedge clk_i) disable iff (!rst_ni)
      chain_update_i && service_update && repair_new != repair_now && known_q == '1);
  c_data_shadow: cover property (@(posedge clk_i) disable iff (!rst_ni)
      check_q && check_known_q == '1 && u_collar.rsp_shadow_q);
`endif

endmodule
