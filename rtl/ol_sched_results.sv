// Results of the scheduler's runs: the verdict of every memory, written by the batch steps and by
// the in-field walk, and the BIRA bookkeeping behind MEM_STATUS and the repair load.

`include "ol_assert.svh"

module ol_sched_results
  import ol_pkg::*;
#(
    parameter int unsigned NUM_MEMS = MAX_MEMS
) (
    input logic clk_i,
    input logic rst_ni,

    // Verdict writes of the batch steps, by memory
    input  logic        [MAX_MEMS-1:0] clear_i,
    input  logic        [MAX_MEMS-1:0] skip_i,
    input  logic        [MAX_MEMS-1:0] cancel_i,
    input  logic        [MAX_MEMS-1:0] abort_i,
    input  logic        [MAX_MEMS-1:0] judge_i,
    input  logic        [MAX_MEMS-1:0] reset_abort_i,
    input  logic        [MAX_MEMS-1:0] infield_we_i,
    input  verdict_e                   infield_verdict_i,
    input  first_fail_t [MAX_MEMS-1:0] first_fail_i,
    input  logic        [MAX_MEMS-1:0] misr_match_i,
    input  logic                       misr_check_i,
    output verdict_e    [MAX_MEMS-1:0] verdict_o,
    output logic                       judge_fail_o,

    // BIRA bookkeeping
    input  logic                      bira_clear_i,
    input  logic       [MAX_MEMS-1:0] group_i,
    input  logic       [MAX_MEMS-1:0] batch_i,
    input  logic                      analysis_done_i,
    input  logic                      load_done_i,
    input  logic       [MAX_MEMS-1:0] repairable_i,
    input  logic       [MAX_MEMS-1:0] overflow_i,
    output logic       [MAX_MEMS-1:0] load_mask_o,
    output bira_stat_t [MAX_MEMS-1:0] bira_status_o
);

  localparam logic [MAX_MEMS-1:0] MEMS_USED = {MAX_MEMS{1'b1}} >> (MAX_MEMS - NUM_MEMS);

  // Verdicts
  // The batch steps write in different states, the walk's writes come after them, and a collar
  // reset's abort comes last.
  logic     [MAX_MEMS-1:0] batch_fail;
  verdict_e [MAX_MEMS-1:0] verdict_d;
  verdict_e [MAX_MEMS-1:0] verdict_q;

  always_comb begin
    verdict_d = verdict_q;
    for (int unsigned mem = 0; mem < MAX_MEMS; mem++) begin
      batch_fail[mem] = first_fail_i[mem].valid | (misr_check_i & ~misr_match_i[mem]);
      if (clear_i[mem]) begin
        verdict_d[mem] = VERDICT_NONE;
      end
      if (skip_i[mem]) begin
        verdict_d[mem] = VERDICT_SKIPPED;
      end
      if (cancel_i[mem]) begin
        verdict_d[mem] = VERDICT_CANCELLED;
      end
      if (abort_i[mem]) begin
        verdict_d[mem] = VERDICT_ABORTED;
      end
      if (judge_i[mem]) begin
        verdict_d[mem] = batch_fail[mem] ? VERDICT_FAIL : VERDICT_PASS;
      end
      if (infield_we_i[mem]) begin
        verdict_d[mem] = infield_verdict_i;
      end
      if (reset_abort_i[mem]) begin
        verdict_d[mem] = VERDICT_ABORTED;
      end
    end
  end

  assign judge_fail_o = (judge_i & batch_fail) != '0;

  // BIRA bookkeeping
  logic [MAX_MEMS-1:0] bira_mask_d;
  logic [MAX_MEMS-1:0] bira_mask_q;
  logic [MAX_MEMS-1:0] bira_analysed_d;
  logic [MAX_MEMS-1:0] bira_analysed_q;
  logic [MAX_MEMS-1:0] bira_overflow_d;
  logic [MAX_MEMS-1:0] bira_overflow_q;

  always_comb begin
    bira_mask_d = bira_mask_q;
    bira_analysed_d = bira_analysed_q;
    bira_overflow_d = bira_overflow_q;
    if (bira_clear_i) begin
      bira_analysed_d = bira_analysed_q & ~group_i;
    end
    if (analysis_done_i) begin
      bira_mask_d = batch_i & repairable_i;
      bira_overflow_d = (bira_overflow_q & ~batch_i) | (overflow_i & batch_i);
      if (bira_mask_d == '0) begin
        bira_analysed_d = bira_analysed_q | batch_i;
      end
    end
    if (load_done_i) begin
      bira_analysed_d = bira_analysed_q | batch_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      verdict_q <= {MAX_MEMS{VERDICT_NONE}};
      bira_mask_q <= '0;
      bira_analysed_q <= '0;
      bira_overflow_q <= '0;
    end else begin
      verdict_q <= verdict_d;
      bira_mask_q <= bira_mask_d;
      bira_analysed_q <= bira_analysed_d;
      bira_overflow_q <= bira_overflow_d;
    end
  end

  assign verdict_o   = verdict_q;
  assign load_mask_o = bira_mask_q;

  always_comb begin
    for (int unsigned mem = 0; mem < MAX_MEMS; mem++) begin
      bira_status_o[mem].analysed   = bira_analysed_q[mem];
      bira_status_o[mem].repairable = bira_analysed_q[mem] & repairable_i[mem];
      bira_status_o[mem].overflow   = bira_analysed_q[mem] & bira_overflow_q[mem];
    end
  end

  // The batch steps write one kind of verdict per cycle
  `OL_ASSERT(a_one_write, $onehot0({clear_i != '0, skip_i != '0, cancel_i != '0, abort_i != '0,
                                    judge_i != '0}), clk_i, rst_ni)
  `OL_ASSERT(a_bira_status, (bira_analysed_q & ~MEMS_USED) == '0, clk_i, rst_ni)
  `OL_ASSERT(a_bira_events, !(analysis_done_i && load_done_i), clk_i, rst_ni)

endmodule
