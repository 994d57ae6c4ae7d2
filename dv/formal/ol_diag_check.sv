// Formal checker of the fail FIFO, with a proof harness for two memories

module ol_diag_check
  import ol_pkg::*;
#(
    parameter int unsigned NUM_MEMS = 2
) (
    input logic clk_i,
    input logic rst_ni,
    input logic fifo_clear_i,
    input logic log_en_i,

    input cmp_t        [  MAX_MEMS-1:0] cmp_i,
    input fifo_entry_t                  fifo_head_o,
    input logic                         fifo_empty_o,
    input logic        [FIFO_CNT_W-1:0] fifo_count_o,
    input logic        [FIFO_CNT_W-1:0] fifo_free_o,
    input logic                         fifo_pop_i,
    input logic                         read_retire_o,

    // Picks the entry that is followed to its pop
    input logic track_i
);

  localparam int unsigned PTR_W = $clog2(FIFO_DEPTH);
  localparam logic [FIFO_CNT_W-1:0] DEPTH = FIFO_CNT_W'(FIFO_DEPTH);

  // Failing compare of this cycle
  logic [NUM_MEMS-1:0] valid;
  logic [NUM_MEMS-1:0] failing;
  logic                any_fail;
  logic [MEM_IDX_W:0]  fail_count;
  logic                stray;
  fifo_entry_t         entry;

  always_comb begin
    entry = '0;
    fail_count = '0;
    stray = 1'b0;
    for (int unsigned mem = NUM_MEMS; mem < MAX_MEMS; mem++) begin
      stray |= cmp_i[mem].valid;
    end
    for (int unsigned mem = 0; mem < NUM_MEMS; mem++) begin
      fail_count += (MEM_IDX_W + 1)'(cmp_i[mem].valid && cmp_i[mem].fail);
      valid[mem]   = cmp_i[mem].valid;
      failing[mem] = cmp_i[mem].valid && cmp_i[mem].fail;
      if (failing[mem]) begin
        entry.mem       = MEM_IDX_W'(mem);
        entry.addr      = cmp_i[mem].addr;
        entry.element   = cmp_i[mem].element;
        entry.step      = cmp_i[mem].step;
        entry.retention = cmp_i[mem].retention;
        entry.mask      = cmp_i[mem].expected ^ cmp_i[mem].actual;
      end
    end
  end

  assign any_fail = failing != '0;

  // Occupancy and pointers of the FIFO as software sees it
  logic clear;
  logic push;
  logic pop;
  logic [FIFO_CNT_W-1:0] count_q;
  logic [PTR_W-1:0] wr_ptr_q;
  logic [PTR_W-1:0] rd_ptr_q;

  assign clear = fifo_clear_i;
  assign push = log_en_i && any_fail && !clear;
  assign pop = fifo_pop_i && count_q != '0 && !clear;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q  <= '0;
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
    end else if (clear) begin
      count_q  <= '0;
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
    end else begin
      count_q  <= count_q + FIFO_CNT_W'(push) - FIFO_CNT_W'(pop);
      wr_ptr_q <= wr_ptr_q + PTR_W'(push);
      rd_ptr_q <= rd_ptr_q + PTR_W'(pop);
    end
  end

  // One entry, picked once, followed from its push to its pop
  logic picked_q;
  logic tracking_q;
  fifo_entry_t tracked_q;
  logic [FIFO_CNT_W-1:0] ahead_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      picked_q   <= 1'b0;
      tracking_q <= 1'b0;
      tracked_q  <= '0;
      ahead_q    <= '0;
    end else if (clear) begin
      tracking_q <= 1'b0;
    end else if (!picked_q && push && track_i) begin
      picked_q   <= 1'b1;
      tracking_q <= 1'b1;
      tracked_q  <= entry;
      ahead_q    <= count_q - FIFO_CNT_W'(pop);
    end else if (tracking_q && pop) begin
      if (ahead_q == '0) begin
        tracking_q <= 1'b0;
      end else begin
        ahead_q <= ahead_q - 1'b1;
      end
    end
  end

  // Environment
  m_one_fail: assume property (@(posedge clk_i) disable iff (!rst_ni)
      !log_en_i || fail_count <= 1);
  m_reserved: assume property (@(posedge clk_i) disable iff (!rst_ni)
      !push || count_q != DEPTH);
  m_unused_quiet: assume property (@(posedge clk_i) disable iff (!rst_ni) !stray);

  // A clear shows the FIFO empty in its own cycle, so a pop there reads nothing
  logic [FIFO_CNT_W-1:0] seen_count;

  assign seen_count = clear ? '0 : count_q;

  // Order and occupancy
  a_count: assert property (@(posedge clk_i) disable iff (!rst_ni) fifo_count_o == seen_count);
  a_free: assert property (@(posedge clk_i) disable iff (!rst_ni)
      fifo_free_o == DEPTH - seen_count);
  a_empty: assert property (@(posedge clk_i) disable iff (!rst_ni)
      fifo_empty_o == (seen_count == '0) && (seen_count != '0 || fifo_head_o == '0));
  a_order: assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(tracking_q && ahead_q == '0 && !clear) || fifo_head_o == tracked_q);
  a_retire: assert property (@(posedge clk_i) disable iff (!rst_ni)
      read_retire_o == (valid != '0));

  c_full: cover property (@(posedge clk_i) disable iff (!rst_ni) count_q == DEPTH);
  c_retention_head: cover property (@(posedge clk_i) disable iff (!rst_ni)
      tracking_q && ahead_q == '0 && tracked_q.retention && count_q > 1);
  c_push_pop_nearly_full: cover property (@(posedge clk_i) disable iff (!rst_ni)
      push && pop && count_q == DEPTH - 1'b1);

endmodule

module ol_diag_formal
  import ol_pkg::*;
(
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic                       resync_i,
    input logic                       run_start_i,
    input logic                       run_begin_i,
    input logic                       fifo_clear_i,
    input logic        [MAX_MEMS-1:0] run_mask_i,
    input logic                       log_en_i,
    input cmp_t        [MAX_MEMS-1:0] cmp_i,
    input logic                       fifo_pop_i,
    input logic                       track_i
);

  localparam int unsigned NUM_MEMS = 2;

  first_fail_t [  MAX_MEMS-1:0] first_fail_o;
  logic                         first_mem_valid_o;
  logic        [ MEM_IDX_W-1:0] first_mem_o;
  fifo_entry_t                  fifo_head_o;
  logic                         fifo_empty_o;
  logic        [FIFO_CNT_W-1:0] fifo_count_o;
  logic        [FIFO_CNT_W-1:0] fifo_free_o;
  logic                         read_retire_o;

  // Reset in the first cycle
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  m_reset_first: assume property (@(posedge clk_i) !init_q || !rst_ni);

  ol_diag #(
      .NUM_MEMS(NUM_MEMS)
  ) u_diag (
      .*
  );

  ol_diag_check #(
      .NUM_MEMS(NUM_MEMS)
  ) u_check (
      .*
  );

  // Induction invariants that tie the checker to the FIFO storage
  logic [3:0] tracked_slot;

  assign tracked_slot = u_check.rd_ptr_q + u_check.ahead_q[3:0];

  l_pointers: assert property (@(posedge clk_i) disable iff (!rst_ni)
      u_diag.u_fifo.wr_ptr_q == u_check.wr_ptr_q && u_diag.u_fifo.rd_ptr_q == u_check.rd_ptr_q &&
      u_check.count_q <= 5'(FIFO_DEPTH) &&
      4'(u_check.wr_ptr_q - u_check.rd_ptr_q) == u_check.count_q[3:0]);
  l_picked: assert property (@(posedge clk_i) disable iff (!rst_ni)
      u_check.picked_q || !u_check.tracking_q);
  l_tracked: assert property (@(posedge clk_i) disable iff (!rst_ni)
      !u_check.tracking_q || (u_check.ahead_q < u_check.count_q &&
                              u_diag.u_fifo.data_q[tracked_slot] == u_check.tracked_q));

  // Covers that only a free environment reaches. In the design the register file pops only a
  // FIFO that holds an entry, and the checker bound in simulation follows the first entry after
  // reset, which always sits in slot 0.
  c_pop_empty: cover property (@(posedge clk_i) disable iff (!rst_ni) fifo_pop_i && fifo_empty_o);
  c_late_pop: cover property (@(posedge clk_i) disable iff (!rst_ni)
      u_check.tracking_q && u_check.ahead_q == '0 && u_check.pop && u_check.tracked_q.mem == 4'd1 &&
      u_check.wr_ptr_q < u_check.rd_ptr_q);

endmodule
