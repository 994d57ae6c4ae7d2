// Output comparator of the two cores (stage C), with the primary's sample of stage U beside it.
// Each group's bits are XORed with the shadow's and ORed down to one mismatch bit, registered.
// After a flag we ignore compares until one whose primary sample was taken under the new core
// reset, and a software injection flips one shadow bit for one compare cycle to test the path.

`include "ol_assert.svh"

module ol_ls_cmp
  import ol_ls_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  sample_t                     primary_i,
    input  core_out_t                   shadow_i,
    input  inject_t                     inject_i,
    output sample_t                     stage_u_o,
    output logic                        flag_o,
    output group_mask_t                 mask_o,
    output logic                        inject_done_o,
    output group_mask_t                 inject_mask_o,
    input  logic                        first_capture_i,
    input  logic                        first_clear_i,
    input  logic        [   ADDR_W-1:0] ckpt_pc_i,
    output logic                        first_valid_o,
    output group_mask_t                 first_mask_o,
    output logic        [COUNTER_W-1:0] first_cycle_o,
    output logic        [   ADDR_W-1:0] first_pc_o
);

  // Injected flip
  logic                   inject_fetch;
  logic                   inject_data;
  logic                   inject_retire;
  logic                   inject_status;
  logic [ FETCH_BITS-1:0] fetch_flip;
  logic [  DATA_BITS-1:0] data_flip;
  logic [RETIRE_BITS-1:0] retire_flip;
  logic [STATUS_BITS-1:0] status_flip;

  assign inject_fetch  = inject_i.valid && (inject_i.group == 2'(GROUP_FETCH));
  assign inject_data   = inject_i.valid && (inject_i.group == 2'(GROUP_DATA));
  assign inject_retire = inject_i.valid && (inject_i.group == 2'(GROUP_RETIRE));
  assign inject_status = inject_i.valid && (inject_i.group == 2'(GROUP_STATUS));

  assign fetch_flip    = FETCH_BITS'(inject_fetch) << inject_i.bit_index;
  assign data_flip     = DATA_BITS'(inject_data) << inject_i.bit_index;
  assign retire_flip   = RETIRE_BITS'(inject_retire) << inject_i.bit_index;
  assign status_flip   = STATUS_BITS'(inject_status) << inject_i.bit_index;

  // Compare per group
  group_mask_t raw;

  assign raw[GROUP_FETCH]  = |(primary_i.out.fetch ^ shadow_i.fetch ^ fetch_flip);
  assign raw[GROUP_DATA]   = |(primary_i.out.data ^ shadow_i.data ^ data_flip);
  assign raw[GROUP_RETIRE] = |(primary_i.out.retire ^ shadow_i.retire ^ retire_flip);
  assign raw[GROUP_STATUS] = |(primary_i.out.status ^ shadow_i.status ^ status_flip);

  // Ignore window
  logic ignore_q;
  logic ignoring;
  logic flag_d;

  assign ignoring = ignore_q && !primary_i.under_reset;
  assign flag_d   = (raw != '0) && !ignoring;

  // Stage C
  group_mask_t mask_q;
  logic        flag_q;
  sample_t     stage_u_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_q    <= '0;
      flag_q    <= 1'b0;
      ignore_q  <= 1'b0;
      stage_u_q <= '0;
    end else begin
      mask_q    <= raw;
      flag_q    <= flag_d;
      ignore_q  <= flag_d || ignoring;
      stage_u_q <= primary_i;
    end
  end

  assign mask_o    = mask_q;
  assign flag_o    = flag_q;
  assign stage_u_o = stage_u_q;

  // Injection result
  logic        inject_done_q;
  group_mask_t inject_mask_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inject_done_q <= 1'b0;
      inject_mask_q <= '0;
    end else begin
      inject_done_q <= inject_i.valid;
      if (inject_i.valid) begin
        inject_mask_q <= raw;
      end
    end
  end

  assign inject_done_o = inject_done_q;
  assign inject_mask_o = inject_mask_q;

  // First mismatch record
  logic        [COUNTER_W-1:0] cycle_q;
  logic                        capture_q;
  logic                        record_clear;
  logic                        first_valid_q;
  group_mask_t                 first_mask_q;
  logic        [COUNTER_W-1:0] first_cycle_q;
  logic        [   ADDR_W-1:0] first_pc_q;

  // The CLEAR pulse comes the cycle after its access, and a capture in the access cycle counts
  // after the clear, as the counters do. So the pulse spares a record captured just before it.
  assign record_clear = first_clear_i && !capture_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle_q       <= '0;
      capture_q     <= 1'b0;
      first_valid_q <= 1'b0;
      first_mask_q  <= '0;
      first_cycle_q <= '0;
      first_pc_q    <= '0;
    end else begin
      cycle_q   <= cycle_q + 1'b1;
      capture_q <= first_capture_i;
      if (first_capture_i) begin
        first_valid_q <= 1'b1;
        first_mask_q  <= mask_q;
        first_cycle_q <= cycle_q;
        first_pc_q    <= ckpt_pc_i;
      end else if (record_clear) begin
        first_valid_q <= 1'b0;
        first_mask_q  <= '0;
        first_cycle_q <= '0;
        first_pc_q    <= '0;
      end
    end
  end

  assign first_valid_o = first_valid_q;
  assign first_mask_o  = first_mask_q;
  assign first_cycle_o = first_cycle_q;
  assign first_pc_o    = first_pc_q;

  // Injection requests from the registers
  logic inject_in_range;
  assign inject_in_range = 32'(inject_i.bit_index) < group_bits(inject_i.group);

  `OL_ASSERT(a_inject_pulse, inject_i.valid |=> !inject_i.valid, clk_i, rst_ni)
  `OL_ASSERT(a_inject_index, inject_i.valid |-> inject_in_range, clk_i, rst_ni)
  `OL_ASSERT(a_flip_one_bit, $onehot0({fetch_flip, data_flip, retire_flip, status_flip}), clk_i,
             rst_ni)
  `OL_ASSERT(a_flip_valid,
             inject_i.valid == ({fetch_flip, data_flip, retire_flip, status_flip} != '0), clk_i,
             rst_ni)

  // Flag and record
  `OL_ASSERT(a_flag_mask, flag_o |-> mask_o != '0, clk_i, rst_ni)
  `OL_ASSERT(a_capture_on_flag, first_capture_i |-> flag_o, clk_i, rst_ni)
  `OL_ASSERT_KNOWN(a_flag_known, flag_o, clk_i, rst_ni)
  `OL_ASSERT_KNOWN(a_inject_known, inject_i.valid, clk_i, rst_ni)

  for (genvar group = 0; group < GROUPS; group++) begin : g_group_cover
    `OL_COVER(c_flag, flag_d && raw[group], clk_i, rst_ni)
    `OL_COVER(c_inject, inject_i.valid && raw == group_mask_t'(1 << group), clk_i, rst_ni)
  end

  `OL_COVER(c_ignored, ignoring && raw != '0, clk_i, rst_ni)
  `OL_COVER(c_flag_under_reset, ignore_q && primary_i.under_reset && raw != '0, clk_i, rst_ni)
  `OL_COVER(c_capture, first_capture_i, clk_i, rst_ni)
  `OL_COVER(c_clear_meets_capture, first_clear_i && first_capture_i, clk_i, rst_ni)
  `OL_COVER(c_clear_after_capture, first_clear_i && capture_q, clk_i, rst_ni)

endmodule
