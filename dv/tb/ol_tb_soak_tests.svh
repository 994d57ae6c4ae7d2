// Random soak over offline, BIRA, in-field and repair runs, included in tb

localparam int SOAK_NONE = 0;
localparam int SOAK_ABORT = 1;
localparam int SOAK_RST = 2;
localparam int SOAK_MEM_RST = 3;

bit soak_offline_only[MAX_MEMS];
bit soak_has_retention[MAX_MEMS];
bit soak_spare_fault[MAX_MEMS][2];
int soak_fault_words[MAX_MEMS][$];
string soak_fault_kinds[MAX_MEMS][$];
tb_repair_t soak_fuse_repair[MAX_MEMS];
int soak_hold;
int soak_max_ops;
int soak_round;
longint soak_runs[string];

// MEM_STATUS BIRA bits as the last BIRA run left them, while they are known
bit soak_bira_known[MAX_MEMS];
bit soak_bira_analysed[MAX_MEMS];
bit soak_bira_repairable[MAX_MEMS];

// soft repair of the in-field run
bit soak_soft;
int soak_soft_status[MAX_MEMS];
tb_repair_t soak_old_repair[MAX_MEMS];
int soak_soft_rows[MAX_MEMS][$];
int soak_soft_entries[MAX_MEMS][$];

bit soak_repair_irq;

// software repair in service
int soak_swrep_mem = -1;
int soak_swrep_code;
bit soak_swrep_taken;
string soak_swrep_what;

//-------------------------------------------------------------------------------------------------
// Memories and programs

// Memories short enough for several runs in one soak
function automatic bit soak_eligible(int m);
  /*verilator no_inline_task*/
  return NUM_MEMS == 1 || mem_words(m) <= 1024;
endfunction

function automatic int soak_pick(int count, bit infield);
  /*verilator no_inline_task*/
  int mask;
  int candidates[$];
  for (int m = 0; m < NUM_MEMS; m++)
    if (soak_eligible(m) && !(infield && soak_offline_only[m])) candidates.push_back(m);
  candidates.shuffle();
  mask = 0;
  for (int i = 0; i < count && i < candidates.size(); i++) mask |= 1 << candidates[i];
  return mask;
endfunction

// Legal random microcode: a write-only first element, so that every run writes each word before
// it reads it, then up to max_ops operations per index in all. Slot bits beyond the count are
// random, as the engine must ignore them.
function automatic void soak_program(ref int words[$], input int max_ops);
  int ops_left;
  int count;
  words.delete();
  words.push_back(uc_word($urandom_range(3), '{$urandom_range(1) ? OP_W1 : OP_W0}, 1'b0));
  ops_left = max_ops - 1;
  count = $urandom_range(1, 3);
  for (int e = 1; e <= count && ops_left > 0; e++) begin
    int ops[$];
    int length;
    int word;
    length = $urandom_range(1, (ops_left < 4) ? ops_left : 4);
    ops_left -= length;
    for (int k = 0; k < length; k++) ops.push_back($urandom_range(3));
    word = uc_word($urandom_range(3), ops, 1'b0);
    if (chance(0.3)) word |= ($urandom & 16'h1FE0) & ~((1 << (5 + 2 * length)) - 1);
    words.push_back(word);
  end
  words[$] |= UC_LAST;
endfunction

//-------------------------------------------------------------------------------------------------
// Faults

function automatic string soak_cell(int m, int addr);
  /*verilator no_inline_task*/
  return $sformatf("0x%0h.%0d", addr, $urandom_range(mem_width(m) - 1));
endfunction

// A fresh word of memory m for the fault list, never one an earlier fault of the list named
function automatic int soak_word(int m, ref bit used[int]);
  int addr;
  do addr = $urandom_range(mem_words(m) - 1); while (used.exists(addr));
  used[addr] = 1'b1;
  soak_fault_words[m].push_back(addr);
  return addr;
endfunction

// The partner word of a coupling or decoder fault. Half of the pairs lie in one aligned group of
// four words, which a window always holds whole, so no effect crosses a window edge and in-field
// runs may take the memory. A pair across groups makes the memory offline-only.
function automatic int soak_partner(int m, int first, ref bit used[int]);
  int candidates[$];
  if (chance(0.5))
    for (int k = 0; k < WINDOW_SLIDE; k++)
      if (!used.exists((first & ~(WINDOW_SLIDE - 1)) | k))
        candidates.push_back((first & ~(WINDOW_SLIDE - 1)) | k);
  if (candidates.size() == 0) begin
    soak_offline_only[m] = 1'b1;
    return soak_word(m, used);
  end
  candidates.shuffle();
  used[candidates[0]] = 1'b1;
  soak_fault_words[m].push_back(candidates[0]);
  return candidates[0];
endfunction

// A cell of a spare row, of the spare I/O in a spare row, or of the spare I/O of one word, never
// one that an earlier fault of the list named
function automatic string soak_spare_cell(int m, ref bit used[int], ref bit spares[string]);
  string name;
  do begin
    int column;
    int spare;
    column = $urandom_range((1 << mem_col_bits(m)) - 1);
    spare = $urandom_range(1);
    case ($urandom_range(2))
      0: begin
        name = $sformatf("s%0d.%0d.%0d", spare, column, $urandom_range(mem_width(m) - 1));
        soak_spare_fault[m][spare] = 1'b1;
      end
      1: begin
        name = $sformatf("io.s%0d.%0d", spare, column);
        soak_spare_fault[m][spare] = 1'b1;
      end
      default: name = $sformatf("io.0x%0h", soak_word(m, used));
    endcase
  end while (spares.exists(name));
  spares[name] = 1'b1;
  return name;
endfunction

// One to three faults on some eligible memories
task automatic soak_faults(string path);
  /*verilator no_inline_task*/
  int file;
  file = $fopen(path, "w");
  if (file == 0) begin
    tb_fail($sformatf("cannot write the fault list %s", path));
    return;
  end
  $fdisplay(file, "# soak fault list, seed %0d, round %0d", test_seed, soak_round);
  for (int m = 0; m < NUM_MEMS; m++) begin
    bit used[int];
    bit spares[string];
    soak_offline_only[m] = 1'b0;
    soak_has_retention[m] = 1'b0;
    soak_spare_fault[m] = '{1'b0, 1'b0};
    soak_fault_words[m].delete();
    soak_fault_kinds[m].delete();
    if (!soak_eligible(m) || !chance(NUM_MEMS == 1 ? 0.8 : 0.5)) continue;
    repeat ($urandom_range(1, 3)) begin
      int kind;
      int aggressor;
      int victim;
      string spare;
      kind = $urandom_range(10);
      case (kind)
        0, 1, 2, 3: begin
          string names[4] = '{"sa0", "sa1", "tf_up", "tf_down"};
          // The testbench cannot read the macro's spare cells to resynchronize them after a cut,
          // so a spare cell only takes a stuck-at fault, which does not depend on its old value.
          spare = (kind < 2 && chance(0.4)) ? soak_spare_cell(m, used, spares) : "";
          if (spare != "") $fdisplay(file, "%0d %s %s", m, names[kind], spare);
          else $fdisplay(file, "%0d %s %s", m, names[kind], soak_cell(m, soak_word(m, used)));
          soak_fault_kinds[m].push_back(names[kind]);
        end
        4: begin
          aggressor = soak_word(m, used);
          victim = soak_partner(m, aggressor, used);
          $fdisplay(file, "%0d cfid %s %s %s %0d", m, soak_cell(m, aggressor),
                    $urandom_range(1) ? "up" : "down", soak_cell(m, victim), $urandom_range(1));
          soak_fault_kinds[m].push_back("coupling");
        end
        5: begin
          aggressor = soak_word(m, used);
          victim = soak_partner(m, aggressor, used);
          $fdisplay(file, "%0d cfst %s %0d %s %0d", m, soak_cell(m, aggressor),
                    $urandom_range(1), soak_cell(m, victim), $urandom_range(1));
          soak_fault_kinds[m].push_back("coupling");
        end
        6: begin
          string cell_name;
          cell_name = soak_cell(m, soak_word(m, used));
          aggressor = soak_fault_words[m][$];
          $fdisplay(file, "%0d cfwd %s %0d %s", m, cell_name, $urandom_range(1),
                    chance(0.5) ? cell_name : soak_cell(m, soak_partner(m, aggressor, used)));
          soak_fault_kinds[m].push_back("coupling");
        end
        7: begin
          $fdisplay(file, "%0d af_none 0x%0h", m, soak_word(m, used));
          soak_fault_kinds[m].push_back("decoder");
        end
        8, 9: begin
          aggressor = soak_word(m, used);
          victim = soak_partner(m, aggressor, used);
          $fdisplay(file, "%0d %s 0x%0h 0x%0h", m, (kind == 8) ? "af_extra" : "af_shared",
                    aggressor, victim);
          soak_fault_kinds[m].push_back("decoder");
        end
        default: begin
          $fdisplay(file, "%0d ret %s %0d %0d", m, soak_cell(m, soak_word(m, used)),
                    $urandom_range(1), soak_hold);
          soak_has_retention[m] = 1'b1;
          soak_fault_kinds[m].push_back("retention");
        end
      endcase
    end
  end
  $fclose(file);
  soak_avoid(1'b1);
  wait_cycles(4);
  clear_faults();
  load_faults(path);
  soak_avoid();
endtask

// Traffic keeps off every row that a fault names and every repaired row, so functional data
// never meets a faulty cell and the model's copy of those words stays exact. With keep set the
// old rows stay avoided as well. A word that traffic may use again has lost its functional data.
function automatic void soak_avoid(bit keep = 1'b0);
  /*verilator no_inline_task*/
  for (int m = 0; m < NUM_MEMS; m++) begin
    int rows[$];
    bit old[int];
    old = traffic[m].avoid;
    if (!keep) traffic[m].avoid.delete();
    for (int i = 0; i < soak_fault_words[m].size(); i++)
      rows.push_back(soak_fault_words[m][i] >> mem_col_bits(m));
    if (repair[m].row0_en) rows.push_back(repair[m].row0);
    if (repair[m].row1_en) rows.push_back(repair[m].row1);
    if (soak_fuse_repair[m].row0_en) rows.push_back(soak_fuse_repair[m].row0);
    if (soak_fuse_repair[m].row1_en) rows.push_back(soak_fuse_repair[m].row1);
    foreach (rows[i]) soak_avoid_row(m, rows[i]);
    foreach (old[addr]) if (!traffic[m].avoid.exists(addr)) scoreboards[m].known[addr] = '0;
  end
endfunction

function automatic void soak_avoid_row(int m, int row);
  /*verilator no_inline_task*/
  for (int col = 0; col < (1 << mem_col_bits(m)); col++)
    if (((row << mem_col_bits(m)) | col) < mem_words(m))
      traffic[m].avoid[(row << mem_col_bits(m)) | col] = 1'b1;
endfunction

function automatic bit soak_row_avoided(int m, int row);
  /*verilator no_inline_task*/
  return traffic[m].avoid.exists(row << mem_col_bits(m));
endfunction

// The words that faults reach take the macro's contents into the model, after a run that was cut
// short or before new faults act on them. A retention cell decays in the macro with time and in
// the model only at a pause, so in-field runs resynchronize too.
task automatic soak_resync();
  /*verilator no_inline_task*/
  wait_cycles(4);
  for (int m = 0; m < NUM_MEMS; m++)
    for (int i = 0; i < soak_fault_words[m].size(); i++) begin
      macro_command(m, MACRO_PEEK, soak_fault_words[m][i]);
      olm_poke(m, soak_fault_words[m][i], macro_data);
    end
endtask

//-------------------------------------------------------------------------------------------------
// Configuration

task automatic soak_configure(int group, int members, bit infield, bit ret_pause);
  /*verilator no_inline_task*/
  int bank;
  int words[$];
  int select;
  int max_ops;

  set_budget($urandom_range(4, 15));
  for (int m = 0; m < NUM_MEMS; m++) begin
    int other;
    other = $urandom_range(4, 15);
    set_mem_cfg(m, $urandom_range(1, 8), ((members >> m) & 1) ? group : other);
  end

  // at most soak_max_ops operations per index, fewer in-field on the large memory
  max_ops = (infield && NUM_MEMS == 1) ? 3 : soak_max_ops;
  bank = $urandom_range(1);
  soak_program(words, max_ops);
  load_program(bank, words);
  select = (infield || chance(0.7)) ? ALG_RAM0 + bank : ALG_ROM;
  if (select == ALG_ROM && max_ops < 10) select = ALG_RAM0 + bank;
  if (max_ops >= 4 && chance(0.1)) select = ALG_RETENTION;
  set_alg(select, $urandom_range(3), $urandom_range(1));
  set_ret_delay(ret_pause ? soak_hold : $urandom_range(16, 2000));
  soak_soft = chance(0.5);
  reg_write(ra("SOFT_REPAIR"), soak_soft);
  if (infield) begin
    reg_write(ra("MODE"), (group << MODE_INFIELD_GROUP_SHIFT) | ($urandom_range(1) ?
                          MODE_ROW_FAST : 0));
    infield_group_shadow = group;
  end else begin
    set_mode($urandom_range(1));
  end
  commit_idle();
  infield_group_active = infield_group_shadow;
endtask

//-------------------------------------------------------------------------------------------------
// Checks after a run

// A run cut short leaves each member with its predicted verdict, aborted or none. A controller
// reset leaves none.
task automatic soak_verdicts_after_cut(int members, int predicted[MAX_MEMS], bit none_only,
                                       string what);
  /*verilator no_inline_task*/
  bit [31:0] low;
  bit [31:0] high;
  reg_read(ra("VERDICT_LO"), low);
  reg_read(ra("VERDICT_HI"), high);
  for (int m = 0; m < NUM_MEMS; m++) begin
    int field;
    field = (m < 8) ? int'((low >> (4 * m)) & 4'hF) : int'((high >> (4 * (m - 8))) & 4'hF);
    if (!((members >> m) & 1) || none_only) begin
      if (((members >> m) & 1) && field != VERDICT_NONE)
        tb_fail($sformatf("%s: memory %0d verdict %0d, expected none", what, m, field));
      continue;
    end
    if (field != predicted[m] && field != VERDICT_ABORTED && field != VERDICT_NONE)
      tb_fail($sformatf("%s: memory %0d verdict %0d, model %0d, or aborted or none", what, m,
                        field, predicted[m]));
    expect_verdict[m] = field;
  end
endtask

// The FIFO entries popped before the cut are the first entries the model logs
function automatic void soak_check_log_prefix(string what);
  /*verilator no_inline_task*/
  foreach (popped_log[i]) begin
    if (i >= expect_log.size()) begin
      tb_fail($sformatf("%s: %0d fail log entries, model %0d", what, popped_log.size(),
                        expect_log.size()));
      return;
    end
    if (popped_log[i].mem != expect_log[i].mem || popped_log[i].addr != expect_log[i].addr ||
        popped_log[i].element != expect_log[i].element ||
        popped_log[i].step != expect_log[i].step || popped_log[i].mask != expect_log[i].mask ||
        (check_retention_marks && popped_log[i].retention != expect_log[i].retention)) begin
      tb_fail($sformatf("%s: fail log entry %0d is %s, model %s", what, i,
                        log_text(popped_log[i]), log_text(expect_log[i])));
      return;
    end
  end
endfunction

// BIRA: the verdict is the model's exhaustive one, a repairable memory shows an assignment that
// covers every fail in the model's map and the collar drives it, and an unrepairable one keeps
// its repair and raises the repair interrupt. With MISR the run analyses nothing, so the BIRA
// bits and the repair stay as they were.
task automatic soak_check_bira(int members, bit misr);
  /*verilator no_inline_task*/
  for (int m = 0; m < NUM_MEMS; m++) begin
    bit [31:0] status;
    bit [31:0] word0;
    bit [31:0] word1;
    tb_repair_t found;
    if (!((members >> m) & 1)) continue;
    model_repair(m);
    select_mem(m);
    reg_read(ra("MEM_STATUS"), status);
    if (misr) begin
      if (soak_bira_known[m] &&
          (status[11] != soak_bira_analysed[m] || status[12] != soak_bira_repairable[m]))
        tb_fail($sformatf("memory %0d: BIRA bits %0d%0d after a BIRA run with MISR, before %0d%0d",
                          m, status[11], status[12], soak_bira_analysed[m],
                          soak_bira_repairable[m]));
      check_repair_outputs(m, "after a BIRA run with MISR");
      check_repair_words(m);
      soak_runs["BIRA runs with MISR checked"]++;
      continue;
    end
    soak_bira_known[m] = 1'b1;
    soak_bira_analysed[m] = expect_verdict[m] != VERDICT_SKIPPED;
    soak_bira_repairable[m] = soak_bira_analysed[m] && olm_bira_exhaustive(m) == 1;
    if (expect_verdict[m] == VERDICT_SKIPPED) begin
      tb_check(!status[11] && !status[12],
               $sformatf("memory %0d: skipped in a BIRA run with BIRA bits %0d%0d", m,
                         status[11], status[12]));
      continue;
    end
    tb_check(status[11], $sformatf("memory %0d: not analysed after its BIRA run", m));
    if (status[12] != soak_bira_repairable[m])
      tb_fail($sformatf("memory %0d: repairable bit %0d, the model's search says %0d", m,
                        status[12], olm_bira_exhaustive(m)));
    if (!soak_bira_repairable[m]) begin
      soak_repair_irq = 1'b1;
      check_repair_outputs(m, "after an unrepairable BIRA result");
      continue;
    end
    reg_read(ra("REPAIR_W0"), word0);
    reg_read(ra("REPAIR_W1"), word1);
    found = decode_repair(word0, word1);
    tb_check(word1 == fuse_w1(found),
             $sformatf("memory %0d: REPAIR_W1 0x%08h does not match REPAIR_W0 0x%08h", m, word1,
                       word0));
    tb_check(olm_repair_covers(m, found.row0_en, found.row0, found.row1_en, found.row1,
                               found.io_en, found.io) == 1,
             $sformatf("memory %0d: BIRA repair %s leaves a fail of the model's map uncovered",
                       m, repair_text(found)));
    repair[m] = found;
    model_repair(m);
    check_repair_outputs(m, "after the BIRA load");
    soak_runs["BIRA repairs checked"]++;
  end
endtask

function automatic tb_repair_t soak_seen_repair(int m);
  /*verilator no_inline_task*/
  tb_repair_t seen;
  seen.row0_en = func_vifs[m].cb.rep_row_en[0];
  seen.row0 = func_vifs[m].cb.rep_row0;
  seen.row1_en = func_vifs[m].cb.rep_row_en[1];
  seen.row1 = func_vifs[m].cb.rep_row1;
  seen.io_en = func_vifs[m].cb.rep_io_en;
  seen.io = func_vifs[m].cb.rep_io;
  return seen;
endfunction

function automatic bit soak_same_repair(tb_repair_t a, tb_repair_t b);
  /*verilator no_inline_task*/
  return a.row0_en == b.row0_en && a.row1_en == b.row1_en && a.io_en == b.io_en &&
         (!a.row0_en || a.row0 == b.row0) && (!a.row1_en || a.row1 == b.row1) &&
         (!a.io_en || a.io == b.io);
endfunction

// After a cut BIRA run the collar drives its old repair or a covering new one, and after a cut
// BIRA run with MISR its old repair
task automatic soak_adopt_repair(int members, bit misr);
  /*verilator no_inline_task*/
  wait_cycles(2);
  for (int m = 0; m < NUM_MEMS; m++) begin
    tb_repair_t seen;
    if (!((members >> m) & 1)) continue;
    @(tb_cb);
    seen = soak_seen_repair(m);
    if (soak_same_repair(seen, repair[m])) continue;
    tb_check(!misr && olm_repair_covers(m, seen.row0_en, seen.row0, seen.row1_en, seen.row1,
                                        seen.io_en, seen.io) == 1,
             $sformatf("memory %0d: repair %s after a cut BIRA run is neither old nor covering",
                       m, repair_text(seen)));
    repair[m] = seen;
    model_repair(m);
  end
endtask

// After a cut in-field run with soft repair, the register holds the old repair with the first
// few of the model's soft repairs, in the model's order. mem_rst_ni has already restored the
// fuse repair.
task automatic soak_adopt_soft(int members);
  /*verilator no_inline_task*/
  wait_cycles(2);
  for (int m = 0; m < NUM_MEMS; m++) begin
    tb_repair_t seen;
    tb_repair_t step;
    bit found;
    if (!((members >> m) & 1)) continue;
    @(tb_cb);
    seen = soak_seen_repair(m);
    step = soak_old_repair[m];
    found = soak_same_repair(seen, step);
    foreach (soak_soft_rows[m][i]) begin
      if (found) break;
      if (soak_soft_entries[m][i] == 0) begin
        step.row0_en = 1'b1;
        step.row0 = soak_soft_rows[m][i];
      end else begin
        step.row1_en = 1'b1;
        step.row1 = soak_soft_rows[m][i];
      end
      found = soak_same_repair(seen, step);
    end
    tb_check(found, $sformatf("memory %0d: repair %s after a cut soft-repair run, from %s", m,
                              repair_text(seen), repair_text(soak_old_repair[m])));
    repair[m] = seen;
    model_repair(m);
  end
endtask

function automatic void soak_count_results(int members, bit logged);
  /*verilator no_inline_task*/
  for (int m = 0; m < NUM_MEMS; m++)
    if ((members >> m) & 1) soak_runs[$sformatf("verdict %0d", expect_verdict[m])]++;
  if (logged) soak_runs["fail log entries checked"] += popped_log.size();
endfunction

task automatic soak_check_repair_irq(string what);
  /*verilator no_inline_task*/
  bit [31:0] irq_status;
  reg_read(ra("IRQ_STATUS"), irq_status);
  tb_check(irq_status[2] == soak_repair_irq && tb_cb.irq_repair === irq_status[2],
           $sformatf("%s: repair interrupt %0d, expected %0d", what, irq_status[2],
                     soak_repair_irq));
endtask

//-------------------------------------------------------------------------------------------------
// Resets

// The collars reload the fuse repair, so the model and mirror go back to it
task automatic soak_mem_rst();
  pulse_mem_rst($urandom_range(1, 20));
  wait_all_ready(mem_rst_release_cycle);
  for (int m = 0; m < NUM_MEMS; m++) begin
    repair[m] = soak_fuse_repair[m];
    model_repair(m);
    soak_bira_known[m] = 1'b0;
  end
  wait_check_enable(1'b1);
  // The ready watcher of the reset takes func_ready_o low as a failure until it has seen 64
  // quiet cycles, and a repair window may take it low for a cycle.
  wait_cycles(70);
endtask

task automatic soak_rst();
  /*verilator no_inline_task*/
  pulse_rst($urandom_range(1, 20));
  infield_group_shadow = 0;
  infield_group_active = 0;
  for (int m = 0; m < NUM_MEMS; m++) soak_bira_known[m] = 1'b0;
  wait_cycles(RESYNC_CYCLES + 40);
  reg_write(ra("IRQ_ENABLE"), IRQ_DONE | IRQ_FAIL | IRQ_REPAIR);
  clear_irq();
endtask

// Dirty or claimed members go back to service
task automatic soak_release(int members);
  /*verilator no_inline_task*/
  reg_write(ra("RELEASE"), members);
  for (int m = 0; m < NUM_MEMS; m++) begin
    if (!((members >> m) & 1)) continue;
    expect_state[m] = STATE_SERVICE;
    scoreboards[m].release_words(apb.last_cycle);
  end
endtask

//-------------------------------------------------------------------------------------------------
// Software repair of a memory in service

// A memory in service for a software repair during the coming run: outside the group offline,
// any memory in-field
function automatic int soak_swrep_pick(int group, bit infield);
  /*verilator no_inline_task*/
  int candidates[$];
  for (int m = 0; m < NUM_MEMS; m++)
    if (infield || active_cfg.group[m] != group) candidates.push_back(m);
  if (candidates.size() == 0) return -1;
  candidates.shuffle();
  return candidates[0];
endfunction

// One SW_REPAIR request for memory m, with the outcome taken from the model. Requests that the
// specification refuses at the write are drawn too: another target than any free row, a row past
// the memory's rows, and a memory heavier than the budget. A walked memory is one whose in-field
// walk runs now or later in the run. Its request must not change the walk's compares, so it names
// a row without faults, into a spare without faults, and only on a walk without soft repairs,
// because a soft repair and the request race for the free entry.
task automatic soak_sw_repair(int m, bit walked, bit infield);
  /*verilator no_inline_task*/
  int rows;
  int kind;
  int target;
  int row;
  int entry;
  bit refused_at_write;

  rows = mem_words(m) >> mem_col_bits(m);
  kind = $urandom_range(9);
  if (walked && soak_soft_rows[m].size() > 0) kind = kind % 2;
  target = SWREP_ROW_ANY;
  row = $urandom_range(rows - 1);
  case (kind)
    0: begin
      target = $urandom_range(SWREP_IO);
      row = (target == SWREP_IO) ? $urandom_range(mem_width(m) - 1) : $urandom_range(rows - 1);
    end
    1: row = $urandom_range(rows, 12'hFFF);
    2, 3: begin
      int named[$];
      if (repair[m].row0_en) named.push_back(repair[m].row0);
      if (repair[m].row1_en) named.push_back(repair[m].row1);
      for (int i = 0; i < soak_fault_words[m].size(); i++)
        named.push_back(soak_fault_words[m][i] >> mem_col_bits(m));
      named.shuffle();
      if (named.size() > 0 && !walked) row = named[0];
    end
    default: ;
  endcase
  if (walked && kind >= 2)
    while (soak_row_avoided(m, row) || soak_fault_row(m, row)) row = $urandom_range(rows - 1);

  refused_at_write = target != SWREP_ROW_ANY || row >= rows ||
                     active_cfg.weight[m] > active_cfg.budget;
  entry = -3;
  if (!refused_at_write) begin
    model_repair(m);
    if (walked && !repair[m].row0_en && soak_spare_fault[m][0]) refused_at_write = 1'b1;
    else if (walked && repair[m].row0_en && !repair[m].row1_en && soak_spare_fault[m][1])
      refused_at_write = 1'b1;
    if (refused_at_write) begin
      target = SWREP_ROW0;
      row = $urandom_range(rows - 1);
    end else begin
      entry = olm_sw_repair_free(m, row);
      // Traffic leaves a row that moves during an in-field run or onto a faulty spare, after
      // any request already held for it has gone through
      if (entry >= 0 && (infield || soak_spare_fault[m][entry]) && !soak_row_avoided(m, row))
      begin
        soak_avoid_row(m, row);
        wait_cycles(8);
      end
    end
  end

  soak_swrep_mem = m;
  soak_swrep_taken = !refused_at_write;
  soak_swrep_code = (entry >= 0) ? SWREP_DONE : SWREP_REFUSED;
  if (entry == -1) soak_repair_irq = 1'b1;
  soak_swrep_what = $sformatf("memory %0d: software repair target %0d row 0x%0h (model %0d)", m,
                              target, row, entry);
  $display("round %0d: %s at cycle %0d", soak_round, soak_swrep_what, cycle_now());
  sw_repair(m, target, chance(0.8), row);
  if (refused_at_write) begin
    expect_swrep_status(SWREP_REFUSED, {soak_swrep_what, ", refused at the write"});
    soak_runs["software repairs refused at the write"]++;
  end else if (chance(0.3)) begin
    sw_repair($urandom_range(NUM_MEMS - 1), SWREP_ROW_ANY, 1'b1, $urandom_range(rows - 1),
              1'b1);
    soak_runs["SW_REPAIR writes while busy"]++;
  end
endtask

function automatic bit soak_fault_row(int m, int row);
  /*verilator no_inline_task*/
  for (int i = 0; i < soak_fault_words[m].size(); i++)
    if ((soak_fault_words[m][i] >> mem_col_bits(m)) == row) return 1'b1;
  return 1'b0;
endfunction

// The request's outcome, and the register as the model holds it
task automatic soak_sw_repair_finish();
  /*verilator no_inline_task*/
  int m;
  if (soak_swrep_mem < 0) return;
  m = soak_swrep_mem;
  soak_swrep_mem = -1;
  wait_swrep_settled();
  expect_swrep_status(soak_swrep_code, soak_swrep_what);
  load_model_repair(m);
  check_repair_outputs(m, soak_swrep_what);
  // The image may still be filling after rst_ni until a run or a taken request starts
  if (soak_swrep_taken) check_repair_words(m);
  soak_runs[(soak_swrep_code == SWREP_DONE) ? "software repairs done" :
            "software repairs refused"]++;
endtask

//-------------------------------------------------------------------------------------------------
// Runs

// Weights and groups of memories outside the run change under a power commit, which applies at
// the next element boundary and touches no member. The memory of a software repair keeps its
// weight, which decides whether the repair is refused.
task automatic soak_power_commit(int group, int members, int keep);
  /*verilator no_inline_task*/
  for (int m = 0; m < NUM_MEMS; m++) begin
    int other;
    if (((members >> m) & 1) || m == keep) continue;
    other = $urandom_range(4, 15);
    if (other == group) other = 0;
    if (chance(0.5)) set_mem_cfg(m, $urandom_range(1, 8), other);
  end
  reg_write(ra("CMD"), CMD_COMMIT);
  active_cfg = shadow_cfg;
endtask

// A start may wait behind the resynchronization after rst_ni, and a request still pending
// survives mem_rst_ni and runs after the boot load, so cuts come once the run is active and no
// longer pending (STATUS bit 4 production, bit 5 in-field)
task automatic soak_wait_active(int pending_bit);
  /*verilator no_inline_task*/
  bit [31:0] status;
  longint deadline;
  deadline = cycle_now() + 4000;
  do begin
    reg_read(ra("STATUS"), status);
    if ((status & STATUS_RUN_ACTIVE) && !status[pending_bit]) return;
  end while (irq_done_rise < 0 && cycle_now() < deadline);
  tb_check(irq_done_rise >= 0, "the run did not become active within 4000 cycles of its start");
endtask

// Waits while the run goes on, popping the fail FIFO when logging is on
task automatic soak_wait(longint cycles, bit logging);
  /*verilator no_inline_task*/
  longint deadline;
  deadline = cycle_now() + cycles;
  while (cycle_now() < deadline && irq_done_rise < 0) begin
    bit valid;
    if (logging) pop_one(valid);
    else wait_cycles(8);
  end
endtask

task automatic soak_offline(int cut);
  int group;
  int members;
  int opts;
  int predicted[MAX_MEMS];
  int swrep;
  bit ret_pause;
  longint cut_at;
  string what;

  group = $urandom_range(1, 3);
  members = soak_pick($urandom_range(1, NUM_MEMS == 1 ? 1 : 4), 1'b0);
  ret_pause = 1'b0;
  opts = 0;
  if (chance(0.4)) opts |= CMD_BIRA;
  // A random program can fail on most reads, and with fail logging the full FIFO then stretches
  // the gap between a write and a read past the hold time, so retention cells skip logging.
  if (chance(0.4)) opts |= CMD_LOG;
  for (int m = 0; m < NUM_MEMS; m++)
    if (((members >> m) & 1) && soak_has_retention[m]) opts &= ~CMD_LOG;
  if (chance(0.3)) begin
    opts |= CMD_RETENTION;
    for (int m = 0; m < NUM_MEMS; m++)
      if (((members >> m) & 1) && soak_has_retention[m]) ret_pause = chance(0.5);
  end
  if (chance(0.25)) begin
    opts |= CMD_MISR;
    if (chance(0.5)) opts |= CMD_MISR_CHECK;
  end
  soak_configure(group, members, 1'b0, ret_pause);
  if (opts & CMD_MISR)
    for (int m = 0; m < NUM_MEMS; m++)
      if ((members >> m) & 1) set_misr_exp(m, chance(0.5) ? 0 : random_word(mem_width(m)));

  what = $sformatf("round %0d: offline run of group %0d (memories 0x%0h, options 0x%0h, ALG %0d)",
                   soak_round, group, members, opts, active_cfg.alg);
  $display("%s, cut %0d", what, cut);
  soak_runs[$sformatf("offline cut %0d", cut)]++;
  if ((opts & CMD_MISR) && (opts & CMD_BIRA)) soak_runs["MISR with BIRA"]++;
  if ((opts & CMD_MISR) && (opts & CMD_LOG)) soak_runs["MISR with fail logging"]++;
  predict_prod(group, opts);
  foreach (predicted[m]) predicted[m] = expect_verdict[m];
  popped_log.delete();
  clear_irq();
  soak_repair_irq = 1'b0;
  start_prod(group, opts);
  $display("started at cycle %0d", last_cmd_cycle);

  if (cut == SOAK_NONE) begin
    swrep = chance(0.4) ? soak_swrep_pick(group, 1'b0) : -1;
    if (swrep >= 0) begin
      soak_wait($urandom_range(20, run_budget_cycles / 2), (opts & CMD_LOG) != 0);
      soak_sw_repair(swrep, 1'b0, 1'b0);
    end
    if (chance(0.3)) begin
      soak_wait($urandom_range(20, batch_words(members) / 2), (opts & CMD_LOG) != 0);
      soak_power_commit(group, members, swrep);
    end
    if (opts & CMD_LOG)
      wait_done_popping(run_budget_cycles + 40 * expect_log.size(), $urandom_range(0, 20));
    else wait_done(run_budget_cycles);
    for (int m = 0; m < NUM_MEMS; m++)
      if (in_run[m] && expect_state[m] == STATE_DIRTY)
        scoreboards[m].expect_refused_reads = 1'b1;
    // The specification clears the signature at the run start but leaves open whether a member
    // skipped for its weight takes part, so signatures are checked for tested members only.
    check_run(opts & ~CMD_MISR);
    if (opts & CMD_MISR)
      for (int m = 0; m < NUM_MEMS; m++)
        if (in_run[m] && expect_verdict[m] != VERDICT_SKIPPED) check_mem_view(m, 1'b1, 1'b1);
    soak_sw_repair_finish();
    if (opts & CMD_BIRA) soak_check_bira(members, (opts & CMD_MISR) != 0);
    soak_check_repair_irq(what);
    soak_count_results(members, (opts & CMD_LOG) != 0);
    soak_release(members);
    return;
  end

  soak_wait_active(4);
  cut_at = cycle_now() + $urandom_range(20, run_budget_cycles / 3);
  soak_wait(cut_at - cycle_now(), (opts & CMD_LOG) != 0);
  case (cut)
    SOAK_ABORT: begin
      reg_write(ra("CMD"), CMD_ABORT);
      if (opts & CMD_LOG) wait_done_popping(run_budget_cycles, 2);
      else wait_done(run_budget_cycles);
      soak_verdicts_after_cut(members, predicted, 1'b0, {what, ", aborted"});
      soak_check_log_prefix({what, ", aborted"});
    end
    SOAK_RST: begin
      soak_rst();
      soak_verdicts_after_cut(members, predicted, 1'b1, {what, ", rst_ni"});
    end
    default: begin
      soak_mem_rst();
      if (irq_done_rise < 0) wait_done(4000);
      soak_verdicts_after_cut(members, predicted, 1'b0, {what, ", mem_rst_ni"});
      // What the cut run left in the FIFO is popped and checked here, before the next logging
      // start empties it
      if (opts & CMD_LOG) begin
        bit valid;
        do pop_one(valid); while (valid);
      end
      soak_check_log_prefix({what, ", mem_rst_ni"});
    end
  endcase
  if (opts & CMD_BIRA)
    for (int m = 0; m < NUM_MEMS; m++) if ((members >> m) & 1) soak_bira_known[m] = 1'b0;
  if (cut != SOAK_MEM_RST && (opts & CMD_BIRA)) soak_adopt_repair(members, (opts & CMD_MISR) != 0);
  for (int m = 0; m < NUM_MEMS; m++) if ((members >> m) & 1) model_repair(m);
  soak_release(members);
  soak_resync();
endtask

// Every member through the model's soft-repair walk, as SOFT_REPAIR stands. The mirror takes the
// register the model ends with.
function automatic void soak_predict_infield();
  /*verilator no_inline_task*/
  expect_first_valid = 1'b0;
  expect_first_mem = 0;
  expect_any_fail = 1'b0;
  run_budget_cycles = 2000;
  for (int m = 0; m < NUM_MEMS; m++) begin
    tb_result_t result;
    in_run[m] = active_cfg.group[m] == infield_group_active;
    soak_soft_rows[m].delete();
    soak_soft_entries[m].delete();
    soak_soft_status[m] = 0;
    if (!in_run[m]) continue;
    expect_result[m] = '{default: 0};
    soak_old_repair[m] = repair[m];
    if (active_cfg.weight[m] > active_cfg.budget) begin
      expect_verdict[m] = VERDICT_SKIPPED;
      continue;
    end
    model_repair(m);
    if (olm_run_infield_soft(m, active_cfg.alg, active_cfg.background, active_cfg.either_down,
                             soak_soft) < 0)
      tb_fail($sformatf("model refused the in-field run of memory %0d", m));
    result.verdict = olm_verdict(m);
    result.ff_valid = olm_ff_valid(m) != 0;
    result.ff_addr = olm_ff_addr(m);
    result.ff_element = olm_ff_element(m);
    result.ff_step = olm_ff_step(m);
    result.ff_retention = olm_ff_retention(m) == 1;
    result.ff_expected = olm_ff_expected(m);
    result.ff_actual = olm_ff_actual(m);
    expect_result[m] = result;
    expect_verdict[m] = result.verdict;
    soak_soft_status[m] = olm_soft_status(m);
    for (int i = 0; i < olm_soft_count(m); i++) begin
      soak_soft_rows[m].push_back(olm_soft_row(m, i));
      soak_soft_entries[m].push_back(olm_soft_entry(m, i));
      $display("model: memory %0d row 0x%0h takes spare entry %0d", m, olm_soft_row(m, i),
               olm_soft_entry(m, i));
    end
    if (soak_soft_status[m] & MEMST_SOFT_EXHAUSTED) soak_repair_irq = 1'b1;
    load_model_repair(m);
    if (result.verdict == VERDICT_FAIL) begin
      expect_any_fail = 1'b1;
      if (!expect_first_valid) begin
        expect_first_valid = 1'b1;
        expect_first_mem = m;
      end
    end
    run_budget_cycles += 100 * mem_words(m) + 2000 + 2000 * olm_soft_reruns(m);
  end
endfunction

task automatic soak_check_soft(int members, string what);
  /*verilator no_inline_task*/
  for (int m = 0; m < NUM_MEMS; m++) begin
    if (!((members >> m) & 1)) continue;
    select_mem(m);
    reg_expect(ra("MEM_STATUS"), soak_soft_status[m],
               MEMST_SOFT_REPAIRED | MEMST_SOFT_EXHAUSTED,
               $sformatf("%s: soft-repair bits of memory %0d", what, m));
    check_repair_outputs(m, what);
    check_repair_words(m);
    if (soak_soft_rows[m].size() > 0) soak_runs["soft repairs checked"] += soak_soft_rows[m].size();
  end
endtask

function automatic void soak_count_infield_faults(int members);
  /*verilator no_inline_task*/
  for (int m = 0; m < NUM_MEMS; m++) begin
    bit seen[string];
    if (!((members >> m) & 1)) continue;
    foreach (soak_fault_kinds[m][i]) seen[soak_fault_kinds[m][i]] = 1'b1;
    foreach (seen[kind]) soak_runs[{"in-field walks with ", kind, " faults"}]++;
  end
endfunction

task automatic soak_infield(int cut);
  int group;
  int members;
  int predicted[MAX_MEMS];
  int swrep;
  string what;

  group = $urandom_range(1, 3);
  members = soak_pick($urandom_range(1, 2), 1'b1);
  if (members == 0) begin
    soak_offline(cut);
    return;
  end
  soak_configure(group, members, 1'b1, 1'b0);
  what = $sformatf("round %0d: in-field run of group %0d (memories 0x%0h, ALG %0d, soft %0d)",
                   soak_round, group, members, active_cfg.alg, soak_soft);
  $display("%s, cut %0d", what, cut);
  soak_runs[$sformatf("in-field cut %0d", cut)]++;
  if (soak_soft) soak_runs["in-field with soft repair"]++;
  soak_count_infield_faults(members);

  clear_irq();
  soak_repair_irq = 1'b0;
  soak_predict_infield();
  foreach (predicted[m]) predicted[m] = expect_verdict[m];

  // Traffic leaves the rows that the walk's soft repairs will move, as it leaves the faulty
  // ones. A random program can fail on rows without faults, and a spare may hold a faulty cell.
  for (int m = 0; m < NUM_MEMS; m++)
    foreach (soak_soft_rows[m][i]) soak_avoid_row(m, soak_soft_rows[m][i]);
  wait_cycles(8);
  start_infield();

  if (cut == SOAK_NONE) begin
    swrep = chance(0.4) ? soak_swrep_pick(group, 1'b1) : -1;
    if (swrep >= 0) begin
      soak_wait($urandom_range(50, run_budget_cycles / 3), 1'b0);
      soak_sw_repair(swrep, (members >> swrep) & 1, 1'b1);
      run_budget_cycles += 5000;
    end
    wait_done(run_budget_cycles);
    check_run(0);
    soak_sw_repair_finish();
    soak_check_soft(members, what);
    soak_check_repair_irq(what);
    soak_count_results(members, 1'b0);
    soak_resync();
    return;
  end

  soak_wait_active(5);
  wait_cycles($urandom_range(50, run_budget_cycles / 4));
  case (cut)
    SOAK_ABORT: begin
      reg_write(ra("CMD"), CMD_ABORT);
      wait_done(run_budget_cycles);
      soak_verdicts_after_cut(members, predicted, 1'b0, {what, ", aborted"});
    end
    SOAK_RST: begin
      soak_rst();
      soak_verdicts_after_cut(members, predicted, 1'b1, {what, ", rst_ni"});
    end
    default: begin
      soak_mem_rst();
      if (irq_done_rise < 0) wait_done(4000);
      soak_verdicts_after_cut(members, predicted, 1'b0, {what, ", mem_rst_ni"});
    end
  endcase
  if (cut != SOAK_MEM_RST) soak_adopt_soft(members);
  soak_resync();
endtask

// Software repair with no run active
task automatic soak_idle_sw_repair();
  /*verilator no_inline_task*/
  clear_irq();
  soak_repair_irq = 1'b0;
  soak_sw_repair($urandom_range(NUM_MEMS - 1), 1'b0, 1'b0);
  soak_sw_repair_finish();
  soak_check_repair_irq($sformatf("round %0d: software repair with no run", soak_round));
endtask

//-------------------------------------------------------------------------------------------------
// The test

task automatic test_soak();
  int rounds;

  // the longest gap between a write and a read of one cell outside a retention pause stays below
  // the hold time, so retention cells decay only in a pause of soak_hold cycles
  soak_max_ops = (NUM_MEMS == 1) ? 6 : 10;
  soak_hold = soak_max_ops * 2 * mem_words(NUM_MEMS == 1 ? 0 : 12) + 12_000;
  rounds = (NUM_MEMS == 1) ? 10 : 8;
  watchdog_limit = 3_000_000;
  check_retention_marks = 1'b1;

  for (int m = 0; m < NUM_MEMS; m++) begin
    soak_fuse_repair[m] = chance(0.3) ? random_repair(m, 1'b1, chance(0.5)) : '{default: 0};
    set_fuse_record(m, soak_fuse_repair[m]);
    if (soak_fuse_repair[m].row0_en)
      $display("memory %0d: fuse repair %s", m, repair_text(soak_fuse_repair[m]));
  end
  bring_up();
  for (int m = 0; m < NUM_MEMS; m++) begin
    check_repair_outputs(m, "after power-up");
    set_traffic(m, 0.1 + 0.4 * real'($urandom_range(100)) / 100.0);
  end
  wait_check_enable(1'b1);

  for (soak_round = 0; soak_round < rounds; soak_round++) begin
    int action;
    int cut;
    if (soak_round == 0 || chance(0.5)) begin
      soak_faults(scratch_file($sformatf("soak_%0d_%0d_%0d.faults", NUM_MEMS, test_seed,
                                             soak_round)));
      soak_resync();
    end
    if (chance(0.2)) soak_idle_sw_repair();
    action = $urandom_range(99);
    cut = (action % 10 < 5) ? SOAK_NONE : (action % 10 < 7) ? SOAK_ABORT :
          (action % 10 < 9) ? SOAK_RST : SOAK_MEM_RST;
    if (action < 60) soak_offline(cut);
    else if (action < 85) soak_infield(cut);
    else begin
      wait_cycles($urandom_range(100, 2000));
      $display("round %0d: %s alone in mid-traffic", soak_round,
               (cut == SOAK_MEM_RST) ? "mem_rst_ni" : "rst_ni");
      soak_runs[(cut == SOAK_MEM_RST) ? "mem_rst_ni alone" : "rst_ni alone"]++;
      if (cut == SOAK_MEM_RST) soak_mem_rst();
      else soak_rst();
    end
    soak_avoid();
  end

  foreach (soak_runs[kind]) $display("soak: %0d x %s", soak_runs[kind], kind);
  stop_traffic();
  check_traffic_seen(all_mems_mask());
endtask

//-------------------------------------------------------------------------------------------------
// Retention marks and the repair image

task automatic check_marks_in_log(bit expect_retention_fail);
  /*verilator no_inline_task*/
  int marked;
  int plain;
  marked = 0;
  plain = 0;
  foreach (popped_log[i]) begin
    if (popped_log[i].element != 1 && popped_log[i].element != 3) continue;
    if (popped_log[i].retention) marked++;
    else plain++;
  end
  $display("fail FIFO: %0d entries of elements 1 and 3 with the retention bit, %0d without",
           marked, plain);
  tb_check(marked > 0 == expect_retention_fail,
           $sformatf("%0d retention-pass entries of elements 1 and 3", marked));
endtask

// A RAM program whose elements 1 and 3 read, then the retention pass, on memory 0
task automatic test_retention_fail_marks();
  int elements[$];
  bit [31:0] info;
  check_retention_marks = 1'b1;
  bring_up();
  load_faults(case_path("retention_marks"));
  isolate(0);
  elements = '{uc_word(UC_ORDER_UP, '{OP_W0}, 1'b0), uc_word(UC_ORDER_UP, '{OP_R0, OP_W1}, 1'b0),
              uc_word(UC_ORDER_UP, '{OP_W0}, 1'b0), uc_word(UC_ORDER_DOWN, '{OP_R0, OP_W1}, 1'b0),
              uc_word(UC_ORDER_EITHER, '{OP_R1}, 1'b1)};
  load_program(0, elements);
  set_alg(ALG_RAM0);
  set_ret_delay(20_000);
  commit_idle();
  traffic_except(1, 0.2);

  // the selected algorithm fails first, in its element 1, without the mark
  run_prod(1, CMD_RETENTION | CMD_LOG, 2);
  tb_check(expect_result[0].ff_valid && expect_result[0].ff_element == 1 &&
           !expect_result[0].ff_retention,
           {"model predicts the first fail ", result_text(expect_result[0])});
  select_mem(0);
  reg_read(ra("FF_INFO"), info);
  tb_check(info[31] && info[19:16] == 1 && !info[22],
           $sformatf("FF_INFO 0x%08h after a fail in element 1 of the algorithm", info));
  check_marks_in_log(1'b1);
  release_mems(1);

  // the algorithm passes, so the first fail is the retention pass's element 1, with the mark
  load_program(0, '{uc_word(UC_ORDER_EITHER, '{OP_W0}, 1'b1)});
  commit_idle();
  run_prod(1, CMD_RETENTION | CMD_LOG, 2);
  tb_check(expect_result[0].ff_valid && expect_result[0].ff_element == 1 &&
           expect_result[0].ff_retention,
           {"model predicts the first fail ", result_text(expect_result[0])});
  reg_read(ra("FF_INFO"), info);
  tb_check(info[31] && info[19:16] == 1 && info[22],
           $sformatf("FF_INFO 0x%08h after a fail in element 1 of the retention pass", info));
  release_mems(1);

  // with the retention program selected the option adds no second pass, so the stuck-at cell
  // fails once, and the retention cells hold through the short pause
  set_alg(ALG_RETENTION);
  set_ret_delay(100);
  commit_idle();
  run_prod(1, CMD_RETENTION | CMD_LOG, 2);
  tb_check(expect_log.size() == 1 && expect_log[0].retention,
           $sformatf("model predicts %0d fail log entries for one retention pass",
                     expect_log.size()));
  release_mems(1);
  stop_traffic();
  if (NUM_MEMS > 1) check_traffic_seen(all_mems_mask() & ~1);
endtask

task automatic check_repair_images(string what);
  /*verilator no_inline_task*/
  for (int m = 0; m < NUM_MEMS; m++) begin
    select_mem(m);
    reg_expect(ra("REPAIR_W0"), fuse_w0(repair[m]), 32'hFFFF_FFFF,
               $sformatf("%s: REPAIR_W0 of memory %0d", what, m));
    reg_expect(ra("REPAIR_W1"), fuse_w1(repair[m]), 32'hFFFF_FFFF,
               $sformatf("%s: REPAIR_W1 of memory %0d", what, m));
    check_repair_outputs(m, what);
  end
endtask

// Fuse-loaded repair on every memory, rst_ni alone under traffic, and the image while and after
// an offline run of one small memory. The controller captures the chain during its
// resynchronization and the specification bounds that only by the start of the next run, so the
// image after the reset is read once the run is active.
task automatic test_repair_image_after_rst();
  int m;
  int elements[$];
  for (int k = 0; k < NUM_MEMS; k++)
    set_fuse_record(k, random_repair(k, 1'b1, $urandom_range(1)));
  bring_up();
  for (int k = 0; k < NUM_MEMS; k++) set_traffic(k, 0.3);
  wait_cycles(200);
  check_repair_images("after the boot load");

  pulse_rst($urandom_range(1, 20));
  reg_write(ra("IRQ_ENABLE"), IRQ_DONE | IRQ_FAIL | IRQ_REPAIR);
  m = small_mem();
  isolate(m);
  elements = '{uc_word(UC_ORDER_UP, '{OP_W1}, 1'b0), uc_word(UC_ORDER_DOWN, '{OP_R1}, 1'b1)};
  load_program(1, elements);
  set_alg(ALG_RAM1);
  commit_idle();
  predict_prod(1, 0);
  popped_log.delete();
  clear_irq();
  start_prod(1, 0);
  do begin
    bit [31:0] status;
    reg_read(ra("STATUS"), status);
    if (status & STATUS_RUN_ACTIVE) break;
  end while (cycle_now() < last_cmd_cycle + 4000);
  tb_check(irq_done_rise < 0 && cycle_now() < last_cmd_cycle + 4000,
           "the run did not become active within 4000 cycles of its start");
  $display("run active %0d cycles after the CMD access", cycle_now() - last_cmd_cycle);
  check_repair_images("after rst_ni alone, with the run active");
  wait_done(run_budget_cycles);
  scoreboards[m].expect_refused_reads = 1'b1;
  check_run(0);
  check_repair_images("after the offline run");
  release_mems(1 << m);
  stop_traffic();
  check_traffic_seen(all_mems_mask());
endtask

// Reads in every cycle while a BIRA run claims a memory whose fuse repair has the spare I/O on.
// The spare I/O column and the array cell of its bit hold different data, so a read that meets
// the repair bypass returns the array bit. The BIRA run clears the unneeded repair, so each round
// reloads it with mem_rst_ni.
task automatic test_bira_claim_reads();
  int m;
  tb_repair_t rep;
  m = small_mem();
  rep = '{default: 0};
  rep.io_en = 1'b1;
  rep.io = $urandom_range(mem_width(m) - 1);
  set_fuse_record(m, rep);
  bring_up();
  isolate(m);
  commit_idle();
  traffic_except(1 << m, 0.3);

  for (int round = 0; round < 4; round++) begin
    if (round > 0) begin
      soak_fuse_repair[m] = rep;
      soak_mem_rst();
    end
    for (int addr = 0; addr < mem_words(m); addr++) begin
      bit err;
      longint unsigned rdata;
      traffic[m].access(1'b1, addr, random_word(mem_width(m)), width_mask(mem_width(m)), err,
                        rdata);
    end
    set_traffic(m, 1.0, 0.0);
    wait_cycles($urandom_range(1, 8));
    isolate(m);
    commit_idle();
    run_prod(1, CMD_BIRA);
    set_traffic(m, 0.0);
    release_mems(1 << m);
  end
  stop_traffic();
  check_traffic_seen(all_mems_mask());
endtask

// A logging run leaves entries in the fail FIFO, by ending without pops, by an abort or by
// mem_rst_ni, and the next logging run of the memory without its faults must log nothing,
// because a logging start empties the FIFO
task automatic test_log_start_clears_fifo();
  int m;
  int file;
  string path;
  m = small_mem();
  soak_fuse_repair[m] = '{default: 0};
  bring_up();
  path = scratch_file($sformatf("log_start_clears_fifo_%0d_%0d.faults", NUM_MEMS, test_seed));
  file = $fopen(path, "w");
  if (file == 0) begin
    tb_fail($sformatf("cannot write the fault list %s", path));
    return;
  end
  for (int i = 0; i < 32; i++)
    $fdisplay(file, "%0d sa%0d 0x%0h.%0d", m, i % 2, 8 * i + 3, (3 * i) % mem_width(m));
  $fclose(file);
  isolate(m);
  set_alg(ALG_ROM, $urandom_range(3), $urandom_range(1));
  commit_idle();
  traffic_except(1 << m, 0.3);

  for (int round = 0; round < 6; round++) begin
    int wait_for;
    bit valid;
    string how;
    clear_faults();
    load_faults(path);
    predict_prod(1, CMD_LOG);
    popped_log.delete();
    clear_irq();
    start_prod(1, CMD_LOG);
    wait_for = $urandom_range(mem_words(m), 5 * mem_words(m));
    wait_cycles(wait_for);
    if (round >= 3) pop_one(valid);
    case (round % 3)
      0: begin
        how = "ended without draining the FIFO";
        while (irq_done_rise < 0) begin
          wait_cycles(mem_words(m));
          pop_one(valid);
        end
      end
      1: begin
        how = "aborted";
        reg_write(ra("CMD"), CMD_ABORT);
        wait_done(4000);
      end
      default: begin
        how = "cut by mem_rst_ni";
        soak_mem_rst();
        if (irq_done_rise < 0) wait_done(4000);
      end
    endcase
    $display("round %0d: run %s at cycle %0d, %0d cycles after the start, %0d entries popped",
             round, how, cycle_now(), wait_for, popped_log.size());
    soak_check_log_prefix($sformatf("round %0d, %s", round, how));
    release_mems(1 << m);

    clear_faults();
    predict_prod(1, CMD_LOG);
    tb_check(expect_verdict[m] == VERDICT_PASS && expect_log.size() == 0,
             "model predicts fails on the memory without faults");
    popped_log.delete();
    clear_irq();
    start_prod(1, CMD_LOG);
    pop_one(valid);
    begin
      bit [31:0] status;
      reg_read(ra("STATUS"), status);
      $display("round %0d: start at cycle %0d, first pop valid %0d, STATUS 0x%08h at cycle %0d",
               round, last_cmd_cycle, valid, status, cycle_now());
    end
    wait_done_popping(run_budget_cycles, $urandom_range(0, 4));
    scoreboards[m].expect_refused_reads = 1'b1;
    check_run(CMD_LOG);
    release_mems(1 << m);
  end
  stop_traffic();
  check_traffic_seen(all_mems_mask() & ~(1 << m));
endtask

// Two memories of one batch fail on the same operation, the first of the run. The memory with
// the lower index has more request stages, so its compare comes back later, and it must still be
// the first failing memory.
task automatic test_first_fail_tie_pairs();
  int pairs[3][2] = '{'{0, 1}, '{3, 10}, '{12, 14}};
  if (NUM_MEMS < 16) begin
    tb_fail("first_fail_tie_pairs needs the sixteen-memory build");
    return;
  end
  bring_up();
  load_program(0, '{uc_word(UC_ORDER_UP, '{OP_W0}, 1'b0), uc_word(UC_ORDER_UP, '{OP_R1}, 1'b1)});
  set_alg(ALG_RAM0, $urandom_range(3), $urandom_range(1));
  traffic_except(0, 0.3);
  foreach (pairs[i]) begin
    int mask;
    mask = (1 << pairs[i][0]) | (1 << pairs[i][1]);
    for (int m = 0; m < NUM_MEMS; m++) set_mem_cfg(m, 1, ((mask >> m) & 1) ? 1 : 0);
    commit_idle();
    run_prod(1, 0);
    tb_check(expect_first_valid && expect_first_mem == pairs[i][0],
             $sformatf("model gives first failing memory %0d for memories %0d and %0d",
                       expect_first_mem, pairs[i][0], pairs[i][1]));
    release_mems(mask);
  end
  stop_traffic();
  check_traffic_seen(all_mems_mask());
endtask

task automatic run_soak_test(string name);
  case (name)
    "soak": test_soak();
    "log_start_clears_fifo": test_log_start_clears_fifo();
    "first_fail_tie_pairs": test_first_fail_tie_pairs();
    "retention_fail_marks": test_retention_fail_marks();
    "repair_image_after_rst": test_repair_image_after_rst();
    "bira_claim_reads": test_bira_claim_reads();
    default: tb_fail($sformatf("no test named %s", name));
  endcase
endtask
