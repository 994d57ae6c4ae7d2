// Fail records and the fail FIFO
//
// Each memory keeps the first failing compare of its run, and the lowest-numbered memory to
// fail first is remembered across the batch. The fail flags that pick this memory are delayed
// to the deepest stage path first, so that they arrive in the order the engine issued the ops.
// In logging runs every failing compare is also pushed into a small FIFO that software drains
// through the register file. The engine reserves a FIFO entry for every compared read it issues,
// so a push never meets a full FIFO.

`include "ol_assert.svh"

module ol_diag
  import ol_pkg::*;
#(
    parameter int unsigned NUM_MEMS = MAX_MEMS,
    parameter geom_t [MAX_MEMS-1:0] GEOM = GEOM_MIXED
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         resync_i,
    input  logic                         run_start_i,
    input  logic                         run_begin_i,
    input  logic                         fifo_clear_i,
    input  logic        [  MAX_MEMS-1:0] run_mask_i,
    input  logic                         log_en_i,
    input  cmp_t        [  MAX_MEMS-1:0] cmp_i,
    output first_fail_t [  MAX_MEMS-1:0] first_fail_o,
    output logic                         first_mem_valid_o,
    output logic        [ MEM_IDX_W-1:0] first_mem_o,
    output fifo_entry_t                  fifo_head_o,
    output logic                         fifo_empty_o,
    output logic        [FIFO_CNT_W-1:0] fifo_count_o,
    output logic        [FIFO_CNT_W-1:0] fifo_free_o,
    input  logic                         fifo_pop_i,
    output logic                         read_retire_o
);

  localparam int unsigned PTR_W = $clog2(FIFO_DEPTH);

  // Compare qualifiers
  logic [MAX_MEMS-1:0] cmp_valid;
  logic [MAX_MEMS-1:0] cmp_fail;
  logic [MAX_MEMS-1:0] stray_valid;

  always_comb begin
    for (int unsigned mem = 0; mem < MAX_MEMS; mem++) begin
      cmp_valid[mem] = (mem < NUM_MEMS) && cmp_i[mem].valid;
      cmp_fail[mem] = cmp_valid[mem] && cmp_i[mem].fail;
      stray_valid[mem] = (mem >= NUM_MEMS) && cmp_i[mem].valid;
    end
  end

  assign read_retire_o = |cmp_valid;

  // First fail per memory
  for (genvar mem = 0; mem < MAX_MEMS; mem++) begin : g_record
    if (mem < NUM_MEMS) begin : g_used
      first_fail_t record_q;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          record_q <= '0;
        end else if (run_start_i && run_mask_i[mem]) begin
          record_q <= '0;
        end else if (cmp_fail[mem] && !record_q.valid) begin
          record_q.valid <= 1'b1;
          record_q.element <= cmp_i[mem].element;
          record_q.step <= cmp_i[mem].step;
          record_q.retention <= cmp_i[mem].retention;
          record_q.addr <= cmp_i[mem].addr;
          record_q.expected <= cmp_i[mem].expected;
          record_q.actual <= cmp_i[mem].actual;
        end
      end

      assign first_fail_o[mem] = record_q;
    end else begin : g_unused
      assign first_fail_o[mem] = '0;
    end
  end

  // Fail flags in issue order
  // A compare comes R+S cycles after its op left the engine, so the same op fails later on a
  // memory with more stages. Each flag is delayed to the deepest path, and the fails of one op
  // then fall in one cycle, where the lowest index wins the tie.
  localparam int unsigned PATH_MAX = 2 * MAX_STAGES;

  logic [MAX_MEMS-1:0] fail_ordered;

  for (genvar mem = 0; mem < MAX_MEMS; mem++) begin : g_order
    localparam int unsigned ALIGN =
        PATH_MAX - int'(GEOM[mem].req_stages) - int'(GEOM[mem].rsp_stages);

    if (mem >= NUM_MEMS || ALIGN == 0) begin : g_direct
      assign fail_ordered[mem] = cmp_fail[mem];
    end else begin : g_delay
      logic [ALIGN-1:0] delay_q;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          delay_q <= '0;
        end else if (run_begin_i) begin
          delay_q <= '0;
        end else begin
          delay_q <= ALIGN'({delay_q, cmp_fail[mem]});
        end
      end

      assign fail_ordered[mem] = delay_q[ALIGN-1];
    end
  end

  // First failing memory
  logic                 first_mem_valid_q;
  logic [MEM_IDX_W-1:0] first_mem_q;
  logic [MEM_IDX_W-1:0] lowest_fail;

  always_comb begin
    lowest_fail = '0;
    for (int mem = MAX_MEMS - 1; mem >= 0; mem--) begin
      if (fail_ordered[mem]) begin
        lowest_fail = MEM_IDX_W'(mem);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_mem_valid_q <= 1'b0;
      first_mem_q <= '0;
    end else if (run_begin_i) begin
      first_mem_valid_q <= 1'b0;
      first_mem_q <= '0;
    end else if (!first_mem_valid_q && |fail_ordered) begin
      first_mem_valid_q <= 1'b1;
      first_mem_q <= lowest_fail;
    end
  end

  assign first_mem_valid_o = first_mem_valid_q;
  assign first_mem_o = first_mem_q;

  // Entry of the failing compare
  // At most one memory compares per cycle in a logging run, so an AND-OR select is enough.
  fifo_entry_t push_entry;

  always_comb begin
    push_entry = '0;
    for (int unsigned mem = 0; mem < MAX_MEMS; mem++) begin
      if (cmp_fail[mem]) begin
        push_entry.mem |= MEM_IDX_W'(mem);
        push_entry.addr |= cmp_i[mem].addr;
        push_entry.element |= cmp_i[mem].element;
        push_entry.step |= cmp_i[mem].step;
        push_entry.retention |= cmp_i[mem].retention;
        push_entry.mask |= cmp_i[mem].expected ^ cmp_i[mem].actual;
      end
    end
  end

  // Fail FIFO
  logic                         fifo_clear;
  logic                         fifo_full;
  logic                         fifo_empty;
  logic                         push;
  logic                         pop;
  fifo_entry_t                  fifo_head;
  logic        [FIFO_CNT_W-1:0] count;

  assign fifo_clear = fifo_clear_i;
  assign fifo_empty = (count == '0);
  assign fifo_full = (count == FIFO_CNT_W'(FIFO_DEPTH));
  assign push = log_en_i && |cmp_fail && !fifo_full && !fifo_clear;
  assign pop = fifo_pop_i && !fifo_empty && !fifo_clear;

  ol_fifo #(
      .DEPTH(FIFO_DEPTH),
      .T    (fifo_entry_t)
  ) u_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(fifo_clear),
      .push_i (push),
      .data_i (push_entry),
      .pop_i  (pop),
      .head_o (fifo_head),
      .count_o(count)
  );

  // A clear wins over a pop in its cycle, so the register file sees the FIFO empty already
  assign fifo_empty_o = fifo_empty || fifo_clear;
  assign fifo_head_o  = fifo_empty_o ? '0 : fifo_head;
  assign fifo_count_o = fifo_clear ? '0 : count;
  assign fifo_free_o  = FIFO_CNT_W'(FIFO_DEPTH) - fifo_count_o;

  // The engine keeps the only count of reads in flight, so a resync leaves nothing to clear here.
  logic unused_inputs;
  assign unused_inputs = ^{resync_i, run_mask_i, cmp_i};

  // Elaboration checks
  if (NUM_MEMS < 1 || NUM_MEMS > MAX_MEMS) begin : g_bad_mems
    $error("ol_diag: NUM_MEMS out of range");
  end
  if (FIFO_DEPTH != 2 ** PTR_W || FIFO_DEPTH >= 2 ** FIFO_CNT_W) begin : g_bad_depth
    $error("ol_diag: FIFO depth must be a power of two below 2**FIFO_CNT_W");
  end

  // Handshakes, FIFO and records
  `OL_ASSERT_KNOWN(a_pop_known, fifo_pop_i, clk_i, rst_ni)
  `OL_ASSERT_KNOWN(a_start_known, run_start_i, clk_i, rst_ni)
  `OL_ASSERT_KNOWN(a_valid_known, cmp_valid, clk_i, rst_ni)
  `OL_ASSERT_KNOWN(a_retire_known, read_retire_o, clk_i, rst_ni)
  `OL_ASSERT(a_one_compare_logging, !log_en_i || $onehot0(cmp_valid), clk_i, rst_ni)
  `OL_ASSERT(a_no_push_full, !(log_en_i && |cmp_fail && fifo_full && !fifo_clear), clk_i, rst_ni)
  `OL_ASSERT(a_free_count, (fifo_free_o + fifo_count_o) == FIFO_CNT_W'(FIFO_DEPTH), clk_i, rst_ni)
  `OL_ASSERT(a_head_empty, !fifo_empty || (fifo_head_o == '0), clk_i, rst_ni)
  `OL_ASSERT(a_unused_quiet, stray_valid == '0, clk_i, rst_ni)
  `OL_ASSERT(a_first_mem_used, !first_mem_valid_q || (int'(first_mem_q) < NUM_MEMS), clk_i, rst_ni)
  `OL_ASSERT(a_first_mem_record, !first_mem_valid_q || first_fail_o[first_mem_q].valid, clk_i,
             rst_ni)
  `OL_COVER(c_fifo_full, fifo_full, clk_i, rst_ni)
  `OL_COVER(c_push_pop, push && pop, clk_i, rst_ni)
  `OL_COVER(c_two_first, $countones(fail_ordered) > 1 && !first_mem_valid_q, clk_i, rst_ni)

endmodule
