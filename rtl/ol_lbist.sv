// Olivenite logic BIST top: one controller for the scan chains of one core under test.
// A ring generator feeds every chain through a phase shifter, and the chain outputs fold through
// a space compactor into a MISR (self-test) or into the tester's channels (external mode). The
// clock controller makes the CUT clock from clk_i, or from scan_clk_i while the tester shifts,
// and the sequencer runs the intervals and both CUT handshakes on clk_i.

`include "ol_assert.svh"

module ol_lbist
  import ol_pkg::*;
  import ol_lbist_pkg::*;
#(
    parameter int unsigned CHAINS   = 64,
    parameter int unsigned CHANNELS = 4
) (
    // Clock and reset
    input logic clk_i,
    input logic rst_ni,

    // JTAG
    input  logic       tck_i,
    input  logic       trst_ni,
    input  logic       tms_i,
    input  logic       tdi_i,
    output logic       tdo_o,
    output logic       tdo_en_o,
    input  logic [1:0] strap_i,

    // APB4 slave, PCLK is clk_i and PRESETn is rst_ni
    input  logic                  psel_i,
    input  logic                  penable_i,
    input  logic                  pwrite_i,
    input  logic [REG_ADDR_W-1:0] paddr_i,
    input  logic [REG_DATA_W-1:0] pwdata_i,
    input  logic [REG_STRB_W-1:0] pstrb_i,
    input  logic [           2:0] pprot_i,
    output logic                  pready_o,
    output logic [REG_DATA_W-1:0] prdata_o,
    output logic                  pslverr_o,

    // Interrupts
    output logic irq_done_o,
    output logic irq_fail_o,

    // Tester
    input  logic                test_mode_i,
    input  logic                scan_clk_i,
    input  logic                scan_en_i,
    input  logic [CHANNELS-1:0] channel_in_i,
    output logic [CHANNELS-1:0] channel_out_o,

    // CUT scan
    output logic              cut_clk_o,
    output logic              cut_scan_en_o,
    output logic [CHAINS-1:0] chain_si_o,
    input  logic [CHAINS-1:0] chain_so_i,

    // CUT control
    output logic iso_req_o,
    input  logic iso_ack_i,
    output logic cut_rst_req_o,
    input  logic cut_rst_ack_i
);

  // Elaboration checks
  if (CHAINS != 32 && CHAINS != 64 && CHAINS != 128) begin : g_bad_chains
    $error("ol_lbist: CHAINS must be 32, 64 or 128");
  end

  if ((CHANNELS != 1 && CHANNELS != 2 && CHANNELS != 4 && CHANNELS != 8) ||
      CHAINS % CHANNELS != 0) begin : g_bad_channels
    $error("ol_lbist: CHANNELS must be 1, 2, 4 or 8 and divide CHAINS");
  end

  // Reset
  logic rst_n;

  ol_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // Static inputs and acknowledges
  logic test_mode;
  logic iso_ack;
  logic cut_rst_ack;

  ol_sync #(
      .WIDTH      (3),
      .RESET_VALUE(3'b000)
  ) u_in_sync (
      .clk_i (clk_i),
      .rst_ni(rst_n),
      .data_i({test_mode_i, iso_ack_i, cut_rst_ack_i}),
      .data_o({test_mode, iso_ack, cut_rst_ack})
  );

  // Host access
  host_req_t tap_req;
  host_rsp_t tap_rsp;

  ol_tap #(
      .PART   (LBIST_IDCODE_PART),
      .VERSION(LBIST_IDCODE_VERSION)
  ) u_tap (
      .tck_i     (tck_i),
      .trst_ni   (trst_ni),
      .tms_i     (tms_i),
      .tdi_i     (tdi_i),
      .tdo_o     (tdo_o),
      .tdo_en_o  (tdo_en_o),
      .strap_i   (strap_i),
      .clk_i     (clk_i),
      .rst_ni    (rst_n),
      .host_req_o(tap_req),
      .host_rsp_i(tap_rsp)
  );

  // Register file
  lbist_cfg_t                   cfg;
  logic        [    CHAINS-1:0] mask;
  logic                         start;
  logic                         abort;
  logic                         ext_enable;
  logic        [INTERVAL_W-1:0] table_index;
  interval_t                    table_entry;
  sig_write_t                   sig_write;
  run_result_t                  result;
  logic                         busy;
  logic                         pending;
  logic                         ext_active;
  logic                         proto_err;

  ol_lbist_regs #(
      .CHAINS(CHAINS)
  ) u_regs (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .psel_i       (psel_i),
      .penable_i    (penable_i),
      .pwrite_i     (pwrite_i),
      .paddr_i      (paddr_i),
      .pwdata_i     (pwdata_i),
      .pstrb_i      (pstrb_i),
      .pprot_i      (pprot_i),
      .pready_o     (pready_o),
      .prdata_o     (prdata_o),
      .pslverr_o    (pslverr_o),
      .tap_req_i    (tap_req),
      .tap_rsp_o    (tap_rsp),
      .test_mode_i  (test_mode),
      .cfg_o        (cfg),
      .mask_o       (mask),
      .start_o      (start),
      .abort_o      (abort),
      .ext_enable_o (ext_enable),
      .table_index_i(table_index),
      .table_entry_o(table_entry),
      .sig_write_i  (sig_write),
      .result_i     (result),
      .busy_i       (busy),
      .pending_i    (pending),
      .ext_active_i (ext_active),
      .proto_err_i  (proto_err),
      .irq_done_o   (irq_done_o),
      .irq_fail_o   (irq_fail_o)
  );

  // Sequencer
  occ_cmd_t              occ_cmd;
  logic                  occ_ready;
  logic                  occ_idle;
  logic                  occ_abort;
  logic     [RING_W-1:0] seed;
  logic                  sig_valid;
  logic     [MISR_W-1:0] signature;

  ol_lbist_seq u_seq (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .cfg_i        (cfg),
      .start_i      (start),
      .abort_i      (abort),
      .ext_enable_i (ext_enable),
      .test_mode_i  (test_mode),
      .table_index_o(table_index),
      .table_entry_i(table_entry),
      .sig_write_o  (sig_write),
      .result_o     (result),
      .busy_o       (busy),
      .pending_o    (pending),
      .iso_req_o    (iso_req_o),
      .iso_ack_i    (iso_ack),
      .cut_rst_req_o(cut_rst_req_o),
      .cut_rst_ack_i(cut_rst_ack),
      .occ_cmd_o    (occ_cmd),
      .occ_ready_i  (occ_ready),
      .occ_idle_i   (occ_idle),
      .occ_abort_o  (occ_abort),
      .ext_active_i (ext_active),
      .seed_o       (seed),
      .sig_valid_i  (sig_valid),
      .signature_i  (signature)
  );

  // Clock controller
  dp_ctrl_t dp_ctrl;
  logic     dp_clk;
  logic     load_toggle;
  logic     shift_phase;

  ol_lbist_occ u_occ (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .scan_clk_i   (scan_clk_i),
      .scan_en_i    (scan_en_i),
      .cfg_i        (cfg),
      .cmd_i        (occ_cmd),
      .cmd_ready_o  (occ_ready),
      .idle_o       (occ_idle),
      .abort_i      (occ_abort),
      .dp_ctrl_o    (dp_ctrl),
      .ext_active_o (ext_active),
      .load_toggle_o(load_toggle),
      .shift_phase_i(shift_phase),
      .proto_err_o  (proto_err),
      .cut_clk_o    (cut_clk_o),
      .cut_scan_en_o(cut_scan_en_o),
      .dp_clk_o     (dp_clk)
  );

  // Decompressor and phase shifter
  logic [CHAINS-1:0] observe;

  ol_lbist_decomp #(
      .CHAINS  (CHAINS),
      .CHANNELS(CHANNELS)
  ) u_decomp (
      .dp_clk_i     (dp_clk),
      .rst_ni       (rst_n),
      .ext_i        (ext_active),
      .length_i     (cfg.length),
      .dp_ctrl_i    (dp_ctrl),
      .seed_i       (seed),
      .channel_i    (channel_in_i),
      .load_toggle_i(load_toggle),
      .chain_si_o   (chain_si_o),
      .shift_phase_o(shift_phase),
      .observe_o    (observe)
  );

  // Compactor
  lane_word_t lane_word;

  ol_lbist_compact #(
      .CHAINS  (CHAINS),
      .CHANNELS(CHANNELS)
  ) u_compact (
      .dp_clk_i     (dp_clk),
      .rst_ni       (rst_n),
      .ext_i        (ext_active),
      .dp_ctrl_i    (dp_ctrl),
      .shift_phase_i(shift_phase),
      .chain_so_i   (chain_so_i),
      .mask_i       (mask),
      .observe_i    (observe),
      .lane_o       (lane_word),
      .channel_o    (channel_out_o)
  );

  // Signature register
  ol_lbist_misr u_misr (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .step_i     (dp_ctrl.active && !ext_active),
      .clear_i    (dp_ctrl.clear),
      .lane_i     (lane_word),
      .sig_valid_o(sig_valid),
      .signature_o(signature)
  );

  // Top-level invariants
  `OL_ASSERT(a_reset_isolated, cut_rst_req_o |-> iso_req_o, clk_i, rst_n)
  `OL_ASSERT_KNOWN(a_outputs_known, {iso_req_o, cut_rst_req_o, irq_done_o, irq_fail_o}, clk_i,
                   rst_n)

endmodule
