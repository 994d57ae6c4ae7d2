// BIRA runs on random fail maps, included in tb

typedef struct {
  int addr;
  int bit_index;
} bira_cell_t;

localparam int NUM_MAP_CLASSES = 6;
localparam string MAP_CLASS_NAMES[NUM_MAP_CLASSES] = '{
  "cells", "words", "rows", "columns", "scattered", "mixed"
};

bira_cell_t map_cells[$];
bit map_taken[int];

function automatic void map_clear();
  /*verilator no_inline_task*/
  map_cells.delete();
  map_taken.delete();
endfunction

function automatic void map_add(int addr, int bit_index);
  /*verilator no_inline_task*/
  int key;
  key = addr * 64 + bit_index;
  if (map_taken.exists(key)) return;
  map_taken[key] = 1'b1;
  map_cells.push_back('{addr: addr, bit_index: bit_index});
endfunction

function automatic int map_rows(int m);
  /*verilator no_inline_task*/
  return mem_words(m) >> mem_col_bits(m);
endfunction

function automatic int map_addr(int m, int row, int col);
  /*verilator no_inline_task*/
  return (row << mem_col_bits(m)) | col;
endfunction

function automatic void map_singles(int m, int count);
  /*verilator no_inline_task*/
  repeat (count)
    map_add($urandom_range(mem_words(m) - 1), $urandom_range(mem_width(m) - 1));
endfunction

// A word with several failing bits needs its row
function automatic void map_words(int m, int count);
  /*verilator no_inline_task*/
  repeat (count) begin
    int addr;
    addr = $urandom_range(mem_words(m) - 1);
    repeat ($urandom_range(2, 5)) map_add(addr, $urandom_range(mem_width(m) - 1));
  end
endfunction

// A row failing on a different single bit in each of its words
function automatic void map_row_bits(int m, int row, int words);
  /*verilator no_inline_task*/
  int bits[$];
  for (int b = 0; b < mem_width(m); b++) bits.push_back(b);
  bits.shuffle();
  for (int col = 0; col < words && col < (1 << mem_col_bits(m)); col++)
    map_add(map_addr(m, row, col), bits[col]);
endfunction

function automatic void map_columns(int m, int bit_index, int count);
  /*verilator no_inline_task*/
  repeat (count) map_add($urandom_range(mem_words(m) - 1), bit_index);
endfunction

// Single-bit fails in distinct rows on distinct bits: every one takes a table entry
function automatic void map_scattered(int m, int count);
  /*verilator no_inline_task*/
  int rows[$];
  int bits[$];
  for (int b = 0; b < mem_width(m); b++) bits.push_back(b);
  bits.shuffle();
  while (rows.size() < count) begin
    int row;
    row = $urandom_range(map_rows(m) - 1);
    if (!(row inside {rows})) rows.push_back(row);
  end
  foreach (rows[i])
    map_add(map_addr(m, rows[i], $urandom_range((1 << mem_col_bits(m)) - 1)), bits[i]);
endfunction

// Rows 7 and 40 fail on four distinct bits, one per word, and row 90 fails bit 5. Two spare rows
// and the spare I/O on bit 5 repair it, though the fails hold nine distinct (row, bit) pairs.
function automatic void map_two_wide_rows(int m);
  /*verilator no_inline_task*/
  int first_bits[4] = '{3, 9, 12, 20};
  int second_bits[4] = '{1, 14, 22, 30};
  for (int col = 0; col < 4; col++) begin
    map_add(map_addr(m, 7, col), first_bits[col]);
    map_add(map_addr(m, 40, col), second_bits[col]);
  end
  map_add(map_addr(m, 90, 0), 5);
endfunction

function automatic void draw_map(int m, int map_class);
  /*verilator no_inline_task*/
  map_clear();
  case (map_class)
    0: map_singles(m, $urandom_range(1, 10));
    1: begin
      map_words(m, $urandom_range(1, 4));
      map_singles(m, $urandom_range(0, 4));
    end
    2: begin
      repeat ($urandom_range(1, 3)) map_row_bits(m, $urandom_range(map_rows(m) - 1), 4);
      map_singles(m, $urandom_range(0, 2));
    end
    3: begin
      // the reference model takes at most 256 faults a memory, so no column fails in every word
      map_columns(m, $urandom_range(mem_width(m) - 1),
                  chance(0.25) ? $urandom_range(100, 200) : $urandom_range(3, 40));
      map_singles(m, $urandom_range(0, 3));
      if (chance(0.3)) map_words(m, 1);
    end
    4: map_scattered(m, $urandom_range(9, 14));
    default: begin
      map_columns(m, $urandom_range(mem_width(m) - 1), $urandom_range(0, 12));
      repeat ($urandom_range(0, 2)) map_row_bits(m, $urandom_range(map_rows(m) - 1), 4);
      map_words(m, $urandom_range(0, 2));
      map_singles(m, $urandom_range(0, 8));
    end
  endcase
endfunction

// The map goes to a scratch fault list that both the reference model and the macro model read
task automatic load_map(int m, string path);
  /*verilator no_inline_task*/
  int file;
  file = $fopen(path, "w");
  if (file == 0) begin
    tb_fail($sformatf("cannot write the fault list %s", path));
    return;
  end
  $fdisplay(file, "# fail map of %0d cells, written by bira_runs_random", map_cells.size());
  foreach (map_cells[i])
    $fdisplay(file, "%0d %s 0x%0h.%0d", m, $urandom_range(1) ? "sa1" : "sa0", map_cells[i].addr,
              map_cells[i].bit_index);
  $fclose(file);
  clear_faults();
  load_faults(path);
endtask

function automatic bit map_covered(int m, tb_repair_t rep);
  /*verilator no_inline_task*/
  foreach (map_cells[i]) begin
    int row;
    row = map_cells[i].addr >> mem_col_bits(m);
    if (rep.row0_en && rep.row0 == row) continue;
    if (rep.row1_en && rep.row1 == row) continue;
    if (rep.io_en && rep.io == map_cells[i].bit_index) continue;
    return 1'b0;
  end
  return 1'b1;
endfunction

// Two write and read passes catch every stuck cell. March C- runs on every sixth map.
function automatic void short_march_words(ref int words[$]);
  words = '{uc_word(UC_ORDER_EITHER, '{OP_W0}, 1'b0), uc_word(UC_ORDER_UP, '{OP_R0, OP_W1}, 1'b0),
            uc_word(UC_ORDER_DOWN, '{OP_R1}, 1'b1)};
endfunction

task automatic test_bira_runs_random();
  int m;
  int maps;
  int words[$];
  string path;
  int tried[NUM_MAP_CLASSES];
  int repairable_maps[NUM_MAP_CLASSES];
  int agreed[NUM_MAP_CLASSES];
  int overflows[NUM_MAP_CLASSES];

  // the sixteen-memory build simulates about three times slower, so it takes fewer maps
  m = 0;
  maps = (NUM_MEMS > 1) ? 6 : 12;
  path = scratch_file($sformatf("bira_runs_random_m%0d_s%0d.faults", NUM_MEMS, test_seed));
  foreach (tried[c]) begin
    tried[c] = 0;
    repairable_maps[c] = 0;
    agreed[c] = 0;
    overflows[c] = 0;
  end
  watchdog_limit = 4_000_000;

  bring_up();
  isolate(m);
  short_march_words(words);
  load_program(0, words);
  commit_idle();
  traffic_except(1 << m, 0.3);

  for (int map = 0; map < maps; map++) begin
    int map_class;
    bit expect_repairable;
    bit agree;
    bit [31:0] mem_status;
    bit [31:0] irq_status;
    bit [31:0] word0;
    bit [31:0] word1;
    tb_repair_t model_rep;
    tb_repair_t found;

    // the two wide rows come first, then the classes in turn
    map_class = (map == 0) ? 2 : (map - 1) % NUM_MAP_CLASSES;
    if (map == 0) begin
      map_clear();
      map_two_wide_rows(m);
    end else begin
      draw_map(m, map_class);
    end
    load_map(m, path);
    set_alg((map % 6 == 5) ? ALG_ROM : ALG_RAM0);
    commit_idle();

    run_prod(1, CMD_BIRA);
    expect_repairable = olm_bira_exhaustive(m) != 0;
    model_rep = '{row0_en: olm_bira_row(0) >= 0, row0: olm_bira_row(0),
                  row1_en: olm_bira_row(1) >= 0, row1: olm_bira_row(1),
                  io_en: olm_bira_io() >= 0, io: olm_bira_io()};
    select_mem(m);
    reg_read(ra("MEM_STATUS"), mem_status);
    reg_read(ra("REPAIR_W0"), word0);
    reg_read(ra("REPAIR_W1"), word1);
    reg_read(ra("IRQ_STATUS"), irq_status);
    found = decode_repair(word0, word1);
    $display("map %0d (%s): %0d cells, model %s %s, MEM_STATUS BIRA bits %b, repair %s", map,
             MAP_CLASS_NAMES[map_class], map_cells.size(),
             expect_repairable ? "repairable" : "unrepairable", repair_text(model_rep),
             mem_status[13:11], repair_text(found));

    tried[map_class]++;
    if (expect_repairable) repairable_maps[map_class]++;
    if (mem_status[13]) overflows[map_class]++;
    agree = mem_status[12] == expect_repairable && (!expect_repairable || map_covered(m, found));
    if (agree) agreed[map_class]++;

    tb_check(mem_status[11], $sformatf("map %0d: BIRA analysed bit clear", map));
    tb_check(mem_status[12] == expect_repairable,
             $sformatf("map %0d (%s): repairable bit %0d, exhaustive search %0d", map,
                       MAP_CLASS_NAMES[map_class], mem_status[12], expect_repairable));
    tb_check(!(mem_status[12] && mem_status[13]),
             $sformatf("map %0d: repairable with a table overflow", map));
    if (map_class == 4)
      tb_check(mem_status[13], $sformatf("map %0d: %0d scattered fails and no table overflow", map,
                                         map_cells.size()));
    tb_check(irq_status[2] == !mem_status[12] && tb_cb.irq_repair === irq_status[2],
             $sformatf("map %0d: repair interrupt %0d, output %b, repairable bit %0d", map,
                       irq_status[2], tb_cb.irq_repair, mem_status[12]));
    tb_check(word1 == fuse_w1(found),
             $sformatf("map %0d: REPAIR_W1 0x%08h is not the record of REPAIR_W0 0x%08h", map,
                       word1, word0));

    if (mem_status[12]) begin
      tb_check(map_covered(m, found),
               $sformatf("map %0d: repair %s leaves a failing cell uncovered", map,
                         repair_text(found)));
      repair[m] = found;
      model_repair(m);
    end else begin
      tb_check(found == repair[m],
               $sformatf("map %0d: repair %s after an unrepairable map, was %s", map,
                         repair_text(found), repair_text(repair[m])));
    end
    check_repair_outputs(m, $sformatf("map %0d after the BIRA run", map));

    // retest with the loaded repair
    if (mem_status[12]) begin
      run_prod(1);
      tb_check(expect_verdict[m] == VERDICT_PASS,
               $sformatf("map %0d: model still fails with the loaded repair", map));
    end
  end

  for (int c = 0; c < NUM_MAP_CLASSES; c++)
    $display("class %s: %0d maps, %0d repairable, %0d table overflows, %0d agree",
             MAP_CLASS_NAMES[c], tried[c], repairable_maps[c], overflows[c], agreed[c]);
  stop_traffic();
  check_traffic_seen(all_mems_mask() & ~(1 << m));
endtask
