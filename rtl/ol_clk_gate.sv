// Latch-based clock gate, enable taken while the clock is low

`include "ol_assert.svh"

module ol_clk_gate #(
    parameter logic RESET_EN = 1'b0
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic en_i,
    output logic clk_o
);

  // The reset forces the enable ahead of the latch, so it reaches the output at the next low
  // phase of the clock and never cuts a pulse short.
  logic en_gate;
  logic en_latched;

  assign en_gate = rst_ni ? en_i : RESET_EN;

  always_latch begin
    if (!clk_i) begin
      en_latched = en_gate;
    end
  end

  assign clk_o = clk_i & en_latched;

  // Enable settled before every rising edge
  `OL_ASSERT_KNOWN(a_en_known, en_latched, clk_i, rst_ni)

endmodule
