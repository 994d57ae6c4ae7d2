// Shell that lets the testbench run the synthesized netlist in place of ol_mbist. The
// netlist is built for one parameter set and renamed ol_mbist_gate, so the shell stops the
// elaboration when the testbench asks for another. OL_GATE_MEMS is the NUM_MEMS of the netlist,
// defined by the build.

module ol_mbist
  import ol_pkg::*;
#(
    parameter int unsigned NUM_MEMS = `OL_GATE_MEMS,
    parameter geom_t [MAX_MEMS-1:0] GEOM = GEOM_MIXED
) (
    // Clocks and resets
    input logic clk_i,
    input logic rst_ni,
    input logic mem_rst_ni,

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
    output logic irq_repair_o,

    // Fuse box
    output logic                   fuse_req_o,
    output logic [FUSE_ADDR_W-1:0] fuse_addr_o,
    input  logic                   fuse_ack_i,
    input  logic [FUSE_DATA_W-1:0] fuse_data_i,

    // Functional ports
    input  logic [NUM_MEMS-1:0]                 func_req_i,
    input  logic [NUM_MEMS-1:0]                 func_we_i,
    input  logic [NUM_MEMS-1:0][MAX_ADDR_W-1:0] func_addr_i,
    input  logic [NUM_MEMS-1:0][MAX_DATA_W-1:0] func_wdata_i,
    input  logic [NUM_MEMS-1:0][MAX_DATA_W-1:0] func_bmask_i,
    output logic [NUM_MEMS-1:0]                 func_ready_o,
    output logic [NUM_MEMS-1:0]                 func_rvalid_o,
    output logic [NUM_MEMS-1:0]                 func_err_o,
    output logic [NUM_MEMS-1:0][MAX_DATA_W-1:0] func_rdata_o,

    // Macro ports
    output logic [NUM_MEMS-1:0]                                mem_men_o,
    output logic [NUM_MEMS-1:0]                                mem_wen_o,
    output logic [NUM_MEMS-1:0]                                mem_ren_o,
    output logic [NUM_MEMS-1:0][MAX_ADDR_W-1:0]                mem_addr_o,
    output logic [NUM_MEMS-1:0][MAX_DATA_W-1:0]                mem_din_o,
    output logic [NUM_MEMS-1:0][MAX_DATA_W-1:0]                mem_bm_o,
    input  logic [NUM_MEMS-1:0][MAX_DATA_W-1:0]                mem_dout_i,
    output logic [NUM_MEMS-1:0][SPARE_ROWS-1:0]                mem_rep_row_en_o,
    output logic [NUM_MEMS-1:0][SPARE_ROWS-1:0][MAX_ROW_W-1:0] mem_rep_row_o,
    output logic [NUM_MEMS-1:0]                                mem_rep_io_en_o,
    output logic [NUM_MEMS-1:0][  IO_IDX_W-1:0]                mem_rep_io_o
);

  localparam int unsigned GATE_MEMS = `OL_GATE_MEMS;

  if (NUM_MEMS != GATE_MEMS || GEOM != GEOM_MIXED) begin : g_bad_config
    $error("ol_mbist: the netlist is built for NUM_MEMS = %0d and the mixed geometry", GATE_MEMS);
  end

  ol_mbist_gate u_gate (.*);

endmodule
