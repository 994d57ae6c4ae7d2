// Synthesized netlist of ol_lockstep, renamed ol_lockstep_gate, in place of the RTL for the testbench

module ol_lockstep
  import ol_ls_pkg::*;
#(
    parameter int unsigned DELAY        = `OL_GATE_DELAY,
    parameter int unsigned STATE_WORDS  = `OL_GATE_STATE_WORDS,
    parameter int unsigned COMMIT_DEPTH = `OL_GATE_COMMIT_DEPTH,
    parameter int unsigned OUTSTANDING  = `OL_GATE_OUTSTANDING,
    parameter int unsigned IRQS         = `OL_GATE_IRQS
) (
    // Clock and reset
    input logic clk_i,
    input logic rst_ni,

    // Primary core
    output logic                    p_rst_no,
    output logic                    p_fetch_en_o,
    output restore_t                p_restore_o,
    input  fetch_req_t              p_fetch_req_i,
    output logic                    p_fetch_ready_o,
    output rsp_t                    p_fetch_rsp_o,
    input  data_req_t               p_data_req_i,
    output logic                    p_data_ready_o,
    output rsp_t                    p_data_rsp_o,
    input  retire_t                 p_retire_i,
    input  core_status_t            p_status_i,
    output logic         [IRQS-1:0] p_irq_o,

    // Shadow core
    output logic                    s_rst_no,
    output logic                    s_fetch_en_o,
    output restore_t                s_restore_o,
    input  fetch_req_t              s_fetch_req_i,
    output logic                    s_fetch_ready_o,
    output rsp_t                    s_fetch_rsp_o,
    input  data_req_t               s_data_req_i,
    output logic                    s_data_ready_o,
    output rsp_t                    s_data_rsp_o,
    input  retire_t                 s_retire_i,
    input  core_status_t            s_status_i,
    output logic         [IRQS-1:0] s_irq_o,

    // SoC fetch port
    output fetch_req_t soc_fetch_req_o,
    input  logic       soc_fetch_ready_i,
    input  rsp_t       soc_fetch_rsp_i,

    // SoC data port
    output soc_req_t soc_data_req_o,
    input  logic     soc_data_ready_i,
    input  rsp_t     soc_data_rsp_i,

    // Interrupt lines from the SoC
    input logic [IRQS-1:0] irq_i,

    // APB4 slave
    input  logic                 psel_i,
    input  logic                 penable_i,
    input  logic                 pwrite_i,
    input  logic [LS_ADDR_W-1:0] paddr_i,
    input  logic [LS_DATA_W-1:0] pwdata_i,
    input  logic [LS_STRB_W-1:0] pstrb_i,
    input  logic [          2:0] pprot_i,
    output logic                 pready_o,
    output logic [LS_DATA_W-1:0] prdata_o,
    output logic                 pslverr_o,

    // Interrupt and alarms
    output logic       irq_o,
    output logic       alarm_rollback_o,
    output logic [1:0] alarm_fatal_o
);

  // The netlist is built for one set of parameters, given by the build, and any other stops the
  // elaboration.
  localparam int unsigned GATE_DELAY = `OL_GATE_DELAY;
  localparam int unsigned GATE_STATE_WORDS = `OL_GATE_STATE_WORDS;
  localparam int unsigned GATE_COMMIT_DEPTH = `OL_GATE_COMMIT_DEPTH;
  localparam int unsigned GATE_OUTSTANDING = `OL_GATE_OUTSTANDING;
  localparam int unsigned GATE_IRQS = `OL_GATE_IRQS;

  if (DELAY != GATE_DELAY || STATE_WORDS != GATE_STATE_WORDS || COMMIT_DEPTH != GATE_COMMIT_DEPTH ||
      OUTSTANDING != GATE_OUTSTANDING || IRQS != GATE_IRQS) begin : g_bad_config
    $error("ol_lockstep: the netlist is built for DELAY = %0d, STATE_WORDS = %0d, COMMIT_DEPTH = %0d, OUTSTANDING = %0d and IRQS = %0d",
           GATE_DELAY, GATE_STATE_WORDS, GATE_COMMIT_DEPTH, GATE_OUTSTANDING, GATE_IRQS);
  end

  ol_lockstep_gate u_gate (.*);

endmodule
