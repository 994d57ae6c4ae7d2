// Compactor of the logic BIST datapath. The chain outputs sampled at a shift edge are gated by
// the static mask and the observe bits, folded onto the 32 lanes for the MISR and, in external
// mode, folded again onto the tester channels. Each stage is a register on the datapath clock,
// so a response reaches the lanes one edge after its shift edge and the channels two.

`include "ol_assert.svh"

module ol_lbist_compact
  import ol_lbist_pkg::*;
#(
    parameter int unsigned CHAINS   = 64,
    parameter int unsigned CHANNELS = 4
) (
    input logic dp_clk_i,
    input logic rst_ni,

    // Mode and controls
    input logic     ext_i,
    input dp_ctrl_t dp_ctrl_i,
    input logic     shift_phase_i,

    // Chains
    input logic [CHAINS-1:0] chain_so_i,
    input logic [CHAINS-1:0] mask_i,
    input logic [CHAINS-1:0] observe_i,

    // Responses
    output lane_word_t                lane_o,
    output logic       [CHANNELS-1:0] channel_o
);

  logic       [  CHAINS-1:0] response_q;
  logic                      response_valid_q;
  logic                      response_last_q;
  lane_word_t                lane_q;
  logic       [CHANNELS-1:0] channel_q;

  // Shift edge and tags
  logic                      shift;
  logic                      valid;
  logic                      last;

  assign shift = ext_i ? shift_phase_i : dp_ctrl_i.shift;
  assign valid = ext_i ? shift_phase_i : dp_ctrl_i.valid;
  assign last  = !ext_i && dp_ctrl_i.last;

  // Space compactor
  logic [  CHAINS-1:0] observed;
  logic [   LANES-1:0] lanes;
  logic [CHANNELS-1:0] channels;

  assign observed = response_q & observe_i & ~mask_i;

  always_comb begin
    lanes = '0;
    for (int unsigned c = 0; c < CHAINS; c++) begin
      lanes[c%LANES] = lanes[c%LANES] ^ observed[c];
    end
  end

  always_comb begin
    channels = '0;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      channels[lane%CHANNELS] = channels[lane%CHANNELS] ^ lane_q.lanes[lane];
    end
  end

  // Chain-output and lane registers
  always_ff @(posedge dp_clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      response_q       <= '0;
      response_valid_q <= 1'b0;
      response_last_q  <= 1'b0;
      lane_q           <= '0;
    end else if (dp_ctrl_i.clear) begin
      response_q       <= '0;
      response_valid_q <= 1'b0;
      response_last_q  <= 1'b0;
      lane_q           <= '0;
    end else begin
      response_q       <= shift ? chain_so_i : '0;
      response_valid_q <= valid;
      response_last_q  <= last;
      lane_q.valid     <= response_valid_q;
      lane_q.last      <= response_last_q;
      lane_q.lanes     <= lanes;
    end
  end

  // Channel register, stepping in external mode only
  always_ff @(posedge dp_clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      channel_q <= '0;
    end else if (dp_ctrl_i.clear) begin
      channel_q <= '0;
    end else if (ext_i) begin
      channel_q <= channels;
    end
  end

  assign lane_o = lane_q;
  assign channel_o = channel_q & {CHANNELS{ext_i}};

  // Elaboration checks
  if (CHAINS % LANES != 0 || LANES % CHANNELS != 0) begin : g_bad_geometry
    $error("ol_lbist_compact: CHAINS must be a multiple of 32 and CHANNELS divide 32");
  end

  // Tags come only with a shift edge of a self-test load
  `OL_ASSERT_KNOWN(a_mode_known, {ext_i, shift_phase_i}, dp_clk_i, rst_ni)
  `OL_ASSERT(a_tags_with_shift,
             dp_ctrl_i.valid || dp_ctrl_i.last |-> dp_ctrl_i.active && dp_ctrl_i.shift, dp_clk_i,
             rst_ni)
  `OL_ASSERT(a_seed_no_shift, dp_ctrl_i.seed |-> !dp_ctrl_i.shift, dp_clk_i, rst_ni)
  `OL_ASSERT(a_last_with_valid, dp_ctrl_i.last |-> dp_ctrl_i.valid, dp_clk_i, rst_ni)
  `OL_ASSERT(a_no_shift_phase_in_self_test, !ext_i |-> !shift_phase_i, dp_clk_i, rst_ni)
  `OL_ASSERT(a_lane_tags, lane_q.last |-> lane_q.valid, dp_clk_i, rst_ni)
  `OL_ASSERT(a_mask_known, !$isunknown(mask_i) && !$isunknown(observe_i), dp_clk_i, rst_ni)

endmodule
