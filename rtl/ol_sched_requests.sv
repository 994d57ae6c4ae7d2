// Run requests of the scheduler: one pending request per run type, taken from CMD writes, and
// the abort of requests that have not started. The register file refuses a second start of a
// pending type, and one that reaches us anyway is dropped.

`include "ol_assert.svh"

module ol_sched_requests
  import ol_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  run_cmd_t               cmd_i,
    input  logic                   abort_i,
    input  logic                   idle_i,
    input  logic                   take_prod_i,
    input  logic                   take_infield_i,
    output logic                   pend_prod_o,
    output logic                   pend_infield_o,
    output logic     [GROUP_W-1:0] pend_group_o,
    output run_opt_t               pend_opt_o,
    output logic                   infield_log_o
);

  logic                   pend_prod_d;
  logic                   pend_prod_q;
  logic                   pend_infield_d;
  logic                   pend_infield_q;
  logic     [GROUP_W-1:0] pend_group_d;
  logic     [GROUP_W-1:0] pend_group_q;
  run_opt_t               pend_opt_d;
  run_opt_t               pend_opt_q;
  logic                   infield_log_d;
  logic                   infield_log_q;

  always_comb begin
    pend_prod_d = pend_prod_q;
    pend_infield_d = pend_infield_q;
    pend_group_d = pend_group_q;
    pend_opt_d = pend_opt_q;
    infield_log_d = infield_log_q;

    // Abort before start, as in a command write
    if (abort_i && idle_i) begin
      pend_prod_d = 1'b0;
      pend_infield_d = 1'b0;
    end

    if (cmd_i.start) begin
      if (cmd_i.run == RUN_PROD && !pend_prod_d) begin
        pend_prod_d  = 1'b1;
        pend_group_d = cmd_i.group;
        pend_opt_d   = cmd_i.opt;
      end else if (cmd_i.run == RUN_INFIELD && !pend_infield_d) begin
        pend_infield_d = 1'b1;
        infield_log_d  = cmd_i.opt.log;
      end
    end

    // A start in the cycle its type is taken was dropped above, since the request still waited
    if (take_prod_i) begin
      pend_prod_d = 1'b0;
    end
    if (take_infield_i) begin
      pend_infield_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_prod_q <= 1'b0;
      pend_infield_q <= 1'b0;
      pend_group_q <= '0;
      pend_opt_q <= '0;
      infield_log_q <= 1'b0;
    end else begin
      pend_prod_q <= pend_prod_d;
      pend_infield_q <= pend_infield_d;
      pend_group_q <= pend_group_d;
      pend_opt_q <= pend_opt_d;
      infield_log_q <= infield_log_d;
    end
  end

  assign pend_prod_o = pend_prod_q;
  assign pend_infield_o = pend_infield_q;
  assign pend_group_o = pend_group_q;
  assign pend_opt_o = pend_opt_q;
  assign infield_log_o = infield_log_q;

  `OL_ASSERT(a_take_pending, take_prod_i |-> pend_prod_q, clk_i, rst_ni)
  `OL_ASSERT(a_take_infield_pending, take_infield_i |-> pend_infield_q, clk_i, rst_ni)

endmodule
