// Formal checker of the logic BIST compactor, with a proof harness at three build sizes

module ol_lbist_compact_check
  import ol_lbist_pkg::*;
#(
    parameter int unsigned CHAINS   = 64,
    parameter int unsigned CHANNELS = 4
) (
    input logic                dp_clk_i,
    input logic                rst_ni,
    input logic                ext_i,
    input dp_ctrl_t            dp_ctrl_i,
    input logic                shift_phase_i,
    input logic [  CHAINS-1:0] chain_so_i,
    input logic [  CHAINS-1:0] mask_i,
    input logic [  CHAINS-1:0] observe_i,
    input lane_word_t          lane_o,
    input logic [CHANNELS-1:0] channel_o
);

  // Lane j is the XOR of the chains with c mod 32 = j
  function automatic logic [LANES-1:0] lanes_of(input logic [CHAINS-1:0] chains);
    logic [LANES-1:0] lanes;
    lanes = '0;
    for (int unsigned c = 0; c < CHAINS; c++) begin
      lanes[c%LANES] = lanes[c%LANES] ^ chains[c];
    end
    return lanes;
  endfunction

  // Channel k is the XOR of the chains with c mod K = k
  function automatic logic [CHANNELS-1:0] channels_of(input logic [CHAINS-1:0] chains);
    logic [CHANNELS-1:0] channels;
    channels = '0;
    for (int unsigned c = 0; c < CHAINS; c++) begin
      channels[c%CHANNELS] = channels[c%CHANNELS] ^ chains[c];
    end
    return channels;
  endfunction

  // What the coming edge samples
  logic              shift;
  logic [CHAINS-1:0] sampled;
  logic [CHAINS-1:0] observed;
  logic              valid;
  logic              last;

  assign shift    = ext_i ? shift_phase_i : dp_ctrl_i.shift;
  assign sampled  = shift ? chain_so_i : '0;
  assign observed = observe_i & ~mask_i;
  assign valid    = ext_i ? shift_phase_i : dp_ctrl_i.valid;
  assign last     = !ext_i && dp_ctrl_i.last;

  // Response bits one and two edges after their shift edge, by chain
  logic [  CHAINS-1:0] response_q;
  logic [  CHAINS-1:0] kept_q;
  logic [CHANNELS-1:0] channel_q;
  logic [         1:0] valid_q;
  logic [         1:0] last_q;
  logic [         1:0] edges_q;

  always_ff @(posedge dp_clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      response_q <= '0;
      kept_q     <= '0;
      channel_q  <= '0;
      valid_q    <= '0;
      last_q     <= '0;
      edges_q    <= '0;
    end else begin
      if (dp_ctrl_i.clear) begin
        response_q <= '0;
        kept_q     <= '0;
        channel_q  <= '0;
        valid_q    <= '0;
        last_q     <= '0;
      end else begin
        response_q <= sampled;
        kept_q     <= response_q & observed;
        if (ext_i) begin
          channel_q <= channels_of(kept_q);
        end
        valid_q <= {valid_q[0], valid};
        last_q  <= {last_q[0], last};
      end
      if (edges_q != 2'd3) begin
        edges_q <= edges_q + 2'd1;
      end
    end
  end

  // The CUT's first unload may hold unknown bits, which must reach the same lanes
  a_lanes: assert property (@(posedge dp_clk_i) disable iff (!rst_ni)
      lane_o.lanes === lanes_of(kept_q));
  a_channels: assert property (@(posedge dp_clk_i) disable iff (!rst_ni)
      channel_o === (ext_i ? channel_q : '0));
  a_lane_tags: assert property (@(posedge dp_clk_i) disable iff (!rst_ni)
      lane_o.valid == valid_q[1] && lane_o.last == last_q[1]);

`ifndef OL_FORMAL
  // The same rules over the past edges, for the simulator
  logic clear;

  assign clear = dp_ctrl_i.clear;

  a_lanes_sva: assert property (@(posedge dp_clk_i) disable iff (!rst_ni)
      edges_q >= 2'd2 && !$past(clear) && !$past(clear, 2) |->
      lane_o.lanes === lanes_of($past(sampled, 2) & $past(observed)));
  a_channels_sva: assert property (@(posedge dp_clk_i) disable iff (!rst_ni)
      edges_q == 2'd3 && ext_i && $past(ext_i) && !$past(clear) && !$past(clear, 2)
      && !$past(clear, 3) |->
      channel_o === channels_of($past(sampled, 3) & $past(observed, 2)));
  a_channels_low_sva: assert property (@(posedge dp_clk_i) disable iff (!rst_ni)
      !ext_i |-> channel_o == '0);
  a_lane_tags_sva: assert property (@(posedge dp_clk_i) disable iff (!rst_ni)
      edges_q >= 2'd2 && !$past(clear) && !$past(clear, 2) |->
      lane_o.valid == $past(valid, 2) && lane_o.last == $past(last, 2));
`endif

endmodule

module ol_lbist_compact_size_formal
  import ol_lbist_pkg::*;
#(
    parameter int unsigned CHAINS   = 64,
    parameter int unsigned CHANNELS = 4
) (
    input logic                dp_clk_i,
    input logic                rst_ni,
    input logic                ext_i,
    input dp_ctrl_t            dp_ctrl_i,
    input logic                shift_phase_i,
    input logic [  CHAINS-1:0] chain_so_i,
    input logic [  CHAINS-1:0] mask_i,
    input logic [  CHAINS-1:0] observe_i
);

  lane_word_t          lane_o;
  logic [CHANNELS-1:0] channel_o;

  ol_lbist_compact #(
      .CHAINS  (CHAINS),
      .CHANNELS(CHANNELS)
  ) u_compact (
      .*
  );

  ol_lbist_compact_check #(
      .CHAINS  (CHAINS),
      .CHANNELS(CHANNELS)
  ) u_check (
      .*
  );

  // Invariants for the induction
  l_response: assert property (@(posedge dp_clk_i) disable iff (!rst_ni)
      u_compact.response_q == u_check.response_q);
  l_channel: assert property (@(posedge dp_clk_i) disable iff (!rst_ni)
      u_compact.channel_q == u_check.channel_q);
  l_tags: assert property (@(posedge dp_clk_i) disable iff (!rst_ni)
      u_compact.response_valid_q == u_check.valid_q[0] &&
      u_compact.response_last_q == u_check.last_q[0]);

  c_channel_one: cover property (@(posedge dp_clk_i) disable iff (!rst_ni)
      ext_i && channel_o == CHANNELS'(1));

endmodule

module ol_lbist_compact_formal
  import ol_lbist_pkg::*;
(
    input logic           dp_clk_i,
    input logic           rst_ni,
    input logic [2:0]     ext_i,
    input dp_ctrl_t [2:0] dp_ctrl_i,
    input logic [2:0]     shift_phase_i,
    input logic [127:0]   chain_so_i,
    input logic [127:0]   mask_i,
    input logic [127:0]   observe_i
);

  // Reset in the first cycle
  logic init_q = 1'b1;

  always_ff @(posedge dp_clk_i) begin
    init_q <= 1'b0;
  end

  m_reset_first: assume property (@(posedge dp_clk_i) !init_q || !rst_ni);

  ol_lbist_compact_size_formal #(
      .CHAINS  (64),
      .CHANNELS(4)
  ) u_64x4 (
      .dp_clk_i     (dp_clk_i),
      .rst_ni       (rst_ni),
      .ext_i        (ext_i[0]),
      .dp_ctrl_i    (dp_ctrl_i[0]),
      .shift_phase_i(shift_phase_i[0]),
      .chain_so_i   (chain_so_i[63:0]),
      .mask_i       (mask_i[63:0]),
      .observe_i    (observe_i[63:0])
  );

  ol_lbist_compact_size_formal #(
      .CHAINS  (32),
      .CHANNELS(1)
  ) u_32x1 (
      .dp_clk_i     (dp_clk_i),
      .rst_ni       (rst_ni),
      .ext_i        (ext_i[1]),
      .dp_ctrl_i    (dp_ctrl_i[1]),
      .shift_phase_i(shift_phase_i[1]),
      .chain_so_i   (chain_so_i[31:0]),
      .mask_i       (mask_i[31:0]),
      .observe_i    (observe_i[31:0])
  );

  ol_lbist_compact_size_formal #(
      .CHAINS  (128),
      .CHANNELS(8)
  ) u_128x8 (
      .dp_clk_i     (dp_clk_i),
      .rst_ni       (rst_ni),
      .ext_i        (ext_i[2]),
      .dp_ctrl_i    (dp_ctrl_i[2]),
      .shift_phase_i(shift_phase_i[2]),
      .chain_so_i   (chain_so_i),
      .mask_i       (mask_i),
      .observe_i    (observe_i)
  );

endmodule
