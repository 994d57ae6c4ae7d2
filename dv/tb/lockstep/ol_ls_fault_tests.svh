// Fault tests of tb_lockstep: transient and permanent faults in either core, the replay register,
// parity, contract violations and the drain time-out

localparam int PRIMARY = 0;
localparam int SHADOW = 1;

// One output bit of one core flipped for a cycle: a mismatch for certain
task automatic flip_core_output(int core, int group, int bit_index);
  /*verilator no_inline_task*/
  mute_partner(core);
  if (core == PRIMARY) u_primary.flip_output(group, bit_index);
  else u_shadow.flip_output(group, bit_index);
endtask

// The partner of an injected core sees the block's recovery, not a contract partner, until its
// next reset
task automatic mute_partner(int core);
  /*verilator no_inline_task*/
  if (core == PRIMARY) u_shadow.mute_checks();
  else u_primary.mute_checks();
endtask

// A random transient fault of one core: a state word, a pipeline bit or an output bit
task automatic random_fault(int core);
  /*verilator no_inline_task*/
  int kind;
  int group;
  int index;
  int stage;
  kind = $urandom_range(0, 2);
  group = $urandom_range(0, GROUPS - 1);
  mute_partner(core);
  case (kind)
    // A state word, or the fetch PC as index 64
    0: begin
      index = $urandom_range(0, STATE_WORDS);
      if (index == STATE_WORDS) index = LSM_PC_INDEX;
      if (core == PRIMARY) u_primary.flip_state(index, $urandom_range(0, 31));
      else u_shadow.flip_state(index, $urandom_range(0, 31));
    end
    1: begin
      stage = $urandom_range(0, 5);
      if (core == PRIMARY)
        u_primary.flip_pipeline(stage, $urandom_range(0, u_primary.pipeline_bits(stage) - 1));
      else u_shadow.flip_pipeline(stage, $urandom_range(0, u_shadow.pipeline_bits(stage) - 1));
    end
    default:
      flip_core_output(core, group, $urandom_range(0, group_bits(2'(group)) - 1));
  endcase
endtask

// Tests of many faults keep the retry counter from ending them: up to 15 rollbacks in a row,
// cleared by 16 verified records
task automatic lenient_retry();
  /*verilator no_inline_task*/
  cfg_retry = 4'd15;
  cfg_progress = 16'd16;
endtask

// Wait for a rollback that a fault started, and for the release after it
task automatic wait_recovered(int pulses_before, int limit = 20_000);
  /*verilator no_inline_task*/
  longint deadline;
  deadline = cycle_now() + limit;
  while (rollback_pulses == pulses_before || last_fetch_en_rise <= last_flag_cycle) begin
    @(negedge clk);
    if (cycle_now() > deadline) begin
      tb_fail($sformatf("no rollback and release within %0d cycles of a fault", limit));
      break;
    end
  end
endtask

// Events of the data port that fault tests wait for, each failing after 20,000 cycles
task automatic wait_primary_store();
  /*verilator no_inline_task*/
  for (int i = 0; i < 20_000; i++) begin
    @(negedge clk);
    if (p_data_req.valid === 1'b1 && p_data_ready === 1'b1 && p_data_req.kind == KIND_STORE &&
        p_rst_n === 1'b1)
      return;
  end
  tb_fail("no store from the primary within 20000 cycles");
endtask

task automatic wait_soc_store();
  /*verilator no_inline_task*/
  for (int i = 0; i < 20_000; i++) begin
    @(negedge clk);
    if (soc_data_req.valid === 1'b1 && soc_data_ready === 1'b1 && soc_data_req.write) return;
  end
  tb_fail("no store at the SoC within 20000 cycles");
endtask

task automatic wait_soc_device_read();
  /*verilator no_inline_task*/
  for (int i = 0; i < 20_000; i++) begin
    @(negedge clk);
    if (soc_data_req.valid === 1'b1 && soc_data_ready === 1'b1 && !soc_data_req.write &&
        soc_data_req.addr >= 32'h8000_0000)
      return;
  end
  tb_fail("no device read at the SoC within 20000 cycles");
endtask

// Transient faults in one core at chosen points of the store path, each recovered, then the
// program's end checked
task automatic store_fault_run(int core, string where, int faults);
  /*verilator no_inline_task*/
  int pulses;
  case (where)
    "held": soc_timing(1, 2, 1, 3);
    "released": soc_timing(1, 2, 1, 3);
    default: soc_timing(1, 2, 20, 30);
  endcase
  power_up();
  load_program("long_loop", test_seed, 600);
  lenient_retry();
  boot();
  for (int i = 0; i < faults; i++) begin
    wait_cycles($urandom_range(50, 200));
    pulses = rollback_pulses;
    case (where)
      // Stores accepted from the primary and not yet verified
      "held": begin
        wait_primary_store();
        flip_core_output(core, GROUP_RETIRE, $urandom_range(0, RETIRE_BITS - 1));
      end
      // Verified stores kept from the SoC by back-pressure
      // The SoC's ready is held only once the store is in the queue, because held loads would
      // stop the core short of its store
      "released": begin
        wait_primary_store();
        u_soc.hold_ready[DATA_PORT] = 1'b1;
        wait_cycles(DELAY + 4);
        flip_core_output(core, GROUP_DATA, $urandom_range(0, DATA_BITS - 1));
        wait_cycles($urandom_range(2, 12));
        u_soc.hold_ready[DATA_PORT] = 1'b0;
      end
      // Stores sent and their acknowledges owed
      default: begin
        wait_soc_store();
        flip_core_output(core, GROUP_FETCH, $urandom_range(0, FETCH_BITS - 1));
      end
    endcase
    wait_recovered(pulses);
  end
  wait_halt();
  stop_and_check();
  if (rollback_pulses < faults)
    tb_fail($sformatf("%0d rollbacks for %0d faults", rollback_pulses, faults));
endtask

// A device load in flight or in the replay register when the fault hits, so that the
// re-executed load is answered from the register and the SoC sees it once
task automatic device_fault_run(int core, bit answered, int faults);
  /*verilator no_inline_task*/
  int pulses;
  int replays;
  bit seen;
  bit [31:0] status;
  soc_timing(1, 2, answered ? 1 : 12, answered ? 1 : 18);
  u_soc.slow_latency = 30;
  power_up();
  load_program("polling", test_seed);
  lenient_retry();
  boot();
  replays = 0;
  for (int i = 0; i < faults; i++) begin
    pulses = rollback_pulses;
    wait_soc_device_read();
    if (answered) wait_cycles(1);
    flip_core_output(core, GROUP_STATUS, 0);
    seen = 1'b0;
    for (int polls = 0; polls < 400; polls++) begin
      read_status(status);
      if (status_replay(status)) seen = 1'b1;
      if (rollback_pulses != pulses && status_mode(status) == 1) break;
    end
    if (seen) replays++;
    wait_recovered(pulses);
  end
  $display("%0d of %0d rollbacks found the replay register valid", replays, faults);
  if (replays == 0) tb_fail("no rollback found the replay register valid");
  wait_halt();
  stop_and_check();
endtask

// The re-executed first request differs from the load in the replay register in both cores, so
// it is verified and ends FATAL with REPLAY_MISMATCH without reaching the SoC
task automatic replay_mismatch_run();
  /*verilator no_inline_task*/
  int pulses;
  int devices;
  soc_timing(1, 2, 12, 18);
  power_up();
  load_program("polling", test_seed);
  boot();
  wait_cycles($urandom_range(100, 300));
  pulses = rollback_pulses;
  wait_soc_device_read();
  flip_core_output(SHADOW, GROUP_STATUS, 0);
  // R_DEV (word 6) holds the device base: bit 4 turns the FIFO into the slow target
  wait (rollback_pulses != pulses);
  wait (last_fetch_en_rise > last_flag_cycle);
  devices = u_soc.device_log.size();
  u_primary.flip_state(6, 4);
  wait_cycles(DELAY);
  u_shadow.flip_state(6, 4);
  expect_fatal(CAUSE_REPLAY_MISMATCH, "differing first request after a device load", 20_000);
  if (u_soc.device_log.size() != devices)
    tb_fail("the differing request after the replayed device load reached the SoC");
  wait_not_busy();
  final_checks(1'b0);
endtask

// A stuck output keeps mismatching: exactly RETRY rollbacks, then FATAL with the alarm 10 and
// no store beyond the checkpoint sent
task automatic permanent_run(int core, int group, int bit_index, bit value);
  /*verilator no_inline_task*/
  soc_random_timing();
  power_up();
  load_program("radar", test_seed);
  cfg_retry = 4'($urandom_range(1, 5));
  boot();
  wait_cycles($urandom_range(100, 600));
  if (core == PRIMARY) u_primary.stick_output(group, bit_index, value);
  else u_shadow.stick_output(group, bit_index, value);
  expect_fatal(CAUSE_RETRY, "stuck output", 100_000);
  if (rollback_pulses != cfg_retry)
    tb_fail($sformatf("%0d rollbacks before FATAL, RETRY is %0d", rollback_pulses, cfg_retry));
  if (core == PRIMARY) u_primary.unstick();
  else u_shadow.unstick();
  wait_not_busy();
  final_checks(1'b0);
  check_counters();
endtask

// Stuck outputs of random bits in random cores, one per boot: each run ends FATAL with RETRY
// and the checkpoint matching the stores sent, or, when the stuck value never shows, at HALT
task automatic permanent_campaign(int faults);
  /*verilator no_inline_task*/
  bit [31:0] status;
  int core;
  int group;
  int bit_index;
  bit value;
  int fatal_runs;
  soc_random_timing();
  power_up();
  fatal_runs = 0;
  for (int i = 0; i < faults; i++) begin
    fresh_program("radar", test_seed + i);
    if (i == 0) configure();
    start_command();
    wait_mode(1, 4000, "START");
    wait_cycles($urandom_range(20, 400));
    core = $urandom_range(0, 1);
    group = $urandom_range(0, GROUPS - 1);
    bit_index = $urandom_range(0, group_bits(2'(group)) - 1);
    value = 1'($urandom);
    $display("stuck output %0d: %s group %0d bit %0d at %b", i, core == PRIMARY ? "primary" :
             "shadow", group, bit_index, value);
    if (core == PRIMARY) u_primary.stick_output(group, bit_index, value);
    else u_shadow.stick_output(group, bit_index, value);
    mute_partner(core);
    for (int polls = 0; polls < 4000; polls++) begin
      wait_cycles(50);
      read_status(status);
      if (status_mode(status) == 3 || (status_mode(status) == 1 && cores_asleep())) break;
    end
    if (status_mode(status) != 3 && !cores_asleep()) begin
      tb_fail($sformatf("stuck output %0d of group %0d: neither FATAL nor HALT", i, group));
      return;
    end
    if (status_mode(status) == 3) begin
      fatal_runs++;
      if (status_cause(status) != CAUSE_RETRY)
        tb_fail($sformatf("stuck output: FATAL with cause %0d", status_cause(status)));
      if (alarm_fatal !== 2'b10) tb_fail("FATAL with alarm_fatal_o not 10");
      wait_not_busy();
      final_checks(1'b0);
    end else begin
      wait_halt();
      command(CMD_STOP);
      wait_mode(0, 4000, "STOP");
      final_checks(1'b1);
    end
    // The stuck samples must leave the compare pipeline before the next START, or they are
    // compared again
    if (core == PRIMARY) u_primary.unstick();
    else u_shadow.unstick();
    wait_cycles(2 * DELAY + 8);
  end
  check_counters();
  $display("%0d stuck outputs, %0d ended FATAL", faults, fatal_runs);
endtask

// Faults spaced by more than PROGRESS verified records never reach FATAL, and faults closer
// together do after RETRY rollbacks
task automatic progress_run(bit spaced);
  /*verilator no_inline_task*/
  int pulses;
  bit [31:0] records;
  bit [31:0] records_before;
  soc_timing(1, 2, 1, 3);
  power_up();
  load_program("long_loop", test_seed, 400);
  cfg_retry = 4'd2;
  cfg_progress = 16'd64;
  boot();
  for (int i = 0; i < 4; i++) begin
    reg_read(LS_REG_RECORDS, records_before);
    if (spaced) begin
      do reg_read(LS_REG_RECORDS, records);
      while (records < records_before + 100);
    end else begin
      wait_cycles(20);
    end
    pulses = rollback_pulses;
    flip_core_output($urandom_range(0, 1), GROUP_RETIRE, $urandom_range(0, RETIRE_BITS - 1));
    if (!spaced && i == 2) begin
      expect_fatal(CAUSE_RETRY, "third fault within PROGRESS records", 20_000);
      wait_not_busy();
      final_checks(1'b0);
      return;
    end
    wait_recovered(pulses);
  end
  wait_halt();
  stop_and_check();
endtask

// Parity: a flipped bit found where it is used ends FATAL with its cause
logic [127:0] parity_value;

task automatic ckpt_parity_run(bit pc);
  /*verilator no_inline_task*/
  soc_random_timing();
  power_up();
  load_program("radar", test_seed);
  boot();
  wait_cycles($urandom_range(200, 800));
  command(CMD_STOP);
  wait_mode(0, 4000, "STOP");
`ifdef OL_GATE_DELAY
  // A netlist has no named checkpoint flops to corrupt
  tb_fail("the parity tests need the RTL");
`else
  if (pc) begin
`ifdef VERILATOR
    // A force of pc_q reads there as a second, blocking driver of the flop
    tb_fail("the PC parity test needs the simulator");
`else
    parity_value = 128'(u_dut.u_ckpt.pc_q) ^ 128'h4;
    force u_dut.u_ckpt.pc_q = parity_value;
    #1ns;
    release u_dut.u_ckpt.pc_q;
`endif
  end else begin
    parity_value = 128'(u_dut.u_ckpt.word_q[5]) ^ 128'h100;
    force u_dut.u_ckpt.word_q[5] = parity_value;
    #1ns;
    release u_dut.u_ckpt.word_q[5];
  end
`endif
  command(CMD_RESUME);
  expect_fatal(CAUSE_CKPT_PARITY, "checkpoint parity", 2000);
endtask

task automatic queue_parity_run();
  /*verilator no_inline_task*/
  int stores;
  soc_timing(1, 2, 1, 2);
  power_up();
  load_program("store_burst", test_seed);
  boot();
  u_soc.hold_ready[DATA_PORT] = 1'b1;
  wait_primary_store();
  wait_cycles(DELAY + 8);
  @(posedge clk);
  #1ns;
  for (int i = 0; i < COMMIT_DEPTH; i++) flip_queue_entry(i);
  // A store already presented to the SoC has left the queue and may still go
  stores = soc_stores + (soc_data_req.valid === 1'b1 ? 1 : 0);
  u_soc.hold_ready[DATA_PORT] = 1'b0;
  expect_fatal(CAUSE_QUEUE_PARITY, "queue parity", 5000);
  wait_not_busy();
  if (soc_stores > stores)
    tb_fail($sformatf("%0d stores with bad parity reached the SoC", soc_stores - stores));
endtask

// The queue's entries by constant index, as force needs
logic [COMMIT_DEPTH-1:0] queue_flip = '0;

`ifndef OL_GATE_DELAY
for (genvar entry = 0; entry < COMMIT_DEPTH; entry++) begin : g_queue_flip
  logic [127:0] value;
  always @(posedge queue_flip[entry]) begin
    value = 128'(u_dut.u_commit.queue_q[entry]) ^ 128'h2;
    force u_dut.u_commit.queue_q[entry] = value;
    #1ps release u_dut.u_commit.queue_q[entry];
  end
end
`endif

task automatic flip_queue_entry(int index);
  /*verilator no_inline_task*/
`ifdef OL_GATE_DELAY
  tb_fail("the parity tests need the RTL");
`endif
  queue_flip[index] = 1'b1;
  #2ps queue_flip[index] = 1'b0;
endtask

task automatic replay_parity_run();
  /*verilator no_inline_task*/
  int pulses;
  soc_timing(1, 2, 12, 18);
  power_up();
  load_program("polling", test_seed);
  boot();
  wait_cycles($urandom_range(100, 300));
  pulses = rollback_pulses;
  wait_soc_device_read();
  flip_core_output(SHADOW, GROUP_STATUS, 0);
  // Once the response is in the register and before the restore ends
  wait (rollback_pulses != pulses);
  wait (u_soc.in_flight[DATA_PORT] == 0);
  wait_cycles(2);
  if (p_fetch_en === 1'b1) tb_fail("the restore ended before the replay register was corrupted");
  @(posedge clk);
  #1ns;
`ifdef VERILATOR
  // As for pc_q, a force of replay_q reads there as a second driver of the flop
  tb_fail("the replay parity test needs the simulator");
`elsif OL_GATE_DELAY
  tb_fail("the parity tests need the RTL");
`else
  parity_value = 128'(u_dut.u_commit.replay_q) ^ 128'h2;
  force u_dut.u_commit.replay_q = parity_value;
  #1ps release u_dut.u_commit.replay_q;
`endif
  expect_fatal(CAUSE_REPLAY_PARITY, "replay register parity", 20_000);
  wait_not_busy();
  final_checks(1'b0);
endtask

// Contract violations made by both cores alike, so that the breaking record is verified
task automatic contract_run(int item, int cause, string program_name);
  /*verilator no_inline_task*/
  soc_random_timing();
  power_up();
  load_program(program_name, test_seed);
  boot();
  wait_cycles($urandom_range(20, 200));
  contract_broken = 1'b1;
  fork
    u_primary.break_contract(item);
    begin
      wait_cycles(DELAY);
      u_shadow.break_contract(item);
    end
  join
  expect_fatal(cause, $sformatf("core switch %0d", item), 50_000);
  wait_not_busy();
  final_checks(1'b0);
endtask

// Both cores change the first request after their next reset, with a device load in the replay
// register
task automatic contract_replay_run();
  /*verilator no_inline_task*/
  int devices;
  soc_timing(1, 2, 12, 18);
  power_up();
  load_program("polling", test_seed);
  boot();
  wait_cycles($urandom_range(100, 300));
  u_primary.break_contract(4);
  u_shadow.break_contract(4);
  wait_soc_device_read();
  flip_core_output(SHADOW, GROUP_STATUS, 0);
  @(posedge clk);
  #1ns;
  devices = u_soc.device_log.size();
  expect_fatal(CAUSE_REPLAY_MISMATCH, "first request changed after the reset", 20_000);
  if (u_soc.device_log.size() != devices)
    tb_fail("a device access reached the SoC after the replayed load was changed");
  wait_not_busy();
  final_checks(1'b0);
endtask

// A rollback whose drain never ends, because the SoC withholds a fetch response
task automatic drain_timeout_run();
  /*verilator no_inline_task*/
  soc_timing(1, 3, 1, 3);
  power_up();
  load_program("radar", test_seed);
  cfg_drain_timeout = 16'($urandom_range(40, 300));
  boot();
  wait_cycles($urandom_range(100, 400));
  u_soc.hold_responses[FETCH_PORT] = 1'b1;
  wait (u_soc.in_flight[FETCH_PORT] > 0);
  flip_core_output(SHADOW, GROUP_RETIRE, 0);
  expect_fatal(CAUSE_DRAIN_TIMEOUT, "drain time-out", 2000 + cfg_drain_timeout);
  u_soc.hold_responses[FETCH_PORT] = 1'b0;
  wait_not_busy();
  final_checks(1'b0);
endtask

// A second fault during the drain or the restore of a rollback starts it again
task automatic nested_fault_run(int core, bit in_restore);
  /*verilator no_inline_task*/
  int pulses;
  if (in_restore) soc_random_timing();
  else soc_timing(2, 6, 10, 20);
  power_up();
  load_program("radar", test_seed);
  lenient_retry();
  boot();
  for (int i = 0; i < 3; i++) begin
    wait_cycles($urandom_range(100, 300));
    pulses = rollback_pulses;
    flip_core_output($urandom_range(0, 1), GROUP_RETIRE, $urandom_range(0, RETIRE_BITS - 1));
    wait (rollback_pulses != pulses);
    // Past the ignore window: the primary has been in reset for D + 2 cycles
    wait (p_rst_n === 1'b0);
    wait_cycles(DELAY + 2);
    if (in_restore) begin
      wait (p_rst_n === 1'b1);
      wait_cycles($urandom_range(1, STATE_WORDS));
    end else begin
      wait_cycles($urandom_range(0, 2));
    end
    flip_core_output(core, GROUP_STATUS, $urandom_range(0, 1));
    wait_recovered(pulses, 40_000);
    if (rollback_pulses < pulses + 2)
      tb_fail($sformatf("a fault during the %s did not start the rollback again",
                        in_restore ? "restore" : "drain"));
  end
  wait_halt();
  stop_and_check();
endtask

// Random transient faults in random cores during random programs, at most one rollback each
task automatic random_fault_run(string program_name, int faults, int length, int options,
                                int gap_low, int gap_high);
  /*verilator no_inline_task*/
  int injected;
  soc_random_timing();
  power_up();
  load_program(program_name, test_seed, length, options);
  lenient_retry();
  boot();
  injected = 0;
  for (int i = 0; i < faults; i++) begin
    wait_cycles($urandom_range(gap_low, gap_high));
    if (lsm_halted() != 0) break;
    random_fault($urandom_range(0, 1));
    injected++;
  end
  wait_halt(4_000_000);
  stop_and_check();
  $display("%0d faults, %0d rollbacks", injected, rollback_pulses);
  if (rollback_pulses > injected)
    tb_fail($sformatf("%0d rollbacks for %0d faults", rollback_pulses, injected));
endtask

// LS-05: a flip of the primary's fetch PC that lands in region 1, which the program never
// fetches. The device fetch waits for a verification that the mismatch blocks, and must be
// discarded with the primary's reset: one rollback, no drain time-out, never sent.
bit [31:0] fetch_region_base = 32'h0000_4000;
bit [31:0] fetch_region_mask = 32'hFFFF_C000;
bit device_fetch_seen = 1'b0;

always @(negedge clk)
  if (p_rst_n === 1'b1 && p_fetch_req.valid === 1'b1 &&
      (p_fetch_req.addr & fetch_region_mask) == fetch_region_base)
    device_fetch_seen = 1'b1;

task automatic fetch_device_fault_run();
  /*verilator no_inline_task*/
  int pulses;
  int hits;
  soc_timing(1, 2, 1, 3);
  power_up();
  load_program("long_loop", test_seed, 600);
  lenient_retry();
  cfg_region_enable = 2'b11;
  cfg_region_base[1] = fetch_region_base;
  cfg_region_mask[1] = fetch_region_mask;
  boot();
  hits = 0;
  for (int i = 0; i < 40 && hits < 6 && lsm_halted() == 0; i++) begin
    wait_cycles($urandom_range(50, 200));
    pulses = rollback_pulses;
    device_fetch_seen = 1'b0;
    mute_partner(PRIMARY);
    u_primary.flip_state(LSM_PC_INDEX, 14);
    for (int k = 0; k < 40 && rollback_pulses == pulses; k++) @(negedge clk);
    if (rollback_pulses == pulses) continue;
    wait_recovered(pulses, 2000);
    if (!device_fetch_seen) continue;
    hits++;
    if (rollback_pulses != pulses + 1)
      tb_fail($sformatf("%0d rollbacks for a fetch into region 1", rollback_pulses - pulses));
    // W + 24, and four cycles for every store or answer that may be owed at the flag
    if (last_fetch_en_rise - last_flag_cycle > STATE_WORDS + 24 + 4 * (COMMIT_DEPTH + OUTSTANDING))
      tb_fail($sformatf("release %0d cycles after the flag of a fetch into region 1",
                        last_fetch_en_rise - last_flag_cycle));
    expect_mode(1, "after a fetch into region 1");
  end
  $display("%0d fetches into region 1, each recovered", hits);
  if (hits < 3) tb_fail("fewer than three flips led the primary to fetch in region 1");
  foreach (u_soc.fetch_log[i])
    if ((u_soc.fetch_log[i].addr & fetch_region_mask) == fetch_region_base)
      tb_fail($sformatf("fetch of 0x%08h in region 1 reached the SoC", u_soc.fetch_log[i].addr));
  wait_halt();
  stop_and_check();
endtask

// LS-11: a released device store held back by the SoC when the block enters FATAL is still sent,
// exactly once, and START is refused with BUSY until it has been acknowledged
task automatic fatal_released_store_run();
  /*verilator no_inline_task*/
  int devices;
  int waited;
  soc_timing(1, 2, 1, 2);
  power_up();
  load_program("polling", test_seed);
  cfg_retry = 4'd0;
  boot();
  wait_cycles($urandom_range(30, 150));
  waited = 0;
  do begin
    @(negedge clk);
    waited++;
  end while (!(p_data_req.valid === 1'b1 && p_data_ready === 1'b1 &&
               p_data_req.kind == KIND_STORE && p_data_req.device) && waited < 20_000);
  u_soc.hold_ready[DATA_PORT] = 1'b1;
  waited = 0;
  do begin
    @(negedge clk);
    waited++;
  end while (!(soc_data_req.valid === 1'b1 && soc_data_req.write &&
               soc_data_req.addr >= 32'h8000_0000) && waited < 200);
  if (waited >= 200) tb_fail("the device store never reached the SoC port");
  wait_cycles($urandom_range(0, 4));
  devices = u_soc.device_log.size();
  flip_core_output(SHADOW, GROUP_STATUS, 0);
  expect_fatal(CAUSE_RETRY, "mismatch with RETRY 0 and a released device store held", 5000);
  if (u_soc.device_log.size() != devices) tb_fail("the held device store left before FATAL");
  expect_refusal(LS_REG_CMD, CMD_START, REFUSE_BUSY, "START with a released store held");
  wait_cycles($urandom_range(10, 60));
  expect_refusal(LS_REG_CMD, CMD_START, REFUSE_BUSY, "START with a released store held");
  u_soc.hold_ready[DATA_PORT] = 1'b0;
  wait_not_busy();
  if (u_soc.device_log.size() != devices + 1 || !u_soc.device_log[devices].write)
    tb_fail($sformatf("%0d device accesses after FATAL, expected the held store alone",
                      u_soc.device_log.size() - devices));
  final_checks(1'b0);
  start_from_fatal("radar", test_seed + 1);
  wait_halt();
  stop_and_check();
endtask

// LS-12: a verified device load held at the SoC port by back-pressure when a mismatch is flagged
// stays presented until accepted, its answer fills the replay register, and the re-executed load
// is answered from there. Stores ahead of the load are let through.
task automatic device_backpressure_run();
  /*verilator no_inline_task*/
  bit [31:0] status;
  int pulses;
  int devices;
  int waited;
  int replays;
  bit seen;
  soc_timing(1, 2, 1, 2);
  power_up();
  load_program("polling", test_seed);
  lenient_retry();
  boot();
  replays = 0;
  for (int round = 0; round < 4; round++) begin
    wait_cycles($urandom_range(30, 150));
    waited = 0;
    do begin
      @(negedge clk);
      waited++;
    end while (!(p_data_req.valid === 1'b1 && p_data_ready === 1'b1 &&
                 p_data_req.kind == KIND_LOAD && p_data_req.device) && waited < 20_000);
    if (waited >= 20_000) break;
    waited = 0;
    forever begin
      u_soc.hold_ready[DATA_PORT] = !(soc_data_req.valid === 1'b1 && soc_data_req.write);
      @(negedge clk);
      waited++;
      if ((soc_data_req.valid === 1'b1 && !soc_data_req.write &&
           soc_data_req.addr >= 32'h8000_0000 && soc_data_ready !== 1'b1) || waited > 400)
        break;
    end
    u_soc.hold_ready[DATA_PORT] = 1'b1;
    if (waited > 400) begin
      tb_fail("the device load never waited at the SoC port");
      break;
    end
    pulses = rollback_pulses;
    devices = u_soc.device_log.size();
    flip_core_output(SHADOW, GROUP_STATUS, 0);
    wait (rollback_pulses != pulses);
    wait_cycles($urandom_range(2, 20));
    if (u_soc.device_log.size() != devices || soc_data_req.valid !== 1'b1 || soc_data_req.write)
      tb_fail("the device load left the SoC port during the drain");
    u_soc.hold_ready[DATA_PORT] = 1'b0;
    seen = 1'b0;
    for (int polls = 0; polls < 100 && !seen; polls++) begin
      read_status(status);
      seen = status_replay(status);
    end
    if (seen) replays++;
    wait_recovered(pulses);
    if (u_soc.device_log.size() != devices + 1)
      tb_fail($sformatf("%0d device accesses across the rollback, expected 1",
                        u_soc.device_log.size() - devices));
  end
  $display("%0d of 4 rollbacks found the replay register valid", replays);
  if (replays != 4) tb_fail("a device load answered in the drain did not fill the replay register");
  wait_halt();
  stop_and_check();
endtask

task automatic run_fault_test(string name, output bit found);
  /*verilator no_inline_task*/
  found = 1'b1;
  case (name)
    "fault_held_primary": store_fault_run(PRIMARY, "held", 6);
    "fault_held_shadow": store_fault_run(SHADOW, "held", 6);
    "fault_released_primary": store_fault_run(PRIMARY, "released", 6);
    "fault_released_shadow": store_fault_run(SHADOW, "released", 6);
    "fault_inflight_primary": store_fault_run(PRIMARY, "inflight", 6);
    "fault_inflight_shadow": store_fault_run(SHADOW, "inflight", 6);
    "fault_device_inflight_primary": device_fault_run(PRIMARY, 1'b0, 5);
    "fault_device_inflight_shadow": device_fault_run(SHADOW, 1'b0, 5);
    "fault_device_replay_primary": device_fault_run(PRIMARY, 1'b1, 5);
    "fault_device_replay_shadow": device_fault_run(SHADOW, 1'b1, 5);
    "fault_replay_mismatch": replay_mismatch_run();
    "fault_fetch_device": fetch_device_fault_run();
    "fatal_released_store": fatal_released_store_run();
    "fault_device_backpressure": device_backpressure_run();
    "fault_drain_primary": nested_fault_run(PRIMARY, 1'b0);
    "fault_drain_shadow": nested_fault_run(SHADOW, 1'b0);
    "fault_restore_primary": nested_fault_run(PRIMARY, 1'b1);
    "fault_restore_shadow": nested_fault_run(SHADOW, 1'b1);
    "permanent_shadow": permanent_run(SHADOW, GROUP_STATUS, 0, 1'b1);
    "permanent_primary": permanent_run(PRIMARY, GROUP_FETCH, FETCH_BITS - 1, 1'b1);
    "progress_spaced": progress_run(1'b1);
    "progress_close": progress_run(1'b0);
    "parity_ckpt_word": ckpt_parity_run(1'b0);
    "parity_ckpt_pc": ckpt_parity_run(1'b1);
    "parity_queue": queue_parity_run();
    "parity_replay": replay_parity_run();
    "contract_store": contract_run(1, CAUSE_STORE_UNPAIRED, "store_burst");
    "contract_device": contract_run(2, CAUSE_DEVICE_RECORD, "polling");
    "contract_replay": contract_replay_run();
    "drain_timeout": drain_timeout_run();
    "random_faults": random_fault_run("random", 12, 1200, 1, 30, 400);
    "random_faults_traps": random_fault_run("random", 12, 1200, 3, 30, 400);
    "permanent_campaign": permanent_campaign(20);
    "transient_campaign": random_fault_run("long_loop", 500, 3000, 0, 150, 300);
    default: found = 1'b0;
  endcase
endtask
