// Formal checker of the memory collar, with a proof harness at 256 words of 8 bits

module ol_collar_check
  import ol_pkg::*;
#(
    parameter int unsigned MEM_INDEX = 0,
    parameter geom_t GEOM = GEOM_MIXED[0],
    localparam int unsigned COUNT_W = $clog2(QUEUE_DEPTH + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic ctrl_reset_i,

    input logic                  func_req_i,
    input logic                  func_we_i,
    input logic [MAX_ADDR_W-1:0] func_addr_i,
    input logic [MAX_DATA_W-1:0] func_wdata_i,
    input logic [MAX_DATA_W-1:0] func_bmask_i,
    input logic                  func_ready_o,
    input logic                  func_rvalid_o,
    input logic                  func_err_o,
    input logic [MAX_DATA_W-1:0] func_rdata_o,

    input logic                  mem_men_o,
    input logic                  mem_wen_o,
    input logic                  mem_ren_o,
    input logic [MAX_ADDR_W-1:0] mem_addr_o,
    input logic [MAX_DATA_W-1:0] mem_din_o,
    input logic [MAX_DATA_W-1:0] mem_bm_o,
    input logic [MAX_DATA_W-1:0] mem_dout_i,

    input test_op_t     op_i,
    input collar_ret_t  ret_o,
    input collar_ctrl_t ctrl_i,
    input collar_stat_t stat_o,
    input logic         chain_update_i,

    // Occupancy of the collar's own queue
    input logic [COUNT_W-1:0] queue_count_i,

    // Picks the op whose progress is followed
    input logic track_i
);

  localparam int unsigned ADDR_W = int'(GEOM.addr_bits);
  localparam int unsigned DATA_W = int'(GEOM.data_width);
  localparam logic [MAX_ADDR_W-1:0] ADDR_MASK = {MAX_ADDR_W{1'b1}} >> (MAX_ADDR_W - ADDR_W);
  localparam logic [MAX_DATA_W-1:0] DATA_MASK = {MAX_DATA_W{1'b1}} >> (MAX_DATA_W - DATA_W);
  localparam int unsigned PTR_W = $clog2(QUEUE_DEPTH);
  localparam logic [COUNT_W-1:0] DEPTH = COUNT_W'(QUEUE_DEPTH);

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

  // Mode and ownership
  collar_mode_e mode_q;
  collar_mode_e mode_next;
  logic owned_q;
  logic loaded_q;

  always_comb begin
    mode_next = mode_q;
    if (mode_q == CM_SERVICE && ctrl_seen_q.claim) begin
      mode_next = CM_CLAIMED;
    end else if (mode_q == CM_CLAIMED && ctrl_seen_q.finish) begin
      mode_next = CM_DIRTY;
    end else if (mode_q == CM_DIRTY && ctrl_seen_q.claim) begin
      mode_next = CM_CLAIMED;
    end else if (mode_q == CM_DIRTY && ctrl_seen_q.release_svc) begin
      mode_next = CM_SERVICE;
    end
  end

  // Functional side
  logic func_xfer;
  logic func_refused;
  logic func_access;

  assign func_xfer = func_req_i && func_ready_o;
  assign func_refused = func_xfer && (mode_q == CM_CLAIMED || (mode_q == CM_DIRTY && !func_we_i));
  assign func_access = func_xfer && !func_refused;

  // A read accepted in the claim cycle returns its data in the next cycle, and the test side
  // owns the port from the cycle after that.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mode_q   <= CM_SERVICE;
      owned_q  <= 1'b0;
      loaded_q <= 1'b0;
    end else begin
      mode_q  <= mode_next;
      owned_q <= (mode_next == CM_CLAIMED) && !(func_access && !func_we_i);
      if (chain_update_i && !ctrl_reset_i) begin
        loaded_q <= 1'b1;
      end
    end
  end

  // Responses due
  logic read_xfer_q;
  logic read_served_q;
  logic refused_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_xfer_q   <= 1'b0;
      read_served_q <= 1'b0;
      refused_q     <= 1'b0;
    end else begin
      read_xfer_q   <= func_xfer && !func_we_i;
      read_served_q <= func_access && !func_we_i;
      refused_q     <= func_refused;
    end
  end

  // Queue model
  typedef struct packed {
    logic fence;
    logic read;
    logic in_range;
  } entry_t;

  logic flush;
  logic enqueue;
  entry_t entry_in;
  entry_t [QUEUE_DEPTH-1:0] entries_q;
  logic [PTR_W-1:0] wr_ptr_q;
  logic [PTR_W-1:0] rd_ptr_q;
  logic [COUNT_W-1:0] pending_q;
  entry_t head;
  logic test_access;
  logic beat_due_q;
  logic beat_fence_q;
  logic beat_read_q;

  assign flush = reset_seen_q || ctrl_seen_q.resync;
  assign enqueue = op_i.valid && op_i.mask[MEM_INDEX] && !flush && !ctrl_reset_i;
  assign entry_in.fence = (op_i.kind == OP_FENCE);
  assign entry_in.read = (op_i.kind == OP_READ) || (op_i.kind == OP_READ_RAW);
  assign entry_in.in_range = (op_i.index & ~ADDR_MASK) == '0;
  assign head = entries_q[rd_ptr_q];
  assign test_access = ret_o.credit && !head.fence && head.in_range;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entries_q <= '0;
      wr_ptr_q  <= '0;
      rd_ptr_q  <= '0;
      pending_q <= '0;
    end else if (flush) begin
      wr_ptr_q  <= '0;
      rd_ptr_q  <= '0;
      pending_q <= '0;
    end else begin
      if (enqueue) begin
        entries_q[wr_ptr_q] <= entry_in;
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (ret_o.credit) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      pending_q <= pending_q + COUNT_W'(enqueue) - COUNT_W'(ret_o.credit);
    end
  end

  // Return beats due
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_due_q   <= 1'b0;
      beat_fence_q <= 1'b0;
      beat_read_q  <= 1'b0;
    end else begin
      beat_due_q   <= ret_o.credit && (head.fence || (head.read && head.in_range));
      beat_fence_q <= ret_o.credit && head.fence;
      beat_read_q  <= ret_o.credit && head.read && head.in_range;
    end
  end

  // Progress of one op picked at its enqueue
  logic tracking_q;
  logic [COUNT_W-1:0] ahead_q;
  logic [COUNT_W-1:0] waited_q;
  logic eligible;

  assign eligible = tracking_q && owned_q && mode_q == CM_CLAIMED && !func_req_i && !flush;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tracking_q <= 1'b0;
      ahead_q    <= '0;
      waited_q   <= '0;
    end else if (!tracking_q) begin
      if (enqueue && track_i) begin
        tracking_q <= 1'b1;
        ahead_q    <= pending_q - COUNT_W'(ret_o.credit);
        waited_q   <= '0;
      end
    end else if (flush) begin
      tracking_q <= 1'b0;
    end else begin
      if (ret_o.credit) begin
        if (ahead_q == '0) begin
          tracking_q <= 1'b0;
        end else begin
          ahead_q <= ahead_q - 1'b1;
        end
      end
      if (eligible && waited_q != DEPTH) begin
        waited_q <= waited_q + 1'b1;
      end
    end
  end

  // Status leaves a register one cycle after the collar's own state
  collar_mode_e stat_mode_q;
  logic         stat_owned_q;
  logic         stat_refused_q;
  logic         stat_idle_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stat_mode_q    <= CM_SERVICE;
      stat_owned_q   <= 1'b0;
      stat_refused_q <= 1'b0;
      stat_idle_q    <= 1'b1;
    end else begin
      stat_mode_q    <= mode_q;
      stat_owned_q   <= owned_q;
      stat_refused_q <= refused_q;
      stat_idle_q    <= pending_q == '0 && !beat_due_q;
    end
  end

  // Environment
  m_op_credit: assume property (@(posedge clk_i) disable iff (!rst_ni)
      !enqueue || pending_q < DEPTH);
  m_op_kind: assume property (@(posedge clk_i) disable iff (!rst_ni)
      !enqueue || op_i.kind inside {OP_WRITE, OP_READ, OP_READ_RAW, OP_FENCE});
  m_ctrl_pulse: assume property (@(posedge clk_i) disable iff (!rst_ni)
      32'(ctrl_seen_q.claim) + 32'(ctrl_seen_q.finish) + 32'(ctrl_seen_q.release_svc) <= 1);

  // Ownership
  a_mode: assert property (@(posedge clk_i) disable iff (!rst_ni) stat_o.mode == stat_mode_q);
  a_owned: assert property (@(posedge clk_i) disable iff (!rst_ni) stat_o.owned == stat_owned_q);
  a_port_exclusive: assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(func_access && test_access));
  a_port_source: assert property (@(posedge clk_i) disable iff (!rst_ni)
      mem_men_o == (func_access || test_access));
  a_port_owned: assert property (@(posedge clk_i) disable iff (!rst_ni)
      !mem_men_o || func_access || (mode_q == CM_CLAIMED && owned_q));
  a_port_func: assert property (@(posedge clk_i) disable iff (!rst_ni)
      !func_access || (mem_wen_o == func_we_i && mem_ren_o == !func_we_i &&
                       mem_addr_o == (func_addr_i & ADDR_MASK) &&
                       (!func_we_i || (mem_din_o == (func_wdata_i & DATA_MASK) &&
                                       mem_bm_o == (func_bmask_i & DATA_MASK)))));
  a_port_test: assert property (@(posedge clk_i) disable iff (!rst_ni)
      !test_access || (mem_wen_o == !head.read && mem_ren_o == head.read));

  // Functional responses
  a_ready: assert property (@(posedge clk_i) disable iff (!rst_ni) func_ready_o == loaded_q);
  a_rvalid: assert property (@(posedge clk_i) disable iff (!rst_ni) func_rvalid_o == read_xfer_q);
  a_err: assert property (@(posedge clk_i) disable iff (!rst_ni) func_err_o == refused_q);
  a_refused_flag: assert property (@(posedge clk_i) disable iff (!rst_ni)
      stat_o.refused == stat_refused_q);
  a_rdata: assert property (@(posedge clk_i) disable iff (!rst_ni)
      !func_rvalid_o || func_rdata_o == (read_served_q ? (mem_dout_i & DATA_MASK) : '0));

  // Credits and beats
  a_credit_queued: assert property (@(posedge clk_i) disable iff (!rst_ni)
      !ret_o.credit || pending_q != '0);
  a_credit_owned: assert property (@(posedge clk_i) disable iff (!rst_ni)
      !ret_o.credit || (mode_q == CM_CLAIMED && owned_q && !flush));
  a_queue_count: assert property (@(posedge clk_i) disable iff (!rst_ni)
      queue_count_i == pending_q);
  a_beat: assert property (@(posedge clk_i) disable iff (!rst_ni)
      ret_o.valid == (beat_due_q && !flush) && ret_o.fence == (beat_fence_q && !flush));
  a_beat_data: assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(beat_read_q && !flush) || ret_o.data == (mem_dout_i & DATA_MASK));
  a_test_idle: assert property (@(posedge clk_i) disable iff (!rst_ni)
      stat_o.test_idle == stat_idle_q);

  // Progress
  a_progress: assert property (@(posedge clk_i) disable iff (!rst_ni)
      !eligible || waited_q < DEPTH);

  c_claim_under_read: cover property (@(posedge clk_i) disable iff (!rst_ni)
      ctrl_seen_q.claim && func_access && !func_we_i);
  c_queue_full: cover property (@(posedge clk_i) disable iff (!rst_ni) pending_q == DEPTH);
  c_fence_beat: cover property (@(posedge clk_i) disable iff (!rst_ni) ret_o.fence);
  c_index_dropped: cover property (@(posedge clk_i) disable iff (!rst_ni)
      ret_o.credit && !head.fence && !head.in_range);
  c_claim_dirty: cover property (@(posedge clk_i) disable iff (!rst_ni)
      mode_q == CM_DIRTY && ctrl_seen_q.claim && func_access);
  c_long_wait: cover property (@(posedge clk_i) disable iff (!rst_ni)
      eligible && waited_q == DEPTH - 1'b1);

endmodule

module ol_collar_formal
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
      addr_bits: 4'd8,
      data_width: 7'd8,
      col_bits: 2'd1,
      req_stages: 2'd0,
      rsp_stages: 2'd0
  };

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

  ol_collar_check #(
      .MEM_INDEX(0),
      .GEOM     (GEOM)
  ) u_check (
      .queue_count_i(u_collar.count_q),
      .*
  );

  l_ctrl_seen: assert property (@(posedge clk_i) disable iff (!rst_ni)
      u_collar.ctrl_q == u_check.ctrl_seen_q && u_collar.ctrl_reset_q == u_check.reset_seen_q);

endmodule
