// Olivenite-MBIST with its memories built from the IHP SG13G2 SRAM macros, for layout.
// The default build has the first two memories of the mixed geometry: 4,096 words of 32 bits
// behind two request and two return stages, and 256 words of 8 bits with no stage. Each collar
// drives its own macro wrapper and the repair outputs leave as ports, because the macros have no
// spare rows or columns of their own.

module ol_mbist_macro
  import ol_pkg::*;
#(
    parameter int unsigned NUM_MEMS = 2,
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

    // APB4 slave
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

    // Repair
    output logic [NUM_MEMS-1:0][SPARE_ROWS-1:0]                mem_rep_row_en_o,
    output logic [NUM_MEMS-1:0][SPARE_ROWS-1:0][MAX_ROW_W-1:0] mem_rep_row_o,
    output logic [NUM_MEMS-1:0]                                mem_rep_io_en_o,
    output logic [NUM_MEMS-1:0][  IO_IDX_W-1:0]                mem_rep_io_o
);

  // Macro side of the collars
  logic [NUM_MEMS-1:0]                 mem_men;
  logic [NUM_MEMS-1:0]                 mem_wen;
  logic [NUM_MEMS-1:0]                 mem_ren;
  logic [NUM_MEMS-1:0][MAX_ADDR_W-1:0] mem_addr;
  logic [NUM_MEMS-1:0][MAX_DATA_W-1:0] mem_din;
  logic [NUM_MEMS-1:0][MAX_DATA_W-1:0] mem_bm;
  logic [NUM_MEMS-1:0][MAX_DATA_W-1:0] mem_dout;

  ol_mbist #(
      .NUM_MEMS(NUM_MEMS),
      .GEOM    (GEOM)
  ) u_mbist (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .mem_rst_ni      (mem_rst_ni),
      .tck_i           (tck_i),
      .trst_ni         (trst_ni),
      .tms_i           (tms_i),
      .tdi_i           (tdi_i),
      .tdo_o           (tdo_o),
      .tdo_en_o        (tdo_en_o),
      .strap_i         (strap_i),
      .psel_i          (psel_i),
      .penable_i       (penable_i),
      .pwrite_i        (pwrite_i),
      .paddr_i         (paddr_i),
      .pwdata_i        (pwdata_i),
      .pstrb_i         (pstrb_i),
      .pprot_i         (pprot_i),
      .pready_o        (pready_o),
      .prdata_o        (prdata_o),
      .pslverr_o       (pslverr_o),
      .irq_done_o      (irq_done_o),
      .irq_fail_o      (irq_fail_o),
      .irq_repair_o    (irq_repair_o),
      .fuse_req_o      (fuse_req_o),
      .fuse_addr_o     (fuse_addr_o),
      .fuse_ack_i      (fuse_ack_i),
      .fuse_data_i     (fuse_data_i),
      .func_req_i      (func_req_i),
      .func_we_i       (func_we_i),
      .func_addr_i     (func_addr_i),
      .func_wdata_i    (func_wdata_i),
      .func_bmask_i    (func_bmask_i),
      .func_ready_o    (func_ready_o),
      .func_rvalid_o   (func_rvalid_o),
      .func_err_o      (func_err_o),
      .func_rdata_o    (func_rdata_o),
      .mem_men_o       (mem_men),
      .mem_wen_o       (mem_wen),
      .mem_ren_o       (mem_ren),
      .mem_addr_o      (mem_addr),
      .mem_din_o       (mem_din),
      .mem_bm_o        (mem_bm),
      .mem_dout_i      (mem_dout),
      .mem_rep_row_en_o(mem_rep_row_en_o),
      .mem_rep_row_o   (mem_rep_row_o),
      .mem_rep_io_en_o (mem_rep_io_en_o),
      .mem_rep_io_o    (mem_rep_io_o)
  );

  // Memories
  for (genvar m = 0; m < NUM_MEMS; m++) begin : g_mem
    localparam int unsigned ADDR_BITS = int'(GEOM[m].addr_bits);
    localparam int unsigned WIDTH = int'(GEOM[m].data_width);

    ol_sram_sg13g2 #(
        .ADDR_BITS(ADDR_BITS),
        .WIDTH    (WIDTH)
    ) u_sram (
        .clk_i (clk_i),
        .men_i (mem_men[m]),
        .wen_i (mem_wen[m]),
        .ren_i (mem_ren[m]),
        .addr_i(mem_addr[m][ADDR_BITS-1:0]),
        .din_i (mem_din[m][WIDTH-1:0]),
        .bm_i  (mem_bm[m][WIDTH-1:0]),
        .dout_o(mem_dout[m][WIDTH-1:0])
    );

    if (WIDTH < MAX_DATA_W) begin : g_pad
      assign mem_dout[m][MAX_DATA_W-1:WIDTH] = '0;
    end
  end

endmodule
