// First-in first-out queue of flops, emptied by a clear

`include "ol_assert.svh"

module ol_fifo #(
    parameter int unsigned DEPTH = 16,
    parameter type T = logic,
    localparam int unsigned PTR_W = $clog2(DEPTH),
    localparam int unsigned COUNT_W = PTR_W + 1
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               clear_i,
    input  logic               push_i,
    input  T                   data_i,
    input  logic               pop_i,
    output T                   head_o,
    output logic [COUNT_W-1:0] count_o
);

  T                   data_q   [DEPTH];
  logic [  PTR_W-1:0] wr_ptr_q;
  logic [  PTR_W-1:0] rd_ptr_q;
  logic [COUNT_W-1:0] count_q;

  // Storage, written without a reset because the count says which entries hold data
  always_ff @(posedge clk_i) begin
    if (push_i) begin
      data_q[wr_ptr_q] <= data_i;
    end
  end

  // Pointers and count
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else if (clear_i) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      if (push_i) begin
        wr_ptr_q <= wr_ptr_q + PTR_W'(1);
      end
      if (pop_i) begin
        rd_ptr_q <= rd_ptr_q + PTR_W'(1);
      end
      if (push_i && !pop_i) begin
        count_q <= count_q + COUNT_W'(1);
      end else if (pop_i && !push_i) begin
        count_q <= count_q - COUNT_W'(1);
      end
    end
  end

  assign head_o  = data_q[rd_ptr_q];
  assign count_o = count_q;

  // Elaboration checks
  if (DEPTH != 2 ** PTR_W) begin : g_bad_depth
    $error("ol_fifo: DEPTH must be a power of two");
  end

  // A push into a full queue is allowed only together with a pop
  `OL_ASSERT_KNOWN(a_push_known, push_i, clk_i, rst_ni)
  `OL_ASSERT_KNOWN(a_pop_known, pop_i, clk_i, rst_ni)
  `OL_ASSERT(a_count_range, count_q <= COUNT_W'(DEPTH), clk_i, rst_ni)
  `OL_ASSERT(a_count_pointers, count_q[PTR_W-1:0] == PTR_W'(wr_ptr_q - rd_ptr_q), clk_i, rst_ni)
  `OL_ASSERT(a_no_overflow, clear_i || !(push_i && !pop_i && (count_q == COUNT_W'(DEPTH))), clk_i,
             rst_ni)
  `OL_ASSERT(a_no_underflow, clear_i || !(pop_i && (count_q == '0)), clk_i, rst_ni)

endmodule
