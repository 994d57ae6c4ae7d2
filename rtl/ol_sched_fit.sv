// Power-budget fit of a candidate set, taken in index order.
// A parallel prefix sum of the candidates' weights gives each candidate the running sum up to and
// including it, and a candidate fits while that sum stays within the budget, so the members form a
// prefix of the candidates. The sum is cut into two register stages of two adder levels each, so
// the outputs describe the candidates and weights of two cycles before and the budget of one.

`include "ol_assert.svh"

module ol_sched_fit
  import ol_pkg::*;
(
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic [MAX_MEMS-1:0]               cand_i,
    input  logic [MAX_MEMS-1:0][WEIGHT_W-1:0] weight_i,
    input  logic [BUDGET_W-1:0]               budget_i,
    input  logic                              single_i,
    output logic [MAX_MEMS-1:0]               fit_o,
    output logic [MAX_MEMS-1:0]               reached_o
);

  localparam int unsigned SUM_W = WEIGHT_W + MEM_IDX_W;
  localparam int unsigned LEVELS = MEM_IDX_W;
  localparam int unsigned FIRST_LEVELS = LEVELS / 2;

  typedef logic [MAX_MEMS-1:0][SUM_W-1:0] sums_t;

  // One level of the prefix sum
  function automatic sums_t prefix_level(input sums_t sums, input int unsigned level);
    sums_t next;
    for (int unsigned mem = 0; mem < MAX_MEMS; mem++) begin
      if (mem >= (1 << level)) begin
        next[mem] = sums[mem] + sums[mem-(1<<level)];
      end else begin
        next[mem] = sums[mem];
      end
    end
    return next;
  endfunction

  // First stage
  sums_t early_sum;
  sums_t partial_q;
  logic [MAX_MEMS-1:0] cand_q;

  always_comb begin
    for (int unsigned mem = 0; mem < MAX_MEMS; mem++) begin
      early_sum[mem] = cand_i[mem] ? SUM_W'(weight_i[mem]) : '0;
    end
    for (int unsigned level = 0; level < FIRST_LEVELS; level++) begin
      early_sum = prefix_level(early_sum, level);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      partial_q <= '0;
      cand_q <= '0;
    end else begin
      partial_q <= early_sum;
      cand_q <= cand_i;
    end
  end

  // Second stage
  sums_t                late_sum;
  logic  [MAX_MEMS-1:0] in_budget;
  logic  [MAX_MEMS-1:0] below;
  logic  [MAX_MEMS-1:0] fit_all;
  logic  [MAX_MEMS-1:0] reached_all;
  logic [MAX_MEMS-1:0] fit_d, fit_q;
  logic [MAX_MEMS-1:0] reached_d, reached_q;

  always_comb begin
    late_sum = partial_q;
    for (int unsigned level = FIRST_LEVELS; level < LEVELS; level++) begin
      late_sum = prefix_level(late_sum, level);
    end
    for (int unsigned mem = 0; mem < MAX_MEMS; mem++) begin
      in_budget[mem] = late_sum[mem] <= SUM_W'(budget_i);
      below[mem] = (cand_q & ((MAX_MEMS'(1) << mem) - 1'b1)) != '0;
    end
    fit_all = cand_q & in_budget;
  end

  // The scan reaches a memory when the sum of the candidates below it is within the budget,
  // which is the comparison of the memory just below.
  assign reached_all = {in_budget[MAX_MEMS-2:0], 1'b1};

  // With single_i the batch is the lowest candidate alone, if it fits.
  assign fit_d = single_i ? (fit_all & ~below) : fit_all;
  assign reached_d = single_i ? ~below : reached_all;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fit_q <= '0;
      reached_q <= '0;
    end else begin
      fit_q <= fit_d;
      reached_q <= reached_d;
    end
  end

  assign fit_o = fit_q;
  assign reached_o = reached_q;

  // Assertions
`ifndef SYNTHESIS
  logic        [MAX_MEMS-1:0][WEIGHT_W-1:0] weight_q;
  int unsigned                              fit_weight;

  always_ff @(posedge clk_i) begin
    weight_q <= weight_i;
  end

  always_comb begin
    fit_weight = 0;
    for (int unsigned mem = 0; mem < MAX_MEMS; mem++) begin
      if (fit_d[mem]) begin
        fit_weight += int'(weight_q[mem]);
      end
    end
  end

  `OL_ASSERT(a_fit_budget, fit_weight <= int'(budget_i), clk_i, rst_ni)
`endif

endmodule
