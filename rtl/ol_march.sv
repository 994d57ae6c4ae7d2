module ol_march
  import ol_pkg::*;
#(
  parameter int unsigned NUM_MEMS = MAX_MEMS
) (
  input  logic                  clk_i,
  input  logic                  rst_ni,

  // Run control
  input  logic                  start_i,
  input  march_run_t            run_i,
  input  logic                  abort_i,
  input  logic                  hold_i,
  input  logic                  pause_i,
  input  logic                  resync_i,
  input  logic                  mask_we_i,
  input  logic [MAX_MEMS-1:0]   mask_i,

  // Flow control
  input  logic [MAX_MEMS-1:0]   credit_i,
  input  logic [FIFO_CNT_W-1:0] fifo_free_i,
  input  logic                  read_retire_i,

  // Window commands
  input  logic                  inj_valid_i,
  input  test_op_t              inj_op_i,
  output logic                  inj_ready_o,

  // Microcode RAM
  input  logic                  ucode_we_i,
  input  logic                  ucode_bank_i,
  input  logic [ELEM_W-1:0]     ucode_addr_i,
  input  ucode_t                ucode_wdata_i,
  output ucode_t                ucode_rdata_o,

  // Test bus and status
  output test_op_t              op_o,
  output logic                  busy_o,
  output logic                  done_o,
  output logic                  at_boundary_o,
  output logic                  credits_home_o,
  output logic [MAX_MEMS-1:0]   inflight_o,
  output logic [ELEM_W-1:0]     element_o
);
endmodule
