// Per-memory register view selected by MEM_SEL, and the expected signatures

`include "ol_assert.svh"

module ol_apb_view
  import ol_pkg::*;
(
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic [MEM_IDX_W-1:0] mem_sel_i,

    // Expected signature writes
    input  logic                                  misr_exp_lo_we_i,
    input  logic                                  misr_exp_hi_we_i,
    input  logic [REG_DATA_W-1:0]                 wdata_i,
    input  logic [REG_STRB_W-1:0]                 strb_i,
    output logic [  MAX_MEMS-1:0][MAX_DATA_W-1:0] misr_expected_o,

    // Per-memory sources
    input verdict_e    [MAX_MEMS-1:0]                 verdict_i,
    input mem_state_e  [MAX_MEMS-1:0]                 mem_state_i,
    input logic        [MAX_MEMS-1:0]                 fuse_error_i,
    input logic        [MAX_MEMS-1:0]                 misr_match_i,
    input first_fail_t [MAX_MEMS-1:0]                 first_fail_i,
    input logic        [MAX_MEMS-1:0][MAX_DATA_W-1:0] misr_i,
    input repair_t     [MAX_MEMS-1:0]                 repair_image_i,
    input bira_stat_t  [MAX_MEMS-1:0]                 bira_status_i,
    input logic        [MAX_MEMS-1:0]                 soft_repaired_i,
    input logic        [MAX_MEMS-1:0]                 soft_exhausted_i,

    // Words of the selected memory
    output logic [REG_DATA_W-1:0] mem_status_o,
    output logic [REG_DATA_W-1:0] ff_info_o,
    output logic [MAX_DATA_W-1:0] ff_expected_o,
    output logic [MAX_DATA_W-1:0] ff_actual_o,
    output logic [MAX_DATA_W-1:0] misr_o,
    output logic [MAX_DATA_W-1:0] misr_exp_o,
    output logic [REG_DATA_W-1:0] repair_w0_o,
    output logic [REG_DATA_W-1:0] repair_w1_o
);

  // Expected signatures
  logic [MAX_MEMS-1:0][MAX_DATA_W-1:0] misr_exp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      misr_exp_q <= '0;
    end else begin
      for (int unsigned lane = 0; lane < REG_STRB_W; lane++) begin
        if (misr_exp_lo_we_i && strb_i[lane]) begin
          misr_exp_q[mem_sel_i][8*lane+:8] <= wdata_i[8*lane+:8];
        end
        if (misr_exp_hi_we_i && strb_i[lane]) begin
          misr_exp_q[mem_sel_i][REG_DATA_W+8*lane+:8] <= wdata_i[8*lane+:8];
        end
      end
    end
  end

  assign misr_expected_o = misr_exp_q;

  // Selected memory
  first_fail_t first_fail;
  repair_t     repair;
  bira_stat_t  bira;

  assign first_fail = first_fail_i[mem_sel_i];
  assign repair = repair_image_i[mem_sel_i];
  assign bira = bira_status_i[mem_sel_i];

  always_comb begin
    mem_status_o = '0;
    mem_status_o[2:0] = verdict_i[mem_sel_i];
    mem_status_o[6:4] = mem_state_i[mem_sel_i];
    mem_status_o[9] = fuse_error_i[mem_sel_i];
    mem_status_o[10] = misr_match_i[mem_sel_i];
    mem_status_o[11] = bira.analysed;
    mem_status_o[12] = bira.repairable;
    mem_status_o[13] = bira.overflow;
    mem_status_o[14] = soft_repaired_i[mem_sel_i];
    mem_status_o[15] = soft_exhausted_i[mem_sel_i];

    ff_info_o = '0;
    ff_info_o[MAX_ADDR_W-1:0] = first_fail.addr;
    ff_info_o[16+:ELEM_W] = first_fail.element;
    ff_info_o[20+:STEP_W] = first_fail.step;
    ff_info_o[22] = first_fail.retention;
    ff_info_o[31] = first_fail.valid;
  end

  assign ff_expected_o = first_fail.expected;
  assign ff_actual_o = first_fail.actual;
  assign misr_o = misr_i[mem_sel_i];
  assign misr_exp_o = misr_exp_q[mem_sel_i];

  // Fuse record of the repair image
  logic [FUSE_DATA_W-1:0] fuse_w0;
  logic [FUSE_DATA_W-1:0] fuse_w1_body;
  logic [FUSE_DATA_W-1:0] fuse_w1;

  assign fuse_w0 = {repair.io_idx, repair.row1_en, repair.row1, repair.row0_en, repair.row0};
  assign fuse_w1_body = FUSE_DATA_W'(repair.io_en);
  assign fuse_w1 = {ol_fuse_parity(fuse_w0, fuse_w1_body), fuse_w1_body[23:0]};

  assign repair_w0_o = fuse_w0;
  assign repair_w1_o = fuse_w1;

  `OL_ASSERT(a_one_misr_write, !(misr_exp_lo_we_i && misr_exp_hi_we_i), clk_i, rst_ni)
  `OL_ASSERT_KNOWN(a_sel_known, mem_sel_i, clk_i, rst_ni)
  `OL_ASSERT(a_bira_analysed, bira.analysed || !(bira.repairable || bira.overflow), clk_i, rst_ni)

endmodule
