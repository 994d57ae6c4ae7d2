// Power-budget fit of a candidate set, taken in index order.
// A parallel prefix sum of the candidates' weights keeps the adder depth at four levels for
// sixteen memories. A candidate fits while the running sum up to and including it stays within
// the budget, so the members form a prefix of the candidates.

module ol_sched_fit
  import ol_pkg::*;
(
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
  sums_t                own;
  logic  [MAX_MEMS-1:0] below;
  logic  [MAX_MEMS-1:0] fit_all;
  logic  [MAX_MEMS-1:0] reached_all;

  // Prefix sums
  always_comb begin
    for (int unsigned mem = 0; mem < MAX_MEMS; mem++) begin
      own[mem] = cand_i[mem] ? SUM_W'(weight_i[mem]) : '0;
    end
    level_sum[0] = own;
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
  always_comb begin
    for (int unsigned mem = 0; mem < MAX_MEMS; mem++) begin
      fit_all[mem] = cand_i[mem] & (level_sum[LEVELS][mem] <= SUM_W'(budget_i));
      reached_all[mem] = (level_sum[LEVELS][mem] - own[mem]) <= SUM_W'(budget_i);
    end
  end

  // With single_i the batch is the lowest candidate alone, if it fits.
  assign fit_o = single_i ? (fit_all & ~below) : fit_all;
  assign reached_o = single_i ? ~below : reached_all;

endmodule
