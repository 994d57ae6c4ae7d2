// Clock multiplexer on an IHP SG13G2 cell, in place of rtl/ol_clk_mux.sv

module ol_clk_mux (
    input  logic clk0_i,
    input  logic clk1_i,
    input  logic sel_i,
    output logic clk_o
);

  sg13g2_mux2_1 u_cell (
      .X (clk_o),
      .A0(clk0_i),
      .A1(clk1_i),
      .S (sel_i)
  );

endmodule
