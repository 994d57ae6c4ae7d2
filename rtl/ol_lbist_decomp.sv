// Decompressor of the logic BIST datapath: the ring generator, the phase shifter and the
// chain-input register. In self-test mode the ring is seeded and then steps at every shift edge
// the clock controller marks. In external mode the unit counts the header, initialization and
// shift edges of each load itself, injects the tester channels into the ring and keeps the mask
// codes that each header brings.

`include "ol_assert.svh"

module ol_lbist_decomp
  import ol_lbist_pkg::*;
  import ol_lbist_table::*;
#(
    parameter int unsigned CHAINS   = 64,
    parameter int unsigned CHANNELS = 4
) (
    input logic dp_clk_i,
    input logic rst_ni,

    // Mode and controls
    input logic                    ext_i,
    input logic     [LENGTH_W-1:0] length_i,
    input dp_ctrl_t                dp_ctrl_i,
    input logic     [  RING_W-1:0] seed_i,

    // Tester
    input logic [CHANNELS-1:0] channel_i,
    input logic                load_toggle_i,

    // Chains
    output logic [CHAINS-1:0] chain_si_o,
    output logic              shift_phase_o,
    output logic [CHAINS-1:0] observe_o
);

  localparam int unsigned GROUP = CHAINS / CHANNELS;
  localparam int unsigned INDEX_W = $clog2(GROUP);
  localparam int unsigned CODE_W = INDEX_W + 1;
  localparam int unsigned HEADER_EDGES = CODE_W;
  localparam int unsigned INIT_EDGES = RING_W / CHANNELS;
  localparam int unsigned CHANNEL_ROW = $clog2(CHANNELS);

  typedef enum logic [1:0] {
    PHASE_HEADER = 2'd0,
    PHASE_INIT   = 2'd1,
    PHASE_SHIFT  = 2'd2
  } phase_e;

  typedef logic [CHANNELS-1:0][CODE_W-1:0] codes_t;

  // Ring step, feedback from stage 31 into stage 0 and the polynomial's taps
  function automatic logic [RING_W-1:0] ring_step(input logic [RING_W-1:0] ring);
    logic [RING_W-1:0] taps;
    taps = {RING_POLY[RING_W-1:1], 1'b0} & {RING_W{ring[RING_W-1]}};
    return {ring[RING_W-2:0], ring[RING_W-1]} ^ taps;
  endfunction

  function automatic logic [CHAINS-1:0] phase_shift(input logic [RING_W-1:0] ring);
    logic [CHAINS-1:0] chains;
    for (int unsigned c = 0; c < CHAINS; c++) begin
      chains[c] = ring[PS_TAP[c][0]] ^ ring[PS_TAP[c][1]] ^ ring[PS_TAP[c][2]];
    end
    return chains;
  endfunction

  logic   [  RING_W-1:0] ring_q;
  logic   [  RING_W-1:0] ring_d;
  logic   [  CHAINS-1:0] chain_si_q;
  logic   [  CHAINS-1:0] chain_si_d;
  phase_e                phase_q;
  phase_e                phase_d;
  logic   [LENGTH_W-1:0] count_q;
  logic   [LENGTH_W-1:0] count_d;
  logic                  toggle_q;
  codes_t                shadow_q;
  codes_t                shadow_d;
  codes_t                active_q;
  codes_t                active_d;

  // Channel injection
  logic   [  RING_W-1:0] injection;

  always_comb begin
    injection = '0;
    for (int unsigned k = 0; k < CHANNELS; k++) begin
      injection[INJ_STAGE[CHANNEL_ROW][k]] = injection[INJ_STAGE[CHANNEL_ROW][k]] ^ channel_i[k];
    end
  end

  // Kind of the coming edge in external mode
  logic                  restart;
  phase_e                edge_phase;
  logic   [LENGTH_W-1:0] edge_count;
  logic   [  LENGTH_W:0] shifts_done;

  assign restart = toggle_q != load_toggle_i;
  assign edge_phase = restart ? PHASE_HEADER : phase_q;
  assign edge_count = restart ? '0 : count_q;
  assign shifts_done = {1'b0, edge_count} + (LENGTH_W + 1)'(1);

  // Load phase counter. A length that is 0 gives loads with no shift edge, and one lowered in
  // mid-load ends the load at the next edge, so the count never runs past the length.
  always_comb begin
    phase_d = edge_phase;
    count_d = edge_count + LENGTH_W'(1);
    unique case (edge_phase)
      PHASE_HEADER: begin
        if (edge_count == LENGTH_W'(HEADER_EDGES - 1)) begin
          phase_d = PHASE_INIT;
          count_d = '0;
        end
      end
      PHASE_INIT: begin
        if (edge_count == LENGTH_W'(INIT_EDGES - 1)) begin
          phase_d = length_i == '0 ? PHASE_HEADER : PHASE_SHIFT;
          count_d = '0;
        end
      end
      PHASE_SHIFT: begin
        if (shifts_done >= {1'b0, length_i}) begin
          phase_d = PHASE_HEADER;
          count_d = '0;
        end
      end
      default: begin
        phase_d = PHASE_HEADER;
        count_d = '0;
      end
    endcase
  end

  // Mask codes, shifted in during the header and made active at the first shift edge
  always_comb begin
    shadow_d = shadow_q;
    active_d = active_q;
    if (edge_phase == PHASE_HEADER) begin
      for (int unsigned k = 0; k < CHANNELS; k++) begin
        shadow_d[k] = {shadow_q[k][CODE_W-2:0], channel_i[k]};
      end
    end
    if (edge_phase == PHASE_SHIFT && edge_count == '0) begin
      active_d = shadow_q;
    end
  end

  // Ring and chain inputs
  always_comb begin
    chain_si_d = phase_shift(ring_q);
    ring_d = ring_q;
    if (ext_i) begin
      if (edge_phase == PHASE_HEADER) begin
        ring_d = '0;
      end else begin
        ring_d = ring_step(ring_q) ^ injection;
      end
    end else if (dp_ctrl_i.seed) begin
      chain_si_d = phase_shift(seed_i);
      ring_d = ring_step(seed_i);
    end else if (dp_ctrl_i.shift) begin
      ring_d = ring_step(ring_q);
    end
  end

  // Datapath registers
  always_ff @(posedge dp_clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ring_q     <= '0;
      chain_si_q <= '0;
    end else if (dp_ctrl_i.clear) begin
      ring_q     <= '0;
      chain_si_q <= '0;
    end else begin
      ring_q     <= ring_d;
      chain_si_q <= chain_si_d;
    end
  end

  // The toggle copy follows at every edge, the clear edge of an entry included, so the first
  // edge after entry is header edge 0 without a restart.
  always_ff @(posedge dp_clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q  <= PHASE_HEADER;
      count_q  <= '0;
      toggle_q <= 1'b0;
      shadow_q <= '0;
      active_q <= '0;
    end else if (dp_ctrl_i.clear) begin
      phase_q  <= PHASE_HEADER;
      count_q  <= '0;
      toggle_q <= load_toggle_i;
      shadow_q <= '0;
      active_q <= '0;
    end else begin
      toggle_q <= load_toggle_i;
      if (ext_i) begin
        phase_q  <= phase_d;
        count_q  <= count_d;
        shadow_q <= shadow_d;
        active_q <= active_d;
      end
    end
  end

  // Observed chains of the active codes
  logic [CHAINS-1:0] observe;

  for (genvar c = 0; c < CHAINS; c++) begin : g_observe
    localparam logic [INDEX_W-1:0] ENTRY = INDEX_W'(c / CHANNELS);
    localparam int unsigned GROUP_OF = c % CHANNELS;
    assign observe[c] = !active_q[GROUP_OF][CODE_W-1] || active_q[GROUP_OF][INDEX_W-1:0] == ENTRY;
  end

  assign chain_si_o = chain_si_q;
  assign observe_o = ext_i ? observe : '1;
  assign shift_phase_o = ext_i && phase_q == PHASE_SHIFT && !restart;

  // Elaboration checks
  if (GROUP != 2 ** INDEX_W || INDEX_W < 1 || CHAINS % CHANNELS != 0 || RING_W % CHANNELS != 0)
  begin : g_bad_geometry
    $error("ol_lbist_decomp: CHANNELS must be a power of two dividing CHAINS");
  end

  // Controls
  `OL_ASSERT_KNOWN(a_mode_known, {ext_i, load_toggle_i}, dp_clk_i, rst_ni)
  `OL_ASSERT_KNOWN(a_ctrl_known, dp_ctrl_i, dp_clk_i, rst_ni)
  `OL_ASSERT(a_self_test_edge_active, !ext_i |-> dp_ctrl_i.active, dp_clk_i, rst_ni)
  `OL_ASSERT(a_ext_ctrl_zero, ext_i |-> dp_ctrl_i == '0, dp_clk_i, rst_ni)
  `OL_ASSERT(a_seed_not_shift, !(dp_ctrl_i.seed && dp_ctrl_i.shift), dp_clk_i, rst_ni)
  `OL_ASSERT(
      a_clear_alone,
      dp_ctrl_i.clear |-> !(dp_ctrl_i.seed || dp_ctrl_i.shift || dp_ctrl_i.valid || dp_ctrl_i.last),
      dp_clk_i, rst_ni)
  `OL_ASSERT(a_seed_known, dp_ctrl_i.seed |-> !$isunknown(seed_i), dp_clk_i, rst_ni)

  // Load phases
  `OL_ASSERT(a_phase_legal, phase_q inside {PHASE_HEADER, PHASE_INIT, PHASE_SHIFT}, dp_clk_i,
             rst_ni)
  `OL_ASSERT(a_header_range, phase_q == PHASE_HEADER |-> count_q < LENGTH_W'(HEADER_EDGES),
             dp_clk_i, rst_ni)
  `OL_ASSERT(a_init_range, phase_q == PHASE_INIT |-> count_q < LENGTH_W'(INIT_EDGES), dp_clk_i,
             rst_ni)
  `OL_ASSERT(a_ext_known, ext_i |-> !$isunknown(length_i), dp_clk_i, rst_ni)

`ifndef SYNTHESIS
  // Channel bits of the last two shift edges reach no chain, so a tester may leave them unknown
  logic channel_used;

  assign channel_used = edge_phase == PHASE_INIT ||
      (edge_phase == PHASE_SHIFT && shifts_done + 1 < {1'b0, length_i});

  `OL_ASSERT(a_channel_known, ext_i && channel_used |-> !$isunknown(channel_i), dp_clk_i, rst_ni)
`endif

  `OL_COVER(c_restart_mid_load, ext_i && restart && phase_q != PHASE_HEADER, dp_clk_i, rst_ni)
  `OL_COVER(c_load_back_to_back,
            ext_i && !restart && phase_q == PHASE_SHIFT && phase_d == PHASE_HEADER, dp_clk_i,
            rst_ni)

endmodule
