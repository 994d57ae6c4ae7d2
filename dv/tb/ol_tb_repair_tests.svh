// Soft repair, software repair in service and the window corner cases, included in tb

import "DPI-C" function int olm_run_infield_soft(input int mem, input int alg,
                                                 input int background, input int either_down,
                                                 input int enable);
import "DPI-C" function int olm_soft_status(input int mem);
import "DPI-C" function int olm_soft_count(input int mem);
import "DPI-C" function int olm_soft_row(input int mem, input int i);
import "DPI-C" function int olm_soft_entry(input int mem, input int i);
import "DPI-C" function int olm_soft_reruns(input int mem);
import "DPI-C" function int olm_repair_word(input int mem, input int index);
import "DPI-C" function int olm_sw_repair_free(input int mem, input int row);
import "DPI-C" function int olm_fault_word(input int mem, input int addr);
import "DPI-C" function void olm_set_infield_log(input int enable);
import "DPI-C" function int olm_live_begin(input int mem);
import "DPI-C" function int olm_live_walk(input int mem, input int alg, input int background,
                                          input int either_down, input int soft_enable);
import "DPI-C" function int olm_live_test_op(input int mem, input int addr, input int we,
                                             input longint data, input longint mask);
import "DPI-C" function void olm_live_write(input int mem, input int addr, input longint data,
                                           input longint bmask);
import "DPI-C" function longint olm_live_read(input int mem, input int addr);
import "DPI-C" function void olm_live_cut(input int mem);
import "DPI-C" function void olm_live_drop(input int mem);
import "DPI-C" function int olm_live_sw_repair(input int mem, input int row);
import "DPI-C" function int olm_live_sw_result(input int mem);
import "DPI-C" function int olm_live_walk_end(input int mem);
import "DPI-C" function int olm_live_end(input int mem);

localparam int MEMST_SOFT_REPAIRED = 1 << 14;
localparam int MEMST_SOFT_EXHAUSTED = 1 << 15;

// Functional reads of watched memories are checked against the reference model. A word whose
// predicted value changes across a run (it sits on a fault and a repair moves it) may read its
// old value until its new one has been seen once.
bit model_watched[MAX_MEMS];
longint unsigned known_bits[MAX_MEMS][];
bit no_write[MAX_MEMS][];
bit moving[MAX_MEMS][];
longint unsigned old_value[MAX_MEMS][];
bit moved[MAX_MEMS][];
longint model_reads[MAX_MEMS];
longint test_op_addrs[MAX_MEMS][$];
bit test_op_write[MAX_MEMS][$];
longint unsigned test_op_data[MAX_MEMS][$];
bit rule_hold[MAX_MEMS];
bit rule_stop[MAX_MEMS];
bit soft_enable;
int write_meets[MAX_MEMS];
longint last_test_write[MAX_MEMS][int];
longint last_func_write[MAX_MEMS][int];
int expect_soft[MAX_MEMS];
int expect_reruns[MAX_MEMS];

// Tests named *_writes follow their memory operation by operation in the model, so random
// writes also reach faulty words and rows that a repair moves
bit live_writes;
bit live[MAX_MEMS];
int live_focus[MAX_MEMS][$];
longint live_write_cycles[MAX_MEMS][$];
int live_write_addrs[MAX_MEMS][$];
longint live_write_presented[MAX_MEMS][$];

// From a collar reset until live_resync, test operations of a followed memory do not reach the
// model, because those still in flight are dropped by the collar at an undefined point
bit live_quiet[MAX_MEMS];

// The repair that a followed memory's collar reloads after its reset
tb_repair_t live_fuse[MAX_MEMS];

//-------------------------------------------------------------------------------------------------
// Functional checks through the model

function automatic void model_func_write(int m, int addr, longint unsigned data,
                                         longint unsigned mask);
  /*verilator no_inline_task*/
  mask &= width_mask(mem_width(m));
  if (live[m]) olm_live_write(m, addr, data, mask);
  else olm_write(m, addr, data, mask);
  known_bits[m][addr] |= mask;
  if (moving[m][addr]) begin
    tb_fail($sformatf("memory %0d: functional write to 0x%0h while a repair may move it", m,
                      addr));
    moving[m][addr] = 1'b0;
  end
endfunction

function automatic void model_func_read(int m, int addr, longint unsigned data);
  /*verilator no_inline_task*/
  longint unsigned expected;
  longint unsigned care;
  expected = live[m] ? olm_live_read(m, addr) : olm_read(m, addr);
  care = known_bits[m][addr];
  model_reads[m]++;
  if (data & ~width_mask(mem_width(m)))
    tb_fail($sformatf("memory %0d: read data 0x%0h has bits above the width", m, data));
  if (moving[m][addr] && !moved[m][addr]) begin
    if (((data ^ expected) & care) == 0) moved[m][addr] = 1'b1;
    else expected = old_value[m][addr];
  end
  if (((data ^ expected) & care) != 0)
    tb_fail($sformatf("memory %0d: read of 0x%0h gave 0x%0h, model 0x%0h (bits 0x%0h)", m, addr,
                      data, expected, care));
endfunction

task automatic model_watch(int m);
  /*verilator no_inline_task*/
  virtual ol_func_if vif;
  bit prev_transfer;
  bit prev_we;
  int prev_addr;
  longint unsigned prev_wdata;
  longint unsigned prev_bmask;
  bit prev_men;
  bit prev_wen;
  int prev_mem_addr;
  longint unsigned prev_din;
  longint unsigned prev_bm;
  int held;
  int prev_held;
  vif = func_vifs[m];
  monitors[m].check_data = 1'b0;
  prev_transfer = 1'b0;
  prev_men = 1'b0;
  held = 0;
  forever begin
    @(vif.mon);
    if (!vif.rst_n) begin
      // The last operation before the fall has reached the macro, so the model takes it
      // before the window is dropped.
      if (live[m] && !live_quiet[m]) begin
        if (prev_men && !(prev_transfer && prev_mem_addr == prev_addr) &&
            olm_live_test_op(m, prev_mem_addr, prev_wen, prev_din, prev_bm) < 0)
          tb_fail($sformatf("memory %0d: test %s of 0x%0h is not the one the model expects", m,
                            prev_wen ? "write" : "read", prev_mem_addr));
        olm_live_drop(m);
        repair[m] = live_fuse[m];
        model_repair(m);
        live_quiet[m] = 1'b1;
      end
      prev_transfer = 1'b0;
      prev_men = 1'b0;
      held = 0;
      for (int a = 0; a < known_bits[m].size(); a++) known_bits[m][a] = '0;
      continue;
    end

    if (prev_transfer) begin
      if (vif.mon.err) infield_refused[m]++;
      else if (prev_we) begin
        model_func_write(m, prev_addr, prev_wdata, prev_bmask);
        last_func_write[m][prev_addr] = cycle_now() - 1;
        if (live[m]) begin
          live_write_cycles[m].push_back(cycle_now() - 1);
          live_write_addrs[m].push_back(prev_addr);
          live_write_presented[m].push_back(cycle_now() - 1 - prev_held);
        end
        if (last_test_write[m].exists(prev_addr) &&
            cycle_now() - 1 - last_test_write[m][prev_addr] <= 1)
          write_meets[m]++;
      end else model_func_read(m, prev_addr, vif.mon.rdata);
    end
    if (prev_men && !(prev_transfer && !vif.mon.err && prev_mem_addr == prev_addr)) begin
      infield_test_cycles[m].push_back(cycle_now() - 1);
      test_op_addrs[m].push_back(prev_mem_addr);
      test_op_write[m].push_back(prev_wen);
      test_op_data[m].push_back(prev_din & width_mask(mem_width(m)));
      if (live[m] && !live_quiet[m] &&
          olm_live_test_op(m, prev_mem_addr, prev_wen, prev_din, prev_bm) < 0)
        tb_fail($sformatf("memory %0d: test %s of 0x%0h is not the one the model expects", m,
                          prev_wen ? "write" : "read", prev_mem_addr));
      // With the solid background an element writes all zeros or all ones, so any other data is
      // a restore
      if (prev_wen && (prev_din & width_mask(mem_width(m))) != 0 &&
          (prev_din & width_mask(mem_width(m))) != width_mask(mem_width(m))) begin
        last_test_write[m][prev_mem_addr] = cycle_now() - 1;
        if (last_func_write[m].exists(prev_mem_addr) &&
            cycle_now() - 1 - last_func_write[m][prev_mem_addr] <= 1)
          write_meets[m]++;
      end
    end

    prev_transfer = vif.mon.req && vif.mon.ready;
    prev_held = held;
    held = (vif.mon.req && !vif.mon.ready) ? held + 1 : 0;
    prev_we = vif.mon.we;
    prev_addr = int'(vif.mon.addr);
    prev_wdata = vif.mon.wdata;
    prev_bmask = vif.mon.bmask;
    prev_men = vif.mon.men;
    prev_wen = vif.mon.wen;
    prev_mem_addr = int'(vif.mon.mem_addr);
    prev_din = vif.mon.din;
    prev_bm = vif.mon.bm;
  end
endtask

// The macro contents are the preload, which the model holds as well
task automatic start_model_watch(int m);
  known_bits[m] = new[mem_words(m)];
  no_write[m] = new[mem_words(m)];
  moving[m] = new[mem_words(m)];
  old_value[m] = new[mem_words(m)];
  moved[m] = new[mem_words(m)];
  for (int a = 0; a < mem_words(m); a++) known_bits[m][a] = width_mask(mem_width(m));
  model_watched[m] = 1'b1;
  if (live[m] && olm_live_begin(m) < 0) tb_fail($sformatf("model cannot follow memory %0d", m));
  fork
    model_watch(m);
  join_none
  #0;
endtask

function automatic void mark_fault_words(int m);
  /*verilator no_inline_task*/
  for (int addr = 0; addr < mem_words(m); addr++)
    if (olm_fault_word(m, addr)) no_write[m][addr] = 1'b1;
  if (live[m]) focus_fault_rows(m);
endfunction

// A third of the live traffic goes to the rows that hold a fault
function automatic void focus_fault_rows(int m);
  /*verilator no_inline_task*/
  int columns;
  columns = 1 << mem_col_bits(m);
  live_focus[m].delete();
  for (int row = 0; row < (mem_words(m) >> mem_col_bits(m)); row++) begin
    bit hit;
    hit = 1'b0;
    for (int c = 0; c < columns; c++) hit |= olm_fault_word(m, row * columns + c) != 0;
    if (hit) for (int c = 0; c < columns; c++) live_focus[m].push_back(row * columns + c);
  end
endfunction

// Random traffic whose writes keep off the fault words, through the directed queue
task automatic rule_traffic(int m, real load);
  /*verilator no_inline_task*/
  rule_stop[m] = 1'b0;
  while (!rule_stop[m]) begin
    @(tb_cb);
    if (!rule_hold[m] && traffic[m].directed.size() == 0 && chance(load)) begin
      func_request_t request;
      request.addr = $urandom_range(mem_words(m) - 1);
      if (live[m] && live_focus[m].size() > 0 && chance(0.3))
        request.addr = live_focus[m][$urandom_range(live_focus[m].size() - 1)];
      request.we = chance(0.5) && (live[m] || !no_write[m][request.addr]);
      request.wdata = random_word(64);
      request.mask = request.we ? traffic[m].pick_mask() : random_word(64);
      traffic[m].directed.push_back(request);
    end
  end
endtask

task automatic start_rule_traffic(int m, real load);
  automatic int k = m;
  set_traffic(m, 0.0);
  fork
    rule_traffic(k, load);
  join_none
  #0;
endtask

task automatic drain_traffic(int m);
  /*verilator no_inline_task*/
  rule_hold[m] = 1'b1;
  set_traffic(m, 0.0);
  while (traffic[m].directed.size() != 0 || traffic[m].pending) @(tb_cb);
  repeat (3) @(tb_cb);
endtask

task automatic stop_rule_traffic();
  /*verilator no_inline_task*/
  for (int m = 0; m < NUM_MEMS; m++) begin
    rule_stop[m] = 1'b1;
    drain_traffic(m);
    rule_hold[m] = 1'b0;
  end
  stop_traffic();
endtask

function automatic void begin_moves(int m, ref longint unsigned previous[]);
  for (int addr = 0; addr < mem_words(m); addr++) begin
    longint unsigned after;
    after = olm_read(m, addr);
    moved[m][addr] = 1'b0;
    moving[m][addr] = after != previous[addr];
    old_value[m][addr] = previous[addr];
    if (moving[m][addr]) no_write[m][addr] = 1'b1;
  end
endfunction

function automatic void end_moves(int m);
  /*verilator no_inline_task*/
  for (int a = 0; a < moving[m].size(); a++) moving[m][a] = 1'b0;
endfunction

function automatic void snapshot(int m, ref longint unsigned previous[]);
  previous = new[mem_words(m)];
  foreach (previous[a]) previous[a] = olm_read(m, a);
endfunction

// Every word of a row read back once the traffic is quiet
task automatic check_row_reads(int m, int row);
  /*verilator no_inline_task*/
  for (int c = 0; c < (1 << mem_col_bits(m)); c++) begin
    bit err;
    longint unsigned rdata;
    int addr;
    addr = (row << mem_col_bits(m)) | c;
    traffic[m].access(1'b0, addr, 0, 0, err, rdata);
    tb_check(!err, $sformatf("memory %0d: read of 0x%0h refused", m, addr));
  end
endtask

//-------------------------------------------------------------------------------------------------
// Soft repair runs

task automatic set_soft_repair(bit enable);
  /*verilator no_inline_task*/
  reg_write(ra("SOFT_REPAIR"), enable);
  soft_enable = enable;
endtask

function automatic void load_model_repair(int m);
  /*verilator no_inline_task*/
  repair[m] = decode_repair(olm_repair_word(m, 0), olm_repair_word(m, 1));
endfunction

// One member in the in-field group, predicted with soft repair as SOFT_REPAIR stands
function automatic void predict_soft(int m);
  /*verilator no_inline_task*/
  longint unsigned previous[];
  predict_infield();
  snapshot(m, previous);
  model_repair(m);
  if (olm_run_infield_soft(m, active_cfg.alg, active_cfg.background, active_cfg.either_down,
                           soft_enable) < 0)
    tb_fail($sformatf("model refused the in-field run of memory %0d", m));
  expect_result[m].verdict = olm_verdict(m);
  expect_result[m].ff_valid = olm_ff_valid(m) != 0;
  expect_result[m].ff_addr = olm_ff_addr(m);
  expect_result[m].ff_element = olm_ff_element(m);
  expect_result[m].ff_step = olm_ff_step(m);
  expect_result[m].ff_expected = olm_ff_expected(m);
  expect_result[m].ff_actual = olm_ff_actual(m);
  expect_verdict[m] = olm_verdict(m);
  expect_soft[m] = olm_soft_status(m);
  expect_reruns[m] = olm_soft_reruns(m);
  load_model_repair(m);
  begin_moves(m, previous);
  mark_fault_words(m);
  for (int i = 0; i < olm_soft_count(m); i++)
    $display("model: memory %0d row 0x%0h takes spare entry %0d", m, olm_soft_row(m, i),
             olm_soft_entry(m, i));
endfunction

function automatic longint window_program_ops(int alg);
  /*verilator no_inline_task*/
  longint ops;
  ops = 0;
  for (int e = 0; e < program_length(alg); e++) ops += element_ops(alg, e);
  return ops * WINDOW_WORDS;
endfunction

task automatic check_soft_view(int m, string what);
  /*verilator no_inline_task*/
  bit [31:0] status;
  bit [31:0] irq_status;
  select_mem(m);
  reg_read(ra("MEM_STATUS"), status);
  tb_check((status & (MEMST_SOFT_REPAIRED | MEMST_SOFT_EXHAUSTED)) == expect_soft[m],
           $sformatf("%s: memory %0d MEM_STATUS soft bits 0x%0h, model 0x%0h", what, m,
                     status & (MEMST_SOFT_REPAIRED | MEMST_SOFT_EXHAUSTED), expect_soft[m]));
  reg_read(ra("IRQ_STATUS"), irq_status);
  tb_check(irq_status[2] == ((expect_soft[m] & MEMST_SOFT_EXHAUSTED) != 0),
           $sformatf("%s: repair interrupt status %0d", what, irq_status[2]));
  tb_check(tb_cb.irq_repair === irq_status[2], "irq_repair_o differs from its IRQ_STATUS bit");
  check_repair_outputs(m, what);
  check_repair_words(m);
endtask

task automatic start_soft_walk();
  /*verilator no_inline_task*/
  for (int k = 0; k < NUM_MEMS; k++) begin
    test_op_addrs[k].delete();
    test_op_write[k].delete();
    test_op_data[k].delete();
  end
  start_infield();
endtask

// Bookkeeping of predict_infield for a followed walk, whose results are known only at its end
function automatic void live_walk_begin(int m);
  /*verilator no_inline_task*/
  expect_first_valid = 1'b0;
  expect_first_mem = 0;
  expect_any_fail = 1'b0;
  run_budget_cycles = 2000;
  for (int k = 0; k < NUM_MEMS; k++) begin
    in_run[k] = active_cfg.group[k] == infield_group_active;
    if (!in_run[k]) continue;
    expect_result[k] = '{default: 0};
    run_budget_cycles += 100 * mem_words(k) + 2000;
    if (k != m) tb_fail($sformatf("memory %0d is in the followed walk of memory %0d", k, m));
  end
  model_repair(m);
  if (olm_live_walk(m, active_cfg.alg, active_cfg.background, active_cfg.either_down,
                    soft_enable) < 0)
    tb_fail($sformatf("model refused the in-field run of memory %0d", m));
endfunction

function automatic void live_walk_end(int m);
  /*verilator no_inline_task*/
  int passes;
  passes = olm_live_walk_end(m);
  if (passes < 0) tb_fail($sformatf("memory %0d: the walk left words redirected", m));
  $display("model: memory %0d followed over %0d passes", m, passes);
  expect_result[m].verdict = olm_verdict(m);
  expect_result[m].ff_valid = olm_ff_valid(m) != 0;
  expect_result[m].ff_addr = olm_ff_addr(m);
  expect_result[m].ff_element = olm_ff_element(m);
  expect_result[m].ff_step = olm_ff_step(m);
  expect_result[m].ff_expected = olm_ff_expected(m);
  expect_result[m].ff_actual = olm_ff_actual(m);
  expect_verdict[m] = olm_verdict(m);
  expect_soft[m] = olm_soft_status(m);
  expect_reruns[m] = olm_soft_reruns(m);
  if (expect_verdict[m] == VERDICT_FAIL) begin
    expect_any_fail = 1'b1;
    expect_first_valid = 1'b1;
    expect_first_mem = m;
  end
  load_model_repair(m);
  for (int i = 0; i < olm_soft_count(m); i++)
    $display("model: memory %0d row 0x%0h takes spare entry %0d", m, olm_soft_row(m, i),
             olm_soft_entry(m, i));
endfunction

// A followed run: traffic goes on, and the results come from the model at the end
task automatic run_soft_live(int m);
  /*verilator no_inline_task*/
  live_walk_begin(m);
  clear_irq();
  start_soft_walk();
  wait_done(run_budget_cycles);
  last_run_cycles = irq_done_rise - last_cmd_cycle;
  $display("in-field run of memory %0d: %0d cycles, longest wait %0d", m, last_run_cycles,
           traffic[m].max_wait);
  wait_cycles(4);
  live_walk_end(m);
  check_run(0);
  wait_cycles(20);
  check_soft_view(m, "after the in-field run");
endtask

// A followed walk cut short by an abort or a collar reset keeps the model's record
function automatic void live_walk_aborted(int m);
  /*verilator no_inline_task*/
  live_walk_end(m);
  expect_aborted_after_fail(m);
endfunction

// After a collar reset the macro holds what the dropped window and the test operations still in
// flight left in it, so the model takes every array word from the macro once the collar is
// ready again. Reads are compared only on bits written since the reset.
task automatic live_resync(int m);
  /*verilator no_inline_task*/
  if (!live[m]) return;
  for (int a = 0; a < mem_words(m); a++) begin
    macro_command(m, MACRO_PEEK, a);
    olm_poke(m, a, macro_data);
  end
  live_quiet[m] = 1'b0;
endtask

// One stuck-at cell in each of the given words, written to a fault list at run time
task automatic load_stuck_cells(int m, int addrs[$], string tag);
  /*verilator no_inline_task*/
  string path;
  int file;
  path = scratch_file($sformatf("%s_m%0d_n%0d_s%0d.faults", tag, m, NUM_MEMS, test_seed));
  file = $fopen(path, "w");
  if (file == 0) begin
    tb_fail($sformatf("cannot write the fault list %s", path));
    return;
  end
  $fdisplay(file, "# stuck-at cells of memory %0d, written by the test", m);
  foreach (addrs[i])
    $fdisplay(file, "%0d sa%0d 0x%0h.%0d", m, $urandom_range(1), addrs[i],
              $urandom_range(mem_width(m) - 1));
  $fclose(file);
  drain_traffic(m);
  load_faults(path);
  mark_fault_words(m);
  rule_hold[m] = 1'b0;
endtask

// Stuck-at cells in distinct random words of memory m
task automatic scatter_stuck_cells(int m, int count, string tag);
  /*verilator no_inline_task*/
  int addrs[$];
  bit taken[int];
  while (addrs.size() < count) begin
    int addr;
    addr = $urandom_range(mem_words(m) - 1);
    if (taken.exists(addr)) continue;
    taken[addr] = 1'b1;
    addrs.push_back(addr);
  end
  load_stuck_cells(m, addrs, tag);
endtask

// An in-field run of memory m with traffic held for the prediction
task automatic run_soft(int m);
  /*verilator no_inline_task*/
  if (live[m]) begin
    run_soft_live(m);
    return;
  end
  drain_traffic(m);
  predict_soft(m);
  clear_irq();
  start_soft_walk();
  rule_hold[m] = 1'b0;
  wait_done(run_budget_cycles);
  last_run_cycles = irq_done_rise - last_cmd_cycle;
  $display("in-field run of memory %0d: %0d cycles, longest wait %0d", m, last_run_cycles,
           traffic[m].max_wait);
  check_run(0);
  wait_cycles(20);
  end_moves(m);
  check_soft_view(m, "after the in-field run");
endtask

function automatic void expect_ops(int m, longint extra, string what);
  /*verilator no_inline_task*/
  longint expected;
  expected = expected_test_ops(m, active_cfg.alg) + extra;
  tb_check(infield_test_cycles[m].size() == expected,
           $sformatf("%s: %0d test operations reached memory %0d, expected %0d", what,
                     infield_test_cycles[m].size(), m, expected));
endfunction

// An abort after a failing compare: the verdict is aborted and the first-fail record stays
function automatic void expect_aborted_after_fail(int m);
  /*verilator no_inline_task*/
  tb_result_t result;
  result = expect_result[m];
  expect_aborted(m);
  expect_result[m] = result;
  expect_first_valid = result.ff_valid;
  expect_first_mem = m;
endfunction

// Common start: memory m alone in the in-field group under traffic, checked by the model
task automatic soft_bring_up(int m, string faults, bit enable, real load = 0.5, int also = -1);
  live[m] = live_writes;
  bring_up();
  if (faults != "") load_faults(case_path(faults));
  start_model_watch(m);
  if (also >= 0) start_model_watch(also);
  mark_fault_words(m);
  isolate(m);
  set_alg(ALG_ROM, 0, 0);
  set_soft_repair(enable);
  set_infield_group(1);
  traffic_except(1 << m, 0.3);
  start_rule_traffic(m, load);
  wait_check_enable(1'b1);
  wait_cycles(50);
endtask

function automatic int watched_mask();
  /*verilator no_inline_task*/
  int mask;
  mask = 0;
  for (int k = 0; k < NUM_MEMS; k++) if (model_watched[k]) mask |= 1 << k;
  return mask;
endfunction

task automatic finish_soft_test(int m);
  /*verilator no_inline_task*/
  stop_rule_traffic();
  for (int k = 0; k < NUM_MEMS; k++) begin
    if (live[k] && olm_live_end(k) < 0)
      tb_fail($sformatf("memory %0d: words still redirected at the end", k));
    if (live_quiet[k]) tb_fail($sformatf("memory %0d: the model was not resynchronized", k));
  end
  check_no_refusals(1 << m);
  $display("memory %0d: %0d reads checked by the model", m, model_reads[m]);
  tb_check(model_reads[m] > 0, $sformatf("memory %0d: no functional read was checked", m));
  for (int k = 0; k < NUM_MEMS; k++) begin
    if (!model_watched[k] || k == m) continue;
    $display("memory %0d: %0d reads checked by the model", k, model_reads[k]);
    tb_check(model_reads[k] > 0, $sformatf("memory %0d: no functional read was checked", k));
  end
  check_traffic_seen(all_mems_mask() & ~watched_mask());
endtask

//-------------------------------------------------------------------------------------------------
// Tests

task automatic test_infield_soft_repair();
  soft_bring_up(0, "soft_two_rows", 1'b1);
  run_soft(0);
  tb_check(expect_verdict[0] == VERDICT_FAIL && expect_soft[0] == MEMST_SOFT_REPAIRED &&
           olm_soft_count(0) == 2 && expect_reruns[0] == 2,
           "model differs from the soft_two_rows case file");
  expect_ops(0, expect_reruns[0] * window_program_ops(ALG_ROM), "two soft repairs");
  $display("MEASURED infield_soft_repair_cycles=%0d max_wait=%0d", last_run_cycles,
           traffic[0].max_wait);

  // the repaired rows read back, and a second run passes without taking a spare
  drain_traffic(0);
  check_row_reads(0, 12'h080);
  check_row_reads(0, 12'h297);
  rule_hold[0] = 1'b0;
  run_soft(0);
  tb_check(expect_verdict[0] == VERDICT_PASS && expect_soft[0] == 0,
           "model still fails after the soft repair");
  expect_ops(0, 0, "run after the repair");
  finish_soft_test(0);
endtask

task automatic test_infield_soft_repair_exhausted();
  set_fuse_record(0, '{row0_en: 1'b1, row0: 12'h010, row1_en: 1'b1, row1: 12'h020, io_en: 1'b0,
                       io: 0});
  soft_bring_up(0, "sa1", 1'b1);
  check_repair_words(0);
  run_soft(0);
  tb_check(expect_soft[0] == MEMST_SOFT_EXHAUSTED && expect_verdict[0] == VERDICT_FAIL,
           "model does not predict the exhausted status");
  tb_check(tb_cb.irq_repair === 1'b1, "irq_repair_o low after an exhausted soft repair");
  expect_ops(0, 0, "no spare left");
  finish_soft_test(0);
endtask

task automatic test_infield_soft_repair_spare_fail();
  soft_bring_up(0, "soft_spare_fail", 1'b1);
  run_soft(0);
  tb_check(expect_soft[0] == (MEMST_SOFT_REPAIRED | MEMST_SOFT_EXHAUSTED) &&
           expect_reruns[0] == 1 && repair[0].row0_en && repair[0].row0 == 12'h297 &&
           !repair[0].row1_en, "model differs from the soft_spare_fail case file");
  expect_ops(0, window_program_ops(ALG_ROM), "one failed rerun");
  drain_traffic(0);
  check_row_reads(0, 12'h297);
  finish_soft_test(0);
endtask

// A fuse repair in entry 0 onto a defective spare row: the fail in the spare takes no spare
task automatic test_infield_soft_repair_in_spare();
  set_fuse_record(0, '{row0_en: 1'b1, row0: 12'h010, row1_en: 1'b0, row1: 0, io_en: 1'b0,
                       io: 0});
  soft_bring_up(0, "spare_row", 1'b1);
  run_soft(0);
  tb_check(expect_soft[0] == MEMST_SOFT_EXHAUSTED && expect_verdict[0] == VERDICT_FAIL &&
           expect_result[0].ff_addr == 12'h041 && !repair[0].row1_en,
           "model differs for a fail in a spare row in use");
  tb_check(tb_cb.irq_repair === 1'b1, "irq_repair_o low after a fail in a spare row");
  expect_ops(0, 0, "fail in a spare row");
  finish_soft_test(0);
endtask

// A fuse repair in entry 0, then rst_ni alone: the soft repair must take entry 1
task automatic test_infield_soft_repair_after_rst();
  tb_repair_t fuse;
  fuse = '{row0_en: 1'b1, row0: 12'h123, row1_en: 1'b0, row1: 0, io_en: 1'b0, io: 0};
  set_fuse_record(0, fuse);
  soft_bring_up(0, "sa1", 1'b1);
  pulse_rst($urandom_range(1, 8));
  wait_cycles(RESYNC_CYCLES);
  reg_write(ra("IRQ_ENABLE"), IRQ_DONE | IRQ_FAIL | IRQ_REPAIR);
  check_repair_outputs(0, "after rst_ni");

  // the image returns once resynchronization has captured the chain
  select_mem(0);
  begin
    bit [31:0] word0;
    int polls;
    polls = 0;
    do begin
      reg_read(ra("REPAIR_W0"), word0);
      polls++;
    end while (word0 != fuse_w0(fuse) && polls < 1000);
    $display("REPAIR_W0 shows the fuse repair %0d cycles after rst_ni", cycle_now() -
             rst_release_cycle);
  end
  check_repair_words(0);
  isolate(0);
  set_alg(ALG_ROM, 0, 0);
  set_soft_repair(1'b1);
  set_infield_group(1);
  run_soft(0);
  tb_check(repair[0].row0_en && repair[0].row0 == 12'h123 && repair[0].row1_en &&
           repair[0].row1 == 12'h297, {"model repair ", repair_text(repair[0])});
  finish_soft_test(0);
endtask

task automatic test_infield_window_edge_soft_repair();
  soft_bring_up(0, "window_edge", 1'b1);
  run_soft(0);
  tb_check(expect_result[0].ff_element == 5 && expect_result[0].ff_addr == 12'h403 &&
           repair[0].row0_en && repair[0].row0 == 12'h100,
           "model differs from the window_edge case file");
  drain_traffic(0);
  check_row_reads(0, 12'h100);
  finish_soft_test(0);
endtask

// ALG.select = 3 runs the retention program in each window without its pauses
task automatic test_infield_retention_select();
  soft_bring_up(0, "retention", 1'b1);
  load_faults(case_path("sa1"));
  mark_fault_words(0);
  set_ret_delay(40_000 + $urandom_range(1000));
  set_alg(ALG_RETENTION, 0, 0);
  commit_idle();
  run_soft(0);
  tb_check(expect_result[0].ff_element == 1 && expect_result[0].ff_addr == 12'hA5C &&
           expect_soft[0] == MEMST_SOFT_REPAIRED,
           "model differs for the retention program in a window");
  expect_ops(0, window_program_ops(ALG_RETENTION), "retention program");
  tb_check(last_run_cycles <= 220_000,
           $sformatf("in-field retention program took %0d cycles, so it paused", last_run_cycles));
  finish_soft_test(0);
endtask

task automatic test_infield_cm_time_soft(bit with_fault);
  soft_bring_up(0, with_fault ? "sa1" : "", 1'b1);
  traffic[0].max_wait = 0;
  run_soft(0);
  $display("MEASURED infield_cm_soft_cycles=%0d max_wait=%0d repaired_rows=%0d", last_run_cycles,
           traffic[0].max_wait, olm_soft_count(0));
  tb_check(last_run_cycles >= 0 && last_run_cycles <= 220_000,
           $sformatf("in-field March C- with soft repair took %0d cycles, target 220000",
                     last_run_cycles));
  tb_check(traffic[0].max_wait <= 4,
           $sformatf("a functional request waited %0d cycles", traffic[0].max_wait));
  tb_check(olm_soft_count(0) == (with_fault ? 1 : 0), "model takes the wrong number of spares");
  expect_ops(0, expect_reruns[0] * window_program_ops(ALG_ROM), "soft repair timing run");
  finish_soft_test(0);
endtask

//-------------------------------------------------------------------------------------------------
// Software repair in service

function automatic int ops_in_row(int m, int row, int from);
  /*verilator no_inline_task*/
  int count;
  count = 0;
  for (int i = from; i < test_op_addrs[m].size(); i++)
    if ((test_op_addrs[m][i] >> mem_col_bits(m)) == row) count++;
  return count;
endfunction

// The model applies the request at once, and words it moves may read their old value until the
// hardware has moved them
task automatic sw_repair_request(int m, int row, output int entry);
  /*verilator no_inline_task*/
  longint unsigned previous[];
  drain_traffic(m);
  snapshot(m, previous);
  model_repair(m);
  entry = olm_sw_repair_free(m, row);
  load_model_repair(m);
  begin_moves(m, previous);
  sw_repair(m, SWREP_ROW_ANY, 1'b1, row);
  rule_hold[m] = 1'b0;
endtask

task automatic sw_repair_free(int m, int row, output int entry);
  /*verilator no_inline_task*/
  sw_repair_request(m, row, entry);
  wait_swrep_done(m, row, entry);
endtask

task automatic wait_swrep_done(int m, int row, int entry);
  /*verilator no_inline_task*/
  bit [31:0] status;
  wait_swrep_settled();
  reg_read(ra("STATUS"), status);
  tb_check(((status >> STATUS_SWREP_SHIFT) & 3) == (entry < 0 ? SWREP_REFUSED : SWREP_DONE),
           $sformatf("memory %0d: software repair of row 0x%0h ends with status %0d", m, row,
                     (status >> STATUS_SWREP_SHIFT) & 3));
  if (entry < 0) begin
    bit [31:0] irq_status;
    reg_read(ra("IRQ_STATUS"), irq_status);
    tb_check(irq_status[2] == (entry == -1) && tb_cb.irq_repair === irq_status[2],
             $sformatf("repair interrupt %0d after a refused free-row request (model %0d)",
                       irq_status[2], entry));
  end
endtask

task automatic expect_swrep_status(int code, string what);
  /*verilator no_inline_task*/
  reg_expect(ra("STATUS"), code << STATUS_SWREP_SHIFT, 3 << STATUS_SWREP_SHIFT, what);
endtask

task automatic expect_repair_irq(bit value, string what);
  /*verilator no_inline_task*/
  bit [31:0] irq_status;
  reg_read(ra("IRQ_STATUS"), irq_status);
  tb_check(irq_status[2] == value && tb_cb.irq_repair === value,
           $sformatf("%s: repair interrupt %0d, expected %0d", what, irq_status[2], value));
endtask

// Restore writes of a row from operation index on. With the solid background an element writes
// all zeros or all ones, so a write of other data is a restore.
function automatic int restores_in_row(int m, int row, int from);
  /*verilator no_inline_task*/
  int count;
  count = 0;
  for (int i = from; i < test_op_addrs[m].size(); i++)
    if (test_op_write[m][i] && (test_op_addrs[m][i] >> mem_col_bits(m)) == row &&
        test_op_data[m][i] != 0 && test_op_data[m][i] != width_mask(mem_width(m)))
      count++;
  return count;
endfunction

task automatic test_sw_repair_in_service();
  int m;
  int other;
  int row;
  int entry;
  int before_ops;
  m = 0;
  other = (NUM_MEMS > 1) ? mid_mem() : -1;
  soft_bring_up(m, "sa1", 1'b0, 0.5, other);

  // no run: the repair window alone, over the row with the stuck cell
  before_ops = test_op_addrs[m].size();
  sw_repair_free(m, 12'h297, entry);
  wait_cycles(20);
  end_moves(m);
  tb_check(entry == 0, "model does not take entry 0");
  tb_check(test_op_addrs[m].size() - before_ops == 2 << mem_col_bits(m) &&
           ops_in_row(m, 12'h297, before_ops) == 2 << mem_col_bits(m),
           $sformatf("repair window: %0d test operations, %0d in the row",
                     test_op_addrs[m].size() - before_ops, ops_in_row(m, 12'h297, before_ops)));
  check_repair_outputs(m, "after the repair window");
  check_repair_words(m);
  drain_traffic(m);
  check_row_reads(m, 12'h297);
  rule_hold[m] = 1'b0;

  // the same row again: refused without the repair interrupt
  clear_irq();
  sw_repair_free(m, 12'h297, entry);
  wait_cycles(20);
  end_moves(m);
  tb_check(entry == -2, "model does not refuse a row already in a spare");
  check_repair_outputs(m, "after a repair of a row already in a spare");
  check_repair_words(m);

  // an in-field walk on another memory
  if (other >= 0) begin
    isolate(other);
    set_infield_group(1);
    predict_infield();
    clear_irq();
    start_soft_walk();
    wait_window_open(other);
    before_ops = test_op_addrs[m].size();
    sw_repair_free(m, 12'h300, entry);
    wait_cycles(20);
    end_moves(m);
    tb_check(entry == 1, "model does not take entry 1");
    tb_check(ops_in_row(m, 12'h300, before_ops) == 2 << mem_col_bits(m),
             "repair window during a walk on another memory");
    wait_done(run_budget_cycles);
    check_run(0);
    check_repair_words(m);
    isolate(m);
    set_infield_group(1);
  end

  // a walk on the same memory, row outside the live window
  row = (mem_words(m) >> mem_col_bits(m)) - 3;
  drain_traffic(m);
  predict_soft(m);
  clear_irq();
  start_soft_walk();
  rule_hold[m] = 1'b0;
  wait_cycles($urandom_range(300, 3000));
  sw_repair_free(m, row, entry);
  tb_check(entry == ((other >= 0) ? -1 : 1), "model takes an unexpected entry");
  wait_done(run_budget_cycles);
  check_run(0);
  wait_cycles(20);
  end_moves(m);
  check_repair_outputs(m, "after the walk");
  check_repair_words(m);
  finish_soft_test(m);
endtask

// A free-row repair of a row that the live window holds: no repair window, no rerun
task automatic test_sw_repair_live_window();
  int m;
  int row;
  int entry;
  longint unsigned previous[];
  m = small_mem();
  soft_bring_up(m, "", 1'b0);
  row = (mem_words(m) >> mem_col_bits(m)) / 2 + $urandom_range(0, 7);
  drain_traffic(m);
  predict_soft(m);
  clear_irq();
  start_soft_walk();
  rule_hold[m] = 1'b0;
  while (test_op_addrs[m].size() == 0 ||
         (test_op_addrs[m][$] >> mem_col_bits(m)) != row) begin
    @(tb_cb);
    if (irq_done_rise >= 0) break;
  end
  tb_check(irq_done_rise < 0, "the walk ended before it reached the row");
  sw_repair_free(m, row, entry);
  tb_check(entry == 0, "model does not take entry 0");
  wait_done(run_budget_cycles);
  check_run(0);
  wait_cycles(20);
  end_moves(m);
  expect_ops(m, 0, "software repair inside the live window");
  check_repair_outputs(m, "after the walk");
  check_repair_words(m);
  drain_traffic(m);
  check_row_reads(m, row);
  finish_soft_test(m);
endtask

//-------------------------------------------------------------------------------------------------
// Aborts and resets around a soft repair

// Saves and element operations of the first window
function automatic int first_window_ops(int m);
  /*verilator no_inline_task*/
  return WINDOW_WORDS + int'(window_program_ops(active_cfg.alg));
endfunction

task automatic wait_ops(int m, int count);
  /*verilator no_inline_task*/
  while (infield_test_cycles[m].size() < count) @(tb_cb);
endtask

task automatic wait_update(int m, longint limit, output longint rose, input int entry = 0);
  /*verilator no_inline_task*/
  rose = -1;
  while (cycle_now() < limit) begin
    @(tb_cb);
    if (func_vifs[m].cb.rep_row_en[entry]) begin
      rose = cycle_now();
      return;
    end
  end
endtask

// Cycles from the first window's last operation to the soft update on the repair outputs, on
// an undisturbed run. The collars then go back to the fuse image through mem_rst_ni.
task automatic measure_update(int m, output longint span, input int entry = 0);
  longint ops_done;
  longint rose;
  drain_traffic(m);
  if (live[m]) live_walk_begin(m);
  else predict_soft(m);
  clear_irq();
  start_soft_walk();
  rule_hold[m] = 1'b0;
  wait_ops(m, first_window_ops(m));
  ops_done = infield_test_cycles[m][first_window_ops(m) - 1];
  wait_update(m, ops_done + 20_000, rose, entry);
  span = rose - ops_done;
  $display("soft update %0d cycles after the first window's last operation", span);
  tb_check(rose >= 0, "no soft update after the first window");
  wait_done(run_budget_cycles);
  if (live[m]) begin
    wait_cycles(4);
    live_walk_end(m);
  end
  check_run(0);
  wait_cycles(20);
  end_moves(m);
  check_soft_view(m, "after the undisturbed run");
  drain_traffic(m);
  pulse_mem_rst(2);
  wait_all_ready(mem_rst_release_cycle);
  wait_check_enable(1'b1);
  live_resync(m);
  wait_cycles(100);
  rule_hold[m] = 1'b0;
endtask

task automatic test_infield_abort_during_repair();
  int m;
  longint ops_done;
  longint rose;
  longint abort_cycle;
  int offset;
  longint span;
  m = 0;
  soft_bring_up(m, "soft_first_window", 1'b1);
  measure_update(m, span);

  for (int round = 0; round < 4; round++) begin
    // back to the fuse image, then a walk aborted during the repair
    drain_traffic(m);
    if (round > 0) begin
      pulse_mem_rst(2);
      wait_all_ready(mem_rst_release_cycle);
      wait_check_enable(1'b1);
      live_resync(m);
      wait_cycles(100);
    end
    repair[m] = '{default: 0};
    model_repair(m);
    for (int a = 0; a < 8; a++) preload_word(m, a, random_word(mem_width(m)));
    for (int a = 0; a < mem_words(m); a++)
      known_bits[m][a] = (a < 8) ? width_mask(mem_width(m)) : 0;
    if (live[m]) begin
      live_walk_begin(m);
    end else begin
      predict_soft(m);
      expect_aborted_after_fail(m);
      expect_soft[m] = MEMST_SOFT_REPAIRED;
    end
    clear_irq();
    start_soft_walk();
    rule_hold[m] = 1'b0;
    wait_ops(m, first_window_ops(m));
    ops_done = infield_test_cycles[m][first_window_ops(m) - 1];
    offset = 10 + (round * (span - 8)) / 3;
    wait_cycles(offset);
    if (live[m]) olm_live_cut(m);
    reg_write(ra("CMD"), CMD_ABORT);
    abort_cycle = apb.last_cycle;
    fork
      wait_update(m, abort_cycle + 4000, rose);
      wait_done(4000);
    join
    if (live[m]) begin
      wait_cycles(4);
      live_walk_aborted(m);
      tb_check(expect_soft[m] == MEMST_SOFT_REPAIRED,
               $sformatf("round %0d: model soft status 0x%0h after the repair", round,
                         expect_soft[m]));
    end
    $display("round %0d: abort %0d cycles after the window, update at %0d, abort at %0d", round,
             abort_cycle - ops_done, rose, abort_cycle);
    tb_check(rose >= 0, "no update after an abort during the repair");
    for (int i = first_window_ops(m); i < test_op_addrs[m].size(); i++)
      if (test_op_write[m][i] && (test_op_addrs[m][i] >> mem_col_bits(m)) == 1 &&
          infield_test_cycles[m][i] <= rose)
        tb_fail($sformatf("restore of 0x%0h at cycle %0d before the update at %0d",
                          test_op_addrs[m][i], infield_test_cycles[m][i], rose));
    check_run(0);
    wait_cycles(20);
    end_moves(m);
    check_soft_view(m, "after the abort");
    drain_traffic(m);
    check_row_reads(m, 1);
    rule_hold[m] = 1'b0;
  end
  finish_soft_test(m);
endtask

// mem_rst_ni during the repair drops the update and the boot load restores the fuse image
task automatic soft_reset_rounds(int m, tb_repair_t fuse, int rounds, int entry = 0);
  longint ops_done;
  longint span;
  live_fuse[m] = fuse;
  measure_update(m, span, entry);
  repair[m] = fuse;
  model_repair(m);
  for (int round = 0; round < rounds; round++) begin
    bit [31:0] status;
    drain_traffic(m);
    if (live[m]) begin
      live_walk_begin(m);
    end else begin
      predict_soft(m);
      expect_aborted_after_fail(m);
    end
    clear_irq();
    start_soft_walk();
    rule_hold[m] = 1'b0;
    wait_ops(m, first_window_ops(m));
    ops_done = infield_test_cycles[m][first_window_ops(m) - 1];
    wait_cycles(10 + (round * (span - 8)) / (rounds - 1));
    pulse_mem_rst($urandom_range(1, 3));
    for (int a = 0; a < known_bits[m].size(); a++) known_bits[m][a] = '0;
    end_moves(m);
    wait_all_ready(mem_rst_release_cycle);
    wait_check_enable(1'b1);
    live_resync(m);
    wait_done(run_budget_cycles);
    $display("round %0d: mem_rst_ni %0d cycles after the window", round,
             mem_rst_release_cycle - ops_done);
    if (live[m]) live_walk_aborted(m);
    check_run(0);
    repair[m] = fuse;
    model_repair(m);
    check_repair_outputs(m, "after mem_rst_ni during the repair");
    check_repair_words(m);
    reg_read(ra("FUSE_ERR"), status);
    tb_check(status[15:0] == 0, "FUSE_ERR after the boot load");
    wait_cycles(200);
    tb_check(ops_between(m, mem_rst_release_cycle + 8, cycle_now()) == 0,
             "test operations after mem_rst_ni during the repair");
  end
endtask

task automatic test_infield_mem_rst_during_repair();
  soft_bring_up(0, "soft_first_window", 1'b1);
  soft_reset_rounds(0, '{default: 0}, 4);
  finish_soft_test(0);
endtask

task automatic test_boot_during_soft_repair();
  tb_repair_t fuse;
  fuse = '{row0_en: 1'b0, row0: 0, row1_en: 1'b1, row1: 12'h2A0, io_en: 1'b1, io: 7};
  set_fuse_record(0, fuse);
  soft_bring_up(0, "soft_first_window", 1'b1);
  check_repair_words(0);
  soft_reset_rounds(0, fuse, 3);
  run_soft(0);
  tb_check(repair[0].row0_en && repair[0].row0 == 1 && repair[0].row1 == 12'h2A0,
           "model repair after the boot load");
  finish_soft_test(0);
endtask

//-------------------------------------------------------------------------------------------------
// Window corner cases

// rst_ni for one cycle at each offset from the first save read, under writes to the window
task automatic test_infield_rst_during_save();
  int m;
  m = mid_mem();
  soft_bring_up(m, "", 1'b0, 0.0);
  set_traffic(m, 0.0);
  if (live[m]) begin
    int addrs[$];
    for (int a = 1; a < WINDOW_WORDS; a += 2) addrs.push_back(a);
    load_stuck_cells(m, addrs, "rst_during_save");
  end
  for (int offset = 0; offset < 12; offset++) begin
    bit stop_writes;
    drain_traffic(m);
    rule_hold[m] = 1'b0;
    if (live[m]) live_walk_begin(m);
    else predict_soft(m);
    clear_irq();
    start_soft_walk();
    stop_writes = 1'b0;
    fork
      while (!stop_writes) begin
        func_request_t request;
        @(tb_cb);
        if (traffic[m].directed.size() == 0) begin
          request.addr = $urandom_range(WINDOW_WORDS - 1);
          request.we = chance(0.6);
          request.wdata = random_word(64);
          request.mask = traffic[m].pick_mask();
          traffic[m].directed.push_back(request);
        end
      end
    join_none
    wait_ops(m, 1);
    wait_cycles(offset);
    if (live[m]) olm_live_cut(m);
    pulse_rst(1);
    infield_group_shadow = 0;
    infield_group_active = 0;
    wait_cycles(RESYNC_CYCLES + 200);
    stop_writes = 1'b1;
    drain_traffic(m);
    tb_check(ops_between(m, cycle_now() - 150, cycle_now()) == 0,
             $sformatf("offset %0d: test operations go on after rst_ni", offset));
    if (live[m] && olm_live_walk_end(m) < 0)
      tb_fail($sformatf("offset %0d: the collar left words redirected after rst_ni", offset));
    end_moves(m);
    for (int a = 0; a < WINDOW_WORDS; a++) begin
      bit err;
      longint unsigned rdata;
      traffic[m].access(1'b0, a, 0, 0, err, rdata);
    end
    check_service_state(m, $sformatf("offset %0d", offset));
    reg_write(ra("IRQ_ENABLE"), IRQ_DONE | IRQ_FAIL | IRQ_REPAIR);
    isolate(m);
    set_soft_repair(1'b0);
    set_infield_group(1);
  end
  finish_soft_test(m);
endtask

task automatic test_infield_mem_rst_mid_window();
  int m;
  m = 0;
  soft_bring_up(m, "", 1'b0);
  if (live[m]) begin
    int addrs[$];
    for (int a = 2; a < 2 * WINDOW_WORDS; a += 5) addrs.push_back(a);
    load_stuck_cells(m, addrs, "mem_rst_mid_window");
  end
  drain_traffic(m);
  if (live[m]) begin
    live_walk_begin(m);
  end else begin
    predict_soft(m);
    expect_aborted(m);
  end
  clear_irq();
  start_soft_walk();
  rule_hold[m] = 1'b0;
  wait_ops(m, WINDOW_WORDS + $urandom_range(1, 60));
  pulse_mem_rst(1);
  for (int a = 0; a < known_bits[m].size(); a++) known_bits[m][a] = '0;
  end_moves(m);
  wait_all_ready(mem_rst_release_cycle);
  wait_check_enable(1'b1);
  live_resync(m);
  wait_done(run_budget_cycles);
  if (live[m]) live_walk_aborted(m);
  check_run(0);
  wait_cycles(500);
  for (int i = 0; i < infield_test_cycles[m].size(); i++)
    if (infield_test_cycles[m][i] > mem_rst_release_cycle + 8) begin
      tb_fail($sformatf("test operation at cycle %0d (0x%0h, write %0d) after mem_rst_ni",
                        infield_test_cycles[m][i], test_op_addrs[m][i], test_op_write[m][i]));
      break;
    end

  // window words written and read back, then a new run
  drain_traffic(m);
  for (int a = 0; a < 2 * WINDOW_WORDS; a++) begin
    bit err;
    longint unsigned rdata;
    traffic[m].access(1'b1, a, random_word(64), '1, err, rdata);
    traffic[m].access(1'b0, a, 0, 0, err, rdata);
  end
  rule_hold[m] = 1'b0;
  run_soft(m);
  tb_check(expect_verdict[m] == (live[m] ? VERDICT_FAIL : VERDICT_PASS),
           "model differs for the run after mem_rst_ni");
  expect_ops(m, 0, "run after mem_rst_ni");
  finish_soft_test(m);
endtask

// A request in every cycle, then an abort, and separately rst_ni
task automatic test_infield_busy_abort();
  int m;
  m = mid_mem();
  soft_bring_up(m, "", 1'b0, 0.0);
  rule_stop[m] = 1'b1;

  // followed: stuck cells in the words the first windows hold, which half the traffic goes to
  if (live[m]) begin
    int addrs[$];
    for (int a = 1; a < 2 * WINDOW_WORDS; a += 3) addrs.push_back(a);
    load_stuck_cells(m, addrs, "busy_abort");
    foreach (traffic[m].hot_words[i]) traffic[m].hot_words[i] = i;
  end
  for (int kind = 0; kind < 2; kind++) begin
    longint event_cycle;
    if (live[m]) begin
      live_walk_begin(m);
    end else begin
      predict_soft(m);
      if (kind == 0) expect_aborted(m);
    end
    clear_irq();
    start_soft_walk();
    wait_window_open(m);
    traffic[m].max_wait = 0;
    set_traffic(m, 1.0);
    wait_cycles($urandom_range(20, 400));
    if (live[m]) olm_live_cut(m);
    if (kind == 0) begin
      reg_write(ra("CMD"), CMD_ABORT);
      event_cycle = apb.last_cycle;
      wait_done(4000);
      if (live[m]) begin
        wait_cycles(4);
        live_walk_aborted(m);
      end
      check_run(0);
    end else begin
      event_cycle = cycle_now();
      pulse_rst($urandom_range(1, 4));
      infield_group_shadow = 0;
      infield_group_active = 0;
      wait_cycles(RESYNC_CYCLES + 50);
    end
    wait_cycles(300);
    if (kind == 1 && live[m] && olm_live_walk_end(m) < 0)
      tb_fail("the collar left words redirected after rst_ni under full load");
    tb_check(ops_between(m, cycle_now() - 200, cycle_now()) == 0,
             $sformatf("%s under full load: test operations go on", kind ? "rst_ni" : "abort"));

    // the close or the collar's own restore can only issue by stealing cycles
    $display("%s under full load: %0d test-side accesses after it", kind ? "rst_ni" : "abort",
             ops_between(m, event_cycle, cycle_now()));
    tb_check(ops_between(m, event_cycle, cycle_now()) > 0,
             "no restore under full load after the window was given up");
    $display("%s under full load: longest wait %0d", kind ? "rst_ni" : "abort",
             traffic[m].max_wait);
    tb_check(traffic[m].max_wait <= 4, "a functional request waited more than four cycles");
    set_traffic(m, 0.0);
    end_moves(m);
    check_service_state(m, kind ? "after rst_ni under full load" : "after the abort");
    if (kind == 0) begin
      reg_write(ra("IRQ_ENABLE"), IRQ_DONE | IRQ_FAIL | IRQ_REPAIR);
    end else begin
      reg_write(ra("IRQ_ENABLE"), IRQ_DONE | IRQ_FAIL | IRQ_REPAIR);
      isolate(m);
      set_soft_repair(1'b0);
      set_infield_group(1);
    end
  end
  finish_soft_test(m);
endtask

// Hot traffic on the live window's words, so functional writes meet restore writes. The flag
// is a module variable, because Verilator refuses a ref argument in a task that waits on the
// clocking block.
bit following_window;

task automatic follow_window(int m);
  /*verilator no_inline_task*/
  while (following_window) begin
    @(tb_cb);
    if (test_op_addrs[m].size() > 0) begin
      int base;
      base = (test_op_addrs[m][$] & ~3) - WINDOW_SLIDE;
      if (base < 0) base = 0;
      if (base > mem_words(m) - WINDOW_WORDS) base = mem_words(m) - WINDOW_WORDS;
      foreach (traffic[m].hot_words[i]) traffic[m].hot_words[i] = base + i % WINDOW_WORDS;
    end
  end
endtask

task automatic test_infield_restore_collision();
  int m;
  m = small_mem();
  soft_bring_up(m, "", 1'b0, 0.0);
  rule_stop[m] = 1'b1;
  if (live[m]) begin
    scatter_stuck_cells(m, 12, "restore_collision");
    live_walk_begin(m);
  end else begin
    predict_soft(m);
  end
  clear_irq();
  start_soft_walk();
  following_window = 1'b1;
  fork
    follow_window(m);
  join_none
  set_traffic(m, 0.7, 0.6);
  wait_done(run_budget_cycles);
  following_window = 1'b0;
  if (live[m]) begin
    wait_cycles(4);
    live_walk_end(m);
  end
  check_run(0);
  set_traffic(m, 0.0);
  wait_cycles(20);
  end_moves(m);
  $display("memory %0d: %0d functional writes within one cycle of a restore of their word", m,
           write_meets[m]);
  tb_check(write_meets[m] > 0, "no functional write met a restore of its word");
  finish_soft_test(m);
endtask

// Test operations stay inside the window that walks up column-fast
function automatic void check_window_order(int m, string what);
  /*verilator no_inline_task*/
  int highest;
  highest = -1;
  for (int i = 0; i < test_op_addrs[m].size(); i++) begin
    int addr;
    addr = int'(test_op_addrs[m][i]);
    if (highest >= 0 && (addr < highest - 8 || addr > highest + 8)) begin
      tb_fail($sformatf("%s: test operation %0d at 0x%0h, outside the window below 0x%0h", what,
                        i, addr, highest));
      return;
    end
    if (addr > highest) highest = addr;
  end
endfunction

task automatic test_infield_rowfast_commit();
  int m;
  bit [31:0] status;
  m = 0;
  soft_bring_up(m, "", 1'b0);
  if (live[m]) scatter_stuck_cells(m, 12, "rowfast_commit");
  reg_write(ra("MODE"), 1 << MODE_INFIELD_GROUP_SHIFT);
  commit_idle();
  drain_traffic(m);
  if (live[m]) live_walk_begin(m);
  else predict_soft(m);
  clear_irq();
  start_soft_walk();
  rule_hold[m] = 1'b0;
  wait_cycles($urandom_range(200, 20_000));
  reg_write(ra("MODE"), (1 << MODE_INFIELD_GROUP_SHIFT) | MODE_ROW_FAST);
  reg_write(ra("CMD"), CMD_COMMIT);
  reg_read(ra("STATUS"), status);
  tb_check((status & STATUS_RUN_ACTIVE) && (status & STATUS_RUNCFG_PENDING),
           $sformatf("STATUS 0x%08h after a MODE commit during the walk", status));
  wait_done(run_budget_cycles);
  if (live[m]) begin
    wait_cycles(4);
    live_walk_end(m);
  end
  check_run(0);
  wait_cycles(20);
  end_moves(m);
  expect_ops(m, 0, "walk with a row-fast commit");
  check_window_order(m, "walk with a row-fast commit");

  // the next walk runs column-fast as well
  shadow_cfg.addr_mode = 1;
  active_cfg.addr_mode = 1;
  run_soft(m);
  expect_ops(m, 0, "walk after the row-fast commit");
  check_window_order(m, "walk after the row-fast commit");
  finish_soft_test(m);
endtask

// Fail logging fills the FIFO in the window at 0x010, nobody pops, and the abort closes it
task automatic test_infield_abort_fifo_full();
  int m;
  bit [31:0] status;
  longint abort_cycle;
  int polls;
  int log_start;
  m = 0;
  soft_bring_up(m, "fifo_fill", 1'b0);
  drain_traffic(m);
  log_start = olm_log_count();
  olm_set_infield_log(1);

  // A followed walk logs its compares as the test operations reach the model, so the log is
  // known only after the abort
  if (live[m]) begin
    live_walk_begin(m);
  end else begin
    predict_soft(m);
    olm_set_infield_log(0);
    tb_check(expect_verdict[m] == VERDICT_FAIL && olm_log_count() - log_start > 16,
             "model does not overfill the FIFO with the fifo_fill case file");
    expect_aborted_after_fail(m);
  end
  clear_irq();
  for (int k = 0; k < NUM_MEMS; k++) begin
    test_op_addrs[k].delete();
    test_op_write[k].delete();
    test_op_data[k].delete();
    infield_test_cycles[k].delete();
  end
  reg_write(ra("CMD"), CMD_RUN_INFIELD | CMD_LOG);
  last_cmd_cycle = apb.last_cycle;
  rule_hold[m] = 1'b0;

  polls = 0;
  do begin
    wait_cycles(20);
    reg_read(ra("STATUS"), status);
    polls++;
  end while (((status >> STATUS_FIFO_COUNT_SHIFT) & 5'h1F) != 16 && polls < 2000);
  tb_check(((status >> STATUS_FIFO_COUNT_SHIFT) & 5'h1F) == 16,
           $sformatf("fail FIFO holds %0d entries, never full",
                     (status >> STATUS_FIFO_COUNT_SHIFT) & 5'h1F));
  wait_cycles(200);
  tb_check(ops_between(m, cycle_now() - 100, cycle_now()) == 0,
           "the walk goes on with a full fail FIFO");
  check_soft_state(m, STATE_WINDOW, "with the FIFO full");

  if (live[m]) olm_live_cut(m);
  reg_write(ra("CMD"), CMD_ABORT);
  abort_cycle = apb.last_cycle;
  wait_done(4000);
  $display("abort with a full FIFO: done %0d cycles later", irq_done_rise - abort_cycle);
  if (live[m]) begin
    wait_cycles(4);
    olm_set_infield_log(0);
    live_walk_aborted(m);
    tb_check(expect_verdict[m] == VERDICT_ABORTED && olm_log_count() - log_start >= 16,
             $sformatf("model logs %0d fails before the abort, 16 expected",
                       olm_log_count() - log_start));
  end
  check_run(0);
  wait_cycles(20);
  end_moves(m);
  check_service_state(m, "after the abort with a full FIFO");
  wait_cycles(300);
  tb_check(ops_between(m, abort_cycle + 200, cycle_now()) == 0,
           "test operations after the abort with a full FIFO");

  // the FIFO holds the model's first 16 entries and nothing after them
  popped_log.delete();
  for (int i = 0; i < 16; i++) begin
    bit valid;
    int k;
    pop_one(valid);
    k = log_start + i;
    tb_check(valid && popped_log[$].mem == m && popped_log[$].addr == olm_log_addr(k) &&
             popped_log[$].element == olm_log_element(k) &&
             popped_log[$].step == olm_log_step(k) && popped_log[$].mask == olm_log_mask(k),
             $sformatf({"fail FIFO entry %0d: memory %0d 0x%0h element %0d step %0d mask 0x%0h,",
                        " model 0x%0h element %0d step %0d"}, i, popped_log[$].mem,
                       popped_log[$].addr, popped_log[$].element, popped_log[$].step,
                       popped_log[$].mask, olm_log_addr(k), olm_log_element(k), olm_log_step(k)));
  end
  reg_read(ra("STATUS"), status);
  tb_check((status & STATUS_FIFO_EMPTY) != 0,
           $sformatf("fail FIFO not empty after 16 pops, STATUS 0x%08h", status));
  finish_soft_test(m);
endtask

task automatic check_soft_state(int m, int state, string what);
  /*verilator no_inline_task*/
  select_mem(m);
  reg_expect(ra("MEM_STATUS"), state << MEMST_STATE_SHIFT, 32'h70, what);
endtask

//-------------------------------------------------------------------------------------------------
// Software repair limits and the walk's boundary rules

// A free-row request for a row that the live window holds, then an abort in the next window
task automatic test_infield_sw_repair_staying_row();
  int m;
  int row;
  int entry;
  int first;
  int base;
  int from;
  int restores;
  m = small_mem();
  soft_bring_up(m, "", 1'b0);
  row = (mem_words(m) >> mem_col_bits(m)) / 2 + $urandom_range(0, 7);
  first = row << mem_col_bits(m);
  if (live[m]) begin
    int addrs[$];
    addrs.push_back(first | $urandom_range((1 << mem_col_bits(m)) - 1));
    load_stuck_cells(m, addrs, "staying_row");
    live_walk_begin(m);
  end else begin
    drain_traffic(m);
    predict_soft(m);
    expect_aborted(m);
  end
  clear_irq();
  start_soft_walk();
  rule_hold[m] = 1'b0;

  // the first test operation on the row is its save as an entering word
  while (test_op_addrs[m].size() == 0 || (test_op_addrs[m][$] >> mem_col_bits(m)) != row) begin
    @(tb_cb);
    if (irq_done_rise >= 0) break;
  end
  base = (first & ~(WINDOW_SLIDE - 1)) - WINDOW_SLIDE;
  from = test_op_addrs[m].size();
  if (live[m]) begin
    sw_repair_live_request(m, row);
  end else begin
    sw_repair_request(m, row, entry);
    tb_check(entry == 0, "model does not take entry 0");
  end

  // abort once the next window saves its entering words
  while (test_op_addrs[m][$] < base + WINDOW_WORDS + WINDOW_SLIDE) @(tb_cb);
  if (live[m]) olm_live_cut(m);
  reg_write(ra("CMD"), CMD_ABORT);
  wait_done(4000);
  if (live[m]) begin
    wait_cycles(4);
    live_walk_aborted(m);
    sw_repair_live_result(m, row, entry);
    tb_check(entry == 0, "model does not take entry 0");
  end else begin
    wait_swrep_done(m, row, entry);
  end
  check_run(0);
  wait_cycles(20);
  end_moves(m);
  restores = restores_in_row(m, row, from);
  $display("row 0x%0h: %0d restore writes after the request", row, restores);
  tb_check(restores >= 1 && restores <= (1 << mem_col_bits(m)),
           $sformatf("%0d restore writes of row 0x%0h after the request, so a second repair window",
                     restores, row));
  check_repair_outputs(m, "after the aborted walk");
  check_repair_words(m);
  drain_traffic(m);
  check_row_reads(m, row);
  finish_soft_test(m);
endtask

// A request for a row of the window that has just slid past it runs as a row outside the window
task automatic test_infield_sw_repair_after_boundary();
  int m;
  int row;
  int entry;
  int from;
  int restores;
  m = 0;
  soft_bring_up(m, "", 1'b0);
  row = 12'h010;
  if (live[m]) begin
    int addrs[$];
    addrs.push_back((row << mem_col_bits(m)) | $urandom_range((1 << mem_col_bits(m)) - 1));
    load_stuck_cells(m, addrs, "after_boundary");
    live_walk_begin(m);
  end else begin
    drain_traffic(m);
    predict_soft(m);
  end
  clear_irq();
  start_soft_walk();
  rule_hold[m] = 1'b0;

  // the slide of the window at 0x40 has restored the row once the next window saves 0x48
  while (test_op_addrs[m].size() == 0 || test_op_addrs[m][$] < 12'h048) @(tb_cb);
  from = test_op_addrs[m].size();
  if (live[m]) begin
    sw_repair_live(m, row, entry);
  end else begin
    sw_repair_request(m, row, entry);
    wait_swrep_done(m, row, entry);
  end
  tb_check(entry == 0, "model does not take entry 0");
  wait_done(run_budget_cycles);
  if (live[m]) begin
    wait_cycles(4);
    live_walk_end(m);
  end
  check_run(0);
  wait_cycles(20);
  end_moves(m);
  restores = restores_in_row(m, row, from);
  $display("row 0x%0h: %0d restore writes after the request", row, restores);
  tb_check(restores >= 1, "no repair window for a row that had left the window");
  check_repair_outputs(m, "after the walk");
  check_repair_words(m);
  drain_traffic(m);
  check_row_reads(m, row);
  finish_soft_test(m);
endtask

// Rows at or above the memory's row count are refused in and out of service
task automatic test_sw_repair_row_range();
  int m;
  int rows;
  int beyond[2];
  m = small_mem();
  rows = mem_words(m) >> mem_col_bits(m);
  beyond[0] = rows;
  beyond[1] = $urandom_range(rows, 12'hFFF);
  bring_up();
  isolate(m);
  commit_idle();
  foreach (traffic[m].hot_words[i]) traffic[m].hot_words[i] = i % (1 << mem_col_bits(m));
  traffic_except(0, 0.4);
  wait_cycles(100);
  foreach (beyond[i]) begin
    longint accesses;
    accesses = monitors[m].test_accesses;
    clear_irq();
    sw_repair(m, SWREP_ROW_ANY, 1'b1, beyond[i]);
    wait_swrep_settled();
    expect_swrep_status(SWREP_REFUSED, $sformatf("free-row repair of row 0x%0h", beyond[i]));
    expect_repair_irq(1'b0, "row beyond the memory");
    tb_check(monitors[m].test_accesses == accesses, "a refused request reached the macro");
    check_repair_outputs(m, "after a row beyond the memory");
    check_repair_words(m);
  end

  // a dirty memory refuses the named entries too
  set_traffic(m, 0.0);
  run_prod(1);
  sw_repair(m, SWREP_ROW0, 1'b1, beyond[1]);
  wait_swrep_settled();
  expect_swrep_status(SWREP_REFUSED, "entry 0 of a dirty memory beyond its rows");
  check_repair_outputs(m, "after a refused repair of a dirty memory");
  check_repair_words(m);
  release_mems(1 << m);
  set_traffic(m, 0.4);
  wait_cycles(500);
  stop_traffic();
  check_traffic_seen(all_mems_mask());
endtask

// A memory heavier than the budget gets no repair window
task automatic test_sw_repair_over_budget();
  int m;
  int entry;
  int ops_before;
  m = small_mem();
  soft_bring_up(m, "", 1'b0);
  set_mem_cfg(m, 8, 1);
  set_budget(4);
  commit_idle();
  ops_before = test_op_addrs[m].size();
  sw_repair(m, SWREP_ROW_ANY, 1'b1, $urandom_range((mem_words(m) >> mem_col_bits(m)) - 1));
  wait_swrep_settled();
  expect_swrep_status(SWREP_REFUSED, "free-row repair over the budget");
  tb_check(test_op_addrs[m].size() == ops_before, "a repair window ran over the budget");
  check_repair_outputs(m, "after a repair over the budget");
  check_repair_words(m);

  // within the budget the same request runs
  set_budget(8);
  commit_idle();
  sw_repair_free(m, 12'h003, entry);
  wait_cycles(20);
  end_moves(m);
  tb_check(entry == 0, "model does not take entry 0");
  check_repair_outputs(m, "after a repair within the budget");
  check_repair_words(m);
  wait_cycles(300);
  finish_soft_test(m);
endtask

// RELEASE of a memory whose software repair is busy is refused
task automatic test_sw_repair_release_busy();
  int m;
  int addr;
  longint release_cycle;
  bit err;
  longint unsigned rdata;
  longint unsigned data;
  m = small_mem();
  set_fuse_record(m, '{row0_en: 1'b1, row0: 12'h010, row1_en: 1'b0, row1: 0, io_en: 1'b0,
                       io: 0});
  bring_up();
  isolate(m);
  commit_idle();
  traffic_except(1 << m, 0.3);
  run_prod(1);

  sw_repair(m, SWREP_ROW0, 1'b0, 12'h010);
  reg_write(ra("RELEASE"), 1 << m, 1'b1);
  wait_swrep_settled();
  expect_swrep_status(SWREP_DONE, "clear of entry 0 of a dirty memory");
  repair[m].row0_en = 1'b0;
  model_repair(m);
  check_repair_outputs(m, "after the clear");
  check_repair_words(m);
  check_soft_state(m, STATE_DIRTY, "after a RELEASE during the repair");

  // the row now reads the array, so software writes it again
  release_mems(1 << m);
  release_cycle = apb.last_cycle;
  addr = 12'h010 << mem_col_bits(m);
  data = random_word(mem_width(m));
  traffic[m].access(1'b1, addr, data, width_mask(mem_width(m)), err, rdata);
  tb_check(!err, "write after RELEASE refused");
  // Reads are served from the R+3-th cycle after the RELEASE access. A read queued at an edge
  // may still go out in that same cycle, so we queue it one cycle after the earliest one.
  while (cycle_now() < release_cycle + mem_req_stages(m) + 2) @(tb_cb);
  traffic[m].access(1'b0, addr, 0, 0, err, rdata);
  tb_check(!err && rdata == data, $sformatf("read of 0x%0h gave 0x%0h (error %0d), wrote 0x%0h",
                                            addr, rdata, err, data));
  stop_traffic();
endtask

// The walk passes over a dirty member and leaves its verdict at none
task automatic test_infield_dirty_member();
  int m;
  int other;
  longint accesses;
  m = small_mem();
  other = (NUM_MEMS > 1) ? mid_mem() : -1;
  bring_up();
  if (other >= 0) start_model_watch(other);
  isolate(m);
  commit_idle();
  traffic_except(1 << m, 0.3);
  run_prod(1);
  set_traffic(m, 0.3);
  if (other >= 0) begin
    set_mem_cfg(other, 1, 1);
    set_traffic(other, 0.0);
    start_rule_traffic(other, 0.5);
  end
  set_infield_group(1);

  accesses = monitors[m].test_accesses;
  predict_infield();
  expect_verdict[m] = VERDICT_NONE;
  expect_result[m] = '{default: 0};
  in_run[m] = 1'b0;
  clear_irq();
  start_soft_walk();
  wait_done(run_budget_cycles);
  check_run(0);
  tb_check(monitors[m].test_accesses == accesses, "the walk reached the dirty memory");
  check_soft_state(m, STATE_DIRTY, "dirty member after the walk");
  if (other >= 0)
    tb_check(expect_verdict[other] == VERDICT_PASS, "model fails the other member");
  release_mems(1 << m);
  wait_cycles(300);
  if (other >= 0) finish_soft_test(other);
  else stop_traffic();
endtask

// A commit of the algorithm group waits for the window's repair and rerun
task automatic test_infield_rerun_ucode_write();
  int m;
  int words[$];
  m = 0;
  soft_bring_up(m, "soft_first_window", 1'b1);
  for (int e = 0; e < 6; e++) words.push_back(MARCH_CM_WORDS[e]);
  load_program(0, words);
  load_program(1, words);
  set_alg(ALG_RAM0, 0, 0);
  commit_idle();
  drain_traffic(m);
  if (live[m]) live_walk_begin(m);
  else predict_soft(m);
  clear_irq();
  start_soft_walk();
  rule_hold[m] = 1'b0;
  set_alg(ALG_RAM1, 0, 0);
  reg_write(ra("CMD"), CMD_COMMIT);

  // bank 0 stays the active one through the repair and the rerun
  wait_ops(m, first_window_ops(m));
  wait_cycles(10);
  write_ucode(0, 0, MARCH_CM_WORDS[0], 1'b1);
  wait_done(run_budget_cycles);
  if (live[m]) begin
    wait_cycles(4);
    live_walk_end(m);
  end
  check_run(0);
  wait_cycles(20);
  end_moves(m);
  check_soft_view(m, "after the walk");
  tb_check(expect_soft[m] == MEMST_SOFT_REPAIRED, "model does not repair the first window");
  expect_ops(m, expect_reruns[m] * window_program_ops(ALG_ROM), "walk with an algorithm commit");
  active_cfg = shadow_cfg;
  finish_soft_test(m);
endtask

// A window keeps the SOFT_REPAIR value of its open, whatever a commit says during it
task automatic test_infield_soft_repair_commit();
  int m;
  m = 0;
  soft_bring_up(m, "soft_first_window", 1'b1);
  drain_traffic(m);
  if (live[m]) live_walk_begin(m);
  else predict_soft(m);
  clear_irq();
  start_soft_walk();
  rule_hold[m] = 1'b0;
  wait_ops(m, $urandom_range(WINDOW_WORDS + 1, first_window_ops(m) - 20));
  set_soft_repair(1'b0);
  reg_write(ra("CMD"), CMD_COMMIT);
  wait_done(run_budget_cycles);
  if (live[m]) begin
    wait_cycles(4);
    live_walk_end(m);
  end
  check_run(0);
  wait_cycles(20);
  end_moves(m);
  check_soft_view(m, "after a commit that clears SOFT_REPAIR");
  tb_check(expect_soft[m] == MEMST_SOFT_REPAIRED, "model does not repair the first window");
  finish_soft_test(m);
endtask

// rst_ni at points of a repair window: the request ends without an outcome, the update is whole
// or absent, and the image shows which after its refresh
task automatic test_sw_repair_rst_ctrl();
  int m;
  int step;
  m = small_mem();
  soft_bring_up(m, "", 1'b0);

  // the offsets spread over the chain rotation and the window around it
  step = (NUM_MEMS * 31 + 60) / 3;
  for (int round = 0; round < 6; round++) begin
    int row;
    bit [31:0] word0;
    bit [31:0] status;
    int polls;
    tb_repair_t found;
    if (repair[m].row0_en && repair[m].row1_en) break;
    row = $urandom_range((mem_words(m) >> mem_col_bits(m)) - 1);
    if ((repair[m].row0_en && repair[m].row0 == row) ||
        (repair[m].row1_en && repair[m].row1 == row))
      continue;
    sw_repair(m, SWREP_ROW_ANY, 1'b1, row);
    wait_cycles(round * step);
    pulse_rst($urandom_range(1, 3));
    wait_cycles(RESYNC_CYCLES);
    reg_write(ra("IRQ_ENABLE"), IRQ_DONE | IRQ_FAIL | IRQ_REPAIR);
    reg_read(ra("STATUS"), status);
    tb_check(((status >> STATUS_SWREP_SHIFT) & 3) == SWREP_IDLE,
             $sformatf("software repair status %0d after rst_ni",
                       (status >> STATUS_SWREP_SHIFT) & 3));

    // the outputs say whether the update was applied, and the image must agree
    @(tb_cb);
    found.row0_en = func_vifs[m].cb.rep_row_en[0];
    found.row0 = func_vifs[m].cb.rep_row0;
    found.row1_en = func_vifs[m].cb.rep_row_en[1];
    found.row1 = func_vifs[m].cb.rep_row1;
    found.io_en = repair[m].io_en;
    found.io = repair[m].io;
    if (!found.row0_en) found.row0 = 0;
    if (!found.row1_en) found.row1 = 0;
    tb_check(found == repair[m] ||
             (found.row0_en == 1'b1 && found.row0 == row && !repair[m].row0_en) ||
             (found.row1_en == 1'b1 && found.row1 == row && repair[m].row0_en &&
              !repair[m].row1_en), $sformatf("repair outputs %s after rst_ni, before %s",
                                             repair_text(found), repair_text(repair[m])));
    $display("round %0d: rst_ni %0d cycles after the request, row 0x%0h %s", round, round * step,
             row, (found == repair[m]) ? "not written" : "written");

    // A written entry comes with the row's data, because the collar restores its window into the
    // spare row on its own. The model moves the row the same way, so a lost restore shows up in
    // the row reads below.
    if (found != repair[m]) begin
      int entry;
      entry = olm_sw_repair_free(m, row);
      tb_check(entry == (repair[m].row0_en ? 1 : 0),
               $sformatf("model takes entry %0d for row 0x%0h", entry, row));
      load_model_repair(m);
      tb_check(repair[m] == found,
               {"model repair ", repair_text(repair[m]), ", outputs ", repair_text(found)});
    end
    drain_traffic(m);
    check_row_reads(m, row);
    rule_hold[m] = 1'b0;
    select_mem(m);
    polls = 0;
    do begin
      reg_read(ra("REPAIR_W0"), word0);
      polls++;
    end while (word0 != fuse_w0(found) && polls < 1000);
    check_repair_words(m);
    wait_cycles(200);
  end
  finish_soft_test(m);
endtask

// mem_rst_ni during a soft repair into entry 1, with entry 0 loaded from the fuses
task automatic test_infield_memrst_row_repair();
  tb_repair_t fuse;
  fuse = '{row0_en: 1'b1, row0: 12'h1C4, row1_en: 1'b0, row1: 0, io_en: 1'b0, io: 0};
  set_fuse_record(0, fuse);
  soft_bring_up(0, "soft_first_window", 1'b1);
  check_repair_words(0);
  soft_reset_rounds(0, fuse, 4, 1);
  finish_soft_test(0);
endtask

// One stuck cell in every fourth row, as many as a fault list takes: both spares go in the first
// rows and every later failing window finds no free entry
task automatic test_infield_soft_repair_column_time();
  string path;
  int file;
  soft_bring_up(0, "", 1'b1);
  path = scratch_file($sformatf("soft_column_m%0d_s%0d.faults", NUM_MEMS, test_seed));
  file = $fopen(path, "w");
  if (file == 0) begin
    tb_fail($sformatf("cannot write the fault list %s", path));
    return;
  end
  $fdisplay(file, "# bit 9 of column 1 stuck at 1 in every fourth row, written by the test");
  for (int row = 0; row < (mem_words(0) >> mem_col_bits(0)); row += 4)
    $fdisplay(file, "0 sa1 0x%0h.9", (row << mem_col_bits(0)) | 1);
  $fclose(file);
  load_faults(path);
  mark_fault_words(0);
  traffic[0].max_wait = 0;
  run_soft(0);
  $display("MEASURED infield_soft_column_cycles=%0d max_wait=%0d", last_run_cycles,
           traffic[0].max_wait);
  tb_check(expect_soft[0] == (MEMST_SOFT_REPAIRED | MEMST_SOFT_EXHAUSTED) &&
           olm_soft_count(0) == 2, "model differs for the stuck rows");
  tb_check(last_run_cycles >= 0 && last_run_cycles <= 220_000,
           $sformatf("in-field March C- with 256 stuck rows took %0d cycles, target 220000",
                     last_run_cycles));
  tb_check(traffic[0].max_wait <= 4,
           $sformatf("a functional request waited %0d cycles", traffic[0].max_wait));
  expect_ops(0, expect_reruns[0] * window_program_ops(ALG_ROM), "walk over the stuck rows");
  finish_soft_test(0);
endtask


//-------------------------------------------------------------------------------------------------
// Writes swept over a soft repair

localparam int SWEEP_ROUNDS = 12;

// Test operations of the first window's save, pass and rerun, the slide to base 4 and that
// window's pass, and the restores of row 1 in the slide to base 8
function automatic int sweep_ops(int m);
  /*verilator no_inline_task*/
  return 2 * WINDOW_WORDS + 3 * int'(window_program_ops(ALG_ROM)) + WINDOW_SLIDE;
endfunction

// One write in every SWEEP_ROUNDS cycles from the first save read, at a phase that each round
// moves by one cycle, to row 1 and the words next to it
task automatic sweep_writer(int m, int round);
  /*verilator no_inline_task*/
  int targets[$];
  longint first;
  int count;
  count = 0;
  for (int c = 0; c < (1 << mem_col_bits(m)); c++) targets.push_back((1 << mem_col_bits(m)) + c);
  targets.push_back((1 << mem_col_bits(m)) - 1);
  targets.push_back(2 << mem_col_bits(m));
  while (infield_test_cycles[m].size() == 0) @(tb_cb);
  first = infield_test_cycles[m][0];
  while (infield_test_cycles[m].size() < sweep_ops(m) + 2) begin
    @(tb_cb);
    if ((cycle_now() - first) % SWEEP_ROUNDS == round) begin
      func_request_t request;
      request.we = 1'b1;
      request.addr = targets[count % targets.size()];
      request.wdata = random_word(64);
      request.mask = traffic[m].pick_mask();
      traffic[m].directed.push_front(request);
      if (count % 3 == 0) begin
        request.we = 1'b0;
        traffic[m].directed.push_back(request);
      end
      count++;
    end
  end
endtask

// Cycle of the first test-side read and of the last test-side write of a word in this walk
function automatic void save_restore_cycles(int m, int addr, output longint save,
                                            output longint restore);
  /*verilator no_inline_task*/
  save = -1;
  restore = -1;
  for (int i = 0; i < test_op_addrs[m].size(); i++) begin
    if (test_op_addrs[m][i] != addr) continue;
    if (!test_op_write[m][i] && save < 0) save = infield_test_cycles[m][i];
    if (test_op_write[m][i]) restore = infield_test_cycles[m][i];
  end
endfunction

// Row 1 of memory 0 fails in the first window, takes a spare and is restored into it by the
// slide to base 8. Writes land before the save, during the save, between the save and the
// update, during the rerun, after it and after the restore.
task automatic test_infield_repair_write_sweep();
  int m;
  int phases[6];
  string names[6];
  m = 0;
  names = '{"before the save", "in the save's cycles", "before the update", "in the rerun",
            "after the rerun", "after the restore"};
  live_writes = 1'b1;
  soft_bring_up(m, "soft_first_window", 1'b1, 0.3);
  for (int round = 0; round < SWEEP_ROUNDS; round++) begin
    longint rerun_from;
    longint rerun_to;
    if (round > 0) begin
      drain_traffic(m);
      pulse_mem_rst(2);
      wait_all_ready(mem_rst_release_cycle);
      wait_check_enable(1'b1);
      live_resync(m);
      repair[m] = '{default: 0};
      model_repair(m);
      for (int a = 0; a < 3 << mem_col_bits(m); a++) begin
        bit err;
        longint unsigned rdata;
        traffic[m].access(1'b1, a, random_word(64), width_mask(64), err, rdata);
      end
      rule_hold[m] = 1'b0;
      wait_cycles(50);
    end
    live_write_cycles[m].delete();
    live_write_addrs[m].delete();
    fork
      sweep_writer(m, round);
      run_soft_live(m);
    join
    tb_check(expect_soft[m] == MEMST_SOFT_REPAIRED && expect_reruns[m] == 1 &&
             repair[m].row0_en && repair[m].row0 == 1,
             $sformatf("round %0d: model repair %s", round, repair_text(repair[m])));
    rerun_from = infield_test_cycles[m][WINDOW_WORDS + window_program_ops(ALG_ROM)];
    rerun_to = infield_test_cycles[m][WINDOW_WORDS + 2 * window_program_ops(ALG_ROM) - 1];
    for (int i = 0; i < live_write_cycles[m].size(); i++) begin
      longint save;
      longint restore;
      longint at;
      int addr;
      addr = live_write_addrs[m][i];
      if ((addr >> mem_col_bits(m)) != 1) continue;
      save_restore_cycles(m, addr, save, restore);
      at = live_write_cycles[m][i];
      if (at < save) phases[0]++;
      else if (at <= save + 2) phases[1]++;
      else if (at < rerun_from) phases[2]++;
      else if (at <= rerun_to) phases[3]++;
      else if (at < restore) phases[4]++;
      else phases[5]++;
    end
    drain_traffic(m);
    check_row_reads(m, 1);
    rule_hold[m] = 1'b0;
  end
  foreach (phases[i]) begin
    $display("writes to row 1 %s: %0d", names[i], phases[i]);
    tb_check(phases[i] > 0, $sformatf("no write to row 1 %s", names[i]));
  end
  finish_soft_test(m);
endtask

//-------------------------------------------------------------------------------------------------
// Followed software repair in service

// A third of the followed traffic also goes to the row of a request
function automatic void focus_row(int m, int row);
  /*verilator no_inline_task*/
  for (int c = 0; c < (1 << mem_col_bits(m)); c++)
    live_focus[m].push_back((row << mem_col_bits(m)) | c);
endfunction

// A free-row request on a followed memory. The model takes the entry once the row is
// redirected, so the request must reach it before the window boundary that serves it.
task automatic sw_repair_live(int m, int row, output int entry);
  /*verilator no_inline_task*/
  sw_repair_live_request(m, row);
  sw_repair_live_result(m, row, entry);
endtask

task automatic sw_repair_live_request(int m, int row);
  /*verilator no_inline_task*/
  focus_row(m, row);
  if (olm_live_sw_repair(m, row) < 0)
    tb_fail($sformatf("model refused a request for row 0x%0h of memory %0d", row, m));
  sw_repair(m, SWREP_ROW_ANY, 1'b1, row);
endtask

task automatic sw_repair_live_result(int m, int row, output int entry);
  /*verilator no_inline_task*/
  wait_swrep_settled();
  entry = olm_live_sw_result(m);
  tb_check(entry != -3, $sformatf("memory %0d: the model never served the request for row 0x%0h",
                                  m, row));
  load_model_repair(m);
  wait_swrep_done(m, row, entry);
endtask

task automatic test_sw_repair_in_service_writes();
  int m;
  int other;
  int row;
  int entry;
  int before_ops;
  m = 0;
  other = (NUM_MEMS > 1) ? mid_mem() : -1;
  soft_bring_up(m, "sa1", 1'b0, 0.5, other);

  // no run: the repair window over the row with the stuck cell
  before_ops = test_op_addrs[m].size();
  sw_repair_live(m, 12'h297, entry);
  tb_check(entry == 0, "model does not take entry 0");
  tb_check(test_op_addrs[m].size() - before_ops == 2 << mem_col_bits(m) &&
           ops_in_row(m, 12'h297, before_ops) == 2 << mem_col_bits(m),
           $sformatf("repair window: %0d test operations, %0d in the row",
                     test_op_addrs[m].size() - before_ops, ops_in_row(m, 12'h297, before_ops)));
  check_repair_outputs(m, "after the repair window");
  check_repair_words(m);
  drain_traffic(m);
  check_row_reads(m, 12'h297);
  rule_hold[m] = 1'b0;

  // the same row again: a repair window, then refused without the repair interrupt
  clear_irq();
  sw_repair_live(m, 12'h297, entry);
  tb_check(entry == -2, "model does not refuse a row already in a spare");
  check_repair_outputs(m, "after a repair of a row already in a spare");
  check_repair_words(m);

  // an in-field walk on another memory
  if (other >= 0) begin
    isolate(other);
    set_infield_group(1);
    predict_infield();
    clear_irq();
    start_soft_walk();
    wait_window_open(other);
    before_ops = test_op_addrs[m].size();
    sw_repair_live(m, 12'h300, entry);
    tb_check(entry == 1, "model does not take entry 1");
    tb_check(ops_in_row(m, 12'h300, before_ops) == 2 << mem_col_bits(m),
             "repair window during a walk on another memory");
    wait_done(run_budget_cycles);
    check_run(0);
    check_repair_words(m);
    isolate(m);
    set_infield_group(1);
  end

  // a walk on the same memory, row outside the live window
  row = (mem_words(m) >> mem_col_bits(m)) - 3;
  live_walk_begin(m);
  clear_irq();
  start_soft_walk();
  wait_cycles($urandom_range(300, 3000));
  sw_repair_live(m, row, entry);
  tb_check(entry == ((other >= 0) ? -1 : 1), $sformatf("model takes entry %0d", entry));
  wait_done(run_budget_cycles);
  wait_cycles(4);
  live_walk_end(m);
  check_run(0);
  wait_cycles(20);
  check_repair_outputs(m, "after the walk");
  check_repair_words(m);
  drain_traffic(m);
  check_row_reads(m, row);
  finish_soft_test(m);
endtask

// A stuck cell in a row that the live window holds, repaired by a free-row request
task automatic test_sw_repair_live_window_writes();
  int m;
  int row;
  int entry;
  int addrs[$];
  m = small_mem();
  soft_bring_up(m, "", 1'b0);
  row = (mem_words(m) >> mem_col_bits(m)) / 2 + $urandom_range(0, 7);
  addrs.push_back((row << mem_col_bits(m)) | $urandom_range((1 << mem_col_bits(m)) - 1));
  load_stuck_cells(m, addrs, "sw_live_window");
  live_walk_begin(m);
  clear_irq();
  start_soft_walk();
  while (test_op_addrs[m].size() == 0 ||
         (test_op_addrs[m][$] >> mem_col_bits(m)) != row) begin
    @(tb_cb);
    if (irq_done_rise >= 0) break;
  end
  tb_check(irq_done_rise < 0, "the walk ended before it reached the row");
  sw_repair_live(m, row, entry);
  tb_check(entry == 0, "model does not take entry 0");
  wait_done(run_budget_cycles);
  wait_cycles(4);
  live_walk_end(m);
  check_run(0);
  wait_cycles(20);
  expect_ops(m, 0, "software repair inside the live window");
  check_repair_outputs(m, "after the walk");
  check_repair_words(m);
  drain_traffic(m);
  check_row_reads(m, row);
  finish_soft_test(m);
endtask

//-------------------------------------------------------------------------------------------------
// Followed aborts and resets around a window

task automatic test_infield_abort_writes();
  int m;
  longint abort_cycle;
  bit [31:0] status;
  m = mid_mem();
  soft_bring_up(m, "", 1'b0);
  scatter_stuck_cells(m, 12, "infield_abort");
  set_alg(ALG_ROM, $urandom_range(3), $urandom_range(1));
  commit_idle();

  live_walk_begin(m);
  clear_irq();
  start_soft_walk();
  wait_cycles($urandom_range(50, 40 * mem_words(m)));
  reg_read(ra("STATUS"), status);
  tb_check(status & STATUS_RUN_ACTIVE, "in-field run ended before the abort");
  olm_live_cut(m);
  reg_write(ra("CMD"), CMD_ABORT);
  abort_cycle = apb.last_cycle;
  wait_done(4000);
  $display("abort at cycle %0d, done %0d cycles later", abort_cycle, irq_done_rise - abort_cycle);
  wait_cycles(4);
  live_walk_aborted(m);
  check_run(0);
  tb_check(ops_between(m, abort_cycle + 200, cycle_now()) == 0,
           $sformatf("memory %0d: test operations more than 200 cycles after the abort", m));
  check_service_state(m, "state after the abort");
  wait_cycles(300);
  tb_check(ops_between(m, abort_cycle + 200, cycle_now()) == 0,
           $sformatf("memory %0d: test operations after the aborted run", m));

  run_soft(m);
  finish_soft_test(m);
endtask

// rst_ni alone: the collar restores its window on its own, under followed writes
task automatic test_infield_rst_ctrl_writes();
  int m;
  longint fall_cycle;
  int restores;
  bit [31:0] status;
  m = mid_mem();
  soft_bring_up(m, "", 1'b0);
  scatter_stuck_cells(m, 12, "infield_rst_ctrl");

  live_walk_begin(m);
  clear_irq();
  start_soft_walk();
  wait_window_open(m);
  wait_cycles($urandom_range(0, 100));
  fall_cycle = cycle_now();
  olm_live_cut(m);
  pulse_rst($urandom_range(1, 20));
  infield_group_shadow = 0;
  infield_group_active = 0;
  wait_cycles(RESYNC_CYCLES + 400);

  restores = ops_between(m, fall_cycle + 6, cycle_now());
  $display("memory %0d: %0d test-side accesses after rst_ni", m, restores);
  tb_check(restores <= WINDOW_WORDS,
           $sformatf("memory %0d: %0d test-side accesses after rst_ni, at most %0d", m,
                     restores, WINDOW_WORDS));
  tb_check(ops_between(m, cycle_now() - 200, cycle_now()) == 0,
           $sformatf("memory %0d: test operations go on after rst_ni", m));
  tb_check(irq_done_rise < 0, "done interrupt after rst_ni");
  if (olm_live_walk_end(m) < 0) tb_fail("the collar left words redirected after rst_ni");
  check_verdicts();
  reg_read(ra("STATUS"), status);
  tb_check(!(status & STATUS_RUN_ACTIVE), "run still active after rst_ni");
  reg_expect(ra("MODE"), 0, 32'hF1, "MODE after rst_ni");
  check_service_state(m, "state after rst_ni");

  reg_write(ra("IRQ_ENABLE"), IRQ_DONE | IRQ_FAIL | IRQ_REPAIR);
  isolate(m);
  set_soft_repair(1'b0);
  set_infield_group(1);
  run_soft(m);
  finish_soft_test(m);
endtask

// mem_rst_ni alone: the window is dropped, and data is compared again once written
task automatic test_infield_memrst_writes();
  int m;
  m = mid_mem();
  soft_bring_up(m, "", 1'b0);
  scatter_stuck_cells(m, 12, "infield_memrst");

  live_walk_begin(m);
  clear_irq();
  start_soft_walk();
  wait_window_open(m);
  wait_cycles($urandom_range(0, 100));
  pulse_mem_rst($urandom_range(1, 20));
  wait_all_ready(mem_rst_release_cycle);
  $display("func_ready_o high %0d cycles after mem_rst_ni", cycle_now() - mem_rst_release_cycle);
  wait_check_enable(1'b1);
  live_resync(m);
  wait_done(run_budget_cycles);
  live_walk_aborted(m);
  check_run(0);
  check_service_state(m, "state after mem_rst_ni");
  wait_cycles(2000);

  run_soft(m);
  finish_soft_test(m);
endtask

//-------------------------------------------------------------------------------------------------
// Writes swept over the saves of the first window

localparam int SAVE_OFFSET_LOW = -2;
localparam int SAVE_OFFSETS = 5;

// Cycles counted from the save read of the word to the first cycle of each write request to it,
// per memory, for offsets SAVE_OFFSET_LOW on
int save_hits[MAX_MEMS][SAVE_OFFSETS];

// Requests to one word in most cycles, so the saves issue in free cycles and by stealing
task automatic save_stream(int m, int word, int delay);
  /*verilator no_inline_task*/
  while (infield_test_cycles[m].size() == 0) @(tb_cb);
  repeat (delay) @(tb_cb);
  for (int n = 0; n < 24; n++) begin
    @(tb_cb);
    if (traffic[m].directed.size() == 0 && chance(0.75)) begin
      func_request_t request;
      request.we = chance(0.7);
      request.addr = word;
      request.wdata = random_word(64);
      request.mask = request.we ? traffic[m].pick_mask() : random_word(64);
      traffic[m].directed.push_back(request);
    end
  end
endtask

task automatic save_sweep_round(int m, int word, int delay);
  /*verilator no_inline_task*/
  longint save;
  longint restore;
  live_write_cycles[m].delete();
  live_write_addrs[m].delete();
  live_write_presented[m].delete();
  live_walk_begin(m);
  clear_irq();
  start_soft_walk();
  save_stream(m, word, delay);
  wait_ops(m, WINDOW_WORDS + 12);
  olm_live_cut(m);
  reg_write(ra("CMD"), CMD_ABORT);
  wait_done(4000);
  wait_cycles(4);
  live_walk_aborted(m);
  check_run(0);

  save_restore_cycles(m, word, save, restore);
  tb_check(save >= 0, $sformatf("memory %0d: no save read of 0x%0h", m, word));
  for (int i = 0; i < live_write_addrs[m].size(); i++) begin
    longint offset;
    if (live_write_addrs[m][i] != word) continue;
    offset = live_write_presented[m][i] - save;
    if (offset >= SAVE_OFFSET_LOW && offset < SAVE_OFFSET_LOW + SAVE_OFFSETS)
      save_hits[m][offset - SAVE_OFFSET_LOW]++;
  end
  drain_traffic(m);
  check_row_reads(m, word >> mem_col_bits(m));
  rule_hold[m] = 1'b0;
endtask

// Memory 0 has two stages each way and memory 1 none, so their saves sit at different distances
// from the engine
task automatic test_infield_save_sweep_writes();
  int mems[$];
  mems.push_back(0);
  if (NUM_MEMS > 1) begin
    mems.push_back(small_mem());
    live[small_mem()] = 1'b1;
  end
  soft_bring_up(0, "", 1'b0, 0.0, (NUM_MEMS > 1) ? small_mem() : -1);
  foreach (mems[i]) begin
    int addrs[$];
    for (int a = 3; a < WINDOW_WORDS; a++) addrs.push_back(a);
    load_stuck_cells(mems[i], addrs, "save_sweep");
  end

  foreach (mems[i]) begin
    int m;
    bit all_hit;
    int round;
    m = mems[i];
    isolate(m);
    set_infield_group(1);
    set_traffic(m, 0.0);
    round = 0;
    do begin
      save_sweep_round(m, 3 + round % 5, (round / 5) % 4);
      round++;
      all_hit = 1'b1;
      for (int k = 0; k < SAVE_OFFSETS; k++) all_hit &= save_hits[m][k] > 0;
    end while (round < 60 && !(all_hit && round >= 20));
    for (int k = 0; k < SAVE_OFFSETS; k++) begin
      $display("memory %0d: %0d writes presented %0d cycles from the save read of their word", m,
               save_hits[m][k], k + SAVE_OFFSET_LOW);
      tb_check(save_hits[m][k] > 0,
               $sformatf("memory %0d: no write presented %0d cycles from the save read", m,
                         k + SAVE_OFFSET_LOW));
    end
  end
  finish_soft_test(0);
endtask

//-------------------------------------------------------------------------------------------------
function automatic bit is_repair_test(string name);
  /*verilator no_inline_task*/
  case (name)
    "infield_soft_repair", "infield_soft_repair_exhausted", "infield_soft_repair_spare_fail",
    "infield_soft_repair_after_rst", "infield_window_edge_soft_repair",
    "infield_abort_during_repair", "infield_mem_rst_during_repair", "boot_during_soft_repair",
    "sw_repair_in_service", "sw_repair_live_window", "infield_rst_during_save",
    "infield_mem_rst_mid_window", "infield_busy_abort", "infield_restore_collision",
    "infield_rowfast_commit", "infield_abort_fifo_full", "infield_retention_select",
    "infield_cm_time_soft", "infield_cm_time_soft_repair", "infield_soft_repair_in_spare",
    "infield_sw_repair_staying_row", "infield_sw_repair_after_boundary", "sw_repair_row_range",
    "sw_repair_over_budget", "sw_repair_release_busy", "infield_dirty_member",
    "infield_rerun_ucode_write", "infield_soft_repair_commit", "sw_repair_rst_ctrl",
    "infield_memrst_row_repair", "infield_soft_repair_column_time",
    "infield_repair_write_sweep":
      return 1'b1;
    default: return is_live_test(name);
  endcase
endfunction

// The followed variants of the soft repair tests
function automatic bit is_live_test(string name);
  /*verilator no_inline_task*/
  case (name)
    "infield_soft_repair_writes", "infield_soft_repair_exhausted_writes",
    "infield_soft_repair_spare_fail_writes", "infield_soft_repair_in_spare_writes",
    "infield_soft_repair_after_rst_writes", "infield_window_edge_soft_repair_writes",
    "infield_retention_select_writes", "infield_cm_time_soft_repair_writes",
    "infield_soft_repair_column_time_writes", "sw_repair_in_service_writes",
    "sw_repair_live_window_writes", "infield_abort_writes", "infield_rst_ctrl_writes",
    "infield_memrst_writes", "infield_abort_during_repair_writes",
    "infield_mem_rst_during_repair_writes", "infield_save_sweep_writes",
    "infield_rst_during_save_writes", "infield_mem_rst_mid_window_writes",
    "infield_busy_abort_writes", "infield_restore_collision_writes",
    "infield_rowfast_commit_writes", "infield_abort_fifo_full_writes",
    "infield_rerun_ucode_write_writes", "infield_soft_repair_commit_writes",
    "infield_sw_repair_staying_row_writes", "infield_sw_repair_after_boundary_writes":
      return 1'b1;
    default: return 1'b0;
  endcase
endfunction

task automatic run_repair_test(string name);
  if (is_live_test(name)) live_writes = 1'b1;
  case (name)
    "sw_repair_in_service_writes": test_sw_repair_in_service_writes();
    "sw_repair_live_window_writes": test_sw_repair_live_window_writes();
    "infield_abort_writes": test_infield_abort_writes();
    "infield_rst_ctrl_writes": test_infield_rst_ctrl_writes();
    "infield_memrst_writes": test_infield_memrst_writes();
    "infield_save_sweep_writes": test_infield_save_sweep_writes();
    default: run_repair_case(is_live_test(name) ? name.substr(0, name.len() - 8) : name);
  endcase
endtask

task automatic run_repair_case(string name);
  case (name)
    "infield_soft_repair": test_infield_soft_repair();
    "infield_soft_repair_exhausted": test_infield_soft_repair_exhausted();
    "infield_soft_repair_spare_fail": test_infield_soft_repair_spare_fail();
    "infield_soft_repair_after_rst": test_infield_soft_repair_after_rst();
    "infield_window_edge_soft_repair": test_infield_window_edge_soft_repair();
    "infield_abort_during_repair": test_infield_abort_during_repair();
    "infield_mem_rst_during_repair": test_infield_mem_rst_during_repair();
    "boot_during_soft_repair": test_boot_during_soft_repair();
    "sw_repair_in_service": test_sw_repair_in_service();
    "sw_repair_live_window": test_sw_repair_live_window();
    "infield_rst_during_save": test_infield_rst_during_save();
    "infield_mem_rst_mid_window": test_infield_mem_rst_mid_window();
    "infield_busy_abort": test_infield_busy_abort();
    "infield_restore_collision": test_infield_restore_collision();
    "infield_rowfast_commit": test_infield_rowfast_commit();
    "infield_abort_fifo_full": test_infield_abort_fifo_full();
    "infield_retention_select": test_infield_retention_select();
    "infield_cm_time_soft": test_infield_cm_time_soft(1'b0);
    "infield_cm_time_soft_repair": test_infield_cm_time_soft(1'b1);
    "infield_soft_repair_in_spare": test_infield_soft_repair_in_spare();
    "infield_sw_repair_staying_row": test_infield_sw_repair_staying_row();
    "infield_sw_repair_after_boundary": test_infield_sw_repair_after_boundary();
    "sw_repair_row_range": test_sw_repair_row_range();
    "sw_repair_over_budget": test_sw_repair_over_budget();
    "sw_repair_release_busy": test_sw_repair_release_busy();
    "infield_dirty_member": test_infield_dirty_member();
    "infield_rerun_ucode_write": test_infield_rerun_ucode_write();
    "infield_soft_repair_commit": test_infield_soft_repair_commit();
    "sw_repair_rst_ctrl": test_sw_repair_rst_ctrl();
    "infield_memrst_row_repair": test_infield_memrst_row_repair();
    "infield_soft_repair_column_time": test_infield_soft_repair_column_time();
    "infield_repair_write_sweep": test_infield_repair_write_sweep();
    default: tb_fail($sformatf("no test named %s", name));
  endcase
endtask
