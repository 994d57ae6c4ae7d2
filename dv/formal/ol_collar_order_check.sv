// Formal checker of the collar's queue order, port ownership and window restore, in every mode

module ol_collar_order_check
  import ol_pkg::*;
#(
    parameter int unsigned MEM_INDEX = 0,
    parameter geom_t GEOM = GEOM_MIXED[0],
    // Cycles in a row that a restore may go without a write
    parameter int unsigned STALL_LIMIT = 3,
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

  // Length of a restore, from a close at the queue head or the own restore after a flush
  logic                   restore_pending;
  logic                   restore_write;
  logic [  STALL_W-1:0]   stall_q;
  logic [RESTORE_W-1:0]   restore_q;
  logic [WIN_IDX_W:0]     restored_q;

  assign restore_pending = service && !flush && stat_now_i.window_open &&
      (restoring_i || close_head_i);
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

  // The proof splits these into two jobs, because the progress bounds need a bounded check.
`ifndef OL_FORMAL_PROGRESS_ONLY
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

`ifndef OL_FORMAL_ORDER_ONLY
  // Progress of a restore
  a_restore_stall: assert property (@(posedge clk_i) disable iff (!rst_ni)
      stall_q <= STALL_LIMIT);
  a_restore_pace: assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(restore_q) <= (STALL_LIMIT + 1) * 32'(restored_q) + 32'(stall_q));
  a_restore_words: assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(restored_q) + 32'(live_count_i) <= WIN_WORDS);
  a_restore_length: assert property (@(posedge clk_i) disable iff (!rst_ni)
      restore_q <= RESTORE_LIMIT);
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
    input logic                  track_i
);

  localparam geom_t GEOM = '{
      addr_bits: 4'd4,
      data_width: 7'd2,
      col_bits: 2'd1,
      req_stages: 2'd0,
      rsp_stages: 2'd0
  };
  localparam int unsigned WORDS = 1 << GEOM.addr_bits;
  localparam int unsigned COUNT_W = $clog2(QUEUE_DEPTH + 1);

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

  ol_collar #(
      .MEM_INDEX(0),
      .GEOM     (GEOM)
  ) u_collar (
      .*
  );

  ol_collar_order_check #(
      .MEM_INDEX(0),
      .GEOM     (GEOM)
  ) u_check (
      .stat_now_i   (u_collar.stat_d),
      .queue_count_i(u_collar.count_q),
      .func_access_i(u_collar.func_access),
      .test_access_i(u_collar.test_access),
      .win_access_i (u_collar.win_access),
      .restoring_i  (u_collar.restoring),
      .close_head_i (u_collar.head_valid && u_collar.head_flags_q.close),
      .live_count_i ((WIN_IDX_W + 1)'($countones(u_collar.u_window.live))),
      .*
  );

  // The controller's view of the window
  logic                  flush;
  logic                  enqueue;
  logic                  window_q;
  logic [MAX_ADDR_W-1:0] base_q;
  logic                  settle_q;
  logic [COUNT_W-1:0]    pending;
  logic [MAX_ADDR_W-1:0] target;
  logic                  indexed;
  logic                  in_window;

  collar_ctrl_t          ctrl_seen;

  assign ctrl_seen = u_check.ctrl_seen_q;
  assign flush = u_check.flush;
  assign enqueue = u_check.enqueue;
  assign pending = u_check.pending_q;
  assign target = u_check.phys_addr(op_i.index, op_i.addr_mode);
  assign indexed = op_i.kind inside {OP_WRITE, OP_READ, OP_READ_RAW};
  assign in_window = (op_i.index >> GEOM.addr_bits) == '0 && target >= base_q &&
      target < base_q + MAX_ADDR_W'(WIN_WORDS);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_q <= 1'b0;
      base_q   <= '0;
      settle_q <= 1'b0;
    end else if (flush) begin
      window_q <= 1'b0;
      settle_q <= 1'b1;
    end else begin
      if (settle_q && u_collar.stat_d.test_idle) begin
        settle_q <= 1'b0;
      end
      if (enqueue && op_i.kind == OP_WIN_OPEN) begin
        window_q <= 1'b1;
        base_q   <= op_i.index;
      end else if (enqueue && op_i.kind == OP_WIN_SLIDE) begin
        base_q <= base_q + MAX_ADDR_W'(WIN_SLIDE);
      end else if (enqueue && op_i.kind == OP_WIN_CLOSE) begin
        window_q <= 1'b0;
      end
    end
  end

  // Controller
  m_op_credit: assume property (@(posedge clk_i) disable iff (!rst_ni)
      !enqueue || pending < COUNT_W'(QUEUE_DEPTH));
  m_op_settle: assume property (@(posedge clk_i) disable iff (!rst_ni) !enqueue || !settle_q);
  m_op_kind: assume property (@(posedge clk_i) disable iff (!rst_ni)
      !enqueue || op_i.kind inside {OP_WRITE, OP_READ, OP_READ_RAW, OP_WIN_OPEN, OP_WIN_SLIDE,
                                    OP_WIN_CLOSE, OP_FENCE});
  m_op_quiet: assume property (@(posedge clk_i) disable iff (!rst_ni)
      !enqueue || !(ctrl_seen.claim || ctrl_seen.finish || ctrl_seen.release_svc));
  m_op_mode: assume property (@(posedge clk_i) disable iff (!rst_ni)
      !enqueue || u_collar.stat_d.mode == CM_SERVICE || (u_collar.stat_d.mode == CM_CLAIMED &&
                                                 op_i.kind inside {OP_WRITE, OP_READ,
                                                                   OP_READ_RAW, OP_FENCE}));
  m_op_open: assume property (@(posedge clk_i) disable iff (!rst_ni)
      !(enqueue && op_i.kind == OP_WIN_OPEN) || (!window_q && op_i.index[1:0] == '0 &&
                                                  op_i.index <= MAX_ADDR_W'(WORDS - WIN_WORDS)));
  m_op_slide: assume property (@(posedge clk_i) disable iff (!rst_ni)
      !(enqueue && op_i.kind == OP_WIN_SLIDE) ||
      (window_q && base_q <= MAX_ADDR_W'(WORDS - WIN_WORDS - WIN_SLIDE)));
  m_op_close: assume property (@(posedge clk_i) disable iff (!rst_ni)
      !(enqueue && op_i.kind == OP_WIN_CLOSE) || window_q);
  m_op_in_window: assume property (@(posedge clk_i) disable iff (!rst_ni)
      !(enqueue && u_collar.stat_d.mode == CM_SERVICE && (indexed || op_i.kind == OP_FENCE)) ||
      (window_q && (op_i.kind == OP_FENCE || in_window)));
  m_ctrl_pulse: assume property (@(posedge clk_i) disable iff (!rst_ni)
      32'(ctrl_seen.claim) + 32'(ctrl_seen.finish) + 32'(ctrl_seen.release_svc) <= 1);
  m_claim_idle: assume property (@(posedge clk_i) disable iff (!rst_ni)
      !ctrl_seen.claim || (u_collar.stat_d.test_idle && !window_q && pending == '0));
  m_finish_idle: assume property (@(posedge clk_i) disable iff (!rst_ni)
      !ctrl_seen.finish || pending == '0);
  l_ctrl_seen: assert property (@(posedge clk_i) disable iff (!rst_ni)
      u_collar.ctrl_q == ctrl_seen && u_collar.ctrl_reset_q == u_check.reset_seen_q);


  // Induction invariants that tie the checker to the collar's queue
  localparam int unsigned PTR_W = $clog2(QUEUE_DEPTH);
  localparam logic [MAX_ADDR_W-1:0] ADDR_MASK = {MAX_ADDR_W{1'b1}} >> (MAX_ADDR_W - GEOM.addr_bits);

  logic [PTR_W-1:0] tracked_slot;
  logic tracked_indexed;

  assign tracked_slot = u_collar.rd_ptr_q + PTR_W'(u_check.ahead_q);
  assign tracked_indexed = u_check.kind_q inside {OP_WRITE, OP_READ, OP_READ_RAW};

  l_count: assert property (@(posedge clk_i) disable iff (!rst_ni)
      u_collar.count_q == pending && pending <= COUNT_W'(QUEUE_DEPTH) &&
      PTR_W'(u_collar.wr_ptr_q - u_collar.rd_ptr_q) == PTR_W'(pending));
  l_window: assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(u_collar.window_open || u_collar.u_window.restoring_q) || u_collar.mode_q == CM_SERVICE);
  for (genvar entry = 0; entry < WIN_WORDS; entry++) begin : g_word
    l_word_state: assert property (@(posedge clk_i) disable iff (!rst_ni)
        u_collar.u_window.state_q[entry] != 2'd3);
  end

  l_head: assert property (@(posedge clk_i) disable iff (!rst_ni)
      u_collar.head_q == u_collar.queue_q[u_collar.rd_ptr_q]);
  l_tracked: assert property (@(posedge clk_i) disable iff (!rst_ni)
      !u_check.tracking_q || (u_check.ahead_q < pending &&
                              u_collar.queue_q[tracked_slot].kind == u_check.kind_q &&
                              u_collar.queue_q[tracked_slot].in_range == u_check.in_range_q &&
                              (!tracked_indexed ||
                               (u_collar.queue_q[tracked_slot].addr & ADDR_MASK) ==
                               u_check.addr_q)));

endmodule
