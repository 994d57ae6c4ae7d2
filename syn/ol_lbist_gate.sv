// Synthesized netlist of ol_lbist, renamed ol_lbist_gate, in place of the RTL for the testbench

module ol_lbist
  import ol_pkg::*;
#(
    parameter int unsigned CHAINS   = `OL_GATE_CHAINS,
    parameter int unsigned CHANNELS = `OL_GATE_CHANNELS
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

  // The netlist is built for one size, given by the build, and any other stops the elaboration.
  localparam int unsigned GATE_CHAINS = `OL_GATE_CHAINS;
  localparam int unsigned GATE_CHANNELS = `OL_GATE_CHANNELS;

  if (CHAINS != GATE_CHAINS || CHANNELS != GATE_CHANNELS) begin : g_bad_config
    $error("ol_lbist: the netlist is built for CHAINS = %0d and CHANNELS = %0d", GATE_CHAINS,
           GATE_CHANNELS);
  end

  ol_lbist_gate u_gate (.*);

endmodule
