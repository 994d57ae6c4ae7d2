// Power-budget fit of a candidate set, taken in index order.
// A parallel prefix sum of the candidates' weights keeps the adder depth at four levels for
// sixteen memories. A candidate fits while the running sum up to and including it stays within
// the budget, so the members form a prefix of the candidates. The result is registered, so the
// outputs describe the inputs of the cycle before.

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

  typedef logic [MAX_MEMS-1:0][SUM_W-1:0] sums_t;

  sums_t                level_sum   [LEVELS+1];
  logic  [MAX_MEMS-1:0] in_budget;
  logic  [MAX_MEMS-1:0] below;
  logic  [MAX_MEMS-1:0] fit_all;
  logic  [MAX_MEMS-1:0] reached_all;
  logic [MAX_MEMS-1:0] fit_d, fit_q;
  logic [MAX_MEMS-1:0] reached_d, reached_q;

  // Prefix sums
  always_comb begin
    for (int unsigned mem = 0; mem < MAX_MEMS; mem++) begin
      level_sum[0][mem] = cand_i[mem] ? SUM_W'(weight_i[mem]) : '0;
    end
    for (int unsigned level = 0; level < LEVELS; level++) begin
      for (int unsigned mem = 0; mem < MAX_MEMS; mem++) begin
        if (mem >= (1 << level)) begin
          level_sum[level+1][mem] = level_sum[level][mem] + level_sum[level][mem-(1<<level)];
        end else begin
          level_sum[level+1][mem] = level_sum[level][mem];
        end
      end
    end
  end

  // Candidates below each index
  always_comb begin
    logic seen;
    seen = 1'b0;
    for (int unsigned mem = 0; mem < MAX_MEMS; mem++) begin
      below[mem] = seen;
      seen |= cand_i[mem];
    end
  end

  // Members and scan reach
  // The scan reaches a memory when the sum of the candidates below it is within the budget,
  // which is the comparison of the memory just below.
  always_comb begin
    for (int unsigned mem = 0; mem < MAX_MEMS; mem++) begin
      in_budget[mem] = level_sum[LEVELS][mem] <= SUM_W'(budget_i);
    end
    fit_all = cand_i & in_budget;
    reached_all = {in_budget[MAX_MEMS-2:0], 1'b1};
  end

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

endmodule
