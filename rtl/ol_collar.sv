module ol_collar
  import ol_pkg::*;
#(
  parameter int unsigned MEM_INDEX = 0,
  parameter geom_t GEOM = GEOM_MIXED[0]
) (
  input  logic                  clk_i,
  input  logic                  rst_ni,
  input  logic                  ctrl_reset_i,

  // Functional port
  input  logic                  func_req_i,
  input  logic                  func_we_i,
  input  logic [MAX_ADDR_W-1:0] func_addr_i,
  input  logic [MAX_DATA_W-1:0] func_wdata_i,
  input  logic [MAX_DATA_W-1:0] func_bmask_i,
  output logic                  func_ready_o,
  output logic                  func_rvalid_o,
  output logic                  func_err_o,
  output logic [MAX_DATA_W-1:0] func_rdata_o,

  // Macro port
  output logic                  mem_men_o,
  output logic                  mem_wen_o,
  output logic                  mem_ren_o,
  output logic [MAX_ADDR_W-1:0] mem_addr_o,
  output logic [MAX_DATA_W-1:0] mem_din_o,
  output logic [MAX_DATA_W-1:0] mem_bm_o,
  input  logic [MAX_DATA_W-1:0] mem_dout_i,
  output repair_t               mem_repair_o,

  // Test side
  input  test_op_t              op_i,
  output collar_ret_t           ret_o,
  input  collar_ctrl_t          ctrl_i,
  output collar_stat_t          stat_o,

  // Repair chain
  input  chain_ctrl_t           chain_i,
  input  logic                  chain_data_i,
  output logic                  chain_data_o,
  input  logic                  chain_update_i
);
endmodule
