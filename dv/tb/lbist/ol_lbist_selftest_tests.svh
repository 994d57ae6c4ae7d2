// Self-test runs against the reference model, included in tb_lbist

// Settings of the next run
int st_length = 128;
int st_pulses = 2;
int st_settle = 2;
int st_divide = 1;
bit [31:0] st_mask[4];
int unsigned st_cut_seed = 1;
int st_first = 0;
int st_last = 0;
int unsigned st_seed[16];
int st_count[16];
bit [31:0] st_expected[16];
bit [31:0] st_irq_enable = IRQ_DONE | IRQ_FAIL;
bit st_at_speed = 1'b1;

// Share of intervals whose EXPECTED is the fault-free signature, the faulty one or neither
int st_expect_clean = 60;
int st_expect_faulty = 25;

int st_fault_kind[$];
int st_fault_chain[$];
int st_fault_cell[$];

// Model results of the next run
int st_verdict;
int st_fail_interval;
bit [31:0] st_clean[16];
bit [31:0] st_predicted[16];
bit st_unknown[16];
bit st_x_expected = 1'b0;

// What the block should show, and what the last run measured
bit [31:0] actual_mirror[16];
int st_built_length = 0;
int unsigned st_built_seed = 0;
longint st_run_time;
longint st_start_edge;
int st_runs = 0;

function automatic string fault_name(int kind);
  /*verilator no_inline_task*/
  case (kind)
    STUCK_AT_0: return "stuck-at-0";
    STUCK_AT_1: return "stuck-at-1";
    SLOW_TO_RISE: return "slow-to-rise";
    SLOW_TO_FALL: return "slow-to-fall";
    X_SOURCE: return "X source";
    default: return "unknown fault";
  endcase
endfunction

function automatic int st_patterns();
  /*verilator no_inline_task*/
  int total;
  total = 0;
  for (int i = st_first; i <= st_last; i++) total += st_count[i];
  return total;
endfunction

function automatic string st_settings();
  /*verilator no_inline_task*/
  return $sformatf("L %0d P %0d S %0d D %0d intervals %0d..%0d T %0d CUT seed 0x%08h", st_length,
                   st_pulses, st_settle, st_divide, st_first, st_last, st_patterns(), st_cut_seed);
endfunction

// Table and mask for a run, drawn from the seed
function automatic void st_random_table(int max_count);
  /*verilator no_inline_task*/
  for (int i = 0; i < 16; i++) begin
    do st_seed[i] = $urandom; while (st_seed[i] == 0);
    st_count[i] = $urandom_range(1, max_count);
  end
endfunction

function automatic void st_random_range(int max_intervals);
  /*verilator no_inline_task*/
  int span;
  span = $urandom_range(1, max_intervals);
  st_first = $urandom_range(0, 16 - span);
  st_last = st_first + span - 1;
endfunction

function automatic void st_random_mask(int percent_masked);
  /*verilator no_inline_task*/
  for (int w = 0; w < 4; w++) begin
    st_mask[w] = 0;
    for (int b = 0; b < 32; b++) st_mask[w][b] = chance(percent_masked);
  end
endfunction

function automatic void st_clear_mask();
  /*verilator no_inline_task*/
  for (int w = 0; w < 4; w++) st_mask[w] = 0;
endfunction

function automatic void st_clear_faults();
  /*verilator no_inline_task*/
  st_fault_kind.delete();
  st_fault_chain.delete();
  st_fault_cell.delete();
endfunction

function automatic bit st_cell_taken(int chain, int position);
  /*verilator no_inline_task*/
  foreach (st_fault_kind[f])
    if (st_fault_chain[f] == chain && st_fault_cell[f] == position) return 1'b1;
  return 1'b0;
endfunction

function automatic void st_add_fault(int kind, int chain, int position);
  /*verilator no_inline_task*/
  st_fault_kind.push_back(kind);
  st_fault_chain.push_back(chain);
  st_fault_cell.push_back(position);
endfunction

function automatic void st_random_faults(int kind, int number);
  /*verilator no_inline_task*/
  for (int n = 0; n < number; n++) begin
    int chain;
    int position;
    do begin
      chain = $urandom_range(0, CHAINS - 1);
      position = $urandom_range(0, st_length - 1);
    end while (st_cell_taken(chain, position));
    st_add_fault(kind, chain, position);
  end
endfunction

function automatic string st_fault_text();
  /*verilator no_inline_task*/
  string text;
  text = "";
  foreach (st_fault_kind[f])
    text = {text, $sformatf(" %s at chain %0d cell %0d", fault_name(st_fault_kind[f]),
                            st_fault_chain[f], st_fault_cell[f])};
  return (text == "") ? " no faults" : text;
endfunction

// Both CUT models from the settings. The testbench CUT is rebuilt only when its chains or seed
// change, and its capture logic must be the model's.
function automatic bit st_configure_model();
  /*verilator no_inline_task*/
  int status;
  status = lbm_configure(CHAINS, CHANNELS, st_length, st_pulses, st_settle, st_divide,
                         st_mask[0], st_mask[1], st_mask[2], st_mask[3], st_cut_seed);
  if (status != 0) begin
    tb_fail($sformatf("model refused the configuration (%0d): %s", status, st_settings()));
    return 1'b0;
  end
  lbm_set_at_speed(int'(st_at_speed));
  return 1'b1;
endfunction

function automatic void st_compare_gates();
  /*verilator no_inline_task*/
  int cells;
  int step;
  int mismatches;
  cells = CHAINS * st_length;
  step = (cells > 65_536) ? cells / 4_096 : 1;
  mismatches = 0;
  for (int g = $urandom_range(0, step - 1); g < cells; g += step) begin
    int kind_tb, a_tb, b_tb, d_tb;
    int kind_model, a_model, b_model, d_model;
    void'(cut.lbc_gate(g / st_length, g % st_length, kind_tb, a_tb, b_tb, d_tb));
    void'(lbm_cut_gate(g / st_length, g % st_length, kind_model, a_model, b_model, d_model));
    if (kind_tb != kind_model || a_tb != a_model || b_tb != b_model ||
        (kind_tb >= 6 && d_tb != d_model)) begin
      mismatches++;
      if (mismatches <= 4)
        tb_fail($sformatf("capture gate of cell %0d: testbench CUT type %0d inputs %0d %0d %0d, model type %0d inputs %0d %0d %0d",
                          g, kind_tb, a_tb, b_tb, d_tb, kind_model, a_model, b_model, d_model));
    end
  end
endfunction

function automatic void st_build_cut();
  /*verilator no_inline_task*/
  if (st_built_length != st_length || st_built_seed != st_cut_seed) begin
    if (cut.configure(st_length, st_cut_seed) != 0) begin
      tb_fail($sformatf("testbench CUT refused L %0d seed 0x%08h", st_length, st_cut_seed));
      return;
    end
    st_built_length = st_length;
    st_built_seed = st_cut_seed;
    if (st_configure_model()) st_compare_gates();
  end
  cut.clear_faults();
  foreach (st_fault_kind[f])
    if (cut.add_fault(st_fault_kind[f], st_fault_chain[f], st_fault_cell[f]) != 0)
      tb_fail($sformatf("testbench CUT refused the fault%s", st_fault_text()));
  cut.set_timing(st_pulses, st_settle);
endfunction

function automatic bit st_model_run(string what);
  /*verilator no_inline_task*/
  int status;
  status = lbm_run(st_first, st_last);
  if (status != 0) tb_fail($sformatf("model run (%s) returned %0d: %s", what, status, st_settings()));
  return status == 0;
endfunction

// Fault-free and faulty signatures, the EXPECTED values and the model's outcome
function automatic void st_predict();
  /*verilator no_inline_task*/
  int fail_first;
  if (!st_configure_model()) return;
  for (int i = 0; i < 16; i++) void'(lbm_set_interval(i, st_seed[i], st_count[i], 32'h0));
  if (!st_model_run("fault-free")) return;
  for (int i = st_first; i <= st_last; i++) st_clean[i] = lbm_actual(i);

  foreach (st_fault_kind[f])
    if (lbm_fault_add(st_fault_kind[f], st_fault_chain[f], st_fault_cell[f]) != 0)
      tb_fail($sformatf("model refused the fault%s", st_fault_text()));
  if (!st_model_run("faulty")) return;

  fail_first = -1;
  for (int i = 0; i < 16; i++) begin
    if (i >= st_first && i <= st_last) begin
      int pick;
      pick = $urandom_range(0, 99);
      if (pick < st_expect_clean) st_expected[i] = st_clean[i];
      else if (pick < st_expect_clean + st_expect_faulty) st_expected[i] = lbm_actual(i);
      else st_expected[i] = lbm_actual(i) ^ (32'h1 << $urandom_range(0, 31));
      if (st_expected[i] != lbm_actual(i) && fail_first < 0) fail_first = i;
    end else begin
      st_expected[i] = $urandom;
    end
    void'(lbm_set_interval(i, st_seed[i], st_count[i], st_expected[i]));
  end
  if (!st_model_run("with EXPECTED")) return;

  st_verdict = lbm_verdict();
  st_fail_interval = lbm_fail_interval();
  for (int i = st_first; i <= st_last; i++) begin
    st_predicted[i] = lbm_actual(i);
    st_unknown[i] = lbm_actual_unknown(i) != 0;
    if (st_unknown[i] && !st_x_expected)
      tb_fail($sformatf("the model has an X in the signature of interval %0d:%s", i,
                        st_fault_text()));
  end
  if (st_verdict != (fail_first < 0 ? VERDICT_PASS : VERDICT_FAIL) ||
      st_fail_interval != fail_first)
    tb_fail($sformatf("model verdict %0d first fail %0d, its signatures give first fail %0d",
                      st_verdict, st_fail_interval, fail_first));
endfunction

task automatic st_program();
  /*verilator no_inline_task*/
  bit [31:0] valid;
  reg_write(REG_CFG, cfg_word(st_length, st_pulses, st_settle, st_divide));
  reg_expect(REG_CFG, cfg_word(st_length, st_pulses, st_settle, st_divide), 32'hFFFF_FFFF, "CFG");
  reg_write(REG_RANGE, {20'd0, 4'(st_last), 4'd0, 4'(st_first)});
  for (int w = 0; w < 4; w++) begin
    valid = (32 * w >= CHAINS) ? 32'h0 : 32'hFFFF_FFFF;
    reg_write(reg_mask(w), st_mask[w]);
    reg_expect(reg_mask(w), st_mask[w] & valid, 32'hFFFF_FFFF, $sformatf("MASK%0d", w));
    st_mask[w] &= valid;
  end
  for (int i = st_first; i <= st_last; i++) begin
    reg_write(reg_seed(i), st_seed[i]);
    reg_write(reg_count(i), st_count[i]);
    reg_write(reg_expected(i), st_expected[i]);
  end
  reg_write(REG_IRQ_STATUS, IRQ_DONE | IRQ_FAIL);
  reg_write(REG_IRQ_ENABLE, st_irq_enable);
endtask

// The whole table, so that intervals outside a run hold known values
task automatic st_program_table();
  /*verilator no_inline_task*/
  for (int i = 0; i < 16; i++) begin
    reg_write(reg_seed(i), st_seed[i]);
    reg_write(reg_count(i), st_count[i]);
    reg_write(reg_expected(i), st_expected[i]);
  end
endtask

function automatic longint st_bound();
  /*verilator no_inline_task*/
  return longint'(st_patterns()) * (st_length + st_pulses + 2 * st_settle + 2) + st_length + 64;
endfunction

// Scan pins during a run. Scan-in is compared with the model's patterns, and the responses are
// compacted as the specification says, so that a wrong ACTUAL can be told apart from a wrong
// response.
bit pins_on = 1'b0;
bit pins_check_si = 1'b0;
bit pins_in_load;
bit pins_final;
int pins_interval;
int pins_load;
int pins_shift;
int pins_misr_interval;
int unsigned pins_ring;
bit [31:0] pins_misr;
bit [31:0] pins_signature[16];
bit pins_unknown[16];
int pins_si_errors;

function automatic void pins_start();
  /*verilator no_inline_task*/
  pins_on = 1'b1;
  pins_check_si = longint'(st_patterns() + 1) * st_length * CHAINS <= 2_000_000;
  pins_in_load = 1'b0;
  pins_final = 1'b0;
  pins_load = 0;
  pins_misr_interval = -1;
  pins_si_errors = 0;
  for (int i = 0; i < 16; i++) begin
    pins_signature[i] = 32'h0;
    pins_unknown[i] = 1'b0;
  end
endfunction

// The first shift of an interval takes the phase shifter of the seed stepped some times, which
// is found here from the model's own chain inputs
function automatic void pins_start_interval();
  /*verilator no_inline_task*/
  int unsigned seed;
  int unsigned ring;
  bit found;
  seed = st_seed[pins_interval];
  pins_shift = 0;
  ring = seed;
  found = 1'b0;
  for (int offset = 0; offset < 4 && !found; offset++) begin
    found = 1'b1;
    for (int c = 0; c < CHAINS; c++)
      if (lbm_phase_shift(ring, c) != lbm_chain_in(seed, 1, c) ||
          lbm_phase_shift(lbm_ring_step(ring), c) != lbm_chain_in(seed, 2, c))
        found = 1'b0;
    if (!found) ring = lbm_ring_step(ring);
  end
  if (!found && pins_check_si) begin
    tb_fail($sformatf("model's chain inputs of seed 0x%08h follow no ring step of it", seed));
    pins_check_si = 1'b0;
  end
  pins_ring = ring;
endfunction

function automatic void pins_new_load();
  /*verilator no_inline_task*/
  int previous;
  pins_in_load = 1'b1;
  if (pins_load == 0) begin
    previous = -1;
    pins_load = 1;
    pins_interval = st_first;
    pins_start_interval();
  end else begin
    previous = pins_interval;
    if (pins_final) begin
      tb_fail("a load after the final unload");
      pins_on = 1'b0;
      return;
    end else if (pins_load < st_count[pins_interval]) begin
      pins_load++;
    end else if (pins_interval < st_last) begin
      pins_interval++;
      pins_load = 1;
      pins_start_interval();
    end else begin
      pins_final = 1'b1;
    end
  end
  if (previous != pins_misr_interval) begin
    if (pins_misr_interval >= 0) pins_signature[pins_misr_interval] = pins_misr;
    pins_misr = 32'h0;
    pins_misr_interval = previous;
  end
endfunction

function automatic void pins_shift_edge();
  /*verilator no_inline_task*/
  logic [31:0] lane;
  string where;
  if (!pins_in_load) pins_new_load();
  if (!pins_on) return;
  pins_shift++;
  if (pins_check_si) begin
    for (int c = 0; c < CHAINS; c++) begin
      if (chain_si[c] !== 1'(lbm_phase_shift(pins_ring, c))) begin
        pins_si_errors++;
        if (pins_si_errors <= 4) begin
          where = pins_final ? "the final unload" : $sformatf("load %0d", pins_load);
          tb_fail($sformatf("chain_si_o[%0d] is %b at shift %0d of %s of interval %0d, model %0d",
                            c, chain_si[c], pins_shift, where, pins_interval,
                            lbm_phase_shift(pins_ring, c)));
        end
      end
    end
    pins_ring = lbm_ring_step(pins_ring);
  end
  if (pins_misr_interval >= 0) begin
    lane = 32'h0;
    for (int c = 0; c < CHAINS; c++)
      if (!st_mask[c / 32][c % 32]) lane[c % 32] = lane[c % 32] ^ chain_so[c];
    if ($isunknown(lane)) begin
      pins_unknown[pins_misr_interval] = 1'b1;
      for (int l = 0; l < 32; l++) if ($isunknown(lane[l])) lane[l] = 1'b0;
    end
    pins_misr = lbm_misr_step(pins_misr, lane);
  end
endfunction

always @(posedge cut_clk) begin
  if (pins_on && rst_n === 1'b1) begin
    if (cut_scan_en === 1'b1) begin
      pins_shift_edge();
    end else if (pins_in_load) begin
      pins_in_load = 1'b0;
      if (pins_final) begin
        pins_signature[pins_misr_interval] = pins_misr;
        pins_on = 1'b0;
      end
    end
  end
end

// START, then wait for done by the interrupt or by polling
task automatic st_start(output bit ended);
  /*verilator no_inline_task*/
  bit [31:0] status;
  longint limit;
  longint deadline;

  cut.clear_counts();
  pins_start();
  handshake_wait = 0;
  done_rise_edge = -1;
  limit = longint'(st_patterns() + 1) * (st_length * st_divide + st_pulses + 2 * st_settle + 8) +
          4_000;
  if (cycle_now() + 2 * limit + 2_000 > watchdog_limit)
    watchdog_limit = cycle_now() + 2 * limit + 2_000;

  reg_write(REG_CTRL, CTRL_START);
  st_start_edge = apb_access_edge;
  reg_read(REG_STATUS, status);
  tb_check(status_refusal(status) == 0 && status_busy(status),
           $sformatf("START refused or not busy, STATUS 0x%08h: %s", status, st_settings()));

  ended = 1'b0;
  deadline = cycle_now() + limit;
  if (st_irq_enable[0]) begin
    while (irq_done !== 1'b1 && cycle_now() < deadline) @(posedge clk);
    ended = irq_done === 1'b1;
  end else begin
    while (!ended && cycle_now() < deadline) begin
      wait_cycles(64);
      reg_read(REG_STATUS, status);
      ended = !status_busy(status);
    end
  end
  if (!ended) begin
    tb_fail($sformatf("run not done %0d cycles after START: %s", limit, st_settings()));
    return;
  end
  if (st_irq_enable[0]) begin
    @(posedge clk);
    st_run_time = done_rise_edge - st_start_edge + 1 - handshake_wait;
  end else begin
    st_run_time = -1;
  end
endtask

task automatic st_check(string what);
  /*verilator no_inline_task*/
  bit [31:0] status;
  bit [31:0] irq_status;
  bit [31:0] actual;
  bit fail;
  string where;
  where = $sformatf("%s (%s;%s)", what, st_settings(), st_fault_text());

  reg_read(REG_STATUS, status);
  tb_check(!status_busy(status), $sformatf("%s: BUSY still set", where));
  tb_check(status_verdict(status) == st_verdict,
           $sformatf("%s: VERDICT %0d, model %0d", where, status_verdict(status), st_verdict));
  tb_check(status_fail_valid(status) == (st_fail_interval >= 0),
           $sformatf("%s: FAIL_VALID %0d, model's first failing interval %0d", where,
                     status_fail_valid(status), st_fail_interval));
  if (st_fail_interval >= 0)
    tb_check(status_fail_interval(status) == st_fail_interval,
             $sformatf("%s: FAIL_INTERVAL %0d, model %0d", where, status_fail_interval(status),
                       st_fail_interval));
  tb_check(status_refusal(status) == 0 && !status_iso_timeout(status) &&
           !status_rst_timeout(status), $sformatf("%s: STATUS 0x%08h", where, status));

  tb_check(!pins_on, $sformatf("%s: the final unload was not seen at the pins", where));
  for (int i = st_first; i <= st_last; i++)
    tb_check(pins_signature[i] == st_predicted[i] && pins_unknown[i] == st_unknown[i],
             $sformatf("%s: the responses at the pins give interval %0d the signature 0x%08h%s, model 0x%08h%s",
                       where, i, pins_signature[i], pins_unknown[i] ? " with an X" : "",
                       st_predicted[i], st_unknown[i] ? " with an X" : ""));

  for (int i = 0; i < 16; i++) begin
    reg_read(reg_actual(i), actual);
    if (i >= st_first && i <= st_last) begin
      tb_check(actual == st_predicted[i],
               $sformatf("%s: ACTUAL[%0d] 0x%08h, model 0x%08h (fault-free 0x%08h)", where, i,
                         actual, st_predicted[i], st_clean[i]));
      actual_mirror[i] = st_predicted[i];
    end else begin
      tb_check(actual == actual_mirror[i],
               $sformatf("%s: ACTUAL[%0d] of an interval outside the run changed to 0x%08h from 0x%08h",
                         where, i, actual, actual_mirror[i]));
    end
  end

  fail = st_verdict == VERDICT_FAIL;
  reg_read(REG_IRQ_STATUS, irq_status);
  tb_check(irq_status[1:0] == {fail, 1'b1},
           $sformatf("%s: IRQ_STATUS 0x%0h, expected done and fail %0d", where, irq_status, fail));
  tb_check(irq_done === st_irq_enable[0] && irq_fail === (fail && st_irq_enable[1]),
           $sformatf("%s: irq_done_o %b irq_fail_o %b with IRQ_ENABLE 0x%0h", where, irq_done,
                     irq_fail, st_irq_enable));

  // Pulses: T loads and captures, the final unload, and the shift divide within each load
  tb_check(cut.loads == st_patterns() + 1 && cut.load_min == st_length &&
           cut.load_max == st_length,
           $sformatf("%s: %0d loads of %0d to %0d shifts, expected %0d of %0d", where, cut.loads,
                     cut.load_min, cut.load_max, st_patterns() + 1, st_length));
  tb_check(cut.bursts == st_patterns(),
           $sformatf("%s: %0d capture bursts, expected %0d", where, cut.bursts, st_patterns()));
  if (st_length > 1)
    tb_check(cut.shift_gap_min == st_divide && cut.shift_gap_max == st_divide,
             $sformatf("%s: shift pulses %0d to %0d edges apart, D is %0d", where,
                       cut.shift_gap_min, cut.shift_gap_max, st_divide));

  if (st_divide == 1 && st_run_time >= 0)
    tb_check(st_run_time <= st_bound(),
             $sformatf("%s: run took %0d cycles, bound %0d", where, st_run_time, st_bound()));

  st_runs++;
  $display("run %0d: %s, verdict %0d, first fail %0d, %0d cycles", st_runs, where, st_verdict,
           st_fail_interval, st_run_time);
  wait_idle();
endtask

task automatic st_run(string what);
  /*verilator no_inline_task*/
  bit ended;
  st_build_cut();
  st_predict();
  st_program();
  st_start(ended);
  if (ended) st_check(what);
endtask

// Random settings from the given chain lengths
function automatic void st_random_settings(int lengths[$]);
  /*verilator no_inline_task*/
  st_length = lengths[$urandom_range(0, lengths.size() - 1)];
  st_pulses = $urandom_range(1, 4);
  st_settle = chance(50) ? 1 : 7;
  st_divide = 1 << $urandom_range(0, 3);
endfunction

function automatic void st_random_irq_enable();
  /*verilator no_inline_task*/
  st_irq_enable = chance(80) ? (IRQ_DONE | IRQ_FAIL) : 32'($urandom_range(0, 3));
endfunction

task automatic st_bring_up();
  power_up();
  for (int i = 0; i < 16; i++) actual_mirror[i] = 32'h0;
  st_random_table(4);
  for (int i = 0; i < 16; i++) st_expected[i] = $urandom;
  st_program_table();
  do st_cut_seed = $urandom; while (st_cut_seed == 0);
  st_clear_mask();
  st_clear_faults();
endtask

// Tests

task automatic test_st_smoke();
  st_bring_up();
  st_length = 128;
  st_pulses = 2;
  st_settle = 2;
  st_divide = 1;
  st_first = 0;
  st_last = 1;
  st_count[0] = 3;
  st_count[1] = 2;
  st_run("fault-free run at the reset configuration");
endtask

// Every P, S and D at one chain length, a fault of a random kind in most runs
task automatic test_st_sweep(int length, int max_count, int max_intervals);
  st_bring_up();
  st_length = length;
  for (int pulses = 1; pulses <= 4; pulses++)
    for (int settle_pick = 0; settle_pick < 2; settle_pick++)
      for (int divide_log = 0; divide_log < 4; divide_log++) begin
        st_pulses = pulses;
        st_settle = settle_pick ? 7 : 1;
        st_divide = 1 << divide_log;
        st_random_table(max_count);
        st_random_range(max_intervals);
        st_random_mask(chance(50) ? 0 : 10);
        st_random_irq_enable();
        if (chance(30)) do st_cut_seed = $urandom; while (st_cut_seed == 0);
        st_clear_faults();
        if (chance(60)) st_random_faults($urandom_range(0, 3), $urandom_range(1, 3));
        st_run("sweep");
      end
endtask

// Runs with faults of one kind at random settings
task automatic test_st_faults(int kind, int runs, int lengths[$]);
  st_bring_up();
  for (int r = 0; r < runs; r++) begin
    st_random_settings(lengths);
    if (kind == SLOW_TO_RISE || kind == SLOW_TO_FALL) st_pulses = $urandom_range(2, 4);
    st_random_table(6);
    st_random_range(4);
    st_random_mask(chance(50) ? 0 : 5);
    st_random_irq_enable();
    do st_cut_seed = $urandom; while (st_cut_seed == 0);
    st_clear_faults();
    st_random_faults(kind, $urandom_range(1, 4));
    st_run($sformatf("%s faults", fault_name(kind)));
  end
endtask

// A transition fault that only an at-speed pulse catches. The model with at-speed pulses off
// must give the fault-free signatures, and a burst of one pulse must pass.
task automatic test_st_at_speed();
  int tries;
  bit found;
  bit [31:0] slow[16];
  st_bring_up();
  for (int r = 0; r < 4; r++) begin
    st_length = (r < 2) ? 3 : 128;
    st_pulses = $urandom_range(2, 4);
    st_settle = chance(50) ? 1 : 7;
    st_divide = 1 << $urandom_range(0, 3);
    st_random_table(5);
    st_random_range(3);
    st_clear_mask();
    st_irq_enable = IRQ_DONE | IRQ_FAIL;
    found = 1'b0;
    for (tries = 0; tries < 200 && !found; tries++) begin
      if (tries % 20 == 0) do st_cut_seed = $urandom; while (st_cut_seed == 0);
      st_clear_faults();
      st_random_faults(chance(50) ? SLOW_TO_RISE : SLOW_TO_FALL, 1);

      st_at_speed = 1'b0;
      if (!st_configure_model()) return;
      for (int i = 0; i < 16; i++) void'(lbm_set_interval(i, st_seed[i], st_count[i], 32'h0));
      if (!st_model_run("fault-free")) return;
      for (int i = st_first; i <= st_last; i++) st_clean[i] = lbm_actual(i);
      void'(lbm_fault_add(st_fault_kind[0], st_fault_chain[0], st_fault_cell[0]));
      if (!st_model_run("at-speed pulses off")) return;
      for (int i = st_first; i <= st_last; i++) slow[i] = lbm_actual(i);
      lbm_set_at_speed(1);
      if (!st_model_run("at speed")) return;
      for (int i = st_first; i <= st_last; i++) begin
        if (slow[i] != st_clean[i])
          tb_fail($sformatf("model with at-speed pulses off: interval %0d gives 0x%08h with%s, 0x%08h without",
                            i, slow[i], st_fault_text(), st_clean[i]));
        if (lbm_actual(i) != st_clean[i]) found = 1'b1;
      end
    end
    st_at_speed = 1'b1;
    if (!found) begin
      tb_fail($sformatf("no transition fault caught at speed in %0d tries: %s", tries,
                        st_settings()));
      return;
    end
    st_expect_clean = 100;
    st_run("transition fault caught at speed");
    tb_check(st_verdict == VERDICT_FAIL, "the model did not fail the at-speed run");

    // One pulse per burst launches nothing, so the same fault must pass
    st_pulses = 1;
    st_run("the same transition fault with P = 1");
    tb_check(st_verdict == VERDICT_PASS, "the model failed a transition fault with P = 1");
    st_expect_clean = 60;
  end
endtask

// Chains reached by an X from the cell within P - 1 capture pulses, masked by the static mask
function automatic bit st_mask_x_cone(int chain, int position, int max_masked);
  /*verilator no_inline_task*/
  int frontier[$];
  int next_frontier[$];
  bit reached[int];
  int masked;
  st_clear_mask();
  frontier.push_back(chain * st_length + position);
  reached[chain * st_length + position] = 1'b1;
  for (int p = 1; p < st_pulses; p++) begin
    next_frontier.delete();
    foreach (frontier[f]) begin
      int count;
      count = cut.lbc_fanout(frontier[f] / st_length, frontier[f] % st_length);
      for (int k = 0; k < count; k++) begin
        int g;
        g = cut.lbc_fanout_cell(k);
        if (!reached.exists(g)) begin
          reached[g] = 1'b1;
          next_frontier.push_back(g);
        end
      end
    end
    frontier = next_frontier;
  end
  foreach (reached[g]) st_mask[(g / st_length) / 32][(g / st_length) % 32] = 1'b1;
  masked = 0;
  for (int w = 0; w < 4; w++) masked += $countones(st_mask[w]);
  return masked <= max_masked;
endfunction

// An X source whose cone is masked: the signatures are the model's, with no X in them
task automatic test_st_x_masked(int runs, int lengths[$]);
  st_bring_up();
  for (int r = 0; r < runs; r++) begin
    bit placed;
    st_random_settings(lengths);
    if (r == 0) st_pulses = 1;
    st_random_table(5);
    st_random_range(3);
    st_random_irq_enable();
    placed = 1'b0;
    for (int tries = 0; tries < 100 && !placed; tries++) begin
      if (tries % 10 == 0) do st_cut_seed = $urandom; while (st_cut_seed == 0);
      st_clear_faults();
      st_random_faults(X_SOURCE, 1);
      st_build_cut();
      placed = st_mask_x_cone(st_fault_chain[0], st_fault_cell[0], CHAINS / 2);
    end
    if (!placed) begin
      tb_fail($sformatf("no X source with a cone of at most %0d chains: %s", CHAINS / 2,
                        st_settings()));
      return;
    end
    if (chance(50)) st_random_faults($urandom_range(0, 3), 1);
    st_run("X source under the static mask");
  end
endtask

// An X source on an observed chain: the MISR's assertion on unknown lane bits must fire. The
// test itself checks only that the model sees the X reach the MISR.
task automatic test_st_x_unmasked();
  bit ended;
  st_bring_up();
  st_length = 3;
  st_pulses = 1;
  st_settle = 1;
  st_divide = 1;
  st_random_table(3);
  st_first = 2;
  st_last = 3;
  st_clear_mask();
  st_clear_faults();
  st_random_faults(X_SOURCE, 1);
  st_x_expected = 1'b1;
  st_build_cut();
  st_predict();
  tb_check(st_unknown[st_first] && st_unknown[st_last],
           "the model does not see the X source in the signatures");
  st_program();
  st_start(ended);
  tb_check(ended, "the run with an unmasked X source did not end");
endtask

// Several intervals in one run, then each alone, then the whole run twice more without a reset
task automatic test_st_intervals(int lengths[$]);
  int first;
  int last;
  bit [31:0] whole[16];
  st_bring_up();
  st_random_settings(lengths);
  st_random_table(5);
  st_random_range(1);
  st_first = $urandom_range(0, 10);
  st_last = st_first + $urandom_range(3, 5);
  st_random_mask(chance(50) ? 0 : 10);
  st_clear_faults();
  if (chance(50)) st_random_faults($urandom_range(0, 3), $urandom_range(1, 2));
  first = st_first;
  last = st_last;
  st_run("intervals in one run");
  for (int i = first; i <= last; i++) whole[i] = st_predicted[i];
  for (int i = first; i <= last; i++) begin
    st_first = i;
    st_last = i;
    st_run($sformatf("interval %0d alone", i));
    tb_check(st_predicted[i] == whole[i],
             $sformatf("model: interval %0d alone 0x%08h, in the run 0x%08h", i, st_predicted[i],
                       whole[i]));
  end
  st_first = first;
  st_last = last;
  st_run("the run again");
  st_run("the run a third time");
  for (int i = first; i <= last; i++)
    tb_check(st_predicted[i] == whole[i],
             $sformatf("model: interval %0d 0x%08h on the repeated run, 0x%08h on the first", i,
                       st_predicted[i], whole[i]));
endtask

// Runs of one interval and of several with single-cell chains
task automatic test_st_len1(int runs);
  int lengths[$];
  lengths.push_back(1);
  st_bring_up();
  for (int r = 0; r < runs; r++) begin
    st_random_settings(lengths);
    st_random_table(8);
    st_random_range(r == 0 ? 1 : 6);
    st_random_mask(chance(50) ? 0 : 10);
    st_random_irq_enable();
    st_clear_faults();
    if (r % 2 == 1) st_random_faults($urandom_range(0, 3), $urandom_range(1, 3));
    st_run("single-cell chains");
  end
endtask

task automatic test_st_len4096();
  st_bring_up();
  st_length = 4096;
  st_pulses = $urandom_range(1, 4);
  st_settle = chance(50) ? 1 : 7;
  st_divide = 1;
  st_random_table(2);
  st_random_range(2);
  st_random_mask(10);
  st_clear_faults();
  st_random_faults($urandom_range(0, 3), 2);
  st_run("chains of 4,096 cells");
endtask

// The key-on run and its run time
task automatic test_st_key_on();
  st_bring_up();
  st_length = 128;
  st_pulses = 2;
  st_settle = 2;
  st_divide = 1;
  st_first = 0;
  st_last = 15;
  for (int i = 0; i < 16; i++) st_count[i] = 640;
  st_clear_mask();
  st_clear_faults();
  st_expect_clean = 100;
  st_irq_enable = IRQ_DONE | IRQ_FAIL;
  st_run("key-on run");
  $display("START access at edge %0d, irq_done_o rose at edge %0d, %0d cycles of handshake waits",
           st_start_edge, done_rise_edge, handshake_wait);
  $display("run_time cycles=%0d bound=%0d", st_run_time, st_bound());
  tb_check(st_bound() == 1_392_832, $sformatf("bound of the key-on run is %0d", st_bound()));
  tb_check(st_run_time > 0 && st_run_time <= st_bound(),
           $sformatf("key-on run took %0d cycles, bound %0d", st_run_time, st_bound()));
endtask

task automatic run_selftest_test(string name, output bit found);
  int short_lengths[$];
  int all_lengths[$];
  short_lengths = '{1, 2, 3};
  all_lengths = '{1, 2, 3, 128};
  found = 1'b1;
  case (name)
    "st_smoke": test_st_smoke();
    "st_sweep_len1": test_st_sweep(1, 8, 4);
    "st_sweep_len2": test_st_sweep(2, 8, 4);
    "st_sweep_len3": test_st_sweep(3, 8, 4);
    "st_sweep_len128": test_st_sweep(128, 3, 2);
    "st_fault_sa0": test_st_faults(STUCK_AT_0, 8, all_lengths);
    "st_fault_sa1": test_st_faults(STUCK_AT_1, 8, all_lengths);
    "st_fault_str": test_st_faults(SLOW_TO_RISE, 8, all_lengths);
    "st_fault_stf": test_st_faults(SLOW_TO_FALL, 8, all_lengths);
    "st_at_speed": test_st_at_speed();
    "st_x_masked": test_st_x_masked(6, all_lengths);
    "st_x_unmasked": test_st_x_unmasked();
    "st_intervals": test_st_intervals(all_lengths);
    "st_len1": test_st_len1(8);
    "st_len4096": test_st_len4096();
    "st_key_on": test_st_key_on();
    default: found = 1'b0;
  endcase
endtask
