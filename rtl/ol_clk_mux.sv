// Two-input clock multiplexer, switched only while both inputs are low

module ol_clk_mux (
    input  logic clk0_i,
    input  logic clk1_i,
    input  logic sel_i,
    output logic clk_o
);

  assign clk_o = sel_i ? clk1_i : clk0_i;

endmodule
