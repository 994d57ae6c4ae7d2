// Built-in redundancy analysis
//
// Every memory has a capture slice that sorts its fails as the compares arrive. A row takes a
// spare row as soon as two distinct bits have failed in it, a bit takes the spare I/O when a third
// row outside the must rows fails on it, and every other fail is kept as a (row, bit) entry of a
// four-entry table. At the end of the run one search engine walks the slices of the run in turn
// and tries the spare I/O candidates in order, two cycles each, until one leaves at most two rows.

`include "ol_assert.svh"

module ol_bira
  import ol_pkg::*;
#(
    parameter int unsigned NUM_MEMS = MAX_MEMS,
    parameter geom_t [MAX_MEMS-1:0] GEOM = GEOM_MIXED
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   run_start_i,
    input  logic    [MAX_MEMS-1:0] run_mask_i,
    input  cmp_t    [MAX_MEMS-1:0] cmp_i,
    input  logic                   analyze_i,
    output logic                   busy_o,
    output logic                   done_o,
    output repair_t [MAX_MEMS-1:0] result_o,
    output logic    [MAX_MEMS-1:0] repairable_o,
    output logic    [MAX_MEMS-1:0] overflow_o
);

  localparam int unsigned TABLE_ENTRIES = 4;
  localparam int unsigned ROW_SLOTS = SPARE_ROWS + TABLE_ENTRIES;
  localparam logic [MAX_MEMS-1:0] MEMS_USED = MAX_MEMS'((64'd1 << NUM_MEMS) - 64'd1);

  // Capture state of one memory
  typedef struct packed {
    logic [TABLE_ENTRIES-1:0] entry_valid;
    logic [TABLE_ENTRIES-1:0][MAX_ROW_W-1:0] entry_row;
    logic [TABLE_ENTRIES-1:0][IO_IDX_W-1:0] entry_bit;
    logic [SPARE_ROWS-1:0] must_valid;
    logic [SPARE_ROWS-1:0][MAX_ROW_W-1:0] must_row;
    logic must_over;
    logic io_need;
    logic [IO_IDX_W-1:0] io_bit;
    logic io_conflict;
    logic overflow;
  } slice_t;

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_NEXT,
    ST_LOAD,
    ST_PREP,
    ST_EVAL,
    ST_DECIDE
  } search_state_e;

  // Helpers
  // Two or more bits set, reduced pairwise so that the depth grows with the log of the width
  function automatic logic two_or_more(input logic [MAX_DATA_W-1:0] bits);
    logic [MAX_DATA_W-1:0] any_set;
    logic [MAX_DATA_W-1:0] two_set;
    any_set = bits;
    two_set = '0;
    for (int unsigned span = 1; span < MAX_DATA_W; span *= 2) begin
      for (int unsigned pos = 0; pos < MAX_DATA_W; pos += 2 * span) begin
        two_set[pos] = two_set[pos] || two_set[pos+span] || (any_set[pos] && any_set[pos+span]);
        any_set[pos] = any_set[pos] || any_set[pos+span];
      end
    end
    return two_set[0];
  endfunction

  function automatic logic [IO_IDX_W-1:0] bit_index(input logic [MAX_DATA_W-1:0] onehot);
    logic [IO_IDX_W-1:0] index;
    index = '0;
    for (int unsigned bit_pos = 0; bit_pos < MAX_DATA_W; bit_pos++) begin
      index |= onehot[bit_pos] ? IO_IDX_W'(bit_pos) : '0;
    end
    return index;
  endfunction

  function automatic logic [TABLE_ENTRIES-1:0] lowest_zero(input logic [TABLE_ENTRIES-1:0] bits);
    return ~bits & (bits + TABLE_ENTRIES'(1));
  endfunction

  function automatic logic [ROW_SLOTS-1:0] lowest_one(input logic [ROW_SLOTS-1:0] bits);
    return bits & (~bits + ROW_SLOTS'(1));
  endfunction

  // A run start clears the slices of its memories
  logic [MAX_MEMS-1:0] clear;

  assign clear = run_start_i ? (run_mask_i & MEMS_USED) : '0;

  // Capture slices
  slice_t [MAX_MEMS-1:0] slice_state;

  for (genvar mem = 0; mem < MAX_MEMS; mem++) begin : g_slice
    if (mem < NUM_MEMS) begin : g_used
      localparam int unsigned DATA_W = int'(GEOM[mem].data_width);
      localparam int unsigned COL_BITS = int'(GEOM[mem].col_bits);
      localparam int unsigned ADDR_BITS = int'(GEOM[mem].addr_bits);
      localparam logic [MAX_DATA_W-1:0] WORD_MASK = {MAX_DATA_W{1'b1}} >> (MAX_DATA_W - DATA_W);
      localparam logic [MAX_ADDR_W-1:0] ADDR_MASK = {MAX_ADDR_W{1'b1}} >> (MAX_ADDR_W - ADDR_BITS);

      slice_t                  slice_d;
      slice_t                  slice_q;

      // Fail decode
      // The bit index is only used for single-bit fails, where the mask is one-hot.
      logic   [MAX_DATA_W-1:0] fail_mask;
      logic                    capture;
      logic                    multi_bit;
      logic   [  IO_IDX_W-1:0] fail_bit;
      logic   [ MAX_ROW_W-1:0] fail_row;

      assign fail_mask = (cmp_i[mem].expected ^ cmp_i[mem].actual) & WORD_MASK;
      assign capture   = cmp_i[mem].valid && (fail_mask != '0);
      assign multi_bit = two_or_more(fail_mask);
      assign fail_bit  = bit_index(fail_mask);
      assign fail_row  = MAX_ROW_W'((cmp_i[mem].addr & ADDR_MASK) >> COL_BITS);

      // Matches against the slice
      // Table rows are distinct and never must rows, so at most one entry matches the row.
      logic [TABLE_ENTRIES-1:0] row_match;
      logic [TABLE_ENTRIES-1:0] bit_match;
      logic [   SPARE_ROWS-1:0] must_match;
      logic                     row_hit;
      logic                     entry_hit;
      logic                     io_hit;
      logic                     bit_rows_full;
      logic [TABLE_ENTRIES-1:0] free_slot;

      always_comb begin
        for (int unsigned entry = 0; entry < TABLE_ENTRIES; entry++) begin
          row_match[entry] = slice_q.entry_valid[entry] && (slice_q.entry_row[entry] == fail_row);
          bit_match[entry] = slice_q.entry_valid[entry] && (slice_q.entry_bit[entry] == fail_bit);
        end
        for (int unsigned spare = 0; spare < SPARE_ROWS; spare++) begin
          must_match[spare] = slice_q.must_valid[spare] && (slice_q.must_row[spare] == fail_row);
        end
      end

      assign row_hit = row_match != '0;
      assign entry_hit = |(row_match & bit_match);
      assign io_hit = slice_q.io_need && (slice_q.io_bit == fail_bit);
      assign bit_rows_full = (bit_match & (bit_match - TABLE_ENTRIES'(1))) != '0;
      assign free_slot = lowest_zero(slice_q.entry_valid);

      // Slice update
      // A second bit in a row, in one word or across words, makes it a must row, because the
      // spare I/O covers one bit only. Its table entry then goes, so every entry is a row that
      // has failed on one bit. A third row on a bit forces the spare I/O onto that bit.
      logic second_bit;
      logic must_new;
      logic single_new;
      logic force_io;
      logic insert;
      logic overflow_set;

      assign second_bit = !multi_bit && row_hit && !entry_hit;
      assign must_new = capture && (must_match == '0) && (multi_bit || second_bit);
      assign single_new = capture && !multi_bit && (must_match == '0) && !row_hit && !io_hit;
      assign force_io = single_new && bit_rows_full;
      assign insert = single_new && !bit_rows_full && (free_slot != '0);
      assign overflow_set = single_new && !bit_rows_full && (free_slot == '0);

      always_comb begin
        slice_d = slice_q;

        if (must_new) begin
          slice_d.entry_valid = slice_q.entry_valid & ~row_match;
          if (!slice_q.must_valid[0]) begin
            slice_d.must_valid[0] = 1'b1;
            slice_d.must_row[0]   = fail_row;
          end else if (!slice_q.must_valid[1]) begin
            slice_d.must_valid[1] = 1'b1;
            slice_d.must_row[1]   = fail_row;
          end else begin
            slice_d.must_over = 1'b1;
          end
        end

        if (force_io) begin
          if (slice_q.io_need) begin
            slice_d.io_conflict = 1'b1;
          end else begin
            slice_d.io_need = 1'b1;
            slice_d.io_bit = fail_bit;
            slice_d.entry_valid = slice_q.entry_valid & ~bit_match;
          end
        end

        if (insert) begin
          for (int unsigned entry = 0; entry < TABLE_ENTRIES; entry++) begin
            if (free_slot[entry]) begin
              slice_d.entry_valid[entry] = 1'b1;
              slice_d.entry_row[entry]   = fail_row;
              slice_d.entry_bit[entry]   = fail_bit;
            end
          end
        end

        if (overflow_set) begin
          slice_d.overflow = 1'b1;
        end
      end

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          slice_q <= '0;
        end else if (clear[mem]) begin
          slice_q <= '0;
        end else begin
          slice_q <= slice_d;
        end
      end

      assign slice_state[mem] = slice_q;

      // Slice invariants
      logic row_twice;
      logic row_in_must;
      logic bit_thrice;
      logic forced_left;

      always_comb begin
        row_twice   = 1'b0;
        row_in_must = 1'b0;
        bit_thrice  = 1'b0;
        forced_left = 1'b0;
        for (int unsigned entry = 0; entry < TABLE_ENTRIES; entry++) begin
          int unsigned same_bit;
          same_bit = 0;
          for (int unsigned other = 0; other < TABLE_ENTRIES; other++) begin
            if (other != entry && slice_q.entry_valid[entry] && slice_q.entry_valid[other]) begin
              row_twice |= (slice_q.entry_row[entry] == slice_q.entry_row[other]);
              same_bit += int'(slice_q.entry_bit[entry] == slice_q.entry_bit[other]);
            end
          end
          bit_thrice |= (same_bit > 1);
          for (int unsigned spare = 0; spare < SPARE_ROWS; spare++) begin
            row_in_must |= slice_q.entry_valid[entry] && slice_q.must_valid[spare] &&
                (slice_q.entry_row[entry] == slice_q.must_row[spare]);
          end
          forced_left |= slice_q.entry_valid[entry] && slice_q.io_need && !slice_q.io_conflict &&
              (slice_q.entry_bit[entry] == slice_q.io_bit);
        end
      end

      `OL_ASSERT(a_row_once, !row_twice, clk_i, rst_ni)
      `OL_ASSERT(a_row_not_must, !row_in_must, clk_i, rst_ni)
      `OL_ASSERT(a_bit_two_rows, !bit_thrice, clk_i, rst_ni)
      `OL_ASSERT(a_forced_purged, !forced_left, clk_i, rst_ni)
      `OL_ASSERT(a_insert_free, !insert || ((free_slot & slice_q.entry_valid) == '0), clk_i, rst_ni)
      `OL_ASSERT(a_overflow_full, !overflow_set || (&slice_q.entry_valid), clk_i, rst_ni)
      `OL_ASSERT(a_must_order, !slice_q.must_valid[1] || slice_q.must_valid[0], clk_i, rst_ni)
      `OL_ASSERT(a_must_distinct,
                 !(&slice_q.must_valid) || (slice_q.must_row[0] != slice_q.must_row[1]), clk_i,
                 rst_ni)
      `OL_ASSERT(a_must_over_full, !slice_q.must_over || (&slice_q.must_valid), clk_i, rst_ni)
      `OL_ASSERT(a_io_bit_width, !slice_q.io_need || (int'(slice_q.io_bit) < DATA_W), clk_i, rst_ni)
      `OL_COVER(c_force_io, force_io && !slice_q.io_need, clk_i, rst_ni)
      `OL_COVER(c_overflow, overflow_set, clk_i, rst_ni)
      `OL_COVER(c_must_over, must_new && (&slice_q.must_valid), clk_i, rst_ni)
      `OL_COVER(c_second_bit, must_new && second_bit, clk_i, rst_ni)
    end else begin : g_unused
      assign slice_state[mem] = '0;
    end
  end

  // Search control
  search_state_e                                    state_q;
  logic          [     MAX_MEMS-1:0]                run_mask_q;
  logic          [     MAX_MEMS-1:0]                pending_q;
  logic          [    MEM_IDX_W-1:0]                select_q;
  logic                                             done_q;
  slice_t                                           work_q;
  logic          [TABLE_ENTRIES-1:0]                untried_q;
  logic                                             candidate_io_q;
  logic          [     IO_IDX_W-1:0]                candidate_bit_q;
  logic          [    ROW_SLOTS-1:0]                keep_q;

  // Row slots: the must rows first, then the table
  logic          [    ROW_SLOTS-1:0]                slot_valid;
  logic          [    ROW_SLOTS-1:0][MAX_ROW_W-1:0] slot_row;

  always_comb begin
    for (int unsigned spare = 0; spare < SPARE_ROWS; spare++) begin
      slot_valid[spare] = work_q.must_valid[spare];
      slot_row[spare]   = work_q.must_row[spare];
    end
    for (int unsigned entry = 0; entry < TABLE_ENTRIES; entry++) begin
      slot_valid[SPARE_ROWS+entry] = work_q.entry_valid[entry];
      slot_row[SPARE_ROWS+entry]   = work_q.entry_row[entry];
    end
  end

  // First entry of each bit, once per slice
  logic [TABLE_ENTRIES-1:0] first_of_bit;
  logic unrepairable;

  always_comb begin
    for (int unsigned entry = 0; entry < TABLE_ENTRIES; entry++) begin
      first_of_bit[entry] = work_q.entry_valid[entry];
      for (int unsigned earlier = 0; earlier < entry; earlier++) begin
        if (work_q.entry_valid[earlier] && (work_q.entry_bit[earlier] == work_q.entry_bit[entry]))
        begin
          first_of_bit[entry] = 1'b0;
        end
      end
    end
  end

  assign unrepairable = work_q.overflow || work_q.must_over || work_q.io_conflict;

  // Rows left by the candidate
  // The slots hold distinct rows, which the slice invariants check, so no row is counted twice.
  logic [ROW_SLOTS-1:0] keep;

  always_comb begin
    keep = slot_valid;
    for (int unsigned entry = 0; entry < TABLE_ENTRIES; entry++) begin
      if (candidate_io_q && (work_q.entry_bit[entry] == candidate_bit_q)) begin
        keep[SPARE_ROWS+entry] = 1'b0;
      end
    end
  end

  // Verdict of the candidate
  logic    [ROW_SLOTS-1:0] first_keep;
  logic    [ROW_SLOTS-1:0] second_keep;
  logic                    fits;
  repair_t                 assignment;

  assign first_keep = lowest_one(keep_q);
  assign second_keep = lowest_one(keep_q & ~first_keep);
  assign fits = (keep_q & ~first_keep & ~second_keep) == '0;

  always_comb begin
    assignment = '0;
    for (int unsigned slot = 0; slot < ROW_SLOTS; slot++) begin
      assignment.row0 |= first_keep[slot] ? slot_row[slot] : '0;
      assignment.row1 |= second_keep[slot] ? slot_row[slot] : '0;
    end
    assignment.row0_en = (first_keep != '0);
    assignment.row1_en = (second_keep != '0);
    assignment.io_en   = candidate_io_q;
    assignment.io_idx  = candidate_io_q ? candidate_bit_q : '0;
  end

  // Next candidate and next slice
  logic [TABLE_ENTRIES-1:0] next_entry;
  logic [IO_IDX_W-1:0] next_bit;
  logic [MAX_MEMS-1:0] next_mem;
  logic [MEM_IDX_W-1:0] next_index;

  assign next_entry = untried_q & (~untried_q + TABLE_ENTRIES'(1));
  assign next_mem   = pending_q & (~pending_q + MAX_MEMS'(1));

  always_comb begin
    next_bit = '0;
    for (int unsigned entry = 0; entry < TABLE_ENTRIES; entry++) begin
      next_bit |= next_entry[entry] ? work_q.entry_bit[entry] : '0;
    end
    next_index = '0;
    for (int unsigned mem = 0; mem < MAX_MEMS; mem++) begin
      next_index |= next_mem[mem] ? MEM_IDX_W'(mem) : '0;
    end
  end

  // Search sequence
  logic    write_result;
  logic    write_found;
  repair_t write_value;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= ST_IDLE;
      run_mask_q <= '0;
      pending_q <= '0;
      select_q <= '0;
      done_q <= 1'b0;
      work_q <= '0;
      untried_q <= '0;
      candidate_io_q <= 1'b0;
      candidate_bit_q <= '0;
      keep_q <= '0;
    end else begin
      done_q <= 1'b0;
      if (run_start_i) begin
        run_mask_q <= run_mask_i & MEMS_USED;
      end

      unique case (state_q)
        ST_IDLE: begin
          if (analyze_i) begin
            pending_q <= run_mask_q;
            state_q   <= ST_NEXT;
          end
        end

        ST_NEXT: begin
          if (pending_q == '0) begin
            done_q  <= 1'b1;
            state_q <= ST_IDLE;
          end else begin
            select_q  <= next_index;
            pending_q <= pending_q & ~next_mem;
            state_q   <= ST_LOAD;
          end
        end

        ST_LOAD: begin
          work_q  <= slice_state[select_q];
          state_q <= ST_PREP;
        end

        ST_PREP: begin
          untried_q <= first_of_bit;
          candidate_io_q <= work_q.io_need;
          candidate_bit_q <= work_q.io_bit;
          state_q <= unrepairable ? ST_NEXT : ST_EVAL;
        end

        ST_EVAL: begin
          keep_q  <= keep;
          state_q <= ST_DECIDE;
        end

        ST_DECIDE: begin
          if (fits || work_q.io_need || (untried_q == '0)) begin
            state_q <= ST_NEXT;
          end else begin
            candidate_io_q <= 1'b1;
            candidate_bit_q <= next_bit;
            untried_q <= untried_q & ~next_entry;
            state_q <= ST_EVAL;
          end
        end

        default: begin
          state_q <= ST_IDLE;
        end
      endcase
    end
  end

  // A slice ends with an early verdict in ST_PREP or with a candidate's verdict in ST_DECIDE.
  assign write_result = ((state_q == ST_PREP) && unrepairable) ||
      ((state_q == ST_DECIDE) && (fits || work_q.io_need || (untried_q == '0)));
  assign write_found = (state_q == ST_DECIDE) && fits;
  assign write_value = write_found ? assignment : '0;

  // Results, held until the memory's next run start
  repair_t [MAX_MEMS-1:0] result_q;
  logic    [MAX_MEMS-1:0] repairable_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_q <= '0;
      repairable_q <= '0;
    end else begin
      for (int unsigned mem = 0; mem < MAX_MEMS; mem++) begin
        if (clear[mem]) begin
          result_q[mem] <= '0;
          repairable_q[mem] <= 1'b0;
        end else if (write_result && (select_q == MEM_IDX_W'(mem))) begin
          result_q[mem] <= write_value;
          repairable_q[mem] <= write_found;
        end
      end
    end
  end

  // Outputs
  assign busy_o = (state_q != ST_IDLE);
  assign done_o = done_q;
  assign result_o = result_q;
  assign repairable_o = repairable_q;

  always_comb begin
    for (int unsigned mem = 0; mem < MAX_MEMS; mem++) begin
      overflow_o[mem] = slice_state[mem].overflow;
    end
  end

  // Only the fail mask, address and qualifiers of a compare are used.
  logic unused_inputs;
  assign unused_inputs = ^{cmp_i};

  // Elaboration checks
  if (NUM_MEMS < 1 || NUM_MEMS > MAX_MEMS) begin : g_bad_mems
    $error("ol_bira: NUM_MEMS out of range");
  end

  // Handshake and search invariants
  logic [MAX_MEMS-1:0] searched;
  logic [MAX_MEMS-1:0] compare_valid;
  logic                forced_candidate;

  assign forced_candidate = candidate_io_q && (candidate_bit_q == work_q.io_bit);

  always_comb begin
    searched = pending_q;
    if (state_q inside {ST_LOAD, ST_PREP, ST_EVAL, ST_DECIDE}) begin
      searched[select_q] = 1'b1;
    end
    for (int unsigned mem = 0; mem < MAX_MEMS; mem++) begin
      compare_valid[mem] = cmp_i[mem].valid;
    end
  end

  `OL_ASSERT_KNOWN(a_start_known, run_start_i, clk_i, rst_ni)
  `OL_ASSERT_KNOWN(a_analyze_known, analyze_i, clk_i, rst_ni)
  `OL_ASSERT_KNOWN(a_busy_known, busy_o, clk_i, rst_ni)
  `OL_ASSERT_KNOWN(a_done_known, done_o, clk_i, rst_ni)
  `OL_ASSERT(a_analyze_idle, !analyze_i || !busy_o, clk_i, rst_ni)
  `OL_ASSERT(a_analyze_not_start, !(analyze_i && run_start_i), clk_i, rst_ni)
  `OL_ASSERT(a_done_idle, !done_o || !busy_o, clk_i, rst_ni)
  `OL_ASSERT(a_done_after_busy, done_o |-> $past(busy_o), clk_i, rst_ni)
  `OL_ASSERT(a_done_pulse, done_o |=> !done_o, clk_i, rst_ni)
  `OL_ASSERT(a_busy_rise, $rose(busy_o) |-> $past(analyze_i), clk_i, rst_ni)
  `OL_ASSERT(a_busy_fall, $fell(busy_o) |-> done_o, clk_i, rst_ni)
  `OL_ASSERT(a_start_not_searched, !run_start_i || ((run_mask_i & searched) == '0), clk_i, rst_ni)
  `OL_ASSERT(a_no_compare_searched, (compare_valid & searched) == '0, clk_i, rst_ni)
  `OL_ASSERT(a_select_used, !busy_o || (int'(select_q) < NUM_MEMS), clk_i, rst_ni)
  `OL_ASSERT(a_unused_quiet, (compare_valid & ~MEMS_USED) == '0, clk_i, rst_ni)
  `OL_ASSERT(a_rows_ordered, !write_found || !assignment.row1_en || assignment.row0_en, clk_i,
             rst_ni)
  `OL_ASSERT(a_rows_distinct,
             !write_found || !assignment.row1_en || (assignment.row0 != assignment.row1), clk_i,
             rst_ni)
  `OL_ASSERT(a_forced_only, !(state_q == ST_DECIDE && work_q.io_need) || forced_candidate, clk_i,
             rst_ni)
  `OL_COVER(c_second_candidate, (state_q == ST_EVAL) && candidate_io_q && !work_q.io_need, clk_i,
            rst_ni)
  `OL_COVER(c_done, done_o, clk_i, rst_ni)

endmodule
