// Formal checker of the comparator, with a proof harness at 256 words of 8 bits

module ol_resp_check
  import ol_pkg::*;
#(
    parameter int unsigned MEM_INDEX = 0,
    parameter geom_t GEOM = GEOM_MIXED[0],
    // Expectations that can be outstanding, the comparator's own queue depth
    parameter int unsigned OUTSTANDING = 16,
    localparam int unsigned COUNT_W = $clog2(OUTSTANDING + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic resync_i,
    input logic run_start_i,

    input test_op_t                    op_i,
    input collar_ret_t                 ret_i,
    input logic       [MAX_DATA_W-1:0] misr_exp_i,
    input cmp_t                        cmp_o,
    input logic       [MAX_DATA_W-1:0] misr_o,
    input logic                        misr_match_o,
    input logic                        fence_o,
    input logic                        idle_o,

    // Occupancy of the comparator's own queue
    input logic [COUNT_W-1:0] queue_count_i,

    // Picks the expectation that is followed to its compare
    input logic track_i
);

  localparam int unsigned ADDR_W = int'(GEOM.addr_bits);
  localparam int unsigned COL_W = int'(GEOM.col_bits);
  localparam int unsigned DATA_W = int'(GEOM.data_width);
  localparam int unsigned PTR_W = $clog2(OUTSTANDING);
  localparam logic [MAX_ADDR_W-1:0] ADDR_MASK = {MAX_ADDR_W{1'b1}} >> (MAX_ADDR_W - ADDR_W);
  localparam logic [DATA_W-1:0] TAPS = DATA_W'(8'h1B);

  typedef enum logic [1:0] {
    BEAT_READ  = 2'd0,
    BEAT_RAW   = 2'd1,
    BEAT_FENCE = 2'd2
  } beat_e;

  // Expected word
  function automatic logic [MAX_ADDR_W-1:0] phys_addr(input logic [MAX_ADDR_W-1:0] index,
                                                      input addr_mode_e mode);
    logic [ADDR_W-1:0] low;
    low = index[ADDR_W-1:0];
    if (mode == ADDR_ROW_FAST) begin
      low = {low[ADDR_W-COL_W-1:0], low[ADDR_W-1:ADDR_W-COL_W]};
    end
    return MAX_ADDR_W'(low);
  endfunction

  function automatic logic [MAX_DATA_W-1:0] test_word(input logic [MAX_ADDR_W-1:0] addr,
                                                      input bg_e background,
                                                      input logic polarity);
    logic [MAX_DATA_W-1:0] word;
    logic row0;
    logic col0;
    row0 = addr[COL_W];
    col0 = addr[0];
    word = '0;
    for (int unsigned bit_idx = 0; bit_idx < DATA_W; bit_idx++) begin
      case (background)
        BG_SOLID: word[bit_idx] = polarity;
        BG_CHECKER: word[bit_idx] = row0 ^ col0 ^ bit_idx[0] ^ polarity;
        BG_ROW_STRIPE: word[bit_idx] = row0 ^ polarity;
        default: word[bit_idx] = col0 ^ bit_idx[0] ^ polarity;
      endcase
    end
    return word;
  endfunction

  // Beats that the collar owes, in issue order
  logic push;
  logic beat;
  beat_e push_kind;
  beat_e [OUTSTANDING-1:0] kinds_q;
  logic [PTR_W-1:0] wr_ptr_q;
  logic [PTR_W-1:0] rd_ptr_q;
  logic [COUNT_W-1:0] pending_q;
  beat_e head_kind;

  assign push = op_i.valid && op_i.mask[MEM_INDEX] && !resync_i &&
      (op_i.kind == OP_FENCE ||
       ((op_i.kind == OP_READ || op_i.kind == OP_READ_RAW) && (op_i.index & ~ADDR_MASK) == '0));
  assign push_kind = (op_i.kind == OP_FENCE) ? BEAT_FENCE :
      (op_i.kind == OP_READ_RAW) ? BEAT_RAW : BEAT_READ;
  assign beat = ret_i.valid && !resync_i;
  assign head_kind = kinds_q[rd_ptr_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kinds_q   <= '0;
      wr_ptr_q  <= '0;
      rd_ptr_q  <= '0;
      pending_q <= '0;
    end else if (resync_i) begin
      wr_ptr_q  <= '0;
      rd_ptr_q  <= '0;
      pending_q <= '0;
    end else begin
      if (push) begin
        kinds_q[wr_ptr_q] <= push_kind;
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (beat) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      pending_q <= pending_q + COUNT_W'(push) - COUNT_W'(beat);
    end
  end

  // Beat register and compare stage
  logic taken_q;
  logic read_taken_q;
  logic raw_taken_q;
  logic fence_taken_q;
  logic [DATA_W-1:0] data_taken_q;
  logic compared_q;
  logic [DATA_W-1:0] misr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_q       <= 1'b0;
      read_taken_q  <= 1'b0;
      raw_taken_q   <= 1'b0;
      fence_taken_q <= 1'b0;
      data_taken_q  <= '0;
      compared_q    <= 1'b0;
      misr_q        <= '0;
    end else begin
      taken_q       <= beat;
      read_taken_q  <= beat && head_kind == BEAT_READ;
      raw_taken_q   <= beat && head_kind == BEAT_RAW;
      fence_taken_q <= beat && head_kind != BEAT_READ && head_kind != BEAT_RAW;
      data_taken_q  <= ret_i.data[DATA_W-1:0];
      compared_q    <= read_taken_q && !resync_i;
      if (run_start_i) begin
        misr_q <= '0;
      end else if (raw_taken_q && !resync_i) begin
        misr_q <= {misr_q[DATA_W-2:0], 1'b0} ^ (misr_q[DATA_W-1] ? TAPS : '0) ^ data_taken_q;
      end
    end
  end

  // One expectation, picked once, followed from its push to its compare
  typedef struct packed {
    beat_e kind;
    logic [MAX_ADDR_W-1:0] index;
    addr_mode_e addr_mode;
    bg_e background;
    logic polarity;
    logic [ELEM_W-1:0] element;
    logic [STEP_W-1:0] step;
    logic retention;
  } tracked_t;

  logic picked_q;
  logic tracking_q;
  tracked_t tracked_q;
  logic [COUNT_W-1:0] ahead_q;
  logic [DATA_W-1:0] tracked_data_q;
  logic tracked_taken_q;
  logic tracked_compared_q;
  logic [MAX_ADDR_W-1:0] tracked_addr;
  logic [MAX_DATA_W-1:0] tracked_expected;

  assign tracked_addr = phys_addr(tracked_q.index, tracked_q.addr_mode);
  assign tracked_expected = test_word(tracked_addr, tracked_q.background, tracked_q.polarity);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      picked_q           <= 1'b0;
      tracking_q         <= 1'b0;
      tracked_q          <= '0;
      ahead_q            <= '0;
      tracked_data_q     <= '0;
      tracked_taken_q    <= 1'b0;
      tracked_compared_q <= 1'b0;
    end else begin
      tracked_taken_q    <= 1'b0;
      tracked_compared_q <= tracked_taken_q && !resync_i && tracked_q.kind == BEAT_READ;
      if (resync_i) begin
        tracking_q <= 1'b0;
      end else if (!picked_q && push && track_i) begin
        picked_q   <= 1'b1;
        tracking_q <= 1'b1;
        tracked_q  <= '{
            kind: push_kind,
            index: op_i.index,
            addr_mode: op_i.addr_mode,
            background: op_i.background,
            polarity: op_i.polarity,
            element: op_i.element,
            step: op_i.step,
            retention: op_i.retention
        };
        ahead_q <= pending_q - COUNT_W'(beat);
      end else if (tracking_q && beat) begin
        if (ahead_q == '0) begin
          tracking_q      <= 1'b0;
          tracked_taken_q <= 1'b1;
          tracked_data_q  <= ret_i.data[DATA_W-1:0];
        end else begin
          ahead_q <= ahead_q - 1'b1;
        end
      end
    end
  end

  // Environment
  m_beat_owed: assume property (@(posedge clk_i) disable iff (!rst_ni)
      !beat || pending_q != '0);
  m_beat_order: assume property (@(posedge clk_i) disable iff (!rst_ni)
      !beat || ret_i.fence == (head_kind == BEAT_FENCE));
  m_outstanding: assume property (@(posedge clk_i) disable iff (!rst_ni)
      !push || beat || pending_q < COUNT_W'(OUTSTANDING));

  // Every expectation is taken by exactly one beat, in order
  a_queue_count: assert property (@(posedge clk_i) disable iff (!rst_ni)
      queue_count_i == pending_q);
  a_compare_count: assert property (@(posedge clk_i) disable iff (!rst_ni)
      cmp_o.valid == compared_q);
  a_idle: assert property (@(posedge clk_i) disable iff (!rst_ni)
      idle_o == (pending_q == '0 && !taken_q && !compared_q));
  a_tracked_compare: assert property (@(posedge clk_i) disable iff (!rst_ni)
      !tracked_compared_q ||
      (cmp_o.valid && cmp_o.addr == tracked_addr &&
       cmp_o.element == tracked_q.element && cmp_o.step == tracked_q.step &&
       cmp_o.retention == tracked_q.retention &&
       cmp_o.expected == tracked_expected &&
       cmp_o.actual == MAX_DATA_W'(tracked_data_q) &&
       cmp_o.fail == (tracked_expected != MAX_DATA_W'(tracked_data_q))));
  a_fence: assert property (@(posedge clk_i) disable iff (!rst_ni)
      fence_o == (fence_taken_q && !resync_i));
  a_misr: assert property (@(posedge clk_i) disable iff (!rst_ni)
      misr_o == MAX_DATA_W'(misr_q));
  a_misr_match: assert property (@(posedge clk_i) disable iff (!rst_ni)
      misr_match_o == (misr_q == misr_exp_i[DATA_W-1:0]));

  c_tracked_fail: cover property (@(posedge clk_i) disable iff (!rst_ni)
      tracked_compared_q && cmp_o.fail && tracked_q.addr_mode == ADDR_ROW_FAST);
  c_fold: cover property (@(posedge clk_i) disable iff (!rst_ni)
      raw_taken_q && misr_q != '0);

endmodule

module ol_resp_formal
  import ol_pkg::*;
(
    input logic                         clk_i,
    input logic                         rst_ni,
    input logic                         resync_i,
    input logic                         run_start_i,
    input test_op_t                     op_i,
    input collar_ret_t                  ret_i,
    input logic        [MAX_DATA_W-1:0] misr_exp_i,
    input logic                         track_i
);

  localparam geom_t GEOM = '{
      addr_bits: 4'd8,
      data_width: 7'd8,
      col_bits: 2'd1,
      req_stages: 2'd0,
      rsp_stages: 2'd0
  };

  cmp_t                  cmp_o;
  logic [MAX_DATA_W-1:0] misr_o;
  logic                  misr_match_o;
  logic                  fence_o;
  logic                  idle_o;

  // Reset in the first cycle
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  m_reset_first: assume property (@(posedge clk_i) !init_q || !rst_ni);

  ol_resp #(
      .MEM_INDEX(0),
      .GEOM     (GEOM)
  ) u_resp (
      .*
  );

  ol_resp_check #(
      .MEM_INDEX(0),
      .GEOM     (GEOM)
  ) u_check (
      .queue_count_i(u_resp.queue_count),
      .*
  );

  // Induction invariants that tie the checker to the comparator's queue and beat register
  localparam int unsigned DEPTH = 16;

  function automatic op_kind_e op_kind(input logic [1:0] beat_kind);
    unique case (beat_kind)
      2'd0: return OP_READ;
      2'd1: return OP_READ_RAW;
      default: return OP_FENCE;
    endcase
  endfunction

  logic [3:0] tracked_slot;
  logic       tracked_in_queue;
  logic       tracked_in_beat;

  assign tracked_slot = u_check.rd_ptr_q + u_check.ahead_q[3:0];

  assign tracked_in_queue =
      u_resp.u_queue.data_q[tracked_slot].kind == op_kind(u_check.tracked_q.kind) &&
      u_resp.u_queue.data_q[tracked_slot].index == u_check.tracked_q.index[7:0] &&
      u_resp.u_queue.data_q[tracked_slot].addr_mode == u_check.tracked_q.addr_mode &&
      u_resp.u_queue.data_q[tracked_slot].background == u_check.tracked_q.background &&
      u_resp.u_queue.data_q[tracked_slot].polarity == u_check.tracked_q.polarity &&
      u_resp.u_queue.data_q[tracked_slot].element == u_check.tracked_q.element &&
      u_resp.u_queue.data_q[tracked_slot].step == u_check.tracked_q.step &&
      u_resp.u_queue.data_q[tracked_slot].retention == u_check.tracked_q.retention;

  assign tracked_in_beat =
      u_resp.beat_expect_q.kind == op_kind(u_check.tracked_q.kind) &&
      u_resp.beat_expect_q.index == u_check.tracked_q.index[7:0] &&
      u_resp.beat_expect_q.addr_mode == u_check.tracked_q.addr_mode &&
      u_resp.beat_expect_q.background == u_check.tracked_q.background &&
      u_resp.beat_expect_q.polarity == u_check.tracked_q.polarity &&
      u_resp.beat_expect_q.element == u_check.tracked_q.element &&
      u_resp.beat_expect_q.step == u_check.tracked_q.step &&
      u_resp.beat_expect_q.retention == u_check.tracked_q.retention &&
      u_resp.beat_data_q == u_check.tracked_data_q;

  l_pending: assert property (@(posedge clk_i) disable iff (!rst_ni)
      u_check.pending_q <= 5'(DEPTH));
  l_pointers: assert property (@(posedge clk_i) disable iff (!rst_ni)
      u_resp.u_queue.wr_ptr_q == u_check.wr_ptr_q && u_resp.u_queue.rd_ptr_q == u_check.rd_ptr_q &&
      4'(u_check.wr_ptr_q - u_check.rd_ptr_q) == u_check.pending_q[3:0]);
  l_beat: assert property (@(posedge clk_i) disable iff (!rst_ni)
      u_resp.beat_valid_q == u_check.taken_q &&
      (!u_check.taken_q || u_resp.beat_data_q == u_check.data_taken_q) &&
      (!u_check.read_taken_q || u_resp.beat_expect_q.kind == OP_READ) &&
      (!u_check.raw_taken_q || u_resp.beat_expect_q.kind == OP_READ_RAW) &&
      (!u_check.taken_q || u_check.read_taken_q || u_check.raw_taken_q ||
       u_resp.beat_expect_q.kind == OP_FENCE) &&
      (u_check.fence_taken_q ==
       (u_check.taken_q && !u_check.read_taken_q && !u_check.raw_taken_q)));
  l_picked: assert property (@(posedge clk_i) disable iff (!rst_ni)
      u_check.picked_q ||
      !(u_check.tracking_q || u_check.tracked_taken_q || u_check.tracked_compared_q));
  l_tracked_queue: assert property (@(posedge clk_i) disable iff (!rst_ni)
      !u_check.tracking_q || (u_check.ahead_q < u_check.pending_q && tracked_in_queue));
  l_tracked_beat: assert property (@(posedge clk_i) disable iff (!rst_ni)
      !u_check.tracked_taken_q || (u_check.taken_q && tracked_in_beat));

  // Covers that only a free environment reaches. In the design the engine's credits keep at
  // most 13 expectations of a memory outstanding, and the checker bound in simulation follows
  // the first expectation after reset, which has none ahead of it.
  c_full: cover property (@(posedge clk_i) disable iff (!rst_ni) u_check.pending_q == 5'(DEPTH));
  c_tracked_late: cover property (@(posedge clk_i) disable iff (!rst_ni)
      u_check.tracking_q && u_check.ahead_q == 5'd3 && u_check.head_kind == 2'd2);

  for (genvar slot = 0; slot < DEPTH; slot++) begin : g_slot
    l_kind: assert property (@(posedge clk_i) disable iff (!rst_ni)
        5'(4'(slot - u_check.rd_ptr_q)) >= u_check.pending_q ||
        u_resp.u_queue.data_q[slot].kind == op_kind(u_check.kinds_q[slot]));
  end

endmodule
