// Signature register of the logic BIST datapath. It runs on clk_i and steps with the lane word at
// the datapath edges the clock controller marks, which in self-test mode are clk_i edges. The
// lane word tagged last closes an interval: its signature goes out with a valid pulse in the
// next cycle and the register starts again from zero.

`include "ol_assert.svh"

module ol_lbist_misr
  import ol_lbist_pkg::*;
  import ol_lbist_table::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Datapath edge and lanes
    input logic       step_i,
    input logic       clear_i,
    input lane_word_t lane_i,

    // Signature
    output logic              sig_valid_o,
    output logic [MISR_W-1:0] signature_o
);

  logic [MISR_W-1:0] misr_q;
  logic [MISR_W-1:0] misr_next;
  logic [MISR_W-1:0] signature_q;
  logic              sig_valid_q;
  logic              compact;
  logic              close;

  // Step, feedback from stage 31 and the lanes into every stage
  assign misr_next = {misr_q[MISR_W-2:0], misr_q[MISR_W-1]} ^
      ({MISR_POLY[MISR_W-1:1], 1'b0} & {MISR_W{misr_q[MISR_W-1]}}) ^ lane_i.lanes;

  assign compact = step_i && !clear_i && lane_i.valid;
  assign close = compact && lane_i.last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      misr_q <= '0;
    end else if (step_i && clear_i) begin
      misr_q <= '0;
    end else if (close) begin
      misr_q <= '0;
    end else if (compact) begin
      misr_q <= misr_next;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      signature_q <= '0;
      sig_valid_q <= 1'b0;
    end else begin
      sig_valid_q <= close;
      if (close) begin
        signature_q <= misr_next;
      end
    end
  end

  assign sig_valid_o = sig_valid_q;
  assign signature_o = signature_q;

  // Responses entering the signature are known
  `OL_ASSERT_KNOWN(a_step_known, step_i, clk_i, rst_ni)
  `OL_ASSERT(a_tags_known, step_i |-> !$isunknown({clear_i, lane_i.valid, lane_i.last}), clk_i,
             rst_ni)
  // A clear edge drops whatever the lane register still holds from an earlier session
  `OL_ASSERT(a_lanes_known, compact |-> !$isunknown(lane_i.lanes), clk_i, rst_ni)
  `OL_ASSERT(a_last_with_valid, step_i && lane_i.last |-> lane_i.valid, clk_i, rst_ni)
  `OL_COVER(c_signature, sig_valid_o, clk_i, rst_ni)

endmodule
