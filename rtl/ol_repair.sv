module ol_repair
  import ol_pkg::*;
#(
  parameter int unsigned NUM_MEMS = MAX_MEMS
) (
  input  logic                   clk_i,
  input  logic                   rst_ni,

  // Fuse box
  output logic                   fuse_req_o,
  output logic [FUSE_ADDR_W-1:0] fuse_addr_o,
  input  logic                   fuse_ack_i,
  input  logic [FUSE_DATA_W-1:0] fuse_data_i,

  // Boot
  input  logic                   boot_req_i,
  input  logic [MAX_MEMS-1:0]    loaded_i,
  output logic                   boot_busy_o,
  output logic                   boot_done_o,

  // Repair chain
  output chain_ctrl_t            chain_o,
  input  logic                   chain_data_i,
  output logic [MAX_MEMS-1:0]    chain_update_o,

  // Status and software requests
  output logic [MAX_MEMS-1:0]    fuse_error_o,
  output repair_t [MAX_MEMS-1:0] image_o,
  input  sw_repair_t             sw_repair_i,
  output rep_status_e            sw_status_o,
  input  logic [MAX_MEMS-1:0]    mem_busy_i,
  input  logic [MAX_MEMS-1:0]    mem_offline_i,
  output logic                   repair_event_o
);
endmodule
