// Storage array with one write and one synchronous read port

`include "ol_assert.svh"

module ol_ram #(
    parameter int unsigned DEPTH = 16,
    parameter int unsigned WIDTH = 32
) (
    input  logic                     clk_i,
    input  logic                     we_i,
    input  logic [$clog2(DEPTH)-1:0] waddr_i,
    input  logic [        WIDTH-1:0] wdata_i,
    input  logic [$clog2(DEPTH)-1:0] raddr_i,
    output logic [        WIDTH-1:0] rdata_o
);

  logic [WIDTH-1:0] mem_q[DEPTH];

  // A read of the word being written returns the old word.
  always_ff @(posedge clk_i) begin
    if (we_i) begin
      mem_q[waddr_i] <= wdata_i;
    end
    rdata_o <= mem_q[raddr_i];
  end

  // Elaboration checks
  if (DEPTH < 2) begin : g_bad_depth
    $error("ol_ram: DEPTH must be at least 2");
  end

  // Write and read addresses
  // There is no reset here, so unknown inputs before the driver's reset are let through.
  `OL_ASSERT(a_waddr_known, $isunknown(we_i) || !we_i || !$isunknown(waddr_i), clk_i, 1'b1)
  if (DEPTH != 2 ** $clog2(DEPTH)) begin : g_partial
    `OL_ASSERT(a_waddr_range, $isunknown(we_i) || !we_i || (int'(waddr_i) < DEPTH), clk_i, 1'b1)
    `OL_ASSERT(a_raddr_range, $isunknown(raddr_i) || (int'(raddr_i) < DEPTH), clk_i, 1'b1)
  end

endmodule
