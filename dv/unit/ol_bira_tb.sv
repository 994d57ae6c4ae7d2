// Unit testbench of ol_bira against the reference model's exhaustive repair search

module ol_bira_tb;
  import ol_pkg::*;

  // Reference model
  import "DPI-C" function void olm_reset(input int num_mems);
  import "DPI-C" function void olm_set_geom(
    input int mem,
    input int addr_bits,
    input int width,
    input int col_bits
  );
  import "DPI-C" function void olm_failmap_clear(input int mem);
  import "DPI-C" function void olm_failmap_add(
    input int mem,
    input int addr,
    input longint mask
  );
  import "DPI-C" function int olm_bira_exhaustive(input int mem);
  import "DPI-C" function int olm_bira_row(input int k);
  import "DPI-C" function int olm_bira_io();

  localparam int unsigned RANDOM_MAPS = 20000;
  localparam int unsigned BATCH_ROUNDS = 300;
  localparam int unsigned DIRECTED_ORDERS = 12;
  localparam int unsigned MANY_WORDS = 256;
  localparam int unsigned CAPTURE_ENTRIES = 4;
  localparam real AGREEMENT_TARGET = 99.5;
  localparam int unsigned DONE_TIMEOUT = 2000;

  // Fail map: fail mask per word address
  typedef bit [MAX_DATA_W-1:0] fail_map_t[int];

  typedef struct {
    int unsigned maps;
    int unsigned disagreements;
    int unsigned overflows;
    int unsigned repairable;
    int unsigned over_table;
  } tally_t;

  // Classes of random fail maps, drawn in a fixed rotation
  typedef enum int unsigned {
    CLASS_SINGLE,
    CLASS_MULTI_BIT,
    CLASS_ROW_BITS,
    CLASS_PARTIAL_COLUMN,
    CLASS_WHOLE_COLUMN,
    CLASS_MIXED,
    CLASS_COUNT
  } map_class_e;

  localparam string CLASS_NAMES[CLASS_COUNT] = '{
      "single cells",
      "multi-bit words",
      "row bits",
      "partial column",
      "whole column",
      "mixed"
  };

  localparam map_class_e CLASS_SCHEDULE[11] = '{
      CLASS_SINGLE,
      CLASS_MULTI_BIT,
      CLASS_ROW_BITS,
      CLASS_PARTIAL_COLUMN,
      CLASS_MIXED,
      CLASS_SINGLE,
      CLASS_MULTI_BIT,
      CLASS_ROW_BITS,
      CLASS_PARTIAL_COLUMN,
      CLASS_MIXED,
      CLASS_WHOLE_COLUMN
  };

  logic clk;
  logic rst_n;
  int unsigned errors;

  // The bench drives and samples on the falling edge and writes each input at most once a cycle.
  // The second of two writes to one compare in a time step was seen lost under Verilator 5.052.
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // One-memory build
  logic                   run_start;
  logic    [MAX_MEMS-1:0] run_mask;
  cmp_t    [MAX_MEMS-1:0] cmp;
  logic                   analyze;
  logic                   busy;
  logic                   done;
  repair_t [MAX_MEMS-1:0] result;
  logic    [MAX_MEMS-1:0] repairable;
  logic    [MAX_MEMS-1:0] overflow;

  ol_bira #(
      .NUM_MEMS(1),
      .GEOM    (GEOM_MIXED)
  ) u_bira (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .run_start_i (run_start),
      .run_mask_i  (run_mask),
      .cmp_i       (cmp),
      .analyze_i   (analyze),
      .busy_o      (busy),
      .done_o      (done),
      .result_o    (result),
      .repairable_o(repairable),
      .overflow_o  (overflow)
  );

  // Sixteen-memory build, for the shared search over a batch
  logic                   batch_run_start;
  logic    [MAX_MEMS-1:0] batch_run_mask;
  cmp_t    [MAX_MEMS-1:0] batch_cmp;
  logic                   batch_analyze;
  logic                   batch_busy;
  logic                   batch_done;
  repair_t [MAX_MEMS-1:0] batch_result;
  logic    [MAX_MEMS-1:0] batch_repairable;
  logic    [MAX_MEMS-1:0] batch_overflow;

  ol_bira #(
      .NUM_MEMS(MAX_MEMS),
      .GEOM    (GEOM_MIXED)
  ) u_bira_batch (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .run_start_i (batch_run_start),
      .run_mask_i  (batch_run_mask),
      .cmp_i       (batch_cmp),
      .analyze_i   (batch_analyze),
      .busy_o      (batch_busy),
      .done_o      (batch_done),
      .result_o    (batch_result),
      .repairable_o(batch_repairable),
      .overflow_o  (batch_overflow)
  );

  task automatic fail(input string message);
    errors++;
    $error("%s", message);
  endtask

  // Map generation
  // Each map is drawn from one class. The counts run from one fail to well past what two rows
  // and one I/O can cover, and the class mix sets how many maps are unrepairable.
  function automatic int unsigned pick(input int unsigned count);
    return $urandom_range(count - 1, 0);
  endfunction

  function automatic void add_fail(ref fail_map_t fails, input int word,
                                   input bit [MAX_DATA_W-1:0] mask);
    if (fails.exists(word)) begin
      fails[word] |= mask;
    end else begin
      fails[word] = mask;
    end
  endfunction

  function automatic void add_cell(ref fail_map_t fails, input int word,
                                   input int unsigned bit_pos);
    add_fail(fails, word, MAX_DATA_W'(1) << bit_pos);
  endfunction

  // Clustered cells fall in three rows and three bits, so many of them share a spare.
  function automatic void add_singles(ref fail_map_t fails, input int unsigned count,
                                      input geom_t geom, input bit clustered);
    int unsigned words;
    int unsigned width;
    int unsigned per_row;
    int unsigned rows[3];
    int unsigned bits[3];
    words   = 1 << int'(geom.addr_bits);
    width   = int'(geom.data_width);
    per_row = 1 << int'(geom.col_bits);
    foreach (rows[index]) begin
      rows[index] = pick(words / per_row);
      bits[index] = pick(width);
    end
    for (int unsigned index = 0; index < count; index++) begin
      if (clustered) begin
        add_cell(fails, int'(rows[pick(3)] * per_row + pick(per_row)), bits[pick(3)]);
      end else begin
        add_cell(fails, int'(pick(words)), pick(width));
      end
    end
  endfunction

  // A uniform bit position that is not yet set in used
  function automatic int unsigned pick_free(input bit [MAX_DATA_W-1:0] used,
                                            input int unsigned width);
    int unsigned skip;
    skip = pick(width - $countones(used & ({MAX_DATA_W{1'b1}} >> (MAX_DATA_W - width))));
    for (int unsigned bit_pos = 0; bit_pos < width; bit_pos++) begin
      if (!used[bit_pos]) begin
        if (skip == 0) begin
          return bit_pos;
        end
        skip--;
      end
    end
    return 0;
  endfunction

  // Two to four failing bits in one word, adjacent or anywhere in it
  function automatic void add_multi_bit(ref fail_map_t fails, input geom_t geom);
    int unsigned width;
    int unsigned count;
    int unsigned first;
    bit [MAX_DATA_W-1:0] mask;
    width = int'(geom.data_width);
    count = $urandom_range(4, 2);
    first = pick(width);
    mask  = '0;
    if (pick(2) == 0) begin
      for (int unsigned offset = 0; offset < count; offset++) begin
        mask[(first+offset)%width] = 1'b1;
      end
    end else begin
      for (int unsigned index = 0; index < count; index++) begin
        mask[pick_free(mask, width)] = 1'b1;
      end
    end
    add_fail(fails, int'(pick(1 << int'(geom.addr_bits))), mask);
  endfunction

  // One row failing on several distinct bits, one bit a word, the words of the row in turn
  function automatic void add_row_bits(ref fail_map_t fails, input int unsigned count,
                                       input geom_t geom);
    int unsigned width;
    int unsigned per_row;
    int unsigned row;
    int unsigned first_word;
    bit [MAX_DATA_W-1:0] used;
    int unsigned bit_pos;
    width = int'(geom.data_width);
    per_row = 1 << int'(geom.col_bits);
    row = pick((1 << int'(geom.addr_bits)) / per_row);
    first_word = pick(per_row);
    used = '0;
    for (int unsigned index = 0; index < count && index < width; index++) begin
      bit_pos = pick_free(used, width);
      used[bit_pos] = 1'b1;
      add_cell(fails, int'(row * per_row + (first_word + index) % per_row), bit_pos);
    end
  endfunction

  // One bit failing in a run of consecutive words or in words spread over the memory
  function automatic void add_partial_column(ref fail_map_t fails, input int unsigned count,
                                             input int unsigned bit_pos, input geom_t geom);
    int unsigned words;
    int unsigned start;
    words = 1 << int'(geom.addr_bits);
    start = pick(words);
    if (pick(2) == 0) begin
      for (int unsigned index = 0; index < count; index++) begin
        add_cell(fails, int'((start + index) % words), bit_pos);
      end
    end else begin
      for (int unsigned index = 0; index < count; index++) begin
        add_cell(fails, int'(pick(words)), bit_pos);
      end
    end
  endfunction

  function automatic void add_whole_column(ref fail_map_t fails, input int unsigned bit_pos,
                                           input geom_t geom);
    for (int word = 0; word < (1 << int'(geom.addr_bits)); word++) begin
      add_cell(fails, word, bit_pos);
    end
  endfunction

  function automatic int unsigned other_bit(input int unsigned bit_pos, input int unsigned width);
    return (bit_pos + 1 + pick(width - 1)) % width;
  endfunction

  function automatic void make_map(ref fail_map_t fails, input map_class_e map_class,
                                   input geom_t geom);
    int unsigned width;
    int unsigned column_bit;
    int unsigned parts;
    int unsigned part_kind;
    width = int'(geom.data_width);
    column_bit = pick(width);
    fails.delete();
    unique case (map_class)
      CLASS_SINGLE: begin
        add_singles(fails, $urandom_range(8, 1), geom, pick(2) == 0);
      end

      CLASS_MULTI_BIT: begin
        repeat ($urandom_range(3, 1)) add_multi_bit(fails, geom);
        if (pick(2) == 0) begin
          add_singles(fails, $urandom_range(2, 1), geom, 1'b0);
        end
      end

      CLASS_ROW_BITS: begin
        repeat ($urandom_range(3, 1)) add_row_bits(fails, $urandom_range(6, 2), geom);
        if (pick(2) == 0) begin
          add_singles(fails, $urandom_range(2, 1), geom, 1'b0);
        end
      end

      CLASS_PARTIAL_COLUMN: begin
        add_partial_column(fails, $urandom_range(64, 1), column_bit, geom);
        if (pick(2) == 0) begin
          add_partial_column(fails, $urandom_range(12, 1), other_bit(column_bit, width), geom);
        end
        if (pick(2) == 0) begin
          add_singles(fails, $urandom_range(2, 1), geom, 1'b0);
        end
      end

      CLASS_WHOLE_COLUMN: begin
        add_whole_column(fails, column_bit, geom);
        if (pick(2) == 0) begin
          add_singles(fails, $urandom_range(4, 1), geom, pick(2) == 0);
        end
        if (pick(3) == 0) begin
          add_partial_column(fails, $urandom_range(8, 1), other_bit(column_bit, width), geom);
        end
      end

      default: begin
        parts = $urandom_range(4, 2);
        for (int unsigned part = 0; part < parts; part++) begin
          part_kind = pick(5);
          unique case (part_kind)
            0: add_singles(fails, $urandom_range(3, 1), geom, pick(2) == 0);
            1: add_multi_bit(fails, geom);
            2: add_row_bits(fails, $urandom_range(4, 2), geom);
            3: add_partial_column(fails, $urandom_range(16, 1), pick(width), geom);
            default: begin
              if (pick(4) == 0) begin
                add_whole_column(fails, pick(width), geom);
              end else begin
                add_singles(fails, 1, geom, 1'b0);
              end
            end
          endcase
        end
      end
    endcase
  endfunction

  // Distinct failing (row, bit) pairs of a map
  function automatic int unsigned row_bit_pairs(ref fail_map_t fails, input int unsigned col_bits);
    bit [MAX_DATA_W-1:0] row_bits[int];
    int unsigned pairs;
    foreach (fails[word]) begin
      if (row_bits.exists(word >> col_bits)) begin
        row_bits[word>>col_bits] |= fails[word];
      end else begin
        row_bits[word>>col_bits] = fails[word];
      end
    end
    pairs = 0;
    foreach (row_bits[row]) begin
      pairs += $countones(row_bits[row]);
    end
    return pairs;
  endfunction

  // Second reference, in the bench: no spare I/O and then every failing bit as the spare I/O,
  // each with the rows that still hold a fail. Only those rows can help, so a choice with at
  // most two of them is the same as a pair of rows that covers the map.
  function automatic bit exhaustive_repairable(ref fail_map_t fails, input int unsigned col_bits);
    bit [MAX_DATA_W-1:0] bits_seen;
    bits_seen = '0;
    foreach (fails[word]) begin
      bits_seen |= fails[word];
    end
    for (int io = -1; io < int'(MAX_DATA_W); io++) begin
      bit row_left[int];
      row_left.delete();
      if (io >= 0 && !bits_seen[io]) begin
        continue;
      end
      foreach (fails[word]) begin
        bit [MAX_DATA_W-1:0] left;
        left = fails[word];
        if (io >= 0) begin
          left[io] = 1'b0;
        end
        if (left != '0) begin
          row_left[word>>col_bits] = 1'b1;
          if (row_left.num() > SPARE_ROWS) begin
            break;
          end
        end
      end
      if (row_left.num() <= SPARE_ROWS) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // The model's verdict on a map, with the assignment it found
  function automatic bit model_repairable(ref fail_map_t fails, input int mem,
                                          output repair_t assignment);
    bit repairable;
    olm_failmap_clear(mem);
    foreach (fails[word]) begin
      olm_failmap_add(mem, word, longint'(fails[word]));
    end
    repairable = (olm_bira_exhaustive(mem) != 0);
    assignment = '0;
    if (olm_bira_row(0) >= 0) begin
      assignment.row0_en = 1'b1;
      assignment.row0 = MAX_ROW_W'(olm_bira_row(0));
    end
    if (olm_bira_row(1) >= 0) begin
      assignment.row1_en = 1'b1;
      assignment.row1 = MAX_ROW_W'(olm_bira_row(1));
    end
    if (olm_bira_io() >= 0) begin
      assignment.io_en  = 1'b1;
      assignment.io_idx = IO_IDX_W'(olm_bira_io());
    end
    return repairable;
  endfunction

  // Does a repair assignment cover every fail of the map
  function automatic bit assignment_covers(ref fail_map_t fails, input repair_t assignment,
                                           input int unsigned col_bits, input int unsigned width,
                                           input int unsigned rows);
    if (assignment.row0_en && int'(assignment.row0) >= rows) return 1'b0;
    if (assignment.row1_en && int'(assignment.row1) >= rows) return 1'b0;
    if (assignment.io_en && int'(assignment.io_idx) >= width) return 1'b0;
    foreach (fails[word]) begin
      bit [MAX_DATA_W-1:0] left;
      left = fails[word];
      if (assignment.io_en) begin
        left[assignment.io_idx] = 1'b0;
      end
      if (left != '0 && !(assignment.row0_en && int'(assignment.row0) == (word >> col_bits)) &&
          !(assignment.row1_en && int'(assignment.row1) == (word >> col_bits))) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // Compare records in feed order
  typedef struct {
    int word;
    bit [MAX_DATA_W-1:0] mask;
  } feed_t;

  // Compares in random order. One read per failing word, or, as a March test reads, one to three
  // reads of each failing word mixed with passing reads. A March read can show only part of a
  // word's failing bits, so each read shows a random part and the last read shows what is left.
  // Maps with more than MANY_WORDS failing words get one read a word to bound the run time.
  function automatic void make_feed(ref fail_map_t fails, ref feed_t feed[$], input bit march_like,
                                    input int unsigned words);
    feed_t item;
    int unsigned swap;
    bit repeat_reads;
    feed.delete();
    repeat_reads = march_like && fails.num() <= MANY_WORDS;
    foreach (fails[word]) begin
      int unsigned reads;
      bit [MAX_DATA_W-1:0] shown;
      reads = repeat_reads ? $urandom_range(3, 1) : 1;
      shown = '0;
      item.word = word;
      for (int unsigned read = 1; read < reads; read++) begin
        item.mask = fails[word] & {$urandom, $urandom};
        shown |= item.mask;
        if (item.mask != '0) begin
          feed.push_back(item);
        end
      end
      item.mask = (pick(2) == 0) ? fails[word] : (fails[word] & ~shown);
      if (item.mask == '0) begin
        item.mask = fails[word];
      end
      feed.push_back(item);
    end
    if (march_like) begin
      int unsigned passing;
      passing = $urandom_range(8, 0);
      for (int unsigned read = 0; read < passing; read++) begin
        item.word = int'(pick(words));
        item.mask = '0;
        feed.push_back(item);
      end
    end
    for (int unsigned index = feed.size(); index > 1; index--) begin
      swap = pick(index);
      item = feed[index-1];
      feed[index-1] = feed[swap];
      feed[swap] = item;
    end
  endfunction

  // With noise set, the bits above the word width differ at random and must be ignored.
  function automatic cmp_t make_compare(input feed_t item, input int unsigned width,
                                        input bit noise);
    cmp_t compare;
    bit [MAX_DATA_W-1:0] word_mask;
    word_mask = {MAX_DATA_W{1'b1}} >> (MAX_DATA_W - width);
    compare = '0;
    compare.valid = 1'b1;
    compare.fail = (item.mask != '0);
    compare.addr = MAX_ADDR_W'(item.word);
    compare.element = ELEM_W'($urandom);
    compare.step = STEP_W'($urandom);
    compare.expected = {$urandom, $urandom} & word_mask;
    compare.actual = compare.expected ^ item.mask;
    if (noise) begin
      compare.expected |= {$urandom, $urandom} & ~word_mask;
      compare.actual |= {$urandom, $urandom} & ~word_mask;
    end
    return compare;
  endfunction

  // Checks of one memory's verdict, counted in the tally
  task automatic check_verdict(input fail_map_t fails, input int mem, input string name,
                               input logic got_repairable, input logic got_overflow,
                               input repair_t got_result, inout tally_t tally);
    geom_t geom;
    bit expected;
    bit covers;
    bit agree;
    int unsigned col_bits;
    int unsigned width;
    int unsigned rows;
    repair_t model_result;
    geom = GEOM_MIXED[mem];
    col_bits = int'(geom.col_bits);
    width = int'(geom.data_width);
    rows = 1 << (int'(geom.addr_bits) - col_bits);
    expected = model_repairable(fails, mem, model_result);
    if (expected != exhaustive_repairable(fails, col_bits)) begin
      fail($sformatf("%s: the model and the bench's own search differ on the verdict", name));
    end
    if (expected && !assignment_covers(fails, model_result, col_bits, width, rows)) begin
      fail($sformatf("%s: the model's assignment %p leaves a fail uncovered", name, model_result));
    end
    covers = !got_repairable || assignment_covers(fails, got_result, col_bits, width, rows);
    agree  = (got_repairable === expected) && covers;
    if (got_overflow && got_repairable) begin
      fail($sformatf("%s: repairable verdict with a table overflow", name));
    end
    tally.maps++;
    tally.overflows += got_overflow;
    tally.repairable += expected;
    if (!agree) begin
      tally.disagreements++;
      if (!covers) begin
        fail($sformatf("%s: assignment %p leaves a fail uncovered", name, got_result));
      end else begin
        fail($sformatf(
             "%s: verdict %b with overflow %b, exhaustive search %b",
             name,
             got_repairable,
             got_overflow,
             expected
             ));
      end
    end
  endtask

  // Single-memory sequence: clear, feed, analyze, wait for the verdict
  task automatic run_map(ref fail_map_t fails, input bit march_like);
    feed_t feed[$];
    make_feed(fails, feed, march_like, 1 << int'(GEOM_MIXED[0].addr_bits));
    run_feed(feed);
  endtask

  task automatic run_feed(ref feed_t feed[$]);
    int unsigned gap;
    int unsigned waited;
    run_start <= 1'b1;
    run_mask  <= MAX_MEMS'(1);
    @(negedge clk);
    run_start <= 1'b0;
    run_mask  <= '0;

    foreach (feed[index]) begin
      gap = (pick(4) == 0) ? $urandom_range(3, 1) : 0;
      repeat (gap) begin
        cmp[0] <= '0;
        @(negedge clk);
      end
      cmp[0] <= make_compare(feed[index], int'(GEOM_MIXED[0].data_width), 1'b0);
      @(negedge clk);
    end
    cmp[0] <= '0;

    repeat ($urandom_range(2, 0)) @(negedge clk);
    analyze <= 1'b1;
    @(negedge clk);
    analyze <= 1'b0;
    if (!busy) begin
      fail("busy_o low after analyze");
    end
    waited = 0;
    do begin
      @(negedge clk);
      waited++;
    end while (!done && waited < DONE_TIMEOUT);
    if (!done || busy) begin
      fail("no done pulse with busy_o low after analyze");
    end
  endtask

  function automatic real percent(input tally_t tally);
    return 100.0 * real'(tally.maps - tally.disagreements) / real'(tally.maps);
  endfunction

  function automatic real share(input int unsigned part, input int unsigned whole);
    return 100.0 * real'(part) / real'(whole);
  endfunction

  function automatic void add_tally(ref tally_t total, input tally_t part);
    total.maps += part.maps;
    total.disagreements += part.disagreements;
    total.overflows += part.overflows;
    total.repairable += part.repairable;
    total.over_table += part.over_table;
  endfunction

  function automatic void print_tally(input string label, input tally_t tally);
    real unrepairable_share;
    real wide_share;
    unrepairable_share = share(tally.maps - tally.repairable, tally.maps);
    wide_share = share(tally.over_table, tally.maps);
    $write("%-16s %5d maps  %5.1f%% unrepairable  ", label, tally.maps, unrepairable_share);
    $display("%5.1f%% over the table  %4d overflows  %7.3f%% agree", wide_share, tally.overflows,
             percent(tally));
  endfunction

  // Random maps of every class, each fed as a March test reads it
  task automatic test_random(input int unsigned maps, input int unsigned seed);
    fail_map_t fails;
    tally_t tally[CLASS_COUNT];
    tally_t total;
    map_class_e map_class;
    geom_t geom;
    geom  = GEOM_MIXED[0];
    total = '{default: 0};
    foreach (tally[index]) begin
      tally[index] = '{default: 0};
    end

    for (int unsigned map = 0; map < maps; map++) begin
      map_class = CLASS_SCHEDULE[map%$size(CLASS_SCHEDULE)];
      make_map(fails, map_class, geom);
      run_map(fails, 1'b1);
      check_verdict(fails, 0, $sformatf("map %0d (%s)", map, CLASS_NAMES[map_class]), repairable[0],
                    overflow[0], result[0], tally[map_class]);
      tally[map_class].over_table += (row_bit_pairs(fails, int'(geom.col_bits)) > CAPTURE_ENTRIES);
    end

    $display("seed %0d, %0d maps", seed, maps);
    foreach (tally[index]) begin
      print_tally(CLASS_NAMES[index], tally[index]);
      add_tally(total, tally[index]);
    end
    print_tally("all", total);
    $display("MEASURED bira_agreement=%0.3f maps=%0d disagreements=%0d", percent(total),
             total.maps, total.disagreements);

    if (percent(total) < AGREEMENT_TARGET) begin
      fail($sformatf("agreement %0.3f%% is below %0.1f%%", percent(total), AGREEMENT_TARGET));
    end
    if (3 * (total.maps - total.repairable) < total.maps ||
        2 * (total.maps - total.repairable) > total.maps) begin
      fail("the share of unrepairable maps is outside a third to a half");
    end
    if (10 * total.over_table < total.maps) begin
      fail($sformatf(
           "fewer than a tenth of the maps have over %0d failing (row, bit) pairs", CAPTURE_ENTRIES
           ));
    end
  endtask

  // Single memory, one directed map in several feed orders: ascending and descending addresses,
  // then random March-like orders. The expected verdict is the model's. A want_overflow of -1
  // leaves the overflow flag unchecked beyond what check_verdict asks of it.
  task automatic run_directed(ref fail_map_t fails, input string name, input int want_overflow);
    tally_t  tally;
    repair_t model_result;
    bit      expected;
    feed_t   feed         [$];
    feed_t   item;
    tally = '{default: 0};
    expected = model_repairable(fails, 0, model_result);
    $display("%s: model repairable %b with %p", name, expected, model_result);

    for (int order = 0; order < DIRECTED_ORDERS; order++) begin
      if (order < 2) begin
        feed.delete();
        foreach (fails[word]) begin
          item.word = word;
          item.mask = fails[word];
          if (order == 0) begin
            feed.push_back(item);
          end else begin
            feed.push_front(item);
          end
        end
        run_feed(feed);
      end else begin
        run_map(fails, 1'b1);
      end
      check_verdict(fails, 0, $sformatf("%s order %0d", name, order), repairable[0], overflow[0],
                    result[0], tally);
      if (want_overflow >= 0 && overflow[0] !== 1'(want_overflow)) begin
        fail($sformatf(
             "%s order %0d: overflow %b, expected %0d", name, order, overflow[0], want_overflow));
      end
    end
    $display("%s: repairable %b overflow %b result %p", name, repairable[0], overflow[0],
             result[0]);
  endtask

  function automatic int word_of(input int row, input int column);
    return row * 4 + column;
  endfunction

  // Rows that fail on several bits, one bit a word. Rows 7 and 40 fail on four bits each and
  // row 90 on bit 5, so the two rows and the spare I/O on bit 5 repair the memory. The
  // neighbours add a fail that keeps it repairable or one that does not.
  task automatic test_row_bits();
    fail_map_t fails;
    fail_map_t base;
    int row7_bits[4] = '{3, 9, 12, 20};
    int row40_bits[4] = '{1, 14, 22, 30};

    base.delete();
    foreach (row7_bits[column]) begin
      add_cell(base, word_of(7, column), row7_bits[column]);
      add_cell(base, word_of(40, column), row40_bits[column]);
    end
    add_cell(base, word_of(90, 2), 5);
    fails = base;
    run_directed(fails, "rows_7_40_bit_5", 0);

    fails = base;
    add_cell(fails, word_of(91, 0), 5);
    add_cell(fails, word_of(300, 3), 5);
    run_directed(fails, "bit_5_three_rows", 0);

    fails = base;
    add_cell(fails, word_of(91, 1), 6);
    run_directed(fails, "bits_5_6", 0);

    fails = base;
    add_cell(fails, word_of(60, 0), 2);
    add_cell(fails, word_of(60, 3), 17);
    run_directed(fails, "third_row_two_bits", 0);

    fails = base;
    add_cell(fails, word_of(90, 1), 6);
    run_directed(fails, "row_90_two_bits", 0);

    // Two bits are enough to take a row, and bit 5 fails in three other rows
    fails.delete();
    add_cell(fails, word_of(7, 0), 3);
    add_cell(fails, word_of(7, 2), 9);
    add_cell(fails, word_of(40, 1), 14);
    add_cell(fails, word_of(40, 3), 30);
    add_cell(fails, word_of(90, 0), 5);
    add_cell(fails, word_of(91, 0), 5);
    add_cell(fails, word_of(92, 0), 5);
    run_directed(fails, "two_bits_each", 0);

    // Row 7 fails on the spare I/O's bit and on one more, so it still needs a spare row
    fails.delete();
    add_cell(fails, word_of(10, 0), 5);
    add_cell(fails, word_of(20, 1), 5);
    add_cell(fails, word_of(30, 2), 5);
    add_cell(fails, word_of(7, 0), 5);
    add_cell(fails, word_of(7, 2), 9);
    add_cell(fails, word_of(40, 3), 12);
    run_directed(fails, "row_on_io_bit", 0);
    add_cell(fails, word_of(50, 1), 13);
    run_directed(fails, "row_on_io_bit_more", -1);

    // A two-bit word and a single bit in row 7, single bits in two words of row 40
    fails.delete();
    add_fail(fails, word_of(7, 1), (MAX_DATA_W'(1) << 3) | (MAX_DATA_W'(1) << 9));
    add_cell(fails, word_of(7, 3), 12);
    add_cell(fails, word_of(40, 0), 1);
    add_cell(fails, word_of(40, 2), 14);
    add_cell(fails, word_of(90, 2), 5);
    run_directed(fails, "word_and_row_bits", 0);

    // Rows 200 and 700 fail on four bits each, row 33 on bit 30
    fails.delete();
    for (int column = 0; column < 4; column++) begin
      add_cell(fails, word_of(200, column), column);
      add_cell(fails, word_of(700, column), column + 8);
    end
    run_directed(fails, "rows_200_700", 0);
    add_cell(fails, word_of(33, 1), 30);
    run_directed(fails, "rows_200_700_bit_30", 0);
  endtask

  // A fuse-repaired memory seen with its repair disabled: the two rows its fuses replace and a
  // new third row each hold a word with two failing bits. The other fails lie in those rows, so
  // the third must-repair row is the only reason the memory cannot be repaired.
  task automatic test_fuse_must3();
    fail_map_t fails;
    fails.delete();
    add_fail(fails, 17 * 4 + 1, 64'h0000_0208);
    add_fail(fails, 17 * 4 + 3, 64'h0000_0200);
    add_fail(fails, 900 * 4 + 3, 64'h8000_0001);
    add_fail(fails, 900 * 4 + 0, 64'h0000_0040);
    add_fail(fails, 1000 * 4 + 2, 64'h0000_0060);
    run_directed(fails, "fuse_must3", 0);
  endtask

  // Rows 1 and 2 fail on bit 4 and rows 3 and 4 on bit 8. That fills the four entries, and the
  // spare I/O on either bit with the other two rows repairs it. A second bit in row 1 frees its
  // entry. A fifth row on bit 12 has no entry left in any order, and the map is unrepairable.
  task automatic test_overflow();
    fail_map_t fails;
    fail_map_t base;
    feed_t feed[$];
    feed_t item;
    base.delete();
    add_cell(base, word_of(1, 0), 4);
    add_cell(base, word_of(2, 1), 4);
    add_cell(base, word_of(3, 2), 8);
    add_cell(base, word_of(4, 3), 8);
    fails = base;
    run_directed(fails, "four_entries", 0);

    fails = base;
    add_cell(fails, word_of(1, 2), 8);
    run_directed(fails, "four_entries_row_1_bit_8", 0);

    fails = base;
    add_cell(fails, word_of(5, 0), 12);
    run_directed(fails, "overflow", 1);

    // Two-bit words in rows 200 and 700 come first, then the single-bit fails of those rows,
    // which need no entry, and three more fails elsewhere: unrepairable, with no overflow.
    fails.delete();
    add_fail(fails, 200 * 4, 64'h0000_0003);
    add_fail(fails, 700 * 4, 64'h0000_0300);
    for (int unsigned column = 1; column < 4; column++) begin
      add_fail(fails, 200 * 4 + int'(column), MAX_DATA_W'(1) << column);
      add_fail(fails, 700 * 4 + int'(column), MAX_DATA_W'(1) << (column + 8));
    end
    add_fail(fails, 10 * 4, MAX_DATA_W'(1) << 20);
    add_fail(fails, 20 * 4, MAX_DATA_W'(1) << 21);
    add_fail(fails, 30 * 4, MAX_DATA_W'(1) << 22);
    run_directed(fails, "must_rows_then_three", -1);
    feed.delete();
    foreach (fails[word]) begin
      item.word = word;
      item.mask = fails[word];
      if ($countones(item.mask) > 1) begin
        feed.push_front(item);
      end else begin
        feed.push_back(item);
      end
    end
    run_feed(feed);
    $display("must_rows_first: repairable %b overflow %b", repairable[0], overflow[0]);
    if (repairable[0] !== 1'b0 || overflow[0] !== 1'b0) begin
      fail("must_rows_first: expected unrepairable with no overflow");
    end
  endtask

  // Bit 4 fails in five rows, so it takes the spare I/O, and rows 60 and 70 hold two-bit words.
  // In the second map bit 9 also fails in three rows. With no must-repair row there, only the
  // second bit that needs the spare I/O makes it unrepairable.
  task automatic test_forced_io();
    fail_map_t fails;
    fails.delete();
    for (int unsigned row = 10; row <= 50; row += 10) begin
      add_fail(fails, int'(row) * 4 + int'(row % 4), MAX_DATA_W'(1) << 4);
    end
    add_fail(fails, 60 * 4 + 1, 64'h0000_0003);
    add_fail(fails, 70 * 4 + 2, 64'h0001_0010);
    run_directed(fails, "forced_io", 0);

    fails.delete();
    for (int unsigned row = 10; row <= 50; row += 10) begin
      add_fail(fails, int'(row) * 4 + int'(row % 4), MAX_DATA_W'(1) << 4);
    end
    for (int unsigned row = 80; row <= 100; row += 10) begin
      add_fail(fails, int'(row) * 4 + 3, MAX_DATA_W'(1) << 9);
    end
    run_directed(fails, "two_forced_io", 0);
  endtask

  // Maps whose first fail takes table entry 0, so its row or bit decides the outcome in the
  // ascending feed order. Row 2 gets a second bit and becomes a must-repair row, then bit 6
  // fails in a third row after its first two rows filled entries 0 and 1.
  task automatic test_entry_zero();
    fail_map_t fails;
    feed_t feed[$];
    feed_t item;
    tally_t tally;
    int order[6];
    fails.delete();
    add_cell(fails, word_of(2, 0), 3);
    add_cell(fails, word_of(2, 2), 7);
    add_cell(fails, word_of(30, 1), 10);
    add_cell(fails, word_of(31, 3), 10);
    add_cell(fails, word_of(50, 0), 20);
    run_directed(fails, "entry0_must_row", 0);

    fails.delete();
    add_cell(fails, word_of(1, 0), 6);
    add_cell(fails, word_of(2, 1), 6);
    add_cell(fails, word_of(3, 2), 6);
    add_cell(fails, word_of(8, 0), 1);
    add_cell(fails, word_of(9, 3), 2);
    run_directed(fails, "entry0_third_row", 0);

    // Six single-bit fails overflow the table when the three rows of bit 6 come last
    add_cell(fails, word_of(10, 1), 3);
    run_directed(fails, "entry0_third_row_plus_one", -1);

    // Entry 0 and three more fill the table, then a second bit in row 4 frees entry 0 for the
    // sixth fail. Only this feed order avoids the overflow, so the other orders leave it unchecked.
    order = '{word_of(4, 0), word_of(11, 0), word_of(12, 0), word_of(13, 0), word_of(4, 3),
              word_of(60, 2)};
    fails.delete();
    add_cell(fails, word_of(4, 0), 5);
    add_cell(fails, word_of(11, 0), 12);
    add_cell(fails, word_of(12, 0), 12);
    add_cell(fails, word_of(13, 0), 17);
    add_cell(fails, word_of(4, 3), 9);
    add_cell(fails, word_of(60, 2), 17);
    run_directed(fails, "entry0_freed_when_full", -1);

    feed.delete();
    foreach (order[index]) begin
      item.word = order[index];
      item.mask = fails[order[index]];
      feed.push_back(item);
    end
    run_feed(feed);
    tally = '{default: 0};
    check_verdict(fails, 0, "entry0_freed_when_full in fill order", repairable[0], overflow[0],
                  result[0], tally);
    if (overflow[0] !== 1'b0) begin
      fail("entry0_freed_when_full in fill order: table overflow");
    end
  endtask

  // Batches on the sixteen-memory build, every memory fed in parallel
  task automatic test_batch(input int unsigned rounds);
    fail_map_t fails[MAX_MEMS];
    feed_t feed[MAX_MEMS][$];
    int unsigned next[MAX_MEMS];
    logic [MAX_MEMS-1:0] mask;
    repair_t kept_result[MAX_MEMS];
    logic kept_repairable[MAX_MEMS];
    tally_t tally;
    int unsigned waited;
    bit more;
    tally = '{default: 0};

    for (int unsigned round = 0; round < rounds; round++) begin
      mask = MAX_MEMS'($urandom);
      if (mask == '0) begin
        mask[pick(MAX_MEMS)] = 1'b1;
      end
      for (int unsigned mem = 0; mem < MAX_MEMS; mem++) begin
        kept_result[mem] = batch_result[mem];
        kept_repairable[mem] = batch_repairable[mem];
        if (mask[mem]) begin
          make_map(fails[mem], CLASS_SCHEDULE[pick($size(CLASS_SCHEDULE))], GEOM_MIXED[mem]);
          make_feed(fails[mem], feed[mem], round[0], 1 << int'(GEOM_MIXED[mem].addr_bits));
        end else begin
          feed[mem].delete();
        end
        next[mem] = 0;
      end

      batch_run_start <= 1'b1;
      batch_run_mask  <= mask;
      @(negedge clk);
      batch_run_start <= 1'b0;
      batch_run_mask  <= '0;

      do begin
        more = 1'b0;
        for (int unsigned mem = 0; mem < MAX_MEMS; mem++) begin
          if (next[mem] < feed[mem].size() && pick(2) == 0) begin
            batch_cmp[mem] <= make_compare(
                feed[mem][next[mem]], int'(GEOM_MIXED[mem].data_width), 1'b1
            );
            next[mem]++;
          end else begin
            batch_cmp[mem] <= '0;
          end
          more |= next[mem] < feed[mem].size();
        end
        @(negedge clk);
      end while (more);
      batch_cmp <= '0;
      @(negedge clk);

      batch_analyze <= 1'b1;
      @(negedge clk);
      batch_analyze <= 1'b0;
      if (!batch_busy) begin
        fail($sformatf("batch %0d: busy_o low after analyze", round));
      end
      waited = 0;
      do begin
        @(negedge clk);
        waited++;
      end while (!batch_done && waited < DONE_TIMEOUT);
      if (!batch_done || batch_busy) begin
        fail($sformatf("batch %0d: no done pulse with busy_o low after analyze", round));
      end

      for (int unsigned mem = 0; mem < MAX_MEMS; mem++) begin
        if (mask[mem]) begin
          check_verdict(fails[mem], int'(mem), $sformatf("batch %0d memory %0d", round, mem),
                        batch_repairable[mem], batch_overflow[mem], batch_result[mem], tally);
        end else if (batch_result[mem] !== kept_result[mem] ||
                     batch_repairable[mem] !== kept_repairable[mem]) begin
          fail($sformatf("batch %0d: memory %0d outside the batch changed its result", round, mem));
        end
      end
    end
    $display("batch: %0d memories in %0d batches, agreement %0.3f%%, disagreements %0d",
             tally.maps, rounds, percent(tally), tally.disagreements);
    $display("batch: %0d table overflows", tally.overflows);
  endtask

  // Test selection
  initial begin
    string test;
    int unsigned seed;
    process proc;

    if (!$value$plusargs("test=%s", test)) begin
      test = "bira_random";
    end
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    proc = process::self();
    proc.srandom(seed);
    $display("test %s seed %0d", test, seed);

    errors = 0;
    rst_n = 1'b0;
    run_start = 1'b0;
    run_mask = '0;
    cmp = '0;
    analyze = 1'b0;
    batch_run_start = 1'b0;
    batch_run_mask = '0;
    batch_cmp = '0;
    batch_analyze = 1'b0;
    olm_reset(MAX_MEMS);
    for (int mem = 0; mem < MAX_MEMS; mem++) begin
      olm_set_geom(mem, int'(GEOM_MIXED[mem].addr_bits), int'(GEOM_MIXED[mem].data_width),
                   int'(GEOM_MIXED[mem].col_bits));
    end
    if (GEOM_MIXED[0].addr_bits != 4'd12 || GEOM_MIXED[0].data_width != 7'd32 ||
        GEOM_MIXED[0].col_bits != 2'd2) begin
      fail("memory 0 is not 4,096 words of 32 bits with 4 words per row");
    end
    repeat (3) @(negedge clk);
    rst_n <= 1'b1;
    repeat (2) @(negedge clk);

    case (test)
      "bira_random": test_random(RANDOM_MAPS, seed);
      "bira_random_short": test_random(RANDOM_MAPS / 10, seed);
      "bira_row_bits": test_row_bits();
      "bira_fuse_must3": test_fuse_must3();
      "bira_overflow": test_overflow();
      "bira_forced_io": test_forced_io();
      "bira_batch": test_batch(BATCH_ROUNDS);
      "bira_entry_zero": test_entry_zero();
      default: fail($sformatf("unknown test %s", test));
    endcase

    repeat (2) @(negedge clk);
    $display("simulated %0d cycles", $time / 10);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $error("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
