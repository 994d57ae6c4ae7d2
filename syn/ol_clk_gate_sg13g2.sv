// Clock gate on the IHP SG13G2 integrated gating cell, in place of rtl/ol_clk_gate.sv

module ol_clk_gate #(
    parameter logic RESET_EN = 1'b0
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic en_i,
    output logic clk_o
);

  // Reset value forced ahead of the cell's latch
  logic en_gate;

  assign en_gate = rst_ni ? en_i : RESET_EN;

  sg13g2_lgcp_1 u_cell (
      .GCLK(clk_o),
      .CLK (clk_i),
      .GATE(en_gate)
  );

endmodule
