module ol_stage #(
  parameter int unsigned WIDTH = 1,
  parameter int unsigned STAGES = 0
) (
  input  logic             clk_i,
  input  logic             rst_ni,
  input  logic             clear_i,
  input  logic [WIDTH-1:0] data_i,
  output logic [WIDTH-1:0] data_o
);
endmodule
