// Two-flop synchronizer, one per bit

`include "ol_assert.svh"

module ol_sync #(
    parameter int unsigned WIDTH = 1,
    parameter logic [WIDTH-1:0] RESET_VALUE = '0
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [WIDTH-1:0] data_i,
    output logic [WIDTH-1:0] data_o
);

  logic [WIDTH-1:0] meta_q;
  logic [WIDTH-1:0] sync_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meta_q <= RESET_VALUE;
      sync_q <= RESET_VALUE;
    end else begin
      meta_q <= data_i;
      sync_q <= meta_q;
    end
  end

  assign data_o = sync_q;

  // Output follows the input two edges later
`ifndef SYNTHESIS
  // Edges since the last reset, which may also pulse between two edges
  logic [1:0] edges_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      edges_q <= '0;
    end else if (edges_q != 2'd3) begin
      edges_q <= edges_q + 2'd1;
    end
  end

  `OL_ASSERT(a_latency, edges_q >= 2'd2 |-> data_o == $past(data_i, 2), clk_i, rst_ni)
`endif

endmodule
