// Top-level tests, one task each, included in tb

// Memories for short runs
function automatic int small_mem();
  /*verilator no_inline_task*/
  return (NUM_MEMS > 1) ? 1 : 0;
endfunction

function automatic int mid_mem();
  /*verilator no_inline_task*/
  return (NUM_MEMS > 1) ? 3 : 0;
endfunction

function automatic string case_path(string name);
  /*verilator no_inline_task*/
  return {"dv/tests/cases/", name, ".faults"};
endfunction

// Background word, before the polarity
function automatic longint unsigned bg_word(int m, int addr, int background);
  /*verilator no_inline_task*/
  longint unsigned word;
  bit row0;
  bit col0;
  row0 = addr[mem_col_bits(m)];
  col0 = addr[0];
  word = 0;
  for (int i = 0; i < mem_width(m); i++) begin
    case (background)
      1: word[i] = row0 ^ col0 ^ i[0];
      2: word[i] = row0;
      3: word[i] = col0 ^ i[0];
      default: word[i] = 1'b0;
    endcase
  end
  return word;
endfunction

function automatic longint unsigned misr_step(longint unsigned signature, longint unsigned data,
                                              int width);
  /*verilator no_inline_task*/
  longint unsigned mask;
  mask = width_mask(width);
  return ((signature << 1) ^ (signature[width-1] ? 64'h1B : 64'h0) ^ data) & mask;
endfunction

task automatic check_traffic_seen(int mask);
  /*verilator no_inline_task*/
  for (int m = 0; m < NUM_MEMS; m++) begin
    if (!((mask >> m) & 1)) continue;
    $display("memory %0d: %0d reads checked, %0d writes, %0d refused reads, %0d refused writes",
             m, scoreboards[m].reads_checked, scoreboards[m].writes, scoreboards[m].refused_reads,
             scoreboards[m].refused_writes);
    if (scoreboards[m].reads_checked == 0)
      tb_fail($sformatf("memory %0d: no functional read was checked", m));
  end
endtask

task automatic set_misr_exp(int m, longint unsigned value);
  /*verilator no_inline_task*/
  select_mem(m);
  reg_write(ra("MISR_EXP_LO"), value[31:0]);
  reg_write(ra("MISR_EXP_HI"), value[63:32]);
  misr_exp[m] = value;
endtask

task automatic preload_pattern(int m, int background, bit polarity);
  /*verilator no_inline_task*/
  for (int addr = 0; addr < mem_words(m); addr++)
    preload_word(m, addr, bg_word(m, addr, background) ^ (polarity ? '1 : '0));
endtask

task automatic check_repair_outputs(int m, string what);
  /*verilator no_inline_task*/
  tb_repair_t rep;
  rep = repair[m];
  @(tb_cb);
  if (func_vifs[m].cb.rep_row_en[0] != rep.row0_en ||
      func_vifs[m].cb.rep_row_en[1] != rep.row1_en ||
      (rep.row0_en && func_vifs[m].cb.rep_row0 != rep.row0) ||
      (rep.row1_en && func_vifs[m].cb.rep_row1 != rep.row1) ||
      func_vifs[m].cb.rep_io_en != rep.io_en || (rep.io_en && func_vifs[m].cb.rep_io != rep.io))
    tb_fail($sformatf("%s: memory %0d repair outputs %b/%0h %b/%0h io %b/%0d, expected %s", what,
                      m, func_vifs[m].cb.rep_row_en[0], func_vifs[m].cb.rep_row0,
                      func_vifs[m].cb.rep_row_en[1], func_vifs[m].cb.rep_row1,
                      func_vifs[m].cb.rep_io_en, func_vifs[m].cb.rep_io, repair_text(rep)));
endtask

task automatic check_repair_words(int m);
  /*verilator no_inline_task*/
  select_mem(m);
  reg_expect(ra("REPAIR_W0"), fuse_w0(repair[m]), 32'hFFFF_FFFF,
             $sformatf("REPAIR_W0 of memory %0d", m));
  reg_expect(ra("REPAIR_W1"), fuse_w1(repair[m]), 32'hFFFF_FFFF,
             $sformatf("REPAIR_W1 of memory %0d", m));
endtask

task automatic wait_swrep_settled();
  /*verilator no_inline_task*/
  bit [31:0] status;
  int polls;
  polls = 0;
  do begin
    reg_read(ra("STATUS"), status);
    polls++;
  end while (((status >> STATUS_SWREP_SHIFT) & 3) == SWREP_BUSY && polls < 2000);
  if (polls >= 2000) tb_fail("software repair still busy");
endtask

task automatic sw_repair(int m, int target, bit enable, int value, bit expect_err = 1'b0);
  /*verilator no_inline_task*/
  reg_write(ra("SW_REPAIR"), m | (target << SWREP_TARGET_SHIFT) | (enable ? SWREP_ENABLE : 0) |
                             (value << SWREP_VALUE_SHIFT), expect_err);
endtask

function automatic tb_repair_t random_repair(int m, bit rows, bit io);
  /*verilator no_inline_task*/
  tb_repair_t rep;
  int rows_in_mem;
  rows_in_mem = mem_words(m) >> mem_col_bits(m);
  rep.row0_en = rows;
  rep.row0 = $urandom_range(rows_in_mem - 1);
  rep.row1_en = rows && $urandom_range(1);
  rep.row1 = $urandom_range(rows_in_mem - 1);
  if (rep.row1 == rep.row0) rep.row1 = (rep.row0 + 1) % rows_in_mem;
  rep.io_en = io;
  rep.io = $urandom_range(mem_width(m) - 1);
  return rep;
endfunction

// Traffic on the repaired rows
function automatic void aim_traffic_at_repair(int m);
  /*verilator no_inline_task*/
  int rows[$];
  if (repair[m].row0_en) rows.push_back(repair[m].row0);
  if (repair[m].row1_en) rows.push_back(repair[m].row1);
  if (rows.size() == 0) return;
  foreach (traffic[m].hot_words[i]) begin
    int row;
    row = rows[i % rows.size()];
    traffic[m].hot_words[i] = (row << mem_col_bits(m)) | (i & ((1 << mem_col_bits(m)) - 1));
  end
endfunction

// Random RAM program, write element first
function automatic void random_program(ref int words[$]);
  int count;
  words.delete();
  count = $urandom_range(3, 6);
  words.push_back(uc_word($urandom_range(3), '{($urandom_range(1)) ? OP_W1 : OP_W0},
                          1'b0));
  for (int e = 1; e < count; e++) begin
    int ops[$];
    int length;
    length = $urandom_range(1, 4);
    for (int k = 0; k < length; k++) ops.push_back($urandom_range(3));
    words.push_back(uc_word($urandom_range(3), ops, e == count - 1));
  end
endfunction

//-------------------------------------------------------------------------------------------------
// March C- on memory 0
task automatic test_march_cm_basic();
  longint release_cycle;
  bring_up();
  isolate(0);
  commit_idle();
  traffic_except(0, 0.3);
  run_prod(1);
  tb_check(expect_verdict[0] == VERDICT_PASS, "model predicts no pass for a fault-free memory");
  wait_cycles(300);
  tb_check(scoreboards[0].refused_reads > 0, "no refused read on the dirty memory");
  release_mems(1);
  release_cycle = apb.last_cycle;
  wait_cycles(300);
  tb_check(monitors[0].last_accepted > release_cycle, "no accepted transfer after RELEASE");
  stop_traffic();
  check_traffic_seen(all_mems_mask());
endtask

task automatic test_march_cm_each_geometry();
  bring_up();
  for (int m = 0; m < NUM_MEMS; m++) begin
    isolate(m);
    commit_idle();
    traffic_except(0, 0.2);
    run_prod(1);
    tb_check(expect_verdict[m] == VERDICT_PASS,
             $sformatf("model predicts no pass for fault-free memory %0d", m));
    release_mems(1 << m);
  end
  stop_traffic();
  check_traffic_seen(all_mems_mask());
endtask

// One fault list on memory 0
task automatic test_fault(string kind);
  bring_up();
  load_faults(case_path(kind));
  isolate(0);
  commit_idle();
  traffic_except(1, 0.3);
  run_prod(1);
  set_alg(ALG_ROM, $urandom_range(3), $urandom_range(1));
  set_mode($urandom_range(1));
  commit_idle();
  run_prod(1, CMD_LOG);
  stop_traffic();
  if (NUM_MEMS > 1) check_traffic_seen(all_mems_mask() & ~1);
endtask

task automatic test_fault_multi();
  int members[$];
  bring_up();
  load_faults(case_path("mixed"));
  members = '{1, 3, 5, 7, 8, 10, 11, 14};
  for (int m = 0; m < NUM_MEMS; m++) set_mem_cfg(m, 1, 0);
  foreach (members[i]) set_mem_cfg(members[i], 1, 1);
  set_alg(ALG_ROM, $urandom_range(3), $urandom_range(1));
  commit_idle();
  run_prod(1);
  if (!expect_first_valid) tb_fail("model predicts no failing memory in the mixed batch");
  set_mode(1);
  commit_idle();
  run_prod(1, CMD_LOG);
endtask

// The first failing memory when the same op, or an op just after it, fails on a memory whose
// stage path is shorter and whose index is higher
task automatic test_first_fail_tie();
  bring_up();
  load_faults(case_path("first_fail_tie"));
  for (int m = 0; m < NUM_MEMS; m++) set_mem_cfg(m, 1, 0);
  set_alg(ALG_ROM, 0, 0);
  set_mode(0);

  // a tie at index 0
  set_mem_cfg(0, 1, 1);
  set_mem_cfg(1, 1, 1);
  commit_idle();
  run_prod(1);
  tb_check(run_batches.size() == 1 && expect_first_mem == 0,
           "model does not put memories 0 and 1 in one batch with memory 0 first");
  release_mems(3);

  // memory 13 fails two ops after memory 0
  set_mem_cfg(1, 1, 0);
  set_mem_cfg(13, 1, 1);
  commit_idle();
  run_prod(1);
  tb_check(run_batches.size() == 1 && expect_first_mem == 0,
           "model does not put memories 0 and 13 in one batch with memory 0 first");
  release_mems(1 | (1 << 13));
endtask

// Write disturb and read-write-read
task automatic test_ucode_rwr_wdf();
  bring_up();
  load_faults(case_path("cfwd_w1"));
  isolate(0);
  commit_idle();
  traffic_except(1, 0.3);
  run_prod(1);
  tb_check(expect_verdict[0] == VERDICT_PASS, "model predicts that March C- catches cfwd_w1");
  load_program(0, '{uc_word(UC_ORDER_EITHER, '{OP_W0}, 1'b0),
                    uc_word(UC_ORDER_UP, '{OP_R0, OP_W1}, 1'b0),
                    uc_word(UC_ORDER_UP, '{OP_R1, OP_W1, OP_R1}, 1'b0),
                    uc_word(UC_ORDER_DOWN, '{OP_R1, OP_W0}, 1'b0),
                    uc_word(UC_ORDER_EITHER, '{OP_R0}, 1'b1)});
  set_alg(ALG_RAM0);
  commit_idle();
  run_prod(1);
  tb_check(expect_verdict[0] == VERDICT_FAIL && expect_result[0].ff_element == 2 &&
           expect_result[0].ff_step == 2,
           "model predicts no fail at step 2 of the read-write-read element");
  stop_traffic();
endtask

// Either-order directions
task automatic test_either_order();
  int m;
  int n;
  int low;
  int high;
  m = small_mem();
  n = mem_words(m);
  bring_up();
  isolate(m);
  commit_idle();
  traffic_except(1 << m, 0.3);
  set_traffic(m, 0.3, 0.0);

  low = $urandom_range(5);
  high = $urandom_range(5);
  for (int addr = 0; addr < low; addr++) preload_word(m, addr, 0);
  for (int addr = n - high; addr < n; addr++) preload_word(m, addr, 0);
  preload_word(m, low, random_word(mem_width(m)) | 1);
  preload_word(m, n - 1 - high, random_word(mem_width(m)) | 1);
  load_program(0, '{uc_word(UC_ORDER_EITHER, '{OP_R0}, 1'b1)});

  for (int down = 0; down < 2; down++) begin
    set_alg(ALG_RAM0, 0, down);
    commit_idle();
    run_prod(1);
    tb_check(expect_result[m].ff_valid &&
             expect_result[m].ff_addr == (down ? n - 1 - high : low),
             $sformatf("model first fail at 0x%0h for the %s pass", expect_result[m].ff_addr,
                       down ? "descending" : "ascending"));
  end

  set_traffic(m, 0.3);
  set_alg(ALG_ROM, $urandom_range(3), 1);
  commit_idle();
  run_prod(1);
  release_mems(1 << m);
  wait_cycles(200);
  stop_traffic();
  check_traffic_seen(all_mems_mask());
endtask

// Column-fast and row-fast order
task automatic test_addr_modes();
  int m;
  int row;
  int col;
  int first_addr;
  int second_addr;
  tb_result_t col_fast;
  m = small_mem();
  bring_up();
  isolate(m);
  commit_idle();
  traffic_except(1 << m, 0.3);

  row = $urandom_range((mem_words(m) >> mem_col_bits(m)) - 2);
  col = $urandom_range(1, (1 << mem_col_bits(m)) - 1);
  first_addr = (row << mem_col_bits(m)) | col;
  second_addr = (row + 1) << mem_col_bits(m);
  preload_pattern(m, 0, 1'b0);
  preload_word(m, first_addr, random_word(mem_width(m)) | 1);
  preload_word(m, second_addr, random_word(mem_width(m)) | 1);
  load_program(0, '{uc_word(UC_ORDER_UP, '{OP_R0}, 1'b1)});
  for (int mode = 0; mode < 2; mode++) begin
    set_alg(ALG_RAM0);
    set_mode(mode);
    commit_idle();
    run_prod(1);
    tb_check(expect_result[m].ff_addr == (mode ? second_addr : first_addr),
             $sformatf("model first fail at 0x%0h in %s order", expect_result[m].ff_addr,
                       mode ? "row-fast" : "column-fast"));
  end

  // aggressor before the victim column-fast, after it row-fast
  load_faults(case_path("cfid_down"));
  isolate(0);
  set_alg(ALG_ROM);
  set_mode(0);
  commit_idle();
  traffic_except(1, 0.3);
  run_prod(1);
  col_fast = expect_result[0];
  set_mode(1);
  commit_idle();
  run_prod(1);
  tb_check(col_fast.ff_valid && expect_result[0].ff_valid &&
           (col_fast.ff_element != expect_result[0].ff_element ||
            col_fast.ff_addr != expect_result[0].ff_addr),
           "the coupling fault is detected at the same point in both orders");
  stop_traffic();
endtask

// Data backgrounds
task automatic test_backgrounds();
  int m;
  m = small_mem();
  bring_up();
  isolate(m);
  commit_idle();
  traffic_except(1 << m, 0.3);
  for (int background = 0; background < 4; background++) begin
    int addr;
    int bit_index;
    addr = $urandom_range(mem_words(m) - 1);
    bit_index = $urandom_range(mem_width(m) - 1);
    preload_pattern(m, background, 1'b1);
    preload_word(m, addr, ~bg_word(m, addr, background) ^ (64'd1 << bit_index));
    load_program(0, '{uc_word(UC_ORDER_UP, '{OP_R1}, 1'b1)});
    set_alg(ALG_RAM0, background);
    commit_idle();
    run_prod(1, CMD_LOG);
    tb_check(expect_result[m].ff_valid && expect_result[m].ff_addr == addr &&
             expect_result[m].ff_expected ==
             (~bg_word(m, addr, background) & width_mask(mem_width(m))) &&
             expect_log.size() == 1,
             $sformatf("model record for background %0d differs from the table", background));
  end

  // every memory of the mixed list has a fault, so no traffic from here on
  stop_traffic();
  if (NUM_MEMS > 1) begin
    int members[$];
    members = '{1, 5, 7, 10, 11, 14};
    load_faults(case_path("mixed"));
    for (int k = 0; k < NUM_MEMS; k++) set_mem_cfg(k, 1, 0);
    foreach (members[i]) set_mem_cfg(members[i], 1, 1);
  end else begin
    load_faults(case_path("sa0"));
  end
  for (int background = 0; background < 4; background++) begin
    set_alg(ALG_ROM, background, $urandom_range(1));
    commit_idle();
    run_prod(1);
  end
  stop_traffic();
endtask

// Mixed batch time
task automatic test_mixed_batch_time();
  int members[$];
  longint bound;
  if (NUM_MEMS < 16) begin
    tb_fail("mixed_batch_time needs the sixteen-memory build");
    return;
  end
  members = '{1, 11, 7, 14, 5, 10, 3, 12, 8};
  bring_up();
  for (int m = 0; m < NUM_MEMS; m++) set_mem_cfg(m, 1, 0);
  foreach (members[i]) set_mem_cfg(members[i], 1, 1);
  commit_idle();
  traffic_except(0, 0.3);
  run_prod(1);
  bound = 10 * batch_words(group_mask(1)) + 64;
  $display("MEASURED mixed_batch_cycles=%0d (bound %0d)", last_run_cycles, bound);
  tb_check(run_batches.size() == 1, "the mixed group does not fit in one batch");
  tb_check(last_run_cycles <= bound,
           $sformatf("mixed batch took %0d cycles, bound %0d", last_run_cycles, bound));
  stop_traffic();
endtask

// Power budget and batches
task automatic test_budget_skip();
  int members[$];
  int skipped;
  int budget;
  int skipped_mask;
  int sums[longint];
  longint batch_last;
  if (NUM_MEMS < 16) begin
    tb_fail("budget_skip needs the sixteen-memory build");
    return;
  end
  members = '{1, 3, 5, 7, 11, 14};
  bring_up();
  budget = $urandom_range(4, 8);
  skipped = members[$urandom_range(members.size() - 1)];
  set_budget(budget);
  for (int m = 0; m < NUM_MEMS; m++) set_mem_cfg(m, 1, 0);
  foreach (members[i])
    set_mem_cfg(members[i], (members[i] == skipped) ? $urandom_range(budget + 1, 15) :
                                                       $urandom_range(1, budget), 1);
  commit_idle();
  plan_batches(1, 1'b0, run_batches, skipped_mask);
  if (run_batches.size() < 2) begin
    foreach (members[i]) if (members[i] != skipped) set_mem_cfg(members[i], budget, 1);
    commit_idle();
  end
  for (int m = 0; m < NUM_MEMS; m++) monitors[m].record_test_cycles = 1'b1;
  traffic_except(0, 0.3);
  run_prod(1);
  tb_check(expect_verdict[skipped] == VERDICT_SKIPPED,
           "the heavy memory is not planned as skipped");
  tb_check(run_batches.size() >= 2, "the group fits in one batch");
  tb_check(monitors[skipped].test_accesses == 0, "the skipped memory saw test operations");

  // weights of memories with test operations at their macros in one cycle
  for (int m = 0; m < NUM_MEMS; m++) begin
    foreach (monitors[m].test_cycles[i]) begin
      longint cycle;
      cycle = monitors[m].test_cycles[i];
      if (!sums.exists(cycle)) sums[cycle] = 0;
      sums[cycle] += active_cfg.weight[m];
    end
  end
  foreach (sums[cycle])
    if (sums[cycle] > budget)
      tb_fail($sformatf("cycle %0d: weights %0d under test exceed the budget %0d", cycle,
                        sums[cycle], budget));

  // batches follow one another
  batch_last = -1;
  foreach (run_batches[b]) begin
    longint first;
    longint last;
    first = -1;
    last = -1;
    for (int m = 0; m < NUM_MEMS; m++) begin
      if (!((run_batches[b] >> m) & 1) || monitors[m].test_cycles.size() == 0) continue;
      if (first < 0 || monitors[m].test_cycles[0] < first) first = monitors[m].test_cycles[0];
      if (monitors[m].test_cycles[$] > last) last = monitors[m].test_cycles[$];
    end
    if (first <= batch_last)
      tb_fail($sformatf("batch %0d starts at cycle %0d before the last one ended at %0d", b, first,
                        batch_last));
    batch_last = last;
  end
  stop_traffic();
  check_traffic_seen(all_mems_mask());
endtask

// Abort mid-element
task automatic test_abort_mid_element();
  int m;
  longint abort_cycle;
  bit [31:0] refused;
  m = mid_mem();
  bring_up();
  isolate(m);
  commit_idle();
  traffic_except(0, 0.4);
  predict_prod(1, 0);
  expect_verdict[m] = VERDICT_ABORTED;
  expect_result[m] = '{default: 0};
  expect_first_valid = 1'b0;
  expect_any_fail = 1'b0;
  clear_irq();
  start_prod(1, 0);
  wait_cycles($urandom_range(50, 9 * mem_words(m)));
  reg_write(ra("CMD"), CMD_ABORT);
  abort_cycle = apb.last_cycle;
  wait_done(4000);
  scoreboards[m].expect_refused_reads = 1'b1;
  check_run(0);
  // the queue and the stages drain, nothing new issues
  tb_check(monitors[m].last_test_access <= abort_cycle + 32,
           $sformatf("test operation at cycle %0d, abort at %0d", monitors[m].last_test_access,
                     abort_cycle));
  wait_cycles(300);
  tb_check(scoreboards[m].refused_reads > 0, "no read refused after the abort");
  set_traffic(m, 0.0);
  wait_cycles(4);
  reg_read(ra("REFUSED"), refused);
  tb_check(refused[m], "REFUSED bit not set");
  reg_write(ra("REFUSED"), 1 << m);
  reg_expect(ra("REFUSED"), 0, 1 << m, "REFUSED after clearing");
  release_mems(1 << m);
  set_traffic(m, 0.4);
  select_mem(m);
  reg_expect(ra("MEM_STATUS"), STATE_SERVICE << MEMST_STATE_SHIFT, 32'h70,
             "state after RELEASE");
  run_prod(1);
  stop_traffic();
  check_traffic_seen(all_mems_mask());
endtask

// Microcode reload during a run
task automatic test_ucode_reload_mid_element();
  int m;
  int first[$];
  int second[$];
  int word;
  int element;
  m = mid_mem();
  bring_up();
  isolate(m);
  commit_idle();
  traffic_except(1 << m, 0.3);
  set_traffic(m, 0.3, 0.0);
  random_program(first);
  random_program(second);
  load_program(0, first);
  set_alg(ALG_RAM0, $urandom_range(3), $urandom_range(1));
  commit_idle();
  predict_prod(1, 0);
  clear_irq();
  start_prod(1, 0);
  wait_cycles($urandom_range(20, program_cycles(ALG_RAM0, mem_words(m)) * 3 / 4));
  reg_expect(ra("STATUS"), STATUS_RUN_ACTIVE, STATUS_RUN_ACTIVE, "run active at the reload");
  for (int e = 0; e < NUM_ELEMS; e++) write_ucode(1, e, (e < second.size()) ? second[e] : 0);
  element = $urandom_range(NUM_ELEMS - 1);
  reg_write(ra_ucode(0, element), $urandom, 1'b1);
  wait_done(run_budget_cycles);
  scoreboards[m].expect_refused_reads = 1'b1;
  check_run(0);
  for (int e = 0; e < NUM_ELEMS; e++) begin
    reg_expect(ra_ucode(0, e), ucode[0][e], 32'h1FFF, $sformatf("UCODE0(%0d)", e));
    reg_expect(ra_ucode(1, e), ucode[1][e], 32'h1FFF, $sformatf("UCODE1(%0d)", e));
  end
  set_alg(ALG_RAM1, $urandom_range(3), $urandom_range(1));
  commit_idle();
  run_prod(1);
  stop_traffic();
endtask

// Sixteen fails ending on the last address
task automatic fifo_full_run(int m, int words[$], int expected_entries);
  /*verilator no_inline_task*/
  bit [31:0] status;
  longint stalled_at;
  int n;
  n = mem_words(m);
  preload_pattern(m, 0, 1'b0);
  for (int addr = n - 16; addr < n; addr++)
    preload_word(m, addr, random_word(mem_width(m)) | (64'd1 << $urandom_range(mem_width(m) - 1)));
  load_program(0, words);
  set_alg(ALG_RAM0);
  commit_idle();
  predict_prod(1, CMD_LOG);
  tb_check(expect_log.size() == expected_entries,
           $sformatf("model logs %0d fails, %0d planned", expect_log.size(), expected_entries));
  tb_check(expect_log.size() >= 16 && expect_log[15].element == 0 &&
           expect_log[15].addr == n - 1, "the sixteenth model fail is not at the last address");
  popped_log.delete();
  clear_irq();
  start_prod(1, CMD_LOG);

  do begin
    wait_cycles(8);
    reg_read(ra("STATUS"), status);
  end while (((status >> STATUS_FIFO_COUNT_SHIFT) & 5'h1F) < 16 && irq_done_rise < 0 &&
             cycle_now() < last_cmd_cycle + run_budget_cycles);
  tb_check(((status >> STATUS_FIFO_COUNT_SHIFT) & 5'h1F) == 16 && (status & STATUS_RUN_ACTIVE),
           $sformatf("FIFO not full with the run active, STATUS 0x%08h", status));

  // the engine stops once the FIFO is full
  wait_cycles(40);
  stalled_at = monitors[m].last_test_access;
  wait_cycles(200);
  tb_check(monitors[m].last_test_access == stalled_at,
           "test operations went on with the fail FIFO full");

  wait_done_popping(run_budget_cycles + 40 * expect_log.size(), 30);
  last_run_cycles = irq_done_rise - last_cmd_cycle;
  scoreboards[m].expect_refused_reads = 1'b1;
  check_run(CMD_LOG);
endtask

task automatic test_fifo_full_last_address();
  int m;
  m = (NUM_MEMS > 1) ? 7 : 0;
  bring_up();
  isolate(m);
  commit_idle();
  traffic_except(1 << m, 0.3);
  fifo_full_run(m, '{uc_word(UC_ORDER_UP, '{OP_R0}, 1'b0),
                     uc_word(UC_ORDER_DOWN, '{OP_R0, OP_W1}, 1'b0),
                     uc_word(UC_ORDER_UP, '{OP_R1}, 1'b1)}, 32);
  fifo_full_run(m, '{uc_word(UC_ORDER_UP, '{OP_R0, OP_W1}, 1'b0),
                     uc_word(UC_ORDER_DOWN, '{OP_R1, OP_W0}, 1'b0),
                     uc_word(UC_ORDER_UP, '{OP_R0}, 1'b1)}, 16);
  stop_traffic();
endtask

// Signature on preloaded contents
task automatic test_misr_preloaded();
  int members[$];
  int background;
  members = (NUM_MEMS > 1) ? '{1, 12} : '{0};
  bring_up();
  for (int m = 0; m < NUM_MEMS; m++) set_mem_cfg(m, 1, 0);
  foreach (members[i]) set_mem_cfg(members[i], 1, 1);
  background = $urandom_range(3);
  load_program(0, '{uc_word(UC_ORDER_UP, '{OP_R0}, 1'b0),
                    uc_word(UC_ORDER_DOWN, '{OP_R1, OP_R0}, 1'b1)});
  set_alg(ALG_RAM0, background);
  commit_idle();
  traffic_except(group_mask(1), 0.3);
  foreach (members[i]) set_traffic(members[i], 0.3, 0.0);

  // our own signature from the preloaded words
  predict_prod(1, CMD_MISR);
  foreach (members[i]) begin
    int m;
    longint unsigned signature;
    m = members[i];
    signature = 0;
    for (int addr = 0; addr < mem_words(m); addr++)
      signature = misr_step(signature, scoreboards[m].value[addr], mem_width(m));
    for (int addr = mem_words(m) - 1; addr >= 0; addr--) begin
      signature = misr_step(signature, scoreboards[m].value[addr], mem_width(m));
      signature = misr_step(signature, scoreboards[m].value[addr], mem_width(m));
    end
    tb_check(signature == expect_result[m].misr,
             $sformatf("memory %0d: model signature 0x%0h, ours 0x%0h", m, expect_result[m].misr,
                       signature));
    set_misr_exp(m, expect_result[m].misr);
  end
  run_prod(1, CMD_MISR | CMD_MISR_CHECK);

  foreach (members[i]) begin
    int m;
    m = members[i];
    set_misr_exp(m, misr_exp[m] ^ (64'd1 << $urandom_range(mem_width(m) - 1)));
  end
  run_prod(1, CMD_MISR | CMD_MISR_CHECK);
  foreach (members[i]) tb_check(expect_verdict[members[i]] == VERDICT_FAIL,
                                "a wrong expected signature does not fail");
  run_prod(1, CMD_MISR);

  release_mems(group_mask(1));
  wait_cycles(300);
  stop_traffic();
  check_traffic_seen(all_mems_mask());
endtask

// Near a March C- element boundary
function automatic bit near_boundary(longint offset, int n, int margin);
  /*verilator no_inline_task*/
  int ends[5];
  ends = '{1, 3, 5, 7, 9};
  foreach (ends[i]) if (offset > ends[i] * n - margin && offset < ends[i] * n + margin) return 1'b1;
  return 1'b0;
endfunction

// Commits during a run
task automatic test_commit_random();
  int members[$];
  int last;
  int n;
  int scenario;
  bit alg_change;
  bit power_change;
  longint commit_at;
  bit [31:0] status;
  int polls;
  members = (NUM_MEMS > 1) ? '{3, 8, 12} : '{0};
  last = members[$];
  n = mem_words(members[0]);
  bring_up();
  for (int m = 0; m < NUM_MEMS; m++) set_mem_cfg(m, 1, 0);
  foreach (members[i]) set_mem_cfg(members[i], 2, 1);
  set_budget(6);
  load_program(0, '{uc_word(UC_ORDER_EITHER, '{OP_W0}, 1'b0),
                    uc_word(UC_ORDER_UP, '{OP_R1}, 1'b1)});
  set_alg(ALG_ROM, $urandom_range(3));
  commit_idle();
  traffic_except(group_mask(1), 0.3);
  foreach (members[i]) set_traffic(members[i], 0.3, 0.0);

  // the seed picks the case, so the list names one seed for each
  scenario = test_seed % 4;
  power_change = scenario != 3;
  alg_change = scenario == 3 || (test_seed / 4) % 2 == 1;
  $display("commit scenario %0d, algorithm change %0d", scenario, alg_change);

  predict_prod(1, 0);
  clear_irq();
  start_prod(1, 0);
  do commit_at = $urandom_range(150, 8 * n - 150); while (near_boundary(commit_at, n, 120));
  wait_cycles(int'(commit_at));

  case (scenario)
    0: set_budget((NUM_MEMS > 1) ? 4 : 1);
    1: set_mem_cfg(last, 2, 2);
    2: set_mem_cfg(last, 3 + (NUM_MEMS == 1) * 4, 1);
    default: ;
  endcase
  if (alg_change) set_alg(ALG_RAM0, shadow_cfg.background);
  reg_write(ra("CMD"), CMD_COMMIT);
  reg_read(ra("STATUS"), status);
  tb_check(status & STATUS_RUN_ACTIVE, "run not active at the commit");
  tb_check(((status & STATUS_POWER_PENDING) != 0) == power_change,
           $sformatf("power pending %0d after the commit", (status & STATUS_POWER_PENDING) != 0));
  tb_check(((status & STATUS_ALG_PENDING) != 0) == alg_change,
           $sformatf("algorithm pending %0d after the commit", (status & STATUS_ALG_PENDING) != 0));

  if (power_change) begin
    reg_write(ra("BUDGET"), $urandom_range(255), 1'b1);
    reg_write(ra_mem_cfg(members[0]), $urandom, 1'b1);
  end
  if (alg_change) begin
    reg_write(ra("ALG"), $urandom_range(31), 1'b1);
    reg_write(ra_ucode(0, 5), $urandom_range(16'h1FFF), 1'b1);
    reg_write(ra_ucode(1, 5), $urandom_range(16'h1FFF), 1'b1);
  end

  // the power group moves at the next element boundary
  if (power_change) begin
    polls = 0;
    do begin
      wait_cycles(16);
      reg_read(ra("STATUS"), status);
      polls++;
    end while ((status & STATUS_POWER_PENDING) && polls < (2 * n + 400) / 20);
    tb_check(!(status & STATUS_POWER_PENDING), "power group still pending after an element");
    reg_write(ra("BUDGET"), shadow_cfg.budget);
    active_cfg.budget = shadow_cfg.budget;
    active_cfg.weight = shadow_cfg.weight;
    active_cfg.group = shadow_cfg.group;
    // every scenario takes the last member out of the batch
    expect_verdict[last] = VERDICT_CANCELLED;
  end

  wait_done(run_budget_cycles);
  foreach (members[i]) scoreboards[members[i]].expect_refused_reads = 1'b1;
  check_run(0);

  if (alg_change) begin
    active_cfg.alg = shadow_cfg.alg;
    active_cfg.background = shadow_cfg.background;
    active_cfg.either_down = shadow_cfg.either_down;
    run_prod(1);
    reg_read(ra("STATUS"), status);
    tb_check(!(status & STATUS_ALG_PENDING), "algorithm group still pending after a run start");
  end
  stop_traffic();
endtask

// Pending group refusals
task automatic test_commit_pending_refusal();
  int m;
  int n;
  bit [31:0] status;
  int polls;
  m = mid_mem();
  n = mem_words(m);
  bring_up();
  isolate(m);
  set_budget(8'h80);
  commit_idle();
  reg_read(ra("STATUS"), status);
  tb_check((status & 32'hF00) == 0,
           $sformatf("group pending after an idle commit, 0x%08h", status));
  reg_expect(ra("BUDGET"), 8'h80, 8'hFF, "BUDGET after an idle commit");
  traffic_except(0, 0.3);

  predict_prod(1, 0);
  clear_irq();
  start_prod(1, 0);
  wait_cycles(n + n / 4);

  // run group
  set_mode(1);
  reg_write(ra("RET_DELAY"), 32'd100);
  reg_write(ra("CMD"), CMD_COMMIT);
  reg_expect(ra("STATUS"), STATUS_RUNCFG_PENDING, STATUS_RUNCFG_PENDING | STATUS_POWER_PENDING,
             "run group pending");
  reg_write(ra("MODE"), 0, 1'b1);
  reg_write(ra("RET_DELAY"), 32'd7, 1'b1);
  reg_write(ra("BUDGET"), 8'h80);

  // window group
  reg_write(ra("SOFT_REPAIR"), 1);
  reg_write(ra("CMD"), CMD_COMMIT);
  reg_expect(ra("STATUS"), STATUS_WINDOW_PENDING, STATUS_WINDOW_PENDING, "window group pending");
  reg_write(ra("SOFT_REPAIR"), 0, 1'b1);

  // algorithm group and the microcode RAM
  set_alg(ALG_ROM, 1);
  reg_write(ra("CMD"), CMD_COMMIT);
  reg_expect(ra("STATUS"), STATUS_ALG_PENDING, STATUS_ALG_PENDING, "algorithm group pending");
  reg_write(ra("ALG"), 0, 1'b1);
  reg_write(ra_ucode(0, 3), 16'h0002, 1'b1);
  reg_write(ra_ucode(1, 3), 16'h0002, 1'b1);

  // power group, until the next element boundary
  set_budget(8'h7F);
  set_mem_cfg(m, 2, 1);
  reg_write(ra("CMD"), CMD_COMMIT);
  reg_expect(ra("STATUS"), STATUS_POWER_PENDING, STATUS_POWER_PENDING, "power group pending");
  reg_write(ra("BUDGET"), 8'h10, 1'b1);
  reg_write(ra_mem_cfg(m), 32'h103, 1'b1);
  reg_write(ra_mem_cfg((m + 1) % NUM_MEMS), 32'h1, 1'b1);
  polls = 0;
  do begin
    wait_cycles(16);
    reg_read(ra("STATUS"), status);
    polls++;
  end while ((status & STATUS_POWER_PENDING) && polls < (2 * n + 400) / 20);
  tb_check(!(status & STATUS_POWER_PENDING), "power group still pending after an element");
  reg_write(ra("BUDGET"), 8'h7F);
  active_cfg.budget = shadow_cfg.budget;
  active_cfg.weight = shadow_cfg.weight;
  active_cfg.group = shadow_cfg.group;

  wait_done(run_budget_cycles);
  check_run(0);

  // run and algorithm groups move at the next run start
  active_cfg = shadow_cfg;
  release_mems(1 << m);
  run_prod(1);
  reg_read(ra("STATUS"), status);
  tb_check(!(status & (STATUS_RUNCFG_PENDING | STATUS_ALG_PENDING)),
           $sformatf("run or algorithm group pending after a run start, STATUS 0x%08h", status));
  set_mode(0);
  write_ucode(0, 3, 16'h0002);
  reg_write(ra("SOFT_REPAIR"), 0, (status & STATUS_WINDOW_PENDING) != 0);
  stop_traffic();
endtask

//-------------------------------------------------------------------------------------------------
// Register accesses through the TAP

function automatic bit [31:0] idcode_value();
  /*verilator no_inline_task*/
  return {4'h1, 12'hB15, 2'b00, strap, 11'h000, 1'b1};
endfunction

task automatic jtag_check_result(jtag_result_t result, bit expect_error, string what);
  /*verilator no_inline_task*/
  if (!result.ready) tb_fail({what, ": not ready at the capture"});
  if (result.overrun) tb_fail({what, ": overrun"});
  if (result.in_reset) tb_fail({what, ": reset flag"});
  if (result.zero != 0) tb_fail({what, ": bits 45:36 not zero"});
  if (result.error != expect_error)
    tb_fail($sformatf("%s: error flag %0d, expected %0d", what, result.error, expect_error));
endtask

task automatic jtag_write(int unsigned addr, bit [31:0] data, bit expect_error = 1'b0);
  /*verilator no_inline_task*/
  jtag_result_t result;
  jtag.access(1'b1, 12'(addr), data, result);
  jtag_check_result(result, expect_error, $sformatf("TAP write 0x%08h to 0x%03h", data, addr));
endtask

task automatic jtag_read(int unsigned addr, output bit [31:0] data, input bit expect_error = 1'b0);
  /*verilator no_inline_task*/
  jtag_result_t result;
  jtag.access(1'b0, 12'(addr), $urandom, result);
  jtag_check_result(result, expect_error, $sformatf("TAP read of 0x%03h", addr));
  data = result.rdata;
endtask

task automatic jtag_identify();
  /*verilator no_inline_task*/
  bit [63:0] captured;
  bit [63:0] pattern;
  jtag.reset_tap();
  jtag.shift_dr(64'h0, 32, captured, 1);
  if (captured[31:0] != idcode_value())
    tb_fail($sformatf("IDCODE 0x%08h, expected 0x%08h", captured[31:0], idcode_value()));
  jtag.select(IR_BYPASS);
  pattern = {$urandom, $urandom};
  jtag.shift_dr(pattern, 17, captured, 1);
  if (captured[16:0] != {pattern[15:0], 1'b0})
    tb_fail($sformatf("BYPASS gave 0x%05h for 0x%04h", captured[16:0], pattern[15:0]));
  jtag.select(IR_ACCESS);
endtask

task automatic test_jtag_access_16mhz();
  bit [31:0] data;
  bit [31:0] apb_data;
  jtag_result_t result;
  bring_up();
  jtag_identify();
  jtag_read(ra("ID"), data);
  tb_check(data == ID_VALUE, $sformatf("ID through the TAP 0x%08h", data));
  traffic_except(0, 0.3);

  for (int i = 0; i < 30; i++) begin
    int unsigned addr;
    bit [31:0] mask;
    bit [31:0] value;
    case ($urandom_range(4))
      0: begin addr = ra("RET_DELAY"); mask = 32'hFFFF_FFFF; end
      1: begin addr = ra("MISR_EXP_LO"); mask = 32'hFFFF_FFFF; end
      2: begin addr = ra("BUDGET"); mask = 32'hFF; end
      3: begin addr = ra_mem_cfg($urandom_range(NUM_MEMS - 1)); mask = 32'hF0F; end
      default: begin addr = ra("MEM_SEL"); mask = 32'hF; end
    endcase
    value = $urandom;
    if (addr == ra("MEM_SEL")) value = $urandom_range(NUM_MEMS - 1);
    jtag_write(addr, value);
    jtag_read(addr, data);
    if ((data ^ value) & mask)
      tb_fail($sformatf("TAP read back 0x%08h from 0x%03h, wrote 0x%08h", data, addr, value));
    reg_read(addr, apb_data);
    if ((apb_data ^ value) & mask)
      tb_fail($sformatf("APB read 0x%08h from 0x%03h, TAP wrote 0x%08h", apb_data, addr, value));

    // polls repeat the result and start nothing
    repeat ($urandom_range(1, 2)) begin
      jtag.poll(result);
      jtag_check_result(result, 1'b0, "poll");
      if (result.rdata != data) tb_fail("a poll changed the read data");
    end
    if ($urandom_range(3) == 0) jtag_write(ra("STATUS"), $urandom, 1'b1);
    if ($urandom_range(3) == 0) jtag_read(12'h050, data, 1'b1);
  end
  reg_write(ra("MEM_SEL"), 0);
  tb_check(jtag.bad_tdo_en == 0, "tdo_en_o low during a shift");
  stop_traffic();
endtask

// One pop per TAP read
task automatic test_jtag_fifo_poll_once();
  int m;
  int fails;
  int n;
  bit [31:0] data;
  bit [31:0] status;
  jtag_result_t result;
  m = small_mem();
  n = mem_words(m);
  bring_up();
  isolate(m);
  commit_idle();
  traffic_except(1 << m, 0.3);
  fails = $urandom_range(6, 12);
  preload_pattern(m, 0, 1'b0);
  for (int i = 0; i < fails; i++)
    preload_word(m, $urandom_range(n - 1), random_word(mem_width(m)) | 1);
  load_program(0, '{uc_word(UC_ORDER_UP, '{OP_R0}, 1'b1)});
  set_alg(ALG_RAM0);
  commit_idle();
  predict_prod(1, CMD_LOG);
  tb_check(expect_log.size() > 0 && expect_log.size() <= 12, "model log size out of range");
  popped_log.delete();
  clear_irq();
  start_prod(1, CMD_LOG);
  wait_done(run_budget_cycles);

  jtag_identify();
  foreach (expect_log[i]) begin
    tb_log_t popped;
    bit [31:0] mask_lo;
    bit [31:0] mask_hi;
    jtag_read(ra("FIFO_POP"), data);
    repeat ($urandom_range(1, 3)) begin
      jtag.poll(result);
      jtag_check_result(result, 1'b0, "FIFO_POP poll");
      if (result.rdata != data) tb_fail("a poll of FIFO_POP changed the data");
    end
    reg_read(ra("STATUS"), status);
    if (((status >> STATUS_FIFO_COUNT_SHIFT) & 5'h1F) != expect_log.size() - 1 - i)
      tb_fail($sformatf("FIFO count %0d after %0d TAP pops of %0d",
                        (status >> STATUS_FIFO_COUNT_SHIFT) & 5'h1F, i + 1, expect_log.size()));
    jtag_read(ra("FIFO_MASK_LO"), mask_lo);
    jtag_read(ra("FIFO_MASK_HI"), mask_hi);
    popped.addr = data[12:0];
    popped.element = data[16:13];
    popped.step = data[18:17];
    popped.mem = data[23:20];
    popped.mask = {mask_hi, mask_lo};
    if (!data[31]) tb_fail("TAP pop of a non-empty FIFO is not valid");
    popped_log.push_back(popped);
  end
  jtag_read(ra("FIFO_POP"), data);
  tb_check(data == 0, $sformatf("TAP pop of the empty FIFO read 0x%08h", data));
  scoreboards[m].expect_refused_reads = 1'b1;
  check_run(CMD_LOG);
  stop_traffic();
endtask

// trst_ni at each TCK offset after the Update-DR of a write. The offset counts from the falling
// edge of TCK in Update-DR, where the TAP updates the access word.
task automatic test_jtag_trst_offsets();
  int m;
  bit [63:0] captured;
  m = small_mem();
  bring_up();
  isolate(m);
  load_program(0, '{uc_word(UC_ORDER_EITHER, '{OP_W0}, 1'b0),
                    uc_word(UC_ORDER_EITHER, '{OP_R0}, 1'b1)});
  set_alg(ALG_RAM0);
  commit_idle();
  traffic_except(0, 0.3);
  jtag_identify();

  for (int offset = 0; offset < 16; offset++) begin
    bit start_run;
    bit [31:0] value;
    bit [11:0] addr;
    realtime delay;
    start_run = offset % 2;
    value = $urandom;
    addr = start_run ? 12'(ra("CMD")) : 12'(ra("RET_DELAY"));
    if (start_run) begin
      value = CMD_RUN_PROD | (1 << CMD_GROUP_SHIFT);
      predict_prod(1, 0);
      clear_irq();
    end else begin
      reg_write(ra("RET_DELAY"), ~value);
    end
    delay = (offset / 2) * tck_period / 2 + $urandom_range(1_000, 15_000) * 1ps;
    if (jtag.ir != IR_ACCESS) jtag.select(IR_ACCESS);
    fork
      jtag.shift_dr(ol_jtag_driver::access_word(1'b1, 1'b1, addr, value), ACCESS_BITS, captured,
                    1);
      begin
        @(jtag.update_dr);
        #(delay);
        jtag_if.trst_n = 1'b0;
        #($urandom_range(1, 3) * tck_period);
        jtag_if.trst_n = 1'b1;
      end
    join
    $display("offset %0d: trst_ni %0.3f ns after the update, %s", offset, delay / 1ns,
             start_run ? "CMD start" : "RET_DELAY write");
    jtag.leave_reset();
    jtag.shift_dr(64'h0, 32, captured, 1);
    if (captured[31:0] != idcode_value())
      tb_fail($sformatf("offset %0d: IDCODE 0x%08h after trst_ni", offset, captured[31:0]));

    if (start_run) begin
      wait_done(run_budget_cycles);
      if (irq_done_rise < 0) begin
        tb_fail($sformatf("offset %0d: the CMD write through the TAP was lost", offset));
        continue;
      end
      scoreboards[m].expect_refused_reads = 1'b1;
      check_run(0);
      clear_irq();
      wait_cycles(int'(program_cycles(ALG_RAM0, mem_words(m))) + 400);
      tb_check(irq_done_rise < 0, $sformatf("offset %0d: the CMD write ran twice", offset));
      reg_expect(ra("STATUS"), 0, STATUS_RUN_ACTIVE | STATUS_PROD_PENDING,
                 $sformatf("offset %0d: run after the single start", offset));
      release_mems(1 << m);
    end else begin
      wait_cycles(60);
      reg_expect(ra("RET_DELAY"), value, 32'hFFFF_FFFF,
                 $sformatf("offset %0d: RET_DELAY written through the TAP", offset));
    end
  end
  stop_traffic();
endtask

// APB and TAP accesses meeting in the register file. APB writes go back to back, so the TAP
// access meets an APB access cycle or its setup cycle, depending on where TCK falls.
task automatic test_apb_tap_same_cycle();
  bit [31:0] data;
  bit [31:0] first;
  jtag_result_t result;
  bring_up();
  jtag_identify();
  select_mem(0);

  for (int i = 0; i < 24; i++) begin
    bit [31:0] tap_value;
    int kind;
    kind = i % 3;
    tap_value = $urandom;
    first = $urandom;
    reg_write(ra("MISR_EXP_LO"), first);
    fork
      begin
        wait_cycles($urandom_range(2));
        case (kind)
          0: jtag.access(1'b1, 12'(ra("RET_DELAY")), tap_value, result);
          1: jtag.access(1'b0, 12'(ra("MISR_EXP_LO")), 32'h0, result);
          default: jtag.access(1'b1, 12'(ra("MISR_EXP_LO")), tap_value, result);
        endcase
        apb.stop_burst = 1'b1;
      end
      apb.burst_write(12'(ra("MISR_EXP_LO")));
    join
    jtag_check_result(result, 1'b0, $sformatf("TAP access %0d beside APB", i));
    case (kind)
      0: reg_expect(ra("RET_DELAY"), tap_value, 32'hFFFF_FFFF, "TAP write beside APB writes");
      1: begin
        bit found;
        found = result.rdata == first;
        foreach (apb.burst_values[k]) if (apb.burst_values[k] == result.rdata) found = 1'b1;
        if (!found) tb_fail($sformatf("TAP read 0x%08h, never written by APB", result.rdata));
      end
      default: begin
        reg_read(ra("MISR_EXP_LO"), data);
        if (data != tap_value && data != apb.burst_values[$])
          tb_fail($sformatf("MISR_EXP_LO 0x%08h is neither the TAP 0x%08h nor the last APB 0x%08h",
                            data, tap_value, apb.burst_values[$]));
      end
    endcase
  end
endtask

// A start stays pending for a few cycles before the run is active
task automatic wait_run_active();
  /*verilator no_inline_task*/
  bit [31:0] status;
  int polls;
  polls = 0;
  do begin
    reg_read(ra("STATUS"), status);
    polls++;
  end while (!(status & STATUS_RUN_ACTIVE) && polls < 100);
  tb_check(status & STATUS_RUN_ACTIVE, "the requested run did not become active");
endtask

// PSLVERR cases
task automatic test_apb_errors();
  int unsigned unlisted[$];
  string read_only[$];
  bit [31:0] data;
  bit [31:0] previous;
  int m;
  unlisted = '{12'h050, 12'h054, 12'h07C, 12'h0C0, 12'h0FC, 12'h130, 12'h1FC, 12'h280, 12'h300,
               12'hFFC};
  read_only = '{"ID", "STATUS", "VERDICT_LO", "VERDICT_HI", "FIFO_POP", "FIFO_MASK_LO",
                "FIFO_MASK_HI", "FUSE_ERR", "MEM_STATUS", "FF_INFO", "FF_EXP_LO", "FF_EXP_HI",
                "FF_ACT_LO", "FF_ACT_HI", "MISR_LO", "MISR_HI", "REPAIR_W0", "REPAIR_W1"};
  m = mid_mem();
  bring_up();

  foreach (unlisted[i]) begin
    reg_read(unlisted[i], data, 1'b1);
    reg_write(unlisted[i], $urandom, 1'b1);
  end

  foreach (read_only[i]) begin
    reg_read(ra(read_only[i]), previous);
    reg_write(ra(read_only[i]), ~previous, 1'b1, 4'($urandom_range(1, 15)));
    if (read_only[i] != "STATUS")
      reg_expect(ra(read_only[i]), previous, 32'hFFFF_FFFF,
                 {read_only[i], " after a refused write"});
  end

  // write-only registers read zero
  reg_expect(ra("CMD"), 0, 32'hFFFF_FFFF, "CMD read");
  reg_expect(ra("RELEASE"), 0, 32'hFFFF_FFFF, "RELEASE read");
  reg_expect(ra("SW_REPAIR"), 0, 32'hFFFF_FFFF, "SW_REPAIR read");

  // byte strobes on read-write registers
  reg_write(ra("RET_DELAY"), 32'h1122_3344);
  reg_write(ra("RET_DELAY"), 32'hAABB_CCDD, 1'b0, 4'b0101);
  reg_expect(ra("RET_DELAY"), 32'h11BB_33DD, 32'hFFFF_FFFF, "RET_DELAY after strobes 0101");
  reg_write(ra("RET_DELAY"), 32'h0, 1'b0, 4'b0000);
  reg_expect(ra("RET_DELAY"), 32'h11BB_33DD, 32'hFFFF_FFFF, "RET_DELAY after strobes 0000");
  reg_write(ra("BUDGET"), 32'h0000_0012, 1'b0, 4'b1110);
  reg_expect(ra("BUDGET"), BUDGET_RESET, 8'hFF, "BUDGET after a write without its byte");

  // command, release, repair and microcode need every strobe
  isolate(m);
  commit_idle();
  clear_irq();
  reg_write(ra("CMD"), CMD_RUN_PROD | (1 << CMD_GROUP_SHIFT), 1'b1, 4'($urandom_range(1, 14)));
  reg_write(ra("RELEASE"), 1 << m, 1'b1, 4'b0001);
  reg_write(ra("SW_REPAIR"), m | SWREP_ENABLE | (5 << SWREP_VALUE_SHIFT), 1'b1, 4'b0011);
  reg_write(ra_ucode(0, 2), 16'h0124, 1'b1, 4'b0001);
  reg_expect(ra_ucode(0, 2), 0, 32'h1FFF, "UCODE0(2) after a refused write");
  wait_cycles(50);
  reg_expect(ra("STATUS"), 0, STATUS_RUN_ACTIVE | STATUS_PROD_PENDING, "run after a refused CMD");
  tb_check(irq_done_rise < 0, "a refused CMD write started a run");
  check_repair_words(m);

  // run value 3
  reg_write(ra("CMD"), 3 | (1 << CMD_GROUP_SHIFT), 1'b1);

  // a second pending start, the active bank and a pending group
  load_program(1, '{uc_word(UC_ORDER_EITHER, '{OP_W0}, 1'b0),
                    uc_word(UC_ORDER_UP, '{OP_R0, OP_W1}, 1'b0),
                    uc_word(UC_ORDER_DOWN, '{OP_R1}, 1'b1)});
  set_alg(ALG_RAM1);
  commit_idle();
  start_prod(1, 0);
  wait_run_active();
  reg_write(ra("CMD"), CMD_RUN_PROD | (1 << CMD_GROUP_SHIFT));
  reg_expect(ra("STATUS"), STATUS_RUN_ACTIVE | STATUS_PROD_PENDING,
             STATUS_RUN_ACTIVE | STATUS_PROD_PENDING, "one run active and one pending");
  reg_write(ra("CMD"), CMD_RUN_PROD | (1 << CMD_GROUP_SHIFT), 1'b1);
  reg_write(ra_ucode(1, 1), 16'h0124, 1'b1);
  write_ucode(0, 1, 16'h0124);
  set_budget(8'h40);
  reg_write(ra("CMD"), CMD_COMMIT);
  reg_write(ra("BUDGET"), 8'h41, 1'b1);

  // the abort ends the active run and the pending one starts
  reg_write(ra("CMD"), CMD_ABORT);
  wait_done(2000);
  clear_irq();
  wait_run_active();
  reg_write(ra("CMD"), CMD_ABORT);
  wait_done(2000);
  reg_expect(ra("STATUS"), 0, STATUS_RUN_ACTIVE | STATUS_PROD_PENDING, "both runs ended");
  expect_verdict[m] = VERDICT_ABORTED;
  check_verdicts();
  reg_expect(ra_ucode(1, 1), ucode[1][1], 32'h1FFF, "active bank after a refused write");
endtask

//-------------------------------------------------------------------------------------------------
// Claim under full load
task automatic test_claim_under_traffic();
  int m;
  longint first_test;
  longint last_before;
  m = mid_mem();
  bring_up();
  isolate(m);
  commit_idle();
  traffic_except(1 << m, 0.3);
  set_traffic(m, 1.0);
  monitors[m].record_test_cycles = 1'b1;
  monitors[m].record_accepted = 1'b1;
  wait_cycles(50);
  run_prod(1);
  tb_check(expect_verdict[m] == VERDICT_PASS, "model predicts no pass");
  tb_check(last_run_cycles <= 10 * mem_words(m) + 64,
           $sformatf("run under traffic took %0d cycles", last_run_cycles));
  tb_check(monitors[m].first_refused >= last_cmd_cycle &&
           monitors[m].first_refused <= last_cmd_cycle + 64,
           $sformatf("first refused response at cycle %0d, CMD at %0d", monitors[m].first_refused,
                     last_cmd_cycle));
  first_test = monitors[m].test_cycles[0];
  last_before = -1;
  foreach (monitors[m].accepted_cycles[i]) begin
    longint cycle;
    cycle = monitors[m].accepted_cycles[i];
    if (cycle < monitors[m].first_refused) last_before = cycle;
    else if (cycle <= monitors[m].test_cycles[$])
      tb_fail($sformatf("transfer accepted at cycle %0d while the memory was claimed", cycle));
  end
  tb_check(first_test > last_before,
           $sformatf("test operation at cycle %0d before the last accepted transfer at %0d",
                     first_test, last_before));
  release_mems(1 << m);
  wait_cycles(200);
  stop_traffic();
  check_traffic_seen(all_mems_mask());
endtask

//-------------------------------------------------------------------------------------------------
// Resets

// Mirror after a controller reset
function automatic void after_controller_reset();
  /*verilator no_inline_task*/
  reset_cfg_mirror();
  foreach (expect_verdict[m]) expect_verdict[m] = VERDICT_NONE;
  foreach (expect_result[m]) expect_result[m] = '{default: 0};
endfunction

task automatic pulse_rst(int low_cycles);
  /*verilator no_inline_task*/
  assert_at_random_phase(rst_n);
  $display("rst_ni low at %0t (cycle %0d) for %0d cycles", $realtime, cycle_now(), low_cycles);
  repeat (low_cycles) begin
    @(tb_cb);
    if (tb_cb.pready) tb_fail("pready_o high while rst_ni is low");
  end
  release_at_random_phase(rst_n);
  rst_release_cycle = cycle_now();
  check_pready_rise();
  after_controller_reset();
endtask

task automatic test_rst_mid_batch();
  int members[$];
  int others;
  members = (NUM_MEMS > 1) ? '{3, 8} : '{0};
  bring_up();
  for (int m = 0; m < NUM_MEMS; m++) set_mem_cfg(m, 1, 0);
  foreach (members[i]) set_mem_cfg(members[i], 1, 1);
  commit_idle();
  others = all_mems_mask() & ~group_mask(1);
  traffic_except(0, 0.5);
  predict_prod(1, 0);
  clear_irq();
  start_prod(1, 0);
  wait_cycles($urandom_range(50, 5 * mem_words(members[0])));
  pulse_rst($urandom_range(1, 20));
  foreach (members[i]) begin
    expect_state[members[i]] = STATE_DIRTY;
    scoreboards[members[i]].expect_refused_reads = 1'b1;
  end
  wait_cycles(RESYNC_CYCLES + 20);

  check_verdicts();
  reg_expect(ra("BUDGET"), BUDGET_RESET, 32'hFF, "BUDGET after rst_ni");
  reg_expect(ra(("ALG")), 0, 32'h1F, "ALG after rst_ni");
  reg_expect(ra_mem_cfg(members[0]), 0, 32'hF0F, "MEM_CFG after rst_ni");
  reg_expect(ra("IRQ_ENABLE"), 0, 32'h7, "IRQ_ENABLE after rst_ni");
  reg_expect(ra("STATUS"), 0, STATUS_RUN_ACTIVE | STATUS_PROD_PENDING | STATUS_BOOT_PENDING,
             "STATUS after rst_ni");
  tb_check(irq_done_rise < 0, "done interrupt after rst_ni");
  foreach (members[i]) check_mem_view(members[i], 1'b0, 1'b0);
  reg_write(ra("IRQ_ENABLE"), IRQ_DONE | IRQ_FAIL | IRQ_REPAIR);

  for (int m = 0; m < NUM_MEMS; m++) set_mem_cfg(m, 1, 0);
  foreach (members[i]) set_mem_cfg(members[i], 1, 1);
  set_alg(ALG_ROM, $urandom_range(3), $urandom_range(1));
  commit_idle();
  run_prod(1);
  release_mems(group_mask(1));
  wait_cycles(200);
  stop_traffic();
  if (others != 0) check_traffic_seen(others);
endtask

task automatic test_memrst_alone_traffic();
  int m;
  longint release_cycle;
  m = (NUM_MEMS > 1) ? 5 : 0;
  for (int k = 0; k < NUM_MEMS; k++) set_fuse_record(k, random_repair(k, $urandom_range(1),
                                                                      $urandom_range(1)));
  bring_up();
  for (int k = 0; k < NUM_MEMS; k++) check_repair_outputs(k, "after power-up");
  isolate(m);
  commit_idle();
  traffic_except(0, 0.5);
  predict_prod(1, 0);
  expect_verdict[m] = VERDICT_ABORTED;
  expect_result[m] = '{default: 0};
  expect_state[m] = STATE_SERVICE;
  expect_first_valid = 1'b0;
  expect_any_fail = 1'b0;
  clear_irq();
  start_prod(1, 0);
  wait_cycles($urandom_range(100, 5 * mem_words(m)));

  // a request is held at every collar when the reset ends
  for (int k = 0; k < NUM_MEMS; k++) set_traffic(k, 1.0);
  pulse_mem_rst($urandom_range(1, 20));
  release_cycle = mem_rst_release_cycle;
  wait_all_ready(release_cycle);
  $display("func_ready_o high %0d cycles after mem_rst_ni", cycle_now() - release_cycle);
  wait_check_enable(1'b1);
  traffic_except(0, 0.5);

  wait_done(run_budget_cycles);
  check_run(0);
  for (int k = 0; k < NUM_MEMS; k++) check_repair_outputs(k, "after mem_rst_ni");
  wait_cycles(2000);
  run_prod(1);
  release_mems(1 << m);
  wait_cycles(500);

  // a pulse shorter than the four edges the internal reset takes to assert
  for (int k = 0; k < NUM_MEMS; k++) set_traffic(k, 1.0);
  pulse_mem_rst($urandom_range(1, 3));
  wait_all_ready(mem_rst_release_cycle);
  wait_check_enable(1'b1);
  traffic_except(0, 0.5);
  wait_cycles(1000);
  for (int k = 0; k < NUM_MEMS; k++) check_repair_outputs(k, "after a short mem_rst_ni");
  stop_traffic();
  check_traffic_seen(all_mems_mask());
endtask

// Accesses right after a reset
task automatic first_cycle_accesses(int m, int apb_wait, string what);
  bit [31:0] value;
  bit err;
  longint unsigned rdata;
  int addr;
  longint unsigned data;
  value = $urandom;
  addr = $urandom_range(mem_words(m) - 1);
  data = random_word(mem_width(m));
  apb.max_wait = apb_wait;
  fork
    begin
      reg_expect(ra("ID"), ID_VALUE, 32'hFFFF_FFFF, {"ID in the first cycle after ", what});
      apb.max_wait = 0;
      reg_write(ra("RET_DELAY"), value);
      reg_expect(ra("RET_DELAY"), value, 32'hFFFF_FFFF, {"RET_DELAY after ", what});
    end
    begin
      traffic[m].access(1'b1, addr, data, '1, err, rdata);
      tb_check(!err, {"functional write refused after ", what});
      traffic[m].access(1'b0, addr, 0, 0, err, rdata);
      tb_check(!err && rdata == data, $sformatf("functional read 0x%0h after %s, wrote 0x%0h",
                                                rdata, what, data));
    end
  join
  apb.max_wait = 0;
endtask

task automatic test_rst_first_cycle();
  int m;
  bit [63:0] captured;
  m = small_mem();
  bring_up();
  reg_expect(ra("IRQ_STATUS"), 0, 32'hFFFF_FFFF, "IRQ_STATUS after power-up");
  traffic_except(1 << m, 0.3);

  // controller reset alone
  assert_at_random_phase(rst_n);
  wait_cycles($urandom_range(2, 10));
  release_at_random_phase(rst_n);
  after_controller_reset();
  first_cycle_accesses(m, 4, "rst_ni");
  reg_expect(ra("IRQ_STATUS"), 0, 32'hFFFF_FFFF, "IRQ_STATUS after rst_ni");
  reg_write(ra("IRQ_ENABLE"), IRQ_DONE | IRQ_FAIL | IRQ_REPAIR);

  // collar reset alone, the request waits for the repair reload
  pulse_mem_rst($urandom_range(2, 10));
  traffic[m].wait_limit = 2048;
  traffic[m].check_wait = 1'b1;
  first_cycle_accesses(m, 0, "mem_rst_ni");
  traffic[m].wait_limit = 4;
  wait_all_ready(mem_rst_release_cycle);
  wait_check_enable(1'b1);

  // TAP reset alone
  jtag_if.trst_n = 1'b0;
  #($urandom_range(1, 4) * tck_period);
  @(negedge jtag_if.tck);
  jtag_if.trst_n = 1'b1;
  jtag.leave_reset();
  jtag.shift_dr(64'h0, 32, captured, 1);
  tb_check(captured[31:0] == idcode_value(), "IDCODE in the first scan after trst_ni");
  jtag.select(IR_ACCESS);
  begin
    bit [31:0] data;
    jtag_read(ra("ID"), data);
    tb_check(data == ID_VALUE, "ID through the TAP after trst_ni");
  end

  // both core resets, as at power-up
  wait_check_enable(1'b0);
  #($urandom_range(1, 15_000) * 1ps);
  rst_n = 1'b0;
  mem_rst_n = 1'b0;
  for (int k = 0; k < NUM_MEMS; k++) scoreboards[k].forget_all();
  wait_cycles($urandom_range(2, 10));
  fork
    release_at_random_phase(rst_n);
    release_at_random_phase(mem_rst_n);
  join
  after_controller_reset();
  rst_release_cycle = cycle_now();
  traffic[m].wait_limit = 2048;
  traffic[m].check_wait = 1'b1;
  first_cycle_accesses(m, 4, "both resets");
  reg_expect(ra("IRQ_STATUS"), 0, 32'hFFFF_FFFF, "IRQ_STATUS after both resets");
  traffic[m].wait_limit = 4;
  wait_all_ready(rst_release_cycle);
  wait_check_enable(1'b1);
  wait_cycles(300);
  stop_traffic();
endtask

//-------------------------------------------------------------------------------------------------
// Modes and repair

task automatic test_dirty_after_run();
  int m;
  int addr;
  longint unsigned data;
  longint unsigned rdata;
  bit err;
  bit [31:0] refused;
  m = small_mem();
  bring_up();
  isolate(m);
  commit_idle();
  traffic_except(1 << m, 0.3);
  run_prod(1);

  addr = $urandom_range(mem_words(m) - 1);
  data = random_word(mem_width(m));
  traffic[m].access(1'b1, addr, data, '1, err, rdata);
  tb_check(!err, "functional write to a dirty memory refused");
  traffic[m].access(1'b0, addr, 0, 0, err, rdata);
  tb_check(err && rdata == 0, "functional read of a dirty memory not refused");
  // REFUSED is set S+3 cycles after func_err_o, and the read's access cycle comes three cycles
  // after the response, so we wait S cycles and no more.
  wait_cycles(mem_rsp_stages(m));
  reg_read(ra("REFUSED"), refused);
  tb_check(refused[m], "REFUSED bit not set by a refused read");
  reg_write(ra("REFUSED"), 1 << m);
  reg_expect(ra("REFUSED"), 0, 1 << m, "REFUSED after its clear");

  set_traffic(m, 0.5);
  wait_cycles(400);
  set_traffic(m, 0.0);
  wait_cycles(4);
  tb_check(scoreboards[m].refused_reads > 1 && scoreboards[m].accepted_reads == 0,
           "reads of the dirty memory were not all refused");

  release_mems(1 << m);
  select_mem(m);
  reg_expect(ra("MEM_STATUS"), STATE_SERVICE << MEMST_STATE_SHIFT, 32'h70, "state after RELEASE");
  traffic[m].access(1'b0, addr, 0, 0, err, rdata);
  tb_check(!err && rdata == data, $sformatf("read 0x%0h after RELEASE, written while dirty 0x%0h",
                                            rdata, data));
  set_traffic(m, 0.5);
  wait_cycles(400);

  // RELEASE of a memory in service changes nothing
  reg_write(ra("RELEASE"), all_mems_mask());
  select_mem(m);
  reg_expect(ra("MEM_STATUS"), STATE_SERVICE << MEMST_STATE_SHIFT, 32'h70,
             "state after a second RELEASE");
  wait_cycles(200);
  stop_traffic();
  check_traffic_seen(all_mems_mask());
endtask

// Short March for repair tests
function automatic void short_march(ref int words[$]);
  words = '{uc_word(UC_ORDER_EITHER, '{OP_W0}, 1'b0),
            uc_word(UC_ORDER_UP, '{OP_R0, OP_W1}, 1'b0),
            uc_word(UC_ORDER_UP, '{OP_R1}, 1'b1)};
endfunction

task automatic test_sw_repair_offline();
  int words[$];
  int row;
  int io;
  bring_up();
  load_faults(case_path("sa1"));
  isolate(0);
  short_march(words);
  load_program(0, words);
  set_alg(ALG_RAM0);
  commit_idle();
  traffic_except(1, 0.3);
  run_prod(1);
  tb_check(expect_verdict[0] == VERDICT_FAIL, "model predicts no fail for sa1");

  // row repair of the dirty memory
  row = expect_result[0].ff_addr >> mem_col_bits(0);
  sw_repair(0, SWREP_ROW0, 1'b1, row);
  wait_swrep_settled();
  reg_expect(ra("STATUS"), SWREP_DONE << STATUS_SWREP_SHIFT, 3 << STATUS_SWREP_SHIFT,
             "software repair status");
  repair[0].row0_en = 1'b1;
  repair[0].row0 = row;
  forget_repaired(0);
  check_repair_outputs(0, "after the row repair");
  check_repair_words(0);
  run_prod(1);
  tb_check(expect_verdict[0] == VERDICT_PASS, "model still fails with the row repaired");

  // spare I/O onto a stuck spare cell
  load_faults(case_path("spare_io"));
  io = $urandom_range(mem_width(0) - 1);
  sw_repair(0, SWREP_IO, 1'b1, io);
  wait_swrep_settled();
  repair[0].io_en = 1'b1;
  repair[0].io = io;
  forget_repaired(0);
  check_repair_outputs(0, "after the I/O repair");
  check_repair_words(0);
  run_prod(1);
  tb_check(expect_verdict[0] == VERDICT_FAIL, "model passes with the stuck spare I/O in use");
  stop_traffic();
endtask

task automatic test_sw_repair_mid_run();
  int row;
  longint rose;
  bring_up();
  load_faults(case_path("sa1"));
  isolate(0);
  commit_idle();
  traffic_except(1, 0.3);
  monitors[0].record_test_cycles = 1'b1;
  row = 12'hA5C >> mem_col_bits(0);
  predict_prod(1, 0);
  tb_check(expect_verdict[0] == VERDICT_FAIL, "model predicts no fail for sa1");
  clear_irq();
  start_prod(1, 0);
  wait_cycles($urandom_range(100, 8 * mem_words(0)));
  sw_repair(0, SWREP_ROW1, 1'b1, row);
  rose = -1;
  fork
    begin
      while (irq_done_rise < 0) begin
        @(tb_cb);
        if (rose < 0 && func_vifs[0].cb.rep_row_en[1]) rose = cycle_now();
      end
    end
    wait_done(run_budget_cycles);
  join
  check_run(0);
  tb_check(rose < 0 || rose > monitors[0].test_cycles[$],
           $sformatf("repair output rose at cycle %0d, last test operation at %0d", rose,
                     monitors[0].test_cycles[$]));
  wait_swrep_settled();
  repair[0].row1_en = 1'b1;
  repair[0].row1 = row;
  forget_repaired(0);
  check_repair_outputs(0, "after the batch");
  check_repair_words(0);
  run_prod(1);
  tb_check(expect_verdict[0] == VERDICT_PASS, "model still fails with the row repaired");
  stop_traffic();
endtask

// The refusal shows in the status field. Whether the write also completes with PSLVERR is left
// open, because the status field would have nothing to report if it did.
task automatic refused_repair(int m, int target, bit enable, int value);
  /*verilator no_inline_task*/
  bit [31:0] rdata;
  bit err;
  apb.access(1'b1, 12'(ra("SW_REPAIR")), m | (target << SWREP_TARGET_SHIFT) |
                                         (enable ? SWREP_ENABLE : 0) | (value << SWREP_VALUE_SHIFT),
             4'hF, rdata, err);
  wait_swrep_settled();
  reg_expect(ra("STATUS"), SWREP_REFUSED << STATUS_SWREP_SHIFT, 3 << STATUS_SWREP_SHIFT,
             $sformatf("software repair status after target %0d enable %0d in service", target,
                       enable));
  check_repair_outputs(m, $sformatf("after a refused repair of target %0d", target));
endtask

task automatic test_sw_repair_in_service_refused();
  int m;
  tb_repair_t rep;
  bit [31:0] w0;
  bit [31:0] w1;
  m = small_mem();
  rep = random_repair(m, 1'b1, 1'b0);
  rep.row1_en = 1'b0;
  set_fuse_record(m, rep);
  bring_up();
  check_repair_outputs(m, "after power-up");
  check_repair_words(m);
  aim_traffic_at_repair(m);
  traffic_except(0, 0.5);
  wait_cycles(300);

  refused_repair(m, SWREP_ROW0, 1'b1, (rep.row0 + 1) % (mem_words(m) >> mem_col_bits(m)));
  refused_repair(m, SWREP_ROW0, 1'b0, rep.row0);
  refused_repair(m, SWREP_ROW1, 1'b1, (rep.row0 + 2) % (mem_words(m) >> mem_col_bits(m)));
  refused_repair(m, SWREP_IO, 1'b1, $urandom_range(mem_width(m) - 1));
  refused_repair(m, SWREP_IO, 1'b0, 0);
  wait_cycles(100);
  check_repair_outputs(m, "after refused repairs");
  check_repair_words(m);
  select_mem(m);
  reg_expect(ra("MEM_STATUS"), STATE_SERVICE << MEMST_STATE_SHIFT, 32'h70, "state");
  wait_cycles(500);
  stop_traffic();
  check_traffic_seen(all_mems_mask());
endtask

//-------------------------------------------------------------------------------------------------
// Boot

task automatic check_boot_state();
  /*verilator no_inline_task*/
  bit [31:0] fuse_err;
  int bad_mask;
  bad_mask = 0;
  for (int m = 0; m < NUM_MEMS; m++) if (fuse_bad[m]) bad_mask |= 1 << m;
  reg_read(ra("FUSE_ERR"), fuse_err);
  if (fuse_err[15:0] != bad_mask)
    tb_fail($sformatf("FUSE_ERR 0x%04h, expected 0x%04h", fuse_err[15:0], bad_mask));
  for (int m = 0; m < NUM_MEMS; m++) begin
    check_repair_outputs(m, "after the boot");
    check_repair_words(m);
    check_mem_view(m, 1'b0, 1'b0);
  end
endtask

task automatic test_boot_fuse_load();
  int bad;
  int words[$];
  longint release_cycle;
  bad = (NUM_MEMS > 1) ? $urandom_range(1, NUM_MEMS - 1) : 0;
  for (int m = 0; m < NUM_MEMS; m++)
    if (m != bad)
      set_fuse_record(m, random_repair(m, $urandom_range(1) || m == 0, $urandom_range(1)));
  set_fuse_record(bad, random_repair(bad, 1'b1, 1'b1), 1'b0);
  bring_up();
  check_boot_state();
  for (int m = 0; m < NUM_MEMS; m++) aim_traffic_at_repair(m);
  traffic_except(0, 0.5);
  wait_cycles(1000);

  // the memory with the bad record gets a good one at the next key-on
  set_fuse_record(bad, random_repair(bad, 1'b1, 1'b0));
  set_fuse_record(0, random_repair(0, 1'b1, 1'b0));
  pulse_mem_rst($urandom_range(2, 10));
  release_cycle = mem_rst_release_cycle;
  wait_all_ready(release_cycle);
  wait_check_enable(1'b1);
  check_boot_state();
  for (int m = 0; m < NUM_MEMS; m++) aim_traffic_at_repair(m);
  wait_cycles(1000);

  // spare rows in use: faults inside them are seen by a run
  load_faults(case_path("spare_row"));
  set_traffic(0, 0.0);
  isolate(0);
  short_march(words);
  load_program(0, words);
  set_alg(ALG_RAM0);
  commit_idle();
  run_prod(1);
  stop_traffic();
  check_traffic_seen(all_mems_mask() & ~1);
endtask

// Resets during the boot load
task automatic test_boot_rst_during_load();
  for (int m = 0; m < NUM_MEMS; m++)
    set_fuse_record(m, random_repair(m, $urandom_range(1), $urandom_range(1)));
  power_up(0);
  for (int m = 0; m < NUM_MEMS; m++) forget_repaired(m);
  reg_write(ra("IRQ_ENABLE"), IRQ_DONE | IRQ_FAIL | IRQ_REPAIR);
  check_boot_state();
  traffic_except(0, 0.3);

  for (int round = 0; round < 4; round++) begin
    int acks;
    int cut_at;
    longint release_cycle;
    for (int m = 0; m < NUM_MEMS; m++)
      set_fuse_record(m, random_repair(m, $urandom_range(1), $urandom_range(1)));
    pulse_mem_rst($urandom_range(2, 10));

    // even rounds cut a fuse read, odd rounds the time after the last one
    acks = 0;
    cut_at = (round % 2 == 0) ? $urandom_range(0, 2 * NUM_MEMS - 1) : 2 * NUM_MEMS;
    while (acks < cut_at || (round % 2 == 0 && !tb_cb.fuse_req)) begin
      @(tb_cb);
      if (tb_cb.fuse_ack) acks++;
      if (cycle_now() > mem_rst_release_cycle + 100_000) break;
    end
    if (round % 2 == 1) wait_cycles($urandom_range(0, 3));
    $display("round %0d: rst_ni after %0d fuse words", round, acks);
    pulse_rst($urandom_range(1, 8));
    release_cycle = cycle_now();
    wait_all_ready(release_cycle);
    wait_check_enable(1'b1);
    reg_write(ra("IRQ_ENABLE"), IRQ_DONE | IRQ_FAIL | IRQ_REPAIR);
    check_boot_state();
  end

  // power-up with the other release orders
  for (int order = 1; order < 3; order++) begin
    for (int m = 0; m < NUM_MEMS; m++)
      set_fuse_record(m, random_repair(m, $urandom_range(1), $urandom_range(1)));
    for (int m = 0; m < NUM_MEMS; m++) scoreboards[m].forget_all();
    power_up(order);
    after_controller_reset();
    wait_check_enable(1'b1);
    reg_write(ra("IRQ_ENABLE"), IRQ_DONE | IRQ_FAIL | IRQ_REPAIR);
    check_boot_state();
  end
  wait_cycles(500);
  stop_traffic();
  check_traffic_seen(all_mems_mask());
endtask

//-------------------------------------------------------------------------------------------------
// Redundancy analysis over an existing repair

function automatic tb_repair_t decode_repair(bit [31:0] word0, bit [31:0] word1);
  /*verilator no_inline_task*/
  tb_repair_t rep;
  rep.row0 = word0[11:0];
  rep.row0_en = word0[12];
  rep.row1 = word0[24:13];
  rep.row1_en = word0[25];
  rep.io = word0[31:26];
  rep.io_en = word1[0];
  return rep;
endfunction

// Every fail of the log lies in a spare row, or is the spare I/O bit alone
function automatic bit repair_covers(int m, tb_repair_t rep);
  /*verilator no_inline_task*/
  foreach (expect_log[i]) begin
    int row;
    row = expect_log[i].addr >> mem_col_bits(m);
    if (rep.row0_en && rep.row0 == row) continue;
    if (rep.row1_en && rep.row1 == row) continue;
    if (rep.io_en && expect_log[i].mask == (64'd1 << rep.io)) continue;
    return 1'b0;
  end
  return 1'b1;
endfunction

task automatic bira_run(output tb_repair_t found, output bit [31:0] mem_status,
                        output bit [31:0] irq_status);
  bit [31:0] word0;
  bit [31:0] word1;
  int enabled[$];
  monitors[0].test_cycles.delete();
  monitors[0].record_test_cycles = 1'b1;
  irq_done_rise = -1;
  fork
    run_prod(1, CMD_BIRA | CMD_LOG);
    forever begin
      @(tb_cb);
      if (irq_done_rise >= 0) break;
      if (func_vifs[0].cb.rep_row_en != 0 || func_vifs[0].cb.rep_io_en)
        enabled.push_back(int'(cycle_now()));
    end
  join
  tb_check(monitors[0].test_cycles.size() > 0, "no test operation seen in the BIRA run");
  foreach (enabled[i])
    if (enabled[i] >= monitors[0].test_cycles[0] && enabled[i] <= monitors[0].test_cycles[$]) begin
      tb_fail($sformatf("repair outputs enabled at cycle %0d during the BIRA batch", enabled[i]));
      break;
    end
  select_mem(0);
  reg_read(ra("MEM_STATUS"), mem_status);
  reg_read(ra("REPAIR_W0"), word0);
  reg_read(ra("REPAIR_W1"), word1);
  reg_read(ra("IRQ_STATUS"), irq_status);
  found = decode_repair(word0, word1);
  if (word1 != fuse_w1(found))
    tb_fail($sformatf("REPAIR_W1 0x%08h is not a valid record for REPAIR_W0 0x%08h", word1,
                      word0));
endtask

task automatic test_bira_existing_repair();
  tb_repair_t old_rep;
  tb_repair_t found;
  bit [31:0] mem_status;
  bit [31:0] irq_status;
  // the old repair hides the fail at 0x100 and part of the two-bit word at 0x040
  old_rep = '{row0_en: 1'b1, row0: 12'h040, row1_en: 1'b0, row1: 0, io_en: 1'b1, io: 3};
  set_fuse_record(0, old_rep);
  bring_up();
  check_repair_outputs(0, "after power-up");
  load_faults(case_path("bira"));
  isolate(0);
  commit_idle();
  traffic_except(1, 0.3);

  bira_run(found, mem_status, irq_status);
  tb_check(olm_bira_exhaustive(0) == 1, "model search finds the bira case unrepairable");
  tb_check(mem_status[11] && mem_status[12] && !mem_status[13],
           $sformatf("MEM_STATUS BIRA bits %b after a repairable map", mem_status[13:11]));
  tb_check(!irq_status[2] && !tb_cb.irq_repair, "repair interrupt after a repairable map");
  tb_check(repair_covers(0, found),
           {"new repair ", repair_text(found), " leaves a logged fail uncovered"});
  tb_check(found.io_en && found.io == 17 && found.row0_en && found.row1_en &&
           ((found.row0 == 12'h010 && found.row1 == 12'h1FC) ||
            (found.row0 == 12'h1FC && found.row1 == 12'h010)),
           {"new repair ", repair_text(found), " differs from rows 0x010, 0x1FC and bit 17"});
  repair[0] = found;
  model_repair(0);
  forget_repaired(0);
  check_repair_outputs(0, "after the BIRA load");

  run_prod(1);
  tb_check(expect_verdict[0] == VERDICT_PASS, "model still fails with the BIRA repair");

  // one more row makes the map unrepairable, and the repair stays
  load_faults(case_path("sa1"));
  bira_run(found, mem_status, irq_status);
  tb_check(olm_bira_exhaustive(0) == 0, "model search finds three bad rows repairable");
  tb_check(mem_status[11] && !mem_status[12],
           $sformatf("MEM_STATUS BIRA bits %b after an unrepairable map", mem_status[13:11]));
  tb_check(irq_status[2] && tb_cb.irq_repair === 1'b1,
           "no repair interrupt after an unrepairable map");
  tb_check(found == repair[0],
           {"repair changed to ", repair_text(found), " after an unrepairable map"});
  check_repair_outputs(0, "after an unrepairable map");
  stop_traffic();
endtask

//-------------------------------------------------------------------------------------------------
// Retention pass
task automatic test_retention_drf();
  int hold;
  hold = 40_000;
  bring_up();
  load_faults(case_path("retention"));
  isolate(0);
  traffic_except(1, 0.3);

  set_alg(ALG_RETENTION);
  set_ret_delay(100);
  commit_idle();
  run_prod(1);
  tb_check(expect_verdict[0] == VERDICT_PASS, "model fails the retention pass with a short pause");

  set_ret_delay(hold + $urandom_range(2000));
  commit_idle();
  run_prod(1, CMD_LOG);
  tb_check(expect_verdict[0] == VERDICT_FAIL && expect_result[0].ff_element == 1 &&
           expect_result[0].ff_addr == 12'h444 && expect_log.size() == 2,
           "model record differs from the retention case file");

  set_alg(ALG_ROM, $urandom_range(3), $urandom_range(1));
  commit_idle();
  run_prod(1, CMD_RETENTION | CMD_LOG);
  tb_check(expect_verdict[0] == VERDICT_FAIL, "model passes March C- with the retention pass");
  stop_traffic();
endtask

//-------------------------------------------------------------------------------------------------
// Offline March C- target
task automatic test_offline_cm_time();
  longint bound;
  bring_up();
  isolate(0);
  commit_idle();
  traffic_except(1, 0.3);
  run_prod(1);
  bound = 10 * mem_words(0) + 64;
  $display("MEASURED offline_cm_cycles=%0d", last_run_cycles);
  tb_check(last_run_cycles <= bound,
           $sformatf("March C- on memory 0 took %0d cycles, target %0d", last_run_cycles, bound));
  stop_traffic();
endtask

//-------------------------------------------------------------------------------------------------
task automatic run_test(string name);
  watchdog_limit = 2_000_000;
  case (name)
    "march_cm_basic": test_march_cm_basic();
    "march_cm_each_geometry": test_march_cm_each_geometry();
    "fault_multi": test_fault_multi();
    "first_fail_tie": test_first_fail_tie();
    "ucode_rwr_wdf": test_ucode_rwr_wdf();
    "either_order": test_either_order();
    "addr_modes": test_addr_modes();
    "backgrounds": test_backgrounds();
    "mixed_batch_time": test_mixed_batch_time();
    "budget_skip": test_budget_skip();
    "abort_mid_element": test_abort_mid_element();
    "ucode_reload_mid_element": test_ucode_reload_mid_element();
    "fifo_full_last_address": test_fifo_full_last_address();
    "misr_preloaded": test_misr_preloaded();
    "commit_random": test_commit_random();
    "commit_pending_refusal": test_commit_pending_refusal();
    "jtag_access_16mhz": test_jtag_access_16mhz();
    "jtag_fifo_poll_once": test_jtag_fifo_poll_once();
    "jtag_trst_offsets": test_jtag_trst_offsets();
    "apb_tap_same_cycle": test_apb_tap_same_cycle();
    "apb_errors": test_apb_errors();
    "claim_under_traffic": test_claim_under_traffic();
    "rst_mid_batch": test_rst_mid_batch();
    "memrst_alone_traffic": test_memrst_alone_traffic();
    "rst_first_cycle": test_rst_first_cycle();
    "dirty_after_run": test_dirty_after_run();
    "sw_repair_offline": test_sw_repair_offline();
    "sw_repair_mid_run": test_sw_repair_mid_run();
    "sw_repair_in_service_refused": test_sw_repair_in_service_refused();
    "boot_fuse_load": test_boot_fuse_load();
    "boot_rst_during_load": test_boot_rst_during_load();
    "retention_drf": test_retention_drf();
    "bira_existing_repair": test_bira_existing_repair();
    "bira_runs_random": test_bira_runs_random();
    "offline_cm_time": test_offline_cm_time();
    "repair_words_sw_repair": test_repair_words_sw_repair();
    "soak", "retention_fail_marks", "repair_image_after_rst", "bira_claim_reads",
    "log_start_clears_fifo", "first_fail_tie_pairs":
      run_soak_test(name);
    default: begin
      if (is_repair_test(name)) run_repair_test(name);
      else if (is_cov_test(name)) run_cov_test(name);
      else if (name.len() > 6 && name.substr(0, 5) == "fault_")
        test_fault(name.substr(6, name.len() - 1));
      else if (name.len() > 8 && name.substr(0, 7) == "infield_") run_infield_test(name);
      else if (is_extra_test(name)) run_extra_test(name);
      else if (is_collar_if_test(name)) run_collar_if_test(name);
      else if (is_reset_port_test(name)) run_reset_port_test(name);
      else if (is_swrepair_test(name)) run_swrepair_test(name);
      else tb_fail($sformatf("no test named %s", name));
    end
  endcase
endtask
