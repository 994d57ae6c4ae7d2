// Formal checker of the BIRA capture slices, with a proof harness for two memories

module ol_bira_check
  import ol_pkg::*;
#(
    parameter  int unsigned NUM_MEMS = 2,
    localparam int unsigned ENTRIES  = 4
) (
    input logic clk_i,
    input logic rst_ni,

    // Capture state of every memory
    input logic [MAX_MEMS-1:0][   ENTRIES-1:0]                entry_valid_i,
    input logic [MAX_MEMS-1:0][   ENTRIES-1:0][MAX_ROW_W-1:0] entry_row_i,
    input logic [MAX_MEMS-1:0][   ENTRIES-1:0][ IO_IDX_W-1:0] entry_bit_i,
    input logic [MAX_MEMS-1:0][SPARE_ROWS-1:0]                must_valid_i,
    input logic [MAX_MEMS-1:0][SPARE_ROWS-1:0][MAX_ROW_W-1:0] must_row_i,
    input logic [MAX_MEMS-1:0]                                must_over_i,
    input logic [MAX_MEMS-1:0]                                io_need_i,
    input logic [MAX_MEMS-1:0][  IO_IDX_W-1:0]                io_bit_i,
    input logic [MAX_MEMS-1:0]                                io_conflict_i
);

  // Broken invariants, one bit per memory
  logic [NUM_MEMS-1:0] row_twice;
  logic [NUM_MEMS-1:0] row_in_must;
  logic [NUM_MEMS-1:0] bit_thrice;
  logic [NUM_MEMS-1:0] forced_left;
  logic [NUM_MEMS-1:0] must_gap;
  logic [NUM_MEMS-1:0] must_same;
  logic [NUM_MEMS-1:0] over_early;

  always_comb begin
    for (int unsigned mem = 0; mem < NUM_MEMS; mem++) begin
      row_twice[mem]   = 1'b0;
      row_in_must[mem] = 1'b0;
      bit_thrice[mem]  = 1'b0;
      forced_left[mem] = 1'b0;

      // Pairs and triples of table entries
      for (int unsigned first = 0; first < ENTRIES; first++) begin
        for (int unsigned second = first + 1; second < ENTRIES; second++) begin
          row_twice[mem] |= entry_valid_i[mem][first] && entry_valid_i[mem][second] &&
              (entry_row_i[mem][first] == entry_row_i[mem][second]);
          for (int unsigned third = second + 1; third < ENTRIES; third++) begin
            bit_thrice[mem] |= entry_valid_i[mem][first] && entry_valid_i[mem][second] &&
                entry_valid_i[mem][third] &&
                (entry_bit_i[mem][first] == entry_bit_i[mem][second]) &&
                (entry_bit_i[mem][first] == entry_bit_i[mem][third]);
          end
        end
        for (int unsigned spare = 0; spare < SPARE_ROWS; spare++) begin
          row_in_must[mem] |= entry_valid_i[mem][first] && must_valid_i[mem][spare] &&
              (entry_row_i[mem][first] == must_row_i[mem][spare]);
        end
        forced_left[mem] |= entry_valid_i[mem][first] && io_need_i[mem] &&
            !io_conflict_i[mem] && (entry_bit_i[mem][first] == io_bit_i[mem]);
      end

      // Must rows fill in order, differ, and overflow only when both are taken
      must_gap[mem]   = must_valid_i[mem][1] && !must_valid_i[mem][0];
      must_same[mem]  = (&must_valid_i[mem]) && (must_row_i[mem][0] == must_row_i[mem][1]);
      over_early[mem] = must_over_i[mem] && !(&must_valid_i[mem]);
    end
  end

  // Capture invariants
  a_row_once: assert property (@(posedge clk_i) disable iff (!rst_ni) row_twice == '0);
  a_row_not_must: assert property (@(posedge clk_i) disable iff (!rst_ni) row_in_must == '0);
  a_bit_two_rows: assert property (@(posedge clk_i) disable iff (!rst_ni) bit_thrice == '0);
  a_forced_purged: assert property (@(posedge clk_i) disable iff (!rst_ni) forced_left == '0);
  a_must_order: assert property (@(posedge clk_i) disable iff (!rst_ni) must_gap == '0);
  a_must_distinct: assert property (@(posedge clk_i) disable iff (!rst_ni) must_same == '0);
  a_must_over_full: assert property (@(posedge clk_i) disable iff (!rst_ni) over_early == '0);

  // Slices that reach their limits
  logic [NUM_MEMS-1:0] table_full;
  logic [NUM_MEMS-1:0] bit_shared;

  always_comb begin
    for (int unsigned mem = 0; mem < NUM_MEMS; mem++) begin
      table_full[mem] = &entry_valid_i[mem];
      bit_shared[mem] = 1'b0;
      for (int unsigned first = 0; first < ENTRIES; first++) begin
        for (int unsigned second = first + 1; second < ENTRIES; second++) begin
          bit_shared[mem] |= entry_valid_i[mem][first] && entry_valid_i[mem][second] &&
              (entry_bit_i[mem][first] == entry_bit_i[mem][second]);
        end
      end
    end
  end

  c_table_full: cover property (@(posedge clk_i) disable iff (!rst_ni) table_full[1]);
  c_bit_shared_full: cover property (@(posedge clk_i) disable iff (!rst_ni)
      table_full[0] && bit_shared[0]);
  c_must_both_forced: cover property (@(posedge clk_i) disable iff (!rst_ni)
      (&must_valid_i[0]) && io_need_i[0] && entry_valid_i[0] != '0);
  c_must_over: cover property (@(posedge clk_i) disable iff (!rst_ni) must_over_i[1]);
  c_io_conflict: cover property (@(posedge clk_i) disable iff (!rst_ni) io_conflict_i[0]);

endmodule

module ol_bira_formal
  import ol_pkg::*;
(
    input logic                clk_i,
    input logic                rst_ni,
    input logic                run_start_i,
    input logic [MAX_MEMS-1:0] run_mask_i,
    input cmp_t [MAX_MEMS-1:0] cmp_i,
    input logic                analyze_i
);

  localparam int unsigned NUM_MEMS = 2;
  localparam int unsigned ENTRIES = 4;

  // Two small memories: 256 words of 8 bits, four columns, so 64 rows
  localparam geom_t SMALL = '{
      addr_bits: 4'd8,
      data_width: 7'd8,
      col_bits: 2'd2,
      req_stages: 2'd0,
      rsp_stages: 2'd0
  };
  localparam geom_t [MAX_MEMS-1:0] GEOM = {MAX_MEMS{SMALL}};

  logic                   busy_o;
  logic                   done_o;
  repair_t [MAX_MEMS-1:0] result_o;
  logic    [MAX_MEMS-1:0] repairable_o;
  logic    [MAX_MEMS-1:0] overflow_o;

  // Reset in the first cycle
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  m_reset_first: assume property (@(posedge clk_i) !init_q || !rst_ni);

  // Memories that are not built compare nothing
  logic stray;

  always_comb begin
    stray = 1'b0;
    for (int unsigned mem = NUM_MEMS; mem < MAX_MEMS; mem++) begin
      stray |= cmp_i[mem].valid;
    end
  end

  m_unused_quiet: assume property (@(posedge clk_i) !stray);

  ol_bira #(
      .NUM_MEMS(NUM_MEMS),
      .GEOM    (GEOM)
  ) u_bira (
      .*
  );

  // Slice fields, taken apart for the checker
  logic [MAX_MEMS-1:0][   ENTRIES-1:0]                entry_valid;
  logic [MAX_MEMS-1:0][   ENTRIES-1:0][MAX_ROW_W-1:0] entry_row;
  logic [MAX_MEMS-1:0][   ENTRIES-1:0][ IO_IDX_W-1:0] entry_bit;
  logic [MAX_MEMS-1:0][SPARE_ROWS-1:0]                must_valid;
  logic [MAX_MEMS-1:0][SPARE_ROWS-1:0][MAX_ROW_W-1:0] must_row;
  logic [MAX_MEMS-1:0]                                must_over;
  logic [MAX_MEMS-1:0]                                io_need;
  logic [MAX_MEMS-1:0][  IO_IDX_W-1:0]                io_bit;
  logic [MAX_MEMS-1:0]                                io_conflict;

  always_comb begin
    for (int unsigned mem = 0; mem < MAX_MEMS; mem++) begin
      entry_valid[mem] = u_bira.slice_state[mem].entry_valid;
      entry_row[mem]   = u_bira.slice_state[mem].entry_row;
      entry_bit[mem]   = u_bira.slice_state[mem].entry_bit;
      must_valid[mem]  = u_bira.slice_state[mem].must_valid;
      must_row[mem]    = u_bira.slice_state[mem].must_row;
      must_over[mem]   = u_bira.slice_state[mem].must_over;
      io_need[mem]     = u_bira.slice_state[mem].io_need;
      io_bit[mem]      = u_bira.slice_state[mem].io_bit;
      io_conflict[mem] = u_bira.slice_state[mem].io_conflict;
    end
  end

  ol_bira_check #(
      .NUM_MEMS(NUM_MEMS)
  ) u_check (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .entry_valid_i(entry_valid),
      .entry_row_i  (entry_row),
      .entry_bit_i  (entry_bit),
      .must_valid_i (must_valid),
      .must_row_i   (must_row),
      .must_over_i  (must_over),
      .io_need_i    (io_need),
      .io_bit_i     (io_bit),
      .io_conflict_i(io_conflict)
  );

endmodule
