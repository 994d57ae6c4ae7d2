module ol_apb
  import ol_pkg::*;
(
  input  logic                                clk_i,
  input  logic                                rst_ni,

  // APB4
  input  logic                                psel_i,
  input  logic                                penable_i,
  input  logic                                pwrite_i,
  input  logic [REG_ADDR_W-1:0]               paddr_i,
  input  logic [REG_DATA_W-1:0]               pwdata_i,
  input  logic [REG_STRB_W-1:0]               pstrb_i,
  input  logic [2:0]                          pprot_i,
  output logic                                pready_o,
  output logic [REG_DATA_W-1:0]               prdata_o,
  output logic                                pslverr_o,

  // TAP access
  input  host_req_t                           tap_req_i,
  output host_rsp_t                           tap_rsp_o,

  // Configuration and commands
  output cfg_t                                cfg_o,
  input  apply_t                              apply_i,
  output apply_t                              pending_o,
  output run_cmd_t                            cmd_o,
  output logic                                abort_o,
  output logic [MAX_MEMS-1:0]                 release_o,
  input  logic                                cmd_refused_i,
  input  logic                                run_active_i,
  input  run_e                                run_type_i,
  input  logic [2:0]                          run_pending_i,
  input  verdict_e [MAX_MEMS-1:0]             verdict_i,
  input  mem_state_e [MAX_MEMS-1:0]           mem_state_i,
  input  logic [MAX_MEMS-1:0]                 func_refused_i,

  // Microcode RAM
  output logic                                ucode_we_o,
  output logic                                ucode_bank_o,
  output logic [ELEM_W-1:0]                   ucode_addr_o,
  output ucode_t                              ucode_wdata_o,
  input  ucode_t                              ucode_rdata_i,

  // Diagnosis
  input  first_fail_t [MAX_MEMS-1:0]          first_fail_i,
  input  logic                                first_mem_valid_i,
  input  logic [MEM_IDX_W-1:0]                first_mem_i,
  input  fifo_entry_t                         fifo_head_i,
  input  logic                                fifo_empty_i,
  input  logic [FIFO_CNT_W-1:0]               fifo_count_i,
  output logic                                fifo_pop_o,
  input  logic [MAX_MEMS-1:0][MAX_DATA_W-1:0] misr_i,
  input  logic [MAX_MEMS-1:0]                 misr_match_i,
  output logic [MAX_MEMS-1:0][MAX_DATA_W-1:0] misr_expected_o,

  // Repair
  output sw_repair_t                          sw_repair_o,
  input  rep_status_e                         sw_repair_status_i,
  input  repair_t [MAX_MEMS-1:0]              repair_image_i,
  input  logic [MAX_MEMS-1:0]                 fuse_error_i,

  // Interrupts
  input  logic                                done_event_i,
  input  logic                                fail_event_i,
  input  logic                                repair_event_i,
  output logic                                irq_done_o,
  output logic                                irq_fail_o,
  output logic                                irq_repair_o
);
endmodule
