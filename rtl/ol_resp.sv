module ol_resp
  import ol_pkg::*;
#(
  parameter int unsigned MEM_INDEX = 0,
  parameter geom_t GEOM = GEOM_MIXED[0]
) (
  input  logic                  clk_i,
  input  logic                  rst_ni,
  input  logic                  resync_i,
  input  logic                  run_start_i,
  input  test_op_t              op_i,
  input  collar_ret_t           ret_i,
  input  logic [MAX_DATA_W-1:0] misr_exp_i,
  output cmp_t                  cmp_o,
  output logic [MAX_DATA_W-1:0] misr_o,
  output logic                  misr_match_o,
  output logic                  idle_o
);
endmodule
