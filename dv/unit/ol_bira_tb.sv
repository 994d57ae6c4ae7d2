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
  localparam int unsigned REPEAT_MAPS = 2000;
  localparam int unsigned DENSE_MAPS = 5000;
  localparam int unsigned BATCH_ROUNDS = 300;
  localparam real AGREEMENT_TARGET = 99.5;
  localparam int unsigned DONE_TIMEOUT = 2000;

  // Fail map: fail mask per word address
  typedef bit [MAX_DATA_W-1:0] fail_map_t[int];

  typedef struct {
    int unsigned maps;
    int unsigned disagreements;
    int unsigned overflow_disagreements;
    int unsigned overflows;
    int unsigned repairable;
  } tally_t;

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
  // k single-bit fails, k uniform 0 to 6, then with probability 0.25 a bit failing in r
  // distinct words (r uniform 1 to 8), then with probability 0.25 a word with two failing bits.
  // Dense maps, outside that distribution, have up to 12 single-bit fails, up to two failing bits
  // and up to three two-bit words, so the table overflows and two bits can need the spare I/O.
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

  function automatic void add_column(ref fail_map_t fails, input int unsigned words,
                                     input int unsigned width);
    int unsigned column_bit;
    int unsigned column_words;
    bit column_used[int];
    column_bit   = pick(width);
    column_words = $urandom_range(8, 1);
    while (column_used.num() < column_words) begin
      column_used[int'(pick(words))] = 1'b1;
    end
    foreach (column_used[word]) begin
      add_fail(fails, word, MAX_DATA_W'(1) << column_bit);
    end
  endfunction

  function automatic void add_double(ref fail_map_t fails, input int unsigned words,
                                     input int unsigned width);
    int unsigned first_bit;
    int unsigned second_bit;
    first_bit  = pick(width);
    second_bit = (first_bit + 1 + pick(width - 1)) % width;
    add_fail(fails, int'(pick(words)),
             (MAX_DATA_W'(1) << first_bit) | (MAX_DATA_W'(1) << second_bit));
  endfunction

  function automatic void make_map(ref fail_map_t fails, input int unsigned words,
                                   input int unsigned width, input bit dense);
    int unsigned singles;
    fails.delete();
    singles = $urandom_range(dense ? 12 : 6, 0);
    for (int unsigned fail_idx = 0; fail_idx < singles; fail_idx++) begin
      add_fail(fails, int'(pick(words)), MAX_DATA_W'(1) << pick(width));
    end
    if (dense) begin
      repeat ($urandom_range(2, 0)) add_column(fails, words, width);
      repeat ($urandom_range(3, 0)) add_double(fails, words, width);
    end else begin
      if (pick(4) == 0) begin
        add_column(fails, words, width);
      end
      if (pick(4) == 0) begin
        add_double(fails, words, width);
      end
    end
  endfunction

  // Second reference: every choice of at most two rows and at most one I/O, in the bench
  // Rows and bits that carry no fail cannot help, so only those of the map are enumerated.
  function automatic bit exhaustive_repairable(ref fail_map_t fails, input int unsigned col_bits);
    int rows[$];
    int bits[$];
    bit [MAX_DATA_W-1:0] bits_seen;
    bit row_seen[int];

    bits_seen = '0;
    foreach (fails[word]) begin
      if (!row_seen.exists(word >> col_bits)) begin
        row_seen[word>>col_bits] = 1'b1;
        rows.push_back(word >> col_bits);
      end
      bits_seen |= fails[word];
    end
    rows.push_front(-1);
    bits.push_back(-1);
    for (int bit_pos = 0; bit_pos < MAX_DATA_W; bit_pos++) begin
      if (bits_seen[bit_pos]) begin
        bits.push_back(bit_pos);
      end
    end

    foreach (bits[io_idx]) begin
      for (int first = 0; first < rows.size(); first++) begin
        for (int second = first; second < rows.size(); second++) begin
          bit covers;
          covers = 1'b1;
          foreach (fails[word]) begin
            bit [MAX_DATA_W-1:0] left;
            left = fails[word];
            if (bits[io_idx] >= 0) begin
              left[bits[io_idx]] = 1'b0;
            end
            if (left != '0 && (word >> col_bits) != rows[first] &&
                (word >> col_bits) != rows[second]) begin
              covers = 1'b0;
              break;
            end
          end
          if (covers) begin
            return 1'b1;
          end
        end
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

  // Compares in random order: one per failing word, or, as a March test reads, one to five reads
  // of each failing word mixed with passing reads of other words
  function automatic void make_feed(ref fail_map_t fails, ref feed_t feed[$], input bit march_like,
                                    input int unsigned words);
    feed_t item;
    int unsigned swap;
    feed.delete();
    foreach (fails[word]) begin
      int unsigned reads;
      reads = march_like ? $urandom_range(5, 1) : 1;
      for (int unsigned read = 0; read < reads; read++) begin
        item.word = word;
        item.mask = fails[word];
        feed.push_back(item);
      end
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
      if (got_overflow === 1'b1) begin
        tally.overflow_disagreements++;
      end else if (!covers) begin
        fail($sformatf("%s: assignment %p leaves a fail uncovered", name, got_result));
      end else begin
        fail($sformatf(
             "%s: verdict %b, exhaustive search %b, no overflow", name, got_repairable, expected));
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
      gap = $urandom_range(3, 0);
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

  // Random maps, one compare per failing word
  task automatic test_random(input int unsigned maps, input bit march_like, input bit dense,
                             input string label);
    fail_map_t fails;
    tally_t tally;
    tally = '{default: 0};
    for (int unsigned map = 0; map < maps; map++) begin
      make_map(fails, 1 << int'(GEOM_MIXED[0].addr_bits), int'(GEOM_MIXED[0].data_width), dense);
      run_map(fails, march_like);
      check_verdict(fails, 0, $sformatf("map %0d", map), repairable[0], overflow[0], result[0],
                    tally);
    end
    $display("MEASURED %s=%0.3f maps=%0d disagreements=%0d overflow_disagreements=%0d", label,
             percent(tally), tally.maps, tally.disagreements, tally.overflow_disagreements);
    $display("maps repairable by exhaustive search %0d, with a table overflow %0d",
             tally.repairable, tally.overflows);
    if (!dense && percent(tally) < AGREEMENT_TARGET) begin
      fail($sformatf("agreement %0.3f%% is below %0.1f%%", percent(tally), AGREEMENT_TARGET));
    end
  endtask

  // Single memory, one directed map fed as a March test would read it
  task automatic run_directed(ref fail_map_t fails, input string name, input bit want_repairable,
                              input bit want_overflow, input bit want_reference);
    tally_t  tally;
    repair_t model_result;
    tally = '{default: 0};
    if (model_repairable(
            fails, 0, model_result
        ) != want_reference || exhaustive_repairable(
            fails, int'(GEOM_MIXED[0].col_bits)
        ) != want_reference) begin
      fail($sformatf("%s: an exhaustive search does not give %b", name, want_reference));
    end
    run_map(fails, 1'b1);
    $display("%s: repairable %b overflow %b result %p", name, repairable[0], overflow[0],
             result[0]);
    if (repairable[0] !== want_repairable || overflow[0] !== want_overflow) begin
      fail($sformatf(
           "%s: expected repairable %b and overflow %b", name, want_repairable, want_overflow));
    end
    if (!want_overflow) begin
      check_verdict(fails, 0, name, repairable[0], overflow[0], result[0], tally);
    end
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
    run_directed(fails, "fuse_must3", 1'b0, 1'b0, 1'b0);
  endtask

  // Eight single-bit fails in four words of each of rows 200 and 700 fill the table exactly and
  // two rows repair them. One more on bit 30 overflows the table, so although two rows and the
  // spare I/O repair the map, the verdict is unrepairable by design.
  task automatic test_overflow();
    fail_map_t fails;
    feed_t feed[$];
    feed_t item;
    fails.delete();
    for (int unsigned column = 0; column < 4; column++) begin
      add_fail(fails, 200 * 4 + int'(column), MAX_DATA_W'(1) << column);
      add_fail(fails, 700 * 4 + int'(column), MAX_DATA_W'(1) << (column + 8));
    end
    run_directed(fails, "eight_entries", 1'b1, 1'b0, 1'b1);
    add_fail(fails, 33 * 4 + 1, MAX_DATA_W'(1) << 30);
    run_directed(fails, "overflow", 1'b0, 1'b1, 1'b1);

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
    run_directed(fails, "forced_io", 1'b1, 1'b0, 1'b1);

    fails.delete();
    for (int unsigned row = 10; row <= 50; row += 10) begin
      add_fail(fails, int'(row) * 4 + int'(row % 4), MAX_DATA_W'(1) << 4);
    end
    for (int unsigned row = 80; row <= 100; row += 10) begin
      add_fail(fails, int'(row) * 4 + 3, MAX_DATA_W'(1) << 9);
    end
    run_directed(fails, "two_forced_io", 1'b0, 1'b0, 1'b0);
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
          make_map(fails[mem], 1 << int'(GEOM_MIXED[mem].addr_bits),
                   int'(GEOM_MIXED[mem].data_width), round[1]);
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
    $display(
        "batch: %0d memories in %0d batches, agreement %0.3f%%, disagreements %0d (overflow %0d)",
        tally.maps, rounds, percent(tally), tally.disagreements, tally.overflow_disagreements);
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
      "bira_random": test_random(RANDOM_MAPS, 1'b0, 1'b0, "bira_agreement");
      "bira_repeat": test_random(REPEAT_MAPS, 1'b1, 1'b0, "bira_repeat_agreement");
      "bira_dense": test_random(DENSE_MAPS, 1'b1, 1'b1, "bira_dense_agreement");
      "bira_fuse_must3": test_fuse_must3();
      "bira_overflow": test_overflow();
      "bira_forced_io": test_forced_io();
      "bira_batch": test_batch(BATCH_ROUNDS);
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
