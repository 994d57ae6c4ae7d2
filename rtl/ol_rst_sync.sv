// Reset synchronizer: asserts with its input, releases at the second clock edge after it

`include "ol_assert.svh"

module ol_rst_sync (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no
);

  logic meta_q;
  logic sync_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meta_q <= 1'b0;
      sync_q <= 1'b0;
    end else begin
      meta_q <= 1'b1;
      sync_q <= meta_q;
    end
  end

  assign rst_no = sync_q;

  // Release two edges after the input
`ifndef SYNTHESIS
  logic [1:0] edges_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      edges_q <= '0;
    end else if (edges_q != 2'd3) begin
      edges_q <= edges_q + 2'd1;
    end
  end

  `OL_ASSERT(a_release, rst_no == (edges_q >= 2'd2), clk_i, rst_ni)
`endif

endmodule
