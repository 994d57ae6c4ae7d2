// Top-level tests of in-field runs, included in tb

import "DPI-C" function int olm_run_infield(input int mem, input int alg, input int background,
                                            input int either_down);

localparam int MODE_INFIELD_GROUP_SHIFT = 4;
localparam int WINDOW_WORDS = 8;
localparam int WINDOW_SLIDE = 4;

int infield_group_shadow;
int infield_group_active;
longint infield_refused[MAX_MEMS];
longint infield_test_cycles[MAX_MEMS][$];
bit avoid_traffic_stop;

//-------------------------------------------------------------------------------------------------
// Checking

// The shared functional monitor checks every memory. For the members of a run we also record
// the cycles of their test-side accesses and count their refusals.
task automatic infield_watch(int m);
  virtual ol_func_if vif;
  bit prev_transfer;
  bit prev_men;
  int prev_addr;
  int prev_mem_addr;
  vif = func_vifs[m];
  prev_transfer = 1'b0;
  prev_men = 1'b0;
  forever begin
    @(vif.mon);
    if (!vif.rst_n) begin
      prev_transfer = 1'b0;
      prev_men = 1'b0;
      continue;
    end

    if (prev_transfer && vif.mon.err) infield_refused[m]++;
    if (prev_men && !(prev_transfer && !vif.mon.err && prev_mem_addr == prev_addr))
      infield_test_cycles[m].push_back(cycle_now() - 1);

    prev_transfer = vif.mon.req && vif.mon.ready;
    prev_addr = int'(vif.mon.addr);
    prev_men = vif.mon.men;
    prev_mem_addr = int'(vif.mon.mem_addr);
  end
endtask

task automatic watch_members(int mask);
  for (int m = 0; m < NUM_MEMS; m++) begin
    automatic int k = m;
    if (!((mask >> m) & 1)) continue;
    fork
      infield_watch(k);
    join_none
  end
  #0;
endtask

// Random traffic on one memory that never touches one word, through the directed queue
task automatic traffic_avoiding(int m, real load, int avoid);
  avoid_traffic_stop = 1'b0;
  while (!avoid_traffic_stop) begin
    @(tb_cb);
    if (traffic[m].directed.size() == 0 && chance(load)) begin
      func_request_t request;
      do request.addr = $urandom_range(mem_words(m) - 1); while (request.addr == avoid);
      request.we = chance(0.5);
      request.wdata = random_word(64);
      request.mask = request.we ? traffic[m].pick_mask() : random_word(64);
      traffic[m].directed.push_back(request);
    end
  end
endtask

function automatic int windows_of(int m);
  return (mem_words(m) - WINDOW_WORDS) / WINDOW_SLIDE + 1;
endfunction

// Saves and restores cover every word once each, the elements run over every window
function automatic longint expected_test_ops(int m, int alg);
  longint ops;
  ops = 0;
  for (int e = 0; e < program_length(alg); e++) ops += element_ops(alg, e);
  return longint'(windows_of(m)) * WINDOW_WORDS * ops + 2 * mem_words(m);
endfunction

function automatic int ops_between(int m, longint from_cycle, longint to_cycle);
  int count;
  count = 0;
  for (int i = 0; i < infield_test_cycles[m].size(); i++)
    if (infield_test_cycles[m][i] >= from_cycle && infield_test_cycles[m][i] <= to_cycle) count++;
  return count;
endfunction

task automatic check_no_refusals(int mask);
  for (int m = 0; m < NUM_MEMS; m++)
    if (((mask >> m) & 1) && infield_refused[m] != 0)
      tb_fail($sformatf("memory %0d: %0d functional requests refused while in service", m,
                        infield_refused[m]));
endtask

//-------------------------------------------------------------------------------------------------
// Configuration, prediction and runs

// In-field addressing is column-fast whatever MODE selects, so the address mode is random
task automatic set_infield_group(int group);
  int addr_mode;
  addr_mode = $urandom_range(1);
  reg_write(ra("MODE"), (group << MODE_INFIELD_GROUP_SHIFT) | (addr_mode ? MODE_ROW_FAST : 0));
  shadow_cfg.addr_mode = addr_mode;
  infield_group_shadow = group;
  commit_idle();
  infield_group_active = infield_group_shadow;
endtask

function automatic void predict_infield();
  expect_first_valid = 1'b0;
  expect_first_mem = 0;
  expect_any_fail = 1'b0;
  run_budget_cycles = 2000;
  for (int m = 0; m < NUM_MEMS; m++) begin
    tb_result_t result;
    in_run[m] = active_cfg.group[m] == infield_group_active;
    if (!in_run[m]) continue;
    expect_result[m] = '{default: 0};
    if (active_cfg.weight[m] > active_cfg.budget) begin
      expect_verdict[m] = VERDICT_SKIPPED;
      continue;
    end
    model_repair(m);
    if (olm_run_infield(m, active_cfg.alg, active_cfg.background, active_cfg.either_down) < 0)
      tb_fail($sformatf("model refused the in-field run of memory %0d", m));
    result.verdict = olm_verdict(m);
    result.ff_valid = olm_ff_valid(m) != 0;
    result.ff_addr = olm_ff_addr(m);
    result.ff_element = olm_ff_element(m);
    result.ff_step = olm_ff_step(m);
    result.ff_expected = olm_ff_expected(m);
    result.ff_actual = olm_ff_actual(m);
    result.misr = 0;
    expect_result[m] = result;
    expect_verdict[m] = result.verdict;
    if (result.verdict == VERDICT_FAIL) begin
      expect_any_fail = 1'b1;
      if (!expect_first_valid) begin
        expect_first_valid = 1'b1;
        expect_first_mem = m;
      end
    end
    run_budget_cycles += 100 * mem_words(m) + 2000;
  end
endfunction

task automatic start_infield();
  for (int m = 0; m < NUM_MEMS; m++) infield_test_cycles[m].delete();
  reg_write(ra("CMD"), CMD_RUN_INFIELD);
  last_cmd_cycle = apb.last_cycle;
endtask

task automatic run_infield();
  predict_infield();
  clear_irq();
  start_infield();
  wait_done(run_budget_cycles);
  last_run_cycles = irq_done_rise - last_cmd_cycle;
  $display("in-field run of group %0d: %0d cycles from the CMD access to irq_done_o",
           infield_group_active, last_run_cycles);
  check_run(0);
endtask

// An aborted run: no record, no fail, the memory stays in service
function automatic void expect_aborted(int m);
  expect_verdict[m] = VERDICT_ABORTED;
  expect_result[m] = '{default: 0};
  expect_state[m] = STATE_SERVICE;
  expect_first_valid = 1'b0;
  expect_any_fail = 1'b0;
endfunction

task automatic wait_window_open(int m);
  bit [31:0] status;
  int polls;
  select_mem(m);
  polls = 0;
  do begin
    reg_read(ra("MEM_STATUS"), status);
    polls++;
  end while (status[6:4] != STATE_WINDOW && polls < 2000);
  tb_check(status[6:4] == STATE_WINDOW,
           $sformatf("memory %0d never showed the window state, last 0x%08h", m, status));
endtask

task automatic check_service_state(int m, string what);
  select_mem(m);
  reg_expect(ra("MEM_STATUS"), STATE_SERVICE << MEMST_STATE_SHIFT, 32'h70, what);
endtask

//-------------------------------------------------------------------------------------------------
// Tests

task automatic test_infield_cm_time();
  longint expected_ops;
  bring_up();
  watch_members(1);
  isolate(0);
  set_infield_group(1);
  traffic_except(1, 0.3);
  set_traffic(0, 0.5);
  wait_cycles(50);
  run_infield();
  tb_check(expect_verdict[0] == VERDICT_PASS, "model predicts no pass for a fault-free memory");

  $display("MEASURED infield_cm_cycles=%0d max_wait=%0d", last_run_cycles, traffic[0].max_wait);
  tb_check(last_run_cycles >= 0 && last_run_cycles <= 220_000,
           $sformatf("in-field March C- on memory 0 took %0d cycles, target 220000",
                     last_run_cycles));
  tb_check(traffic[0].max_wait <= 4,
           $sformatf("a functional request waited %0d cycles", traffic[0].max_wait));
  expected_ops = expected_test_ops(0, ALG_ROM);
  tb_check(infield_test_cycles[0].size() == expected_ops,
           $sformatf("%0d test operations reached memory 0, expected %0d",
                     infield_test_cycles[0].size(), expected_ops));
  check_service_state(0, "state after the in-field run");

  stop_traffic();
  check_no_refusals(1);
  check_traffic_seen(all_mems_mask());
endtask

// sa0 at word 0x123 bit 7 of memory 0, a word the traffic leaves alone
task automatic test_infield_fault();
  int fault_addr;
  fault_addr = 'h123;
  bring_up();
  watch_members(1);
  load_faults(case_path("sa0"));
  isolate(0);
  set_alg(ALG_ROM, $urandom_range(3), $urandom_range(1));
  set_infield_group(1);
  traffic_except(1, 0.3);
  fork
    traffic_avoiding(0, 0.5, fault_addr);
  join_none
  wait_cycles(50);
  run_infield();
  tb_check(expect_verdict[0] == VERDICT_FAIL && expect_result[0].ff_addr == fault_addr,
           $sformatf("model predicts verdict %0d at 0x%0h for the stuck-at fault",
                     expect_verdict[0], expect_result[0].ff_addr));
  tb_check(tb_cb.irq_fail === 1'b1, "irq_fail_o low after a failing in-field run");
  check_service_state(0, "state after the failing in-field run");

  avoid_traffic_stop = 1'b1;
  stop_traffic();
  check_no_refusals(1);
  check_traffic_seen(all_mems_mask());
endtask

task automatic test_infield_abort();
  int m;
  longint abort_cycle;
  bit [31:0] status;
  m = mid_mem();
  bring_up();
  watch_members(1 << m);
  isolate(m);
  set_alg(ALG_ROM, $urandom_range(3), $urandom_range(1));
  set_infield_group(1);
  traffic_except(0, 0.4);

  predict_infield();
  expect_aborted(m);
  clear_irq();
  start_infield();
  wait_cycles($urandom_range(50, 40 * mem_words(m)));
  reg_read(ra("STATUS"), status);
  tb_check(status & STATUS_RUN_ACTIVE, "in-field run ended before the abort");
  reg_write(ra("CMD"), CMD_ABORT);
  abort_cycle = apb.last_cycle;
  wait_done(4000);
  $display("abort at cycle %0d, done %0d cycles later", abort_cycle, irq_done_rise - abort_cycle);
  check_run(0);

  // the window closes and nothing issues after it
  tb_check(ops_between(m, abort_cycle + 200, cycle_now()) == 0,
           $sformatf("memory %0d: test operations more than 200 cycles after the abort", m));
  check_service_state(m, "state after the abort");
  wait_cycles(300);
  tb_check(ops_between(m, abort_cycle + 200, cycle_now()) == 0,
           $sformatf("memory %0d: test operations after the aborted run", m));

  run_infield();
  tb_check(expect_verdict[m] == VERDICT_PASS, "model predicts no pass after the abort");
  stop_traffic();
  check_no_refusals(1 << m);
  check_traffic_seen(all_mems_mask());
endtask

task automatic test_infield_rst_ctrl();
  int m;
  longint fall_cycle;
  int restores;
  bit [31:0] status;
  m = mid_mem();
  bring_up();
  watch_members(1 << m);
  isolate(m);
  set_infield_group(1);
  traffic_except(0, 0.5);

  predict_infield();
  clear_irq();
  start_infield();
  wait_window_open(m);
  wait_cycles($urandom_range(0, 100));
  fall_cycle = cycle_now();
  pulse_rst($urandom_range(1, 20));
  infield_group_shadow = 0;
  infield_group_active = 0;
  wait_cycles(RESYNC_CYCLES + 400);

  // the collar restores at most its eight words on its own, then stays quiet
  restores = ops_between(m, fall_cycle + 6, cycle_now());
  $display("memory %0d: %0d test-side accesses after rst_ni", m, restores);
  tb_check(restores <= WINDOW_WORDS,
           $sformatf("memory %0d: %0d test-side accesses after rst_ni, at most %0d", m,
                     restores, WINDOW_WORDS));
  tb_check(ops_between(m, cycle_now() - 200, cycle_now()) == 0,
           $sformatf("memory %0d: test operations go on after rst_ni", m));
  tb_check(irq_done_rise < 0, "done interrupt after rst_ni");
  check_verdicts();
  reg_read(ra("STATUS"), status);
  tb_check(!(status & STATUS_RUN_ACTIVE), "run still active after rst_ni");
  reg_expect(ra("MODE"), 0, 32'hF1, "MODE after rst_ni");
  check_service_state(m, "state after rst_ni");

  reg_write(ra("IRQ_ENABLE"), IRQ_DONE | IRQ_FAIL | IRQ_REPAIR);
  isolate(m);
  set_infield_group(1);
  run_infield();
  tb_check(expect_verdict[m] == VERDICT_PASS, "model predicts no pass after rst_ni");
  stop_traffic();
  check_no_refusals(1 << m);
  check_traffic_seen(all_mems_mask());
endtask

task automatic test_infield_memrst();
  int m;
  longint unsigned data[8];
  int addrs[8];
  m = mid_mem();
  bring_up();
  watch_members(1 << m);
  isolate(m);
  set_infield_group(1);
  traffic_except(0, 0.5);

  predict_infield();
  expect_aborted(m);
  clear_irq();
  start_infield();
  wait_window_open(m);
  wait_cycles($urandom_range(0, 100));
  pulse_mem_rst($urandom_range(1, 20));
  wait_all_ready(mem_rst_release_cycle);
  $display("func_ready_o high %0d cycles after mem_rst_ni", cycle_now() - mem_rst_release_cycle);
  wait_check_enable(1'b1);
  wait_done(run_budget_cycles);
  check_run(0);
  check_service_state(m, "state after mem_rst_ni");

  // new data reads back once written, with no random write in between
  set_traffic(m, 0.0);
  for (int i = 0; i < 8; i++) begin
    bit err;
    longint unsigned rdata;
    addrs[i] = $urandom_range(mem_words(m) - 1);
    data[i] = random_word(mem_width(m));
    traffic[m].access(1'b1, addrs[i], data[i], width_mask(mem_width(m)), err, rdata);
    tb_check(!err, $sformatf("memory %0d: write after mem_rst_ni refused", m));
  end
  for (int i = 0; i < 8; i++) begin
    bit err;
    longint unsigned rdata;
    bit overwritten;
    traffic[m].access(1'b0, addrs[i], 0, 0, err, rdata);
    overwritten = 1'b0;
    for (int j = i + 1; j < 8; j++) if (addrs[j] == addrs[i]) overwritten = 1'b1;
    tb_check(!err && (overwritten || rdata == data[i]),
             $sformatf("memory %0d: read of 0x%0h after mem_rst_ni gave 0x%0h, wrote 0x%0h", m,
                       addrs[i], rdata, data[i]));
  end
  set_traffic(m, 0.5);
  wait_cycles(2000);

  run_infield();
  tb_check(expect_verdict[m] == VERDICT_PASS, "model predicts no pass after mem_rst_ni");
  stop_traffic();
  check_no_refusals(1 << m);
  check_traffic_seen(all_mems_mask());
endtask

// Memory 5 is heavier than the budget, the other members fit one at a time
task automatic test_infield_group_budget();
  int members[5] = '{1, 5, 7, 11, 14};
  int weights[5] = '{3, 9, 6, 2, 4};
  int member_mask;
  longint others_before[MAX_MEMS];
  longint previous_last;
  if (NUM_MEMS < 16) begin
    tb_fail("infield_group_budget needs the sixteen-memory build");
    return;
  end
  bring_up();
  member_mask = 0;
  foreach (members[i]) member_mask |= 1 << members[i];
  watch_members(member_mask);
  for (int m = 0; m < NUM_MEMS; m++) set_mem_cfg(m, 1, 0);
  foreach (members[i]) set_mem_cfg(members[i], weights[i], 2);
  set_budget(6);
  set_alg(ALG_ROM, $urandom_range(3), $urandom_range(1));
  set_infield_group(2);
  traffic_except(0, 0.3);
  for (int m = 0; m < NUM_MEMS; m++) others_before[m] = monitors[m].test_accesses;
  wait_cycles(50);

  run_infield();
  tb_check(expect_verdict[5] == VERDICT_SKIPPED, "memory 5 is not predicted skipped");

  // one memory at a time, in index order, and the skipped one untouched
  previous_last = -1;
  foreach (members[i]) begin
    int m;
    longint expected_ops;
    m = members[i];
    if (expect_verdict[m] == VERDICT_SKIPPED) begin
      tb_check(infield_test_cycles[m].size() == 0,
               $sformatf("skipped memory %0d got %0d test operations", m,
                         infield_test_cycles[m].size()));
      continue;
    end
    expected_ops = expected_test_ops(m, active_cfg.alg);
    tb_check(expect_verdict[m] == VERDICT_PASS,
             $sformatf("model predicts verdict %0d for memory %0d", expect_verdict[m], m));
    tb_check(infield_test_cycles[m].size() == expected_ops,
             $sformatf("%0d test operations reached memory %0d, expected %0d",
                       infield_test_cycles[m].size(), m, expected_ops));
    if (infield_test_cycles[m].size() == 0) continue;
    $display("memory %0d: test operations from cycle %0d to %0d", m, infield_test_cycles[m][0],
             infield_test_cycles[m][$]);
    tb_check(infield_test_cycles[m][0] > previous_last,
             $sformatf("memory %0d started at cycle %0d, before the previous member ended at %0d",
                       m, infield_test_cycles[m][0], previous_last));
    previous_last = infield_test_cycles[m][$];
  end
  for (int m = 0; m < NUM_MEMS; m++) begin
    if ((member_mask >> m) & 1) continue;
    tb_check(monitors[m].test_accesses == others_before[m],
             $sformatf("memory %0d outside the in-field group saw test operations", m));
  end

  stop_traffic();
  check_no_refusals(member_mask);
  check_traffic_seen(all_mems_mask());
endtask

task automatic run_infield_test(string name);
  case (name)
    "infield_cm_time": test_infield_cm_time();
    "infield_fault": test_infield_fault();
    "infield_abort": test_infield_abort();
    "infield_rst_ctrl": test_infield_rst_ctrl();
    "infield_memrst": test_infield_memrst();
    "infield_group_budget": test_infield_group_budget();
    default: tb_fail($sformatf("no test named %s", name));
  endcase
endtask
