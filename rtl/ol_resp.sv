// Response analysis of one memory
//
// Every masked read, raw read and fence leaves an expectation in an in-order queue when the
// engine issues it, and every return beat takes the oldest one, so the stage counts and any
// functional interleaving in the collar never matter. A returned word is registered together
// with its expectation, then compared with the regenerated test data (read) or folded into the
// signature (raw read). Fences only pop.

`include "ol_assert.svh"

module ol_resp
  import ol_pkg::*;
#(
    parameter int unsigned MEM_INDEX = 0,
    parameter geom_t GEOM = GEOM_MIXED[0]
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         resync_i,
    input  logic                         run_start_i,
    input  test_op_t                     op_i,
    input  collar_ret_t                  ret_i,
    input  logic        [MAX_DATA_W-1:0] misr_exp_i,
    output cmp_t                         cmp_o,
    output logic        [MAX_DATA_W-1:0] misr_o,
    output logic                         misr_match_o,
    output logic                         fence_o,
    output logic                         idle_o
);

  localparam int unsigned ADDR_BITS = int'(GEOM.addr_bits);
  localparam int unsigned COL_BITS = int'(GEOM.col_bits);
  localparam int unsigned DATA_W = int'(GEOM.data_width);
  // Credits, both stage sets and the macro, rounded up
  localparam int unsigned DEPTH = 16;
  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned COUNT_W = PTR_W + 1;
  localparam logic [DATA_W-1:0] MISR_TAPS = DATA_W'(8'h1B);
  localparam logic [MAX_DATA_W-1:0] WORD_MASK = {MAX_DATA_W{1'b1}} >> (MAX_DATA_W - DATA_W);
  localparam logic [MAX_ADDR_W-1:0] ADDR_MASK = {MAX_ADDR_W{1'b1}} >> (MAX_ADDR_W - ADDR_BITS);

  typedef struct packed {
    op_kind_e kind;
    logic [ADDR_BITS-1:0] index;
    addr_mode_e addr_mode;
    bg_e background;
    logic polarity;
    logic [ELEM_W-1:0] element;
    logic [STEP_W-1:0] step;
    logic retention;
  } expect_t;

  // Push at issue
  logic in_range;
  logic is_read;
  logic push;

  if (ADDR_BITS < MAX_ADDR_W) begin : g_range
    assign in_range = ~|op_i.index[MAX_ADDR_W-1:ADDR_BITS];
  end else begin : g_full_range
    assign in_range = 1'b1;
  end

  assign is_read = (op_i.kind == OP_READ) || (op_i.kind == OP_READ_RAW);
  assign push = op_i.valid && op_i.mask[MEM_INDEX] && !resync_i &&
      ((is_read && in_range) || (op_i.kind == OP_FENCE));

  expect_t push_entry;

  always_comb begin
    push_entry.kind = op_i.kind;
    push_entry.index = op_i.index[ADDR_BITS-1:0];
    push_entry.addr_mode = op_i.addr_mode;
    push_entry.background = op_i.background;
    push_entry.polarity = op_i.polarity;
    push_entry.element = op_i.element;
    push_entry.step = op_i.step;
    push_entry.retention = op_i.retention;
  end

  // Expectation queue
  logic                  queue_empty;
  logic                  pop;
  expect_t               head;
  logic    [COUNT_W-1:0] queue_count;

  // A beat is taken on entry together with its expectation, and nothing is taken in resync.
  assign pop = ret_i.valid && !resync_i && !queue_empty;

  ol_fifo #(
      .DEPTH(DEPTH),
      .T    (expect_t)
  ) u_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(resync_i),
      .push_i (push),
      .data_i (push_entry),
      .pop_i  (pop),
      .head_o (head),
      .count_o(queue_count)
  );

  assign queue_empty = (queue_count == '0);

  // Beat register
  logic                 beat_valid_q;
  logic    [DATA_W-1:0] beat_data_q;
  expect_t              beat_expect_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_valid_q <= 1'b0;
    end else begin
      beat_valid_q <= pop;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pop) begin
      beat_data_q   <= ret_i.data[DATA_W-1:0];
      beat_expect_q <= head;
    end
  end

  // Compare
  logic                  compare;
  logic                  fold;
  logic [MAX_ADDR_W-1:0] phys_addr;
  logic [MAX_DATA_W-1:0] expected;
  logic [MAX_DATA_W-1:0] actual;
  logic [MAX_DATA_W-1:0] fail_mask;

  assign compare = beat_valid_q && !resync_i && (beat_expect_q.kind == OP_READ);
  assign fold = beat_valid_q && !resync_i && (beat_expect_q.kind == OP_READ_RAW);
  assign fence_o = beat_valid_q && !resync_i && (beat_expect_q.kind == OP_FENCE);

  assign phys_addr = ol_map_addr(
      MAX_ADDR_W'(beat_expect_q.index), beat_expect_q.addr_mode, ADDR_BITS, COL_BITS
  );
  assign expected = ol_test_data(
      beat_expect_q.background, beat_expect_q.polarity, phys_addr, COL_BITS, DATA_W
  );
  assign actual = MAX_DATA_W'(beat_data_q);
  assign fail_mask = expected ^ actual;

  cmp_t cmp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmp_q <= '0;
    end else begin
      cmp_q.valid <= compare;
      if (compare) begin
        cmp_q.fail <= |fail_mask;
        cmp_q.addr <= phys_addr;
        cmp_q.element <= beat_expect_q.element;
        cmp_q.step <= beat_expect_q.step;
        cmp_q.retention <= beat_expect_q.retention;
        cmp_q.expected <= expected;
        cmp_q.actual <= actual;
      end
    end
  end

  assign cmp_o = cmp_q;

  // Signature
  logic [DATA_W-1:0] misr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      misr_q <= '0;
    end else if (run_start_i) begin
      misr_q <= '0;
    end else if (fold) begin
      misr_q <= {misr_q[DATA_W-2:0], 1'b0} ^ (misr_q[DATA_W-1] ? MISR_TAPS : '0) ^ beat_data_q;
    end
  end

  assign misr_o = MAX_DATA_W'(misr_q);
  assign misr_match_o = (misr_q == misr_exp_i[DATA_W-1:0]);

  // The output register counts as busy so that a fail is in the records once idle_o is seen.
  assign idle_o = queue_empty && !beat_valid_q && !cmp_q.valid;

  // Bits above the word and the credit are not used here
  logic unused_inputs;
  assign unused_inputs = ^{ret_i.credit, ret_i.data, misr_exp_i, op_i.mask};

  // Elaboration checks
  if (MEM_INDEX >= MAX_MEMS) begin : g_bad_index
    $error("ol_resp: MEM_INDEX out of range");
  end
  if (ADDR_BITS < MIN_ADDR_W || ADDR_BITS > MAX_ADDR_W) begin : g_bad_addr
    $error("ol_resp: address bits out of range");
  end
  if (DATA_W < MIN_DATA_W || DATA_W > MAX_DATA_W) begin : g_bad_width
    $error("ol_resp: data width out of range");
  end

  // Handshakes and invariants
  `OL_ASSERT_KNOWN(a_op_valid_known, op_i.valid, clk_i, rst_ni)
  `OL_ASSERT_KNOWN(a_ret_valid_known, ret_i.valid, clk_i, rst_ni)
  `OL_ASSERT_KNOWN(a_cmp_valid_known, cmp_o.valid, clk_i, rst_ni)
  `OL_ASSERT_KNOWN(a_idle_known, idle_o, clk_i, rst_ni)
  `OL_ASSERT(a_no_overflow, !(push && !pop && (queue_count == COUNT_W'(DEPTH))), clk_i, rst_ni)
  `OL_ASSERT(a_no_issue_in_resync, !(resync_i && op_i.valid && op_i.mask[MEM_INDEX]), clk_i, rst_ni)
  `OL_ASSERT(a_beat_expected, !(ret_i.valid && !resync_i && queue_empty), clk_i, rst_ni)
  `OL_ASSERT(a_fence_pairs, !pop || (ret_i.fence == (head.kind == OP_FENCE)), clk_i, rst_ni)
  `OL_ASSERT(a_data_pairs, !pop || ret_i.fence || (head.kind inside {OP_READ, OP_READ_RAW}), clk_i,
             rst_ni)
  `OL_ASSERT(a_cmp_consistent, !cmp_o.valid || (cmp_o.fail == |(cmp_o.expected ^ cmp_o.actual)),
             clk_i, rst_ni)
  `OL_ASSERT(a_cmp_width, ((cmp_o.expected | cmp_o.actual) & ~WORD_MASK) == '0, clk_i, rst_ni)
  `OL_ASSERT(a_cmp_addr_range, (cmp_o.addr & ~ADDR_MASK) == '0, clk_i, rst_ni)
  `OL_ASSERT(a_idle_empty, !idle_o || queue_empty, clk_i, rst_ni)
  `OL_COVER(c_push_pop, push && pop, clk_i, rst_ni)
  `OL_COVER(c_fail, cmp_o.valid && cmp_o.fail, clk_i, rst_ni)
  `OL_COVER(c_fold, fold, clk_i, rst_ni)

endmodule
