module ol_diag
  import ol_pkg::*;
#(
  parameter int unsigned NUM_MEMS = MAX_MEMS
) (
  input  logic                       clk_i,
  input  logic                       rst_ni,
  input  logic                       resync_i,
  input  logic                       run_start_i,
  input  logic [MAX_MEMS-1:0]        run_mask_i,
  input  logic                       log_en_i,
  input  cmp_t [MAX_MEMS-1:0]        cmp_i,
  output first_fail_t [MAX_MEMS-1:0] first_fail_o,
  output logic                       first_mem_valid_o,
  output logic [MEM_IDX_W-1:0]       first_mem_o,
  output fifo_entry_t                fifo_head_o,
  output logic                       fifo_empty_o,
  output logic [FIFO_CNT_W-1:0]      fifo_count_o,
  output logic [FIFO_CNT_W-1:0]      fifo_free_o,
  input  logic                       fifo_pop_i,
  output logic                       read_retire_o
);
endmodule
