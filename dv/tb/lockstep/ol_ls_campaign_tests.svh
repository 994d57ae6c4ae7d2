// Fault campaigns and random soak of tb_lockstep

// Faults per chunk
localparam int TRANSIENT_CHUNK = 50;
localparam int PERMANENT_CHUNK = 20;

// Cycles from an event of the primary that count as near it
localparam int NEAR_CYCLES = DELAY + 6;

// Options of the random program builder
localparam int PROGRAM_DEVICE = 1;
localparam int PROGRAM_IRQ = 4;

localparam int EVENT_DEVICE_LOAD = 0;
localparam int EVENT_FENCE = 1;
localparam int EVENT_INTERRUPT = 2;

localparam int OUTCOME_NONE = 0;
localparam int OUTCOME_FATAL = 1;
localparam int OUTCOME_HALT = 2;

// Seed of fault k
function automatic int unsigned campaign_seed(int index, int unsigned salt);
  /*verilator no_inline_task*/
  int unsigned x;
  x = (32'(index) + 32'd1) * 32'h9E37_79B9 ^ salt;
  x ^= x >> 16;
  x *= 32'h85EB_CA6B;
  x ^= x >> 13;
  x *= 32'hC2B2_AE35;
  x ^= x >> 16;
  return (x == 0) ? 32'd1 : x;
endfunction

// Both random streams of the testbench start again from the fault's own seed, so a fault can be
// run alone with +first and +count
task automatic campaign_reseed(int unsigned seed);
  /*verilator no_inline_task*/
  void'($urandom(seed));
  u_soc.rng = seed ^ 32'h50C0_1A7E;
  if (u_soc.rng == 0) u_soc.rng = 1;
endtask

// Our own compare while a fault is watched: first difference and first alarm
bit campaign_watch = 1'b0;
longint campaign_diff_cycle = -1;
longint campaign_alarm_cycle = -1;

// Events of the primary
bit campaign_logging = 1'b0;
longint campaign_load_events[$];
longint campaign_fence_events[$];
longint campaign_irq_events[$];

always @(negedge clk) begin
  longint c;
  core_out_t s_now;
  c = cycle_now();
  s_now = '{s_fetch_req, s_data_req, s_retire, s_status};
  if (campaign_watch && rst_n === 1'b1) begin
    if (campaign_diff_cycle < 0 && c > DELAY && s_now !== p_out_ring[(c-DELAY)%RING])
      campaign_diff_cycle = c;
    if (campaign_alarm_cycle < 0 && alarm_rollback === 1'b1) campaign_alarm_cycle = c;
  end
  if (campaign_logging && rst_n === 1'b1 && p_rst_n === 1'b1) begin
    if (p_data_req.valid === 1'b1 && p_data_ready === 1'b1) begin
      if (p_data_req.kind == KIND_LOAD && (p_data_req.device === 1'b1 || p_data_req.addr[31] === 1'b1))
        campaign_load_events.push_back(c);
      else if (p_data_req.kind == KIND_FENCE || p_data_req.kind == KIND_RESERVED)
        campaign_fence_events.push_back(c);
    end
    if (p_retire.valid === 1'b1 && is_interrupt_entry(p_retire)) campaign_irq_events.push_back(c);
  end
end

task automatic campaign_watch_start();
  /*verilator no_inline_task*/
  campaign_diff_cycle = -1;
  campaign_alarm_cycle = -1;
  campaign_watch = 1'b1;
endtask

function automatic void campaign_log_start();
  /*verilator no_inline_task*/
  campaign_load_events.delete();
  campaign_fence_events.delete();
  campaign_irq_events.delete();
  campaign_logging = 1'b1;
endfunction

function automatic bit campaign_near(longint events[$], longint cycle);
  /*verilator no_inline_task*/
  foreach (events[i])
    if (events[i] >= cycle - NEAR_CYCLES && events[i] <= cycle + NEAR_CYCLES) return 1'b1;
  return 1'b0;
endfunction

function automatic int campaign_event_count(int kind);
  /*verilator no_inline_task*/
  case (kind)
    EVENT_DEVICE_LOAD: return campaign_load_events.size();
    EVENT_FENCE: return campaign_fence_events.size();
    default: return campaign_irq_events.size();
  endcase
endfunction

// Interrupt lines raised at random while a run goes on. A driver stops once the generation
// moves on, so one left over from the previous fault never raises a line in the next.
int campaign_irq_generation = 0;

task automatic campaign_irq_driver(int generation, int gap_low, int gap_high);
  /*verilator no_inline_task*/
  while (generation == campaign_irq_generation) begin
    wait_cycles($urandom_range(gap_low, gap_high));
    if (generation != campaign_irq_generation) break;
    if (lsm_halted() == 0 && u_soc.irq_lines == '0 && p_fetch_en === 1'b1)
      raise_irq(IRQS'(1) << $urandom_range(0, IRQS - 1));
  end
endtask

task automatic campaign_irqs_on(int gap_low, int gap_high);
  /*verilator no_inline_task*/
  int generation;
  campaign_irq_generation++;
  generation = campaign_irq_generation;
  fork
    campaign_irq_driver(generation, gap_low, gap_high);
  join_none
endtask

function automatic void campaign_irqs_off();
  /*verilator no_inline_task*/
  campaign_irq_generation++;
endfunction

// Instructions of a program when it runs without interrupts, from the model. The builder is run
// again afterwards by the caller, which leaves the model at boot.
function automatic int campaign_program_steps(int unsigned seed, int length, int options);
  /*verilator no_inline_task*/
  int steps;
  if (lsp_random(seed, STATE_WORDS, cfg_boot_addr, length, options) < 0) return 0;
  steps = 0;
  while (lsm_halted() == 0 && steps < 400_000) begin
    if (lsm_step() != LSM_OK) break;
    steps++;
  end
  return steps;
endfunction

// One transient fault in one core. The partner's checks are muted until its next reset, since it
// then sees a recovery rather than a contract partner.
string campaign_fault_text;
longint campaign_inject_cycle = -1;

task automatic campaign_inject(bit shadow);
  /*verilator no_inline_task*/
  int kind;
  int where;
  int bit_index;
  string core_name;
  core_name = shadow ? "shadow" : "primary";
  kind = $urandom_range(0, 2);
  @(negedge clk);
  if (shadow) u_primary.mute_checks();
  else u_shadow.mute_checks();
  case (kind)
    0: begin
      where = $urandom_range(0, STATE_WORDS);
      if (where == STATE_WORDS) where = 64;
      bit_index = $urandom_range(0, 31);
      if (shadow) u_shadow.flip_state(where, bit_index);
      else u_primary.flip_state(where, bit_index);
      campaign_fault_text = (where == 64) ?
          $sformatf("%s fetch PC bit %0d", core_name, bit_index) :
          $sformatf("%s state word %0d bit %0d", core_name, where, bit_index);
    end
    1: begin
      where = $urandom_range(0, 5);
      bit_index = $urandom_range(0, u_primary.pipeline_bits(where) - 1);
      if (shadow) u_shadow.flip_pipeline(where, bit_index);
      else u_primary.flip_pipeline(where, bit_index);
      campaign_fault_text = $sformatf("%s pipeline stage %0d bit %0d", core_name, where,
                                      bit_index);
    end
    default: begin
      where = $urandom_range(0, GROUPS - 1);
      bit_index = $urandom_range(0, group_bits(2'(where)) - 1);
      if (shadow) u_shadow.flip_output(where, bit_index);
      else u_primary.flip_output(where, bit_index);
      campaign_fault_text = $sformatf("%s output group %0d bit %0d", core_name, where, bit_index);
    end
  endcase
  campaign_inject_cycle = cycle_now() + 1;
endtask

// Records of the primary, or HALT
task automatic campaign_wait_records(longint unsigned from, int records, int limit = 200_000);
  /*verilator no_inline_task*/
  longint deadline;
  deadline = cycle_now() + limit;
  while (u_primary.retired_total < from + longint'(records) && !cores_asleep() &&
         cycle_now() < deadline)
    @(negedge clk);
endtask

// Next event of one kind
task automatic campaign_wait_event(int kind, int limit = 4000);
  /*verilator no_inline_task*/
  int events_before;
  longint deadline;
  events_before = campaign_event_count(kind);
  deadline = cycle_now() + limit;
  if (kind == EVENT_INTERRUPT && u_soc.irq_lines == '0)
    raise_irq(IRQS'(1) << $urandom_range(0, IRQS - 1));
  while (campaign_event_count(kind) == events_before && !cores_asleep() && cycle_now() < deadline)
    @(negedge clk);
endtask

// The block at rest between two runs: STOPPED or FATAL, nothing owed, no SoC request waiting
task automatic campaign_settle();
  /*verilator no_inline_task*/
  bit [31:0] status;
  int calm;
  longint deadline;
  campaign_irqs_off();
  campaign_watch = 1'b0;
  campaign_logging = 1'b0;
  read_status(status);
  if (status_mode(status) == 1 || status_mode(status) == 2) begin
    command(CMD_STOP);
    wait_mode(0, 20_000, "STOP after a failed run");
  end
  calm = 0;
  deadline = cycle_now() + 50_000;
  while (calm < 16 && cycle_now() < deadline) begin
    @(negedge clk);
    if (u_soc.in_flight[FETCH_PORT] == 0 && u_soc.in_flight[DATA_PORT] == 0 &&
        soc_fetch_req.valid !== 1'b1 && soc_data_req.valid !== 1'b1)
      calm++;
    else calm = 0;
  end
  wait_not_busy();
  if (calm < 16) tb_fail("the SoC ports never went idle after a run");
endtask

// The model's instruction k is a device load
function automatic bit model_device_load(int k);
  /*verilator no_inline_task*/
  int kind, device, be, err, replayed;
  int unsigned addr, data;
  if (lsm_access(k, kind, device, addr, be, data, err, replayed) != 1) return 1'b0;
  return kind == LSM_KIND_LOAD && device != 0;
endfunction

// The checkpoint in STOPPED or FATAL against the model, as at the end of a run.
//
// The model follows the primary's records before they are verified, so after a fault its
// instruction n + 1 can be a device load that the primary never retired, and that the SoC never
// saw. A rewind to n would keep that load as sent, so the model goes back to n - 1 and steps
// over n again instead.
//
// The opposite case is a device load that was sent and never retired, which sits in the replay
// register. The model then executes that instruction and rewinds again, which keeps the load
// done.
task automatic campaign_checkpoint_checks();
  /*verilator no_inline_task*/
  bit [31:0] words[MAX_STATE_WORDS];
  bit [31:0] pc;
  int n;
  int unsigned pc_at, next_pc, w0_data, w1_data;
  int flags, w0_valid, w0_index, w1_valid, w1_index;
  string text;
  read_checkpoint(words, pc);
  n = match_checkpoint(words, pc, last_restore_n, "checkpoint at rest");
  if (n < 0) return;
  if (n > 0 && lsm_steps() > n && model_device_load(n + 1) &&
      !(p_rec.exists(n + 1) && record_equal(n + 1, p_rec[n+1], text))) begin
    $display("device load of instruction %0d never retired by the primary", n + 1);
    void'(lsm_rewind(n - 1));
    if (lsm_record(n, pc_at, next_pc, flags, w0_valid, w0_index, w0_data, w1_valid, w1_index,
                   w1_data) == 1)
      void'(lsm_interrupt());
    else void'(lsm_step());
  end
  void'(lsm_rewind(n));
  if (soc_devices == lsm_dev_count() + 1 && !soc_dev_write[soc_devices-1] && lsm_halted() == 0) begin
    $display("device load of instruction %0d sent and not retired", n + 1);
    if (lsm_step() == LSM_OK) void'(lsm_rewind(n));
  end
  final_checks(1'b0);
endtask

// Counter read
task automatic campaign_read(bit [11:0] addr, output int value);
  /*verilator no_inline_task*/
  bit [31:0] data;
  reg_read(addr, data);
  value = int'(data);
endtask

// --------------------------------------------------------------------------------------------
// Transient campaign

int transient_runs = 0;
int transient_zero = 0;
int transient_one = 0;
int transient_failed = 0;
int transient_near[3] = '{0, 0, 0};
int transient_near_any = 0;
int transient_aimed = 0;

task automatic transient_fault(int index);
  /*verilator no_inline_task*/
  int unsigned seed;
  int length;
  int steps;
  int aim;
  int records;
  int rollbacks;
  int fails_before;
  bit landed_near[3];
  longint unsigned start_total;
  longint start_cycle;
  string near_text;

  seed = campaign_seed(index, 32'h7A11_0001);
  campaign_reseed(seed);
  fails_before = fail_count;

  // Program, SoC timing and the fault's place
  length = $urandom_range(200, 400);
  soc_random_timing();
  u_soc.slow_latency = $urandom_range(5, 60);
  steps = campaign_program_steps(seed, length, PROGRAM_DEVICE | PROGRAM_IRQ);
  fresh_program("random", seed, length, PROGRAM_DEVICE | PROGRAM_IRQ);
  if (steps < 2) tb_fail($sformatf("fault %0d: the program ran %0d instructions", index, steps));
  aim = (index % 4 == 3) ? (index / 4) % 3 : -1;
  records = (aim < 0) ? $urandom_range(1, steps) : $urandom_range(1, (steps * 3) / 4);

  // Boot
  command(CMD_CLEAR);
  rollback_pulses = 0;
  start_command();
  wait_mode(1, 4000, "START");
  start_total = u_primary.retired_total;
  start_cycle = cycle_now();
  campaign_log_start();
  campaign_irqs_on(100, 800);

  // Fault, at a random record or just after a device load, a fence or an interrupt
  campaign_wait_records(start_total, records);
  if (aim >= 0) begin
    campaign_wait_event(aim);
    wait_cycles($urandom_range(0, DELAY + 5));
  end else begin
    wait_cycles($urandom_range(0, 3));
  end
  campaign_watch_start();
  campaign_inject($urandom_range(0, 1));

  // Program end, then the end checks and the rollback count
  wait_halt(300_000);
  campaign_irqs_off();
  campaign_watch = 1'b0;
  campaign_logging = 1'b0;
  stop_and_check(1'b1);
  campaign_read(LS_REG_ROLLBACKS, rollbacks);
  if (rollbacks > 1)
    tb_fail($sformatf("fault %0d (%s): %0d rollbacks", index, campaign_fault_text, rollbacks));
  if (campaign_diff_cycle >= 0 && rollbacks == 0)
    tb_fail($sformatf("fault %0d (%s): outputs differ in cycle %0d, no rollback", index,
                      campaign_fault_text, campaign_diff_cycle));
  if (campaign_diff_cycle < 0 && rollbacks != 0)
    tb_fail($sformatf("fault %0d (%s): a rollback with equal outputs", index,
                      campaign_fault_text));
  if (campaign_diff_cycle >= 0 && campaign_alarm_cycle != campaign_diff_cycle + 3)
    tb_fail($sformatf("fault %0d (%s): outputs differ in cycle %0d, alarm in cycle %0d", index,
                      campaign_fault_text, campaign_diff_cycle, campaign_alarm_cycle));

  // Figures
  landed_near[EVENT_DEVICE_LOAD] = campaign_near(campaign_load_events, campaign_inject_cycle);
  landed_near[EVENT_FENCE] = campaign_near(campaign_fence_events, campaign_inject_cycle);
  landed_near[EVENT_INTERRUPT] = campaign_near(campaign_irq_events, campaign_inject_cycle);
  near_text = "";
  if (landed_near[EVENT_DEVICE_LOAD]) near_text = {near_text, ", near a device load"};
  if (landed_near[EVENT_FENCE]) near_text = {near_text, ", near a fence"};
  if (landed_near[EVENT_INTERRUPT]) near_text = {near_text, ", near an interrupt"};
  for (int kind = 0; kind < 3; kind++) if (landed_near[kind]) transient_near[kind]++;
  if (landed_near[0] || landed_near[1] || landed_near[2]) transient_near_any++;
  if (aim >= 0) transient_aimed++;
  transient_runs++;
  if (fail_count != fails_before) begin
    transient_failed++;
    $display("fault %0d FAILED: seed 0x%08h, %s in cycle %0d (%0d after START), %0d rollbacks",
             index, seed, campaign_fault_text, campaign_inject_cycle,
             campaign_inject_cycle - start_cycle, rollbacks);
    campaign_settle();
  end else begin
    if (rollbacks == 0) transient_zero++;
    else transient_one++;
    $display("fault %0d: seed 0x%08h, %s in cycle %0d (%0d after START), %0d rollbacks%s", index,
             seed, campaign_fault_text, campaign_inject_cycle, campaign_inject_cycle - start_cycle,
             rollbacks, near_text);
  end
endtask

task automatic transient_campaign_run();
  /*verilator no_inline_task*/
  int first;
  int count;
  int interrupts_before;
  first = (int'(test_seed) - 1) * TRANSIENT_CHUNK;
  count = TRANSIENT_CHUNK;
  void'($value$plusargs("first=%d", first));
  void'($value$plusargs("count=%d", count));
  watchdog_limit = 2_000_000 + 400_000 * longint'(count);
  power_up();
  configure();
  interrupts_before = interrupts_taken;
  for (int index = first; index < first + count; index++) transient_fault(index);
  $display("campaign transient runs=%0d zero=%0d one=%0d failed=%0d near_load=%0d near_fence=%0d near_irq=%0d near_any=%0d aimed=%0d",
           transient_runs, transient_zero, transient_one, transient_failed,
           transient_near[EVENT_DEVICE_LOAD], transient_near[EVENT_FENCE],
           transient_near[EVENT_INTERRUPT], transient_near_any, transient_aimed);
  $display("%0d interrupts taken over the chunk", interrupts_taken - interrupts_before);
  if (count >= 10 && interrupts_taken == interrupts_before)
    tb_fail("no interrupt was taken in the whole chunk");
endtask

// --------------------------------------------------------------------------------------------
// Permanent campaign
//
// PROGRESS is set to its largest value. A campaign program retires a few thousand records at
// most, so the retry counter is never cleared within a run, and a stuck bit that keeps showing
// reaches FATAL after exactly RETRY rollbacks wherever it shows.

localparam bit [15:0] PERMANENT_PROGRESS = 16'hFFFF;

int permanent_runs = 0;
int permanent_fatal = 0;
int permanent_clean = 0;
int permanent_failed = 0;

task automatic permanent_fault(int index);
  /*verilator no_inline_task*/
  int unsigned seed;
  int length;
  int steps;
  int records;
  int bit_number;
  int group;
  int bit_index;
  int rollbacks;
  int fails_before;
  int outcome;
  int quiet;
  bit shadow;
  bit value;
  bit [31:0] status;
  longint unsigned start_total;
  longint deadline;

  seed = campaign_seed(index, 32'h57CC_0002);
  campaign_reseed(seed);
  fails_before = fail_count;

  // Program, timing, retry limit and the stuck bit, drawn over every output bit of one core
  length = $urandom_range(200, 400);
  soc_random_timing();
  u_soc.slow_latency = $urandom_range(5, 60);
  steps = campaign_program_steps(seed, length, PROGRAM_DEVICE | PROGRAM_IRQ);
  fresh_program("random", seed, length, PROGRAM_DEVICE | PROGRAM_IRQ);
  records = $urandom_range(1, (steps > 1) ? steps : 1);
  shadow = 1'($urandom_range(0, 1));
  value = 1'($urandom_range(0, 1));
  bit_number = $urandom_range(0, FETCH_BITS + DATA_BITS + RETIRE_BITS + STATUS_BITS - 1);
  group = 0;
  bit_index = bit_number;
  while (bit_index >= int'(group_bits(2'(group)))) begin
    bit_index -= int'(group_bits(2'(group)));
    group++;
  end
  cfg_retry = 4'($urandom_range(1, 6));
  cfg_progress = PERMANENT_PROGRESS;
  configure();

  // Boot, then the stuck bit
  command(CMD_CLEAR);
  rollback_pulses = 0;
  start_command();
  wait_mode(1, 4000, "START");
  start_total = u_primary.retired_total;
  campaign_irqs_on(100, 800);
  campaign_wait_records(start_total, records);
  campaign_watch_start();
  @(negedge clk);
  if (shadow) begin
    u_shadow.stick_output(group, bit_index, value);
    u_primary.mute_checks();
    u_primary.enable_checks(0);
  end else begin
    u_primary.stick_output(group, bit_index, value);
    u_shadow.mute_checks();
    u_shadow.enable_checks(0);
  end
  campaign_inject_cycle = cycle_now() + 1;
  campaign_fault_text = $sformatf("%s output group %0d bit %0d stuck at %0d, RETRY %0d",
                                  shadow ? "shadow" : "primary", group, bit_index, value,
                                  cfg_retry);

  // FATAL on the alarm pins, or HALT with the cores asleep and no rollback going on
  outcome = OUTCOME_NONE;
  quiet = 0;
  deadline = cycle_now() + 400_000;
  while (outcome == OUTCOME_NONE) begin
    @(negedge clk);
    if (alarm_fatal === 2'b10) outcome = OUTCOME_FATAL;
    else if (cores_asleep() && alarm_rollback !== 1'b1) quiet++;
    else quiet = 0;
    if (quiet >= 2 * DELAY + 16) outcome = OUTCOME_HALT;
    if (outcome == OUTCOME_NONE && cycle_now() > deadline) begin
      tb_fail($sformatf("stuck fault %0d (%s): neither FATAL nor HALT after 400000 cycles", index,
                        campaign_fault_text));
      break;
    end
  end
  campaign_irqs_off();
  campaign_watch = 1'b0;
  if (shadow) u_shadow.unstick();
  else u_primary.unstick();

  if (outcome == OUTCOME_FATAL) begin
    read_status(status);
    if (status_mode(status) != 3 || status_cause(status) != CAUSE_RETRY)
      tb_fail($sformatf("stuck fault %0d (%s): mode %s with cause %s, expected FATAL with RETRY",
                        index, campaign_fault_text, mode_name(status_mode(status)),
                        cause_name(status_cause(status))));
    campaign_read(LS_REG_ROLLBACKS, rollbacks);
    if (rollbacks != int'(cfg_retry) || rollback_pulses != int'(cfg_retry))
      tb_fail($sformatf("stuck fault %0d (%s): FATAL after %0d rollbacks (%0d alarm pulses)",
                        index, campaign_fault_text, rollbacks, rollback_pulses));
    if (campaign_diff_cycle < 0)
      tb_fail($sformatf("stuck fault %0d (%s): FATAL with equal outputs", index,
                        campaign_fault_text));
    else if (campaign_alarm_cycle != campaign_diff_cycle + 3)
      tb_fail($sformatf("stuck fault %0d (%s): outputs differ in cycle %0d, first alarm in cycle %0d",
                        index, campaign_fault_text, campaign_diff_cycle, campaign_alarm_cycle));
    campaign_settle();
    if (alarm_fatal !== 2'b10)
      tb_fail($sformatf("stuck fault %0d: alarm_fatal_o %b in FATAL", index, alarm_fatal));
    campaign_checkpoint_checks();
    check_counters();
  end else if (outcome == OUTCOME_HALT) begin
    stop_and_check(1'b1);
    campaign_read(LS_REG_ROLLBACKS, rollbacks);
    if (campaign_diff_cycle < 0 && rollbacks != 0)
      tb_fail($sformatf("stuck fault %0d (%s): %0d rollbacks with equal outputs", index,
                        campaign_fault_text, rollbacks));
    if (campaign_diff_cycle >= 0)
      tb_fail($sformatf("stuck fault %0d (%s): outputs differ from cycle %0d, %0d rollbacks and no FATAL",
                        index, campaign_fault_text, campaign_diff_cycle, rollbacks));
  end else begin
    rollbacks = -1;
  end
  u_primary.enable_checks(1);
  u_shadow.enable_checks(1);

  permanent_runs++;
  if (fail_count != fails_before) begin
    permanent_failed++;
    $display("stuck fault %0d FAILED: seed 0x%08h, %s from cycle %0d", index, seed,
             campaign_fault_text, campaign_inject_cycle);
    campaign_settle();
  end else if (outcome == OUTCOME_FATAL) begin
    permanent_fatal++;
    $display("stuck fault %0d: seed 0x%08h, %s from cycle %0d, FATAL after %0d rollbacks", index,
             seed, campaign_fault_text, campaign_inject_cycle, rollbacks);
  end else begin
    permanent_clean++;
    $display("stuck fault %0d: seed 0x%08h, %s from cycle %0d, never showed", index, seed,
             campaign_fault_text, campaign_inject_cycle);
  end
endtask

task automatic permanent_campaign_run();
  /*verilator no_inline_task*/
  int first;
  int count;
  first = (int'(test_seed) - 1) * PERMANENT_CHUNK;
  count = PERMANENT_CHUNK;
  void'($value$plusargs("first=%d", first));
  void'($value$plusargs("count=%d", count));
  watchdog_limit = 2_000_000 + 500_000 * longint'(count);
  power_up();
  for (int index = first; index < first + count; index++) permanent_fault(index);
  $display("campaign permanent runs=%0d fatal=%0d clean=%0d failed=%0d", permanent_runs,
           permanent_fatal, permanent_clean, permanent_failed);
endtask

// --------------------------------------------------------------------------------------------
// Random soak: episodes of random programs with commands, injections, faults and rst_ni at
// random moments, each checked against the model

int soak_faults = 0;
int soak_stops = 0;
int soak_restarts = 0;
int soak_injections = 0;
int soak_probes = 0;
int soak_resets = 0;
int soak_episodes = 0;
int soak_rollbacks = 0;

// Error words in the data area of the random programs, on both ports and in the model
task automatic soak_error_words();
  /*verilator no_inline_task*/
  bit [31:0] addr;
  for (int i = $urandom_range(1, 4); i > 0; i--) begin
    addr = 32'h0000_8100 + 32'($urandom_range(0, 255)) * 4;
    u_soc.set_error_word(addr, 1'b1);
    void'(lsm_set_error_word(addr, 1));
  end
endtask

// A command or configuration write that RUN and RECOVER refuse
task automatic soak_probe();
  /*verilator no_inline_task*/
  bit [31:0] value;
  case ($urandom_range(0, 4))
    0: expect_refusal(LS_REG_CMD, CMD_START, REFUSE_MODE, "START while running");
    1: expect_refusal(LS_REG_CMD, CMD_RESUME, REFUSE_MODE, "RESUME while running");
    2: expect_refusal(LS_REG_CMD, CMD_INJECT, REFUSE_MODE, "INJECT while running");
    3: begin
      reg_read(LS_REG_RETRY, value);
      expect_refusal(LS_REG_RETRY, 32'd1, REFUSE_CONFIG, "RETRY written while running");
      reg_expect(LS_REG_RETRY, value, 32'hFFFF_FFFF, "RETRY after a refused write");
    end
    default: begin
      reg_write(LS_REG_CKPT_INDEX, 32'($urandom_range(0, STATE_WORDS - 1)));
      expect_read_refusal(LS_REG_CKPT_DATA, REFUSE_WINDOW, "CKPT_DATA while running");
    end
  endcase
  soak_probes++;
endtask

// STOP, the checkpoint against the model, sometimes injection tests, then RESUME or START
task automatic soak_stop(bit restart);
  /*verilator no_inline_task*/
  bit [31:0] mismatches_before;
  bit [31:0] mismatches_after;
  command(CMD_STOP);
  wait_mode(0, 20_000, "STOP");
  campaign_checkpoint_checks();
  soak_stops++;
  if (!restart && $urandom_range(0, 1) == 1) begin
    reg_read(LS_REG_MISMATCHES, mismatches_before);
    for (int i = $urandom_range(1, 3); i > 0; i--) begin
      int group;
      group = $urandom_range(0, GROUPS - 1);
      inject_one(group, $urandom_range(0, group_bits(2'(group)) - 1));
      soak_injections++;
    end
    reg_read(LS_REG_MISMATCHES, mismatches_after);
    if (mismatches_after != mismatches_before) tb_fail($sformatf("injections in STOPPED counted %0d mismatches",
                                           mismatches_after - mismatches_before));
  end
  wait_cycles($urandom_range(0, 40));
  wait_not_busy();
  if (restart) begin
    start_command();
    soak_restarts++;
  end else begin
    command(CMD_RESUME);
  end
  wait_mode(1, 4000, restart ? "START after STOP" : "RESUME");
endtask

// rst_ni in mid-run. Stores and device accesses that reached the SoC were checked as they came,
// and the next episode boots a fresh program.
task automatic soak_reset();
  /*verilator no_inline_task*/
  campaign_irqs_off();
  assert_rst();
  wait_cycles($urandom_range(1, 5));
  release_rst();
  wait_cycles(2);
  expect_mode(0, "after rst_ni");
  reg_expect(LS_REG_ROLLBACKS, 32'h0, 32'hFFFF_FFFF, "ROLLBACKS after rst_ni");
  rollback_pulses = 0;
  soak_resets++;
endtask

task automatic soak_episode(int episode, bit reset_allowed);
  /*verilator no_inline_task*/
  int options;
  int length;
  int faults;
  int actions;
  int rollbacks;
  int action;
  int unsigned seed;
  bit [31:0] boots[4] = '{32'h0000_0000, 32'h0000_0200, 32'h0000_0400, 32'h0000_1000};

  // Program, SoC timing, error words and configuration
  seed = test_seed * 32'd1000 + 32'(episode);
  options = $urandom_range(0, 7);
  length = $urandom_range(150, 500);
  cfg_boot_addr = boots[$urandom_range(0, 3)];
  soc_random_timing();
  u_soc.slow_latency = $urandom_range(5, 60);
  fresh_program("random", seed, length, options);
  if ($urandom_range(0, 1) == 1) soak_error_words();
  cfg_retry = 4'($urandom_range(8, 15));
  cfg_progress = 16'($urandom_range(0, 300));
  configure();
  command(CMD_CLEAR);
  rollback_pulses = 0;
  $display("episode %0d: program seed %0d, length %0d, options %0d, boot 0x%08h", episode, seed,
           length, options, cfg_boot_addr);

  // Boot
  start_command();
  wait_mode(1, 4000, "START");
  if ((options & PROGRAM_IRQ) != 0) campaign_irqs_on(100, 800);

  // Random actions until the program halts
  faults = 0;
  actions = 0;
  while (!cores_asleep() && actions < 40) begin
    wait_cycles($urandom_range(30, 500));
    if (cores_asleep()) break;
    actions++;
    action = $urandom_range(0, 99);
    if (action < 35 && faults < 6) begin
      campaign_inject($urandom_range(0, 1));
      faults++;
      soak_faults++;
      if ($urandom_range(0, 3) == 0) begin
        wait_cycles($urandom_range(0, 40));
        soak_stop($urandom_range(0, 3) == 0);
      end
    end else if (action < 55) begin
      soak_stop(1'b0);
    end else if (action < 62) begin
      soak_stop(1'b1);
    end else if (action < 75) begin
      soak_probe();
    end else if (action < 79 && reset_allowed) begin
      $display("episode %0d: rst_ni after %0d actions", episode, actions);
      soak_reset();
      return;
    end
  end

  // Program end
  wait_halt(1_000_000);
  campaign_irqs_off();
  stop_and_check(1'b1);
  campaign_read(LS_REG_ROLLBACKS, rollbacks);
  soak_rollbacks += rollbacks;
  if (rollbacks > faults)
    tb_fail($sformatf("episode %0d: %0d rollbacks for %0d faults", episode, rollbacks, faults));
  $display("episode %0d: %0d actions, %0d faults, %0d rollbacks", episode, actions, faults,
           rollbacks);
endtask

task automatic soak_run();
  /*verilator no_inline_task*/
  int episodes;
  watchdog_limit = 30_000_000;
  power_up();
  episodes = $urandom_range(3, 5);
  for (int episode = 0; episode < episodes; episode++) begin
    soak_episode(episode, soak_resets == 0 && episode < episodes - 1);
    soak_episodes++;
  end
  $display("soak episodes=%0d faults=%0d rollbacks=%0d stops=%0d restarts=%0d injections=%0d probes=%0d resets=%0d",
           soak_episodes, soak_faults, soak_rollbacks, soak_stops, soak_restarts, soak_injections,
           soak_probes, soak_resets);
endtask

task automatic run_campaign_test(string name, output bit found);
  /*verilator no_inline_task*/
  found = 1'b1;
  case (name)
    "faults_transient": transient_campaign_run();
    "faults_permanent": permanent_campaign_run();
    "soak_mix": soak_run();
    default: found = 1'b0;
  endcase
endtask
