// Register stages between the controller and a collar

`include "ol_assert.svh"

module ol_stage #(
    parameter int unsigned WIDTH  = 1,
    parameter int unsigned STAGES = 0
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             clear_i,
    input  logic [WIDTH-1:0] data_i,
    output logic [WIDTH-1:0] data_o
);

  if (STAGES == 0) begin : g_wire
    // Clock, reset and clear have no register to act on
    logic unused_ctrl;
    assign unused_ctrl = ^{clk_i, rst_ni, clear_i};
    assign data_o = data_i;
  end else begin : g_pipe
    logic [STAGES-1:0][WIDTH-1:0] pipe_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        pipe_q <= '0;
      end else if (clear_i) begin
        pipe_q <= '0;
      end else begin
        pipe_q[0] <= data_i;
        for (int unsigned stage = 1; stage < STAGES; stage++) begin
          pipe_q[stage] <= pipe_q[stage-1];
        end
      end
    end

    assign data_o = pipe_q[STAGES-1];

`ifndef SYNTHESIS
    logic out_of_reset_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        out_of_reset_q <= 1'b0;
      end else begin
        out_of_reset_q <= 1'b1;
      end
    end

    // First stage follows the input or clears
    `OL_ASSERT(a_delay, out_of_reset_q && !$past(clear_i) |-> pipe_q[0] == $past(data_i), clk_i,
               rst_ni)
    `OL_ASSERT(a_clear, out_of_reset_q && $past(clear_i) |-> pipe_q[0] == '0, clk_i, rst_ni)
`endif
  end

endmodule
