module ol_rst_ctrl (
  input  logic clk_i,
  input  logic rst_ni,
  input  logic mem_rst_ni,
  output logic ctrl_rst_no,
  output logic mem_rst_no,
  output logic ctrl_iso_o,
  output logic mem_iso_o
);
endmodule
