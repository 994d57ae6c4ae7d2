// One memory built from the IHP SG13G2 single-port SRAM macros
//
// A word is split into slices of the macro's width, all sharing the address and the enables.
// Memories of 4,096 words use RM_IHPSG13_1P_4096x16_c3_bm_bist and memories of 256 words
// RM_IHPSG13_1P_256x8_c3_bm_bist. Any other geometry stops the elaboration, because it has not
// been laid out.

`include "ol_assert.svh"

module ol_sram_sg13g2 #(
    parameter int unsigned ADDR_BITS = 12,
    parameter int unsigned WIDTH = 16
) (
    input  logic                 clk_i,
    input  logic                 men_i,
    input  logic                 wen_i,
    input  logic                 ren_i,
    input  logic [ADDR_BITS-1:0] addr_i,
    input  logic [    WIDTH-1:0] din_i,
    input  logic [    WIDTH-1:0] bm_i,
    output logic [    WIDTH-1:0] dout_o
);

  localparam int unsigned SLICE_W = (ADDR_BITS == 8) ? 8 : 16;
  localparam int unsigned SLICES = (WIDTH + SLICE_W - 1) / SLICE_W;

  if (!(ADDR_BITS inside {8, 12}) || WIDTH % SLICE_W != 0) begin : g_bad_geometry
    $error("ol_sram_sg13g2: no macro for %0d words of %0d bits", 2 ** ADDR_BITS, WIDTH);
  end

  // The delay setting is tied to 1 as the macro data sheet recommends, and the macro's own
  // BIST port is held off because every test access comes through the collar.
  for (genvar s = 0; s < SLICES; s++) begin : g_slice
    localparam int unsigned LSB = s * SLICE_W;

    if (ADDR_BITS == 8) begin : g_256x8
      RM_IHPSG13_1P_256x8_c3_bm_bist u_macro (
          .A_CLK      (clk_i),
          .A_MEN      (men_i),
          .A_WEN      (wen_i),
          .A_REN      (ren_i),
          .A_ADDR     (addr_i),
          .A_DIN      (din_i[LSB+:SLICE_W]),
          .A_DLY      (1'b1),
          .A_DOUT     (dout_o[LSB+:SLICE_W]),
          .A_BM       (bm_i[LSB+:SLICE_W]),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR('0),
          .A_BIST_DIN ('0),
          .A_BIST_BM  ('0)
      );
    end else begin : g_4096x16
      RM_IHPSG13_1P_4096x16_c3_bm_bist u_macro (
          .A_CLK      (clk_i),
          .A_MEN      (men_i),
          .A_WEN      (wen_i),
          .A_REN      (ren_i),
          .A_ADDR     (addr_i),
          .A_DIN      (din_i[LSB+:SLICE_W]),
          .A_DLY      (1'b1),
          .A_DOUT     (dout_o[LSB+:SLICE_W]),
          .A_BM       (bm_i[LSB+:SLICE_W]),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR('0),
          .A_BIST_DIN ('0),
          .A_BIST_BM  ('0)
      );
    end
  end

  // Enables
  // There is no reset here, so unknown enables before the collar's reset are let through.
  `OL_ASSERT(a_enables, $isunknown({men_i, wen_i, ren_i}) || (men_i == (wen_i | ren_i)), clk_i,
             1'b1)
  `OL_ASSERT(a_one_access, $isunknown({wen_i, ren_i}) || !(wen_i && ren_i), clk_i, 1'b1)

endmodule
