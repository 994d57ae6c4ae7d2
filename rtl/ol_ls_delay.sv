// Delay line of STAGES registers for a packed value, reset to zero

`include "ol_assert.svh"

module ol_ls_delay #(
    parameter int unsigned STAGES = 2,
    parameter type T = logic
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  T     d_i,
    output T     q_o
);

  if (STAGES < 1) begin : g_bad_stages
    $error("ol_ls_delay: STAGES must be at least 1");
  end

  T stage_q[STAGES];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned stage = 0; stage < STAGES; stage++) begin
        stage_q[stage] <= '0;
      end
    end else begin
      stage_q[0] <= d_i;
      for (int unsigned stage = 1; stage < STAGES; stage++) begin
        stage_q[stage] <= stage_q[stage-1];
      end
    end
  end

  assign q_o = stage_q[STAGES-1];

  // Output equals the input STAGES edges back, once the line has filled after reset
  `OL_ASSERT(a_delay, rst_ni [* STAGES] |=> q_o == $past(d_i, STAGES), clk_i, rst_ni)

endmodule
