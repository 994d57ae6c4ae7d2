// Command, register, injection and reset tests of tb_lockstep

// Clean state of the SoC, the model and the checks for a fresh boot after an aborted run
task automatic fresh_program(string program_name, int unsigned seed, int length = 400,
                             int options = 0);
  /*verilator no_inline_task*/
  fresh_state();
  load_program(program_name, seed, length, options);
endtask

function automatic void fresh_state();
  /*verilator no_inline_task*/
  u_soc.fifo_reads = 0;
  u_soc.trace_writes = 0;
  u_soc.slow_reads = 0;
  u_soc.irq_lines = '0;
  u_soc.clear_logs();
  soc_device_seen = 0;
  soc_devices = 0;
  dev_checked = 0;
  records_checked = 0;
  last_restore_n = 0;
  p_count = 0;
  s_count = 0;
endfunction

// LS-02: STOP at every cycle offset from a store's acceptance to its release, then RESUME. The
// offset is counted from the cycle the primary's store was accepted to the access cycle of the
// STOP write.
longint p_last_store_cycle = -1;

always @(negedge clk)
  if (p_data_req.valid === 1'b1 && p_data_ready === 1'b1 && p_data_req.kind == KIND_STORE &&
      p_rst_n === 1'b1)
    p_last_store_cycle = c_now();

function automatic longint c_now();
  /*verilator no_inline_task*/
  return cycle_now();
endfunction

// The cycle in which the block acted on a STOP written in the given cycle: the one before the
// primary's reset is first low
function automatic longint stop_acted(longint write_cycle);
  /*verilator no_inline_task*/
  for (longint c = write_cycle; c <= cycle_now(); c++)
    if (p_in_ring[c%RING][$bits(core_in_t)+IRQS-1] === 1'b0) return c - 1;
  return -1;
endfunction

// Half of the STOPs follow a store by a chosen delay, the other half are written at random, so
// that a STOP can also act in the very cycle of a store's acceptance
task automatic stop_offset_run();
  /*verilator no_inline_task*/
  bit covered[int];
  int offset;
  int iterations;
  int wanted;
  longint acted;
  longint written;
  wanted = DELAY + 4;
  soc_timing(1, 1, 1, 2);
  power_up();
  load_program("long_loop", test_seed, 2000);
  boot();
  iterations = 0;
  while (covered.size() < wanted && iterations < 400 && lsm_halted() == 0) begin
    iterations++;
    if (chance(50)) begin
      wait_primary_store();
      wait_cycles($urandom_range(0, wanted));
    end else begin
      wait_cycles($urandom_range(5, 30));
    end
    command(CMD_STOP);
    written = apb_done_cycle - 1;
    wait_mode(0, 4000, "STOP");
    acted = stop_acted(written);
    offset = int'(acted - p_last_store_cycle);
    if (acted >= 0 && offset >= 0 && offset < wanted) covered[offset] = 1'b1;
    wait_cycles($urandom_range(0, 6));
    command(CMD_RESUME);
    wait_mode(1, 2000, "RESUME");
  end
  for (int k = 0; k < wanted; k++)
    if (!covered.exists(k)) tb_fail($sformatf("no STOP at offset %0d from a store's acceptance", k));
  $display("STOP and RESUME %0d times, offsets 0 to %0d covered, %0d restores checked",
           iterations, wanted - 1, restores);
  wait_halt(2_000_000);
  stop_and_check();
  if (rollback_pulses != 0) tb_fail("STOP counted as a rollback");
endtask

// STOP, RESUME, STOP, RESUME as fast as the registers allow, with a store or a device load of the
// primary shortly before each STOP. A sample from before a core reset must never reach stage U
// after the release, whether the second STOP lands in the restore or in the next short run.
task automatic wait_primary_access(bit device_load, int limit, output bit seen);
  /*verilator no_inline_task*/
  seen = 1'b0;
  for (int i = 0; i < limit && !seen; i++) begin
    @(negedge clk);
    if (p_data_req.valid === 1'b1 && p_data_ready === 1'b1 && p_rst_n === 1'b1 &&
        (device_load ? (p_data_req.kind == KIND_LOAD && p_data_req.device) :
         p_data_req.kind == KIND_STORE))
      seen = 1'b1;
  end
endtask

task automatic resume_at_once();
  /*verilator no_inline_task*/
  bit [31:0] rdata;
  bit err;
  int tries;
  tries = 0;
  forever begin
    apb_access(1'b1, LS_REG_CMD, CMD_RESUME, 4'hF, rdata, err);
    if (!err) break;
    tries++;
    if (tries > 2000) begin
      tb_fail("RESUME still refused after 2000 tries");
      break;
    end
  end
endtask

task automatic stop_resume_quick_run();
  /*verilator no_inline_task*/
  bit seen;
  int short_runs;
  int double_stops;
  soc_timing(1, 2, 1, 3);
  u_soc.slow_latency = 12;
  power_up();
  load_program("polling", test_seed);
  boot();
  short_runs = 0;
  double_stops = 0;
  for (int i = 0; i < 30 && lsm_halted() == 0; i++) begin
    wait_primary_access(i % 2 == 1, 3000, seen);
    if (!seen) break;
    short_runs++;
    wait_cycles($urandom_range(0, DELAY + 3));
    command(CMD_STOP);
    resume_at_once();
    if (chance(60)) begin
      command(CMD_STOP);
      resume_at_once();
      double_stops++;
    end
    wait_mode(1, 4000, "RESUME");
  end
  $display("%0d short runs, %0d STOPs in a restore, %0d restores checked", short_runs,
           double_stops, restores);
  if (short_runs < 10 || double_stops == 0) tb_fail("too few quick STOP and RESUME sequences");
  wait_halt(1_000_000);
  stop_and_check();
  if (rollback_pulses != 0) tb_fail("STOP counted as a rollback");
endtask

// LS-16: STOP's drain and the restores of START and RESUME run in RECOVER, where a config write is
// refused, a second STOP is taken, and START and RESUME are refused with MODE
task automatic stop_drain_run();
  /*verilator no_inline_task*/
  bit [31:0] status;
  soc_timing(1, 2, 1, 2);
  u_soc.slow_latency = 300;
  power_up();
  asm_slow_load();
  configure();
  start_command();
  read_status(status);
  if (status_mode(status) != 2)
    tb_fail($sformatf("mode %s during START's restore", mode_name(status_mode(status))));
  expect_refusal(LS_REG_REGION1_BASE, 32'h1000, REFUSE_CONFIG, "config write in START's restore");
  wait_mode(1, 2000, "START");

  wait_soc_device_read();
  command(CMD_STOP);
  read_status(status);
  if (status_mode(status) != 2)
    tb_fail($sformatf("mode %s during STOP's drain", mode_name(status_mode(status))));
  expect_refusal(LS_REG_DRAIN_TIMEOUT, 32'd5000, REFUSE_CONFIG, "config write in STOP's drain");
  command(CMD_STOP);
  expect_refusal(LS_REG_CMD, CMD_START, REFUSE_MODE, "START in STOP's drain");
  expect_refusal(LS_REG_CMD, CMD_RESUME, REFUSE_MODE, "RESUME in STOP's drain");
  expect_mode(2, "after a second STOP in the drain");
  reg_expect(LS_REG_DRAIN_TIMEOUT, 32'(cfg_drain_timeout), 32'hFFFF_FFFF,
             "DRAIN_TIMEOUT after a refused write");
  wait_mode(0, 4000, "STOP after the drain");
  wait_not_busy();

  command(CMD_RESUME);
  read_status(status);
  if (status_mode(status) != 2)
    tb_fail($sformatf("mode %s during RESUME's restore", mode_name(status_mode(status))));
  expect_refusal(LS_REG_RETRY, 32'd9, REFUSE_CONFIG, "config write in RESUME's restore");
  wait_mode(1, 2000, "RESUME");
  wait_halt();
  stop_and_check();
  if (rollback_pulses != 0) tb_fail("STOP counted as a rollback");
endtask

// LS-17: INJECT is refused with BUSY until STOPPED has lasted eight cycles, tried back to back
// from the STOP on. One of the STOPs meets a mismatch.
task automatic inject_settle_run();
  /*verilator no_inline_task*/
  bit [31:0] rdata;
  bit [31:0] status;
  bit [31:0] value;
  bit err;
  int busy;
  int group;
  int bit_index;
  int polls;
  soc_random_timing();
  power_up();
  load_program("radar", test_seed);
  lenient_retry();
  boot();
  reg_write(LS_REG_IRQ_ENABLE, IRQ_INJECT_DONE);
  for (int round = 0; round < 3; round++) begin
    wait_cycles($urandom_range(100, 300));
    if (round == 1) begin
      fork
        flip_core_output(SHADOW, GROUP_RETIRE, $urandom_range(0, RETIRE_BITS - 1));
        command(CMD_STOP);
      join
    end else begin
      command(CMD_STOP);
    end
    group = $urandom_range(0, GROUPS - 1);
    bit_index = $urandom_range(0, group_bits(2'(group)) - 1);
    reg_write(LS_REG_IRQ_STATUS, IRQ_INJECT_DONE);
    reg_write(LS_REG_INJECT, (32'(bit_index) << 8) | 32'(group));
    busy = 0;
    for (int tries = 0; tries < 3000; tries++) begin
      apb_access(1'b1, LS_REG_CMD, CMD_INJECT, 4'hF, rdata, err);
      if (!err) break;
      // The mode read after a refusal may already be STOPPED when the refusal was MODE
      read_status(status);
      if (status_mode(status) == 0 && status_refusal(status) == REFUSE_BUSY) busy++;
      else if (status_mode(status) == 3 || status_refusal(status) != REFUSE_MODE)
        tb_fail($sformatf("INJECT refused in %s with code %0d", mode_name(status_mode(status)),
                          status_refusal(status)));
    end
    polls = 0;
    do begin
      reg_read(LS_REG_IRQ_STATUS, value);
      polls++;
    end while (!value[3] && polls < 20);
    read_status(status);
    $display("round %0d: %0d BUSY refusals, injection of group %0d bit %0d gave mask %b", round,
             busy, group, bit_index, status_inject_mask(status));
    if (busy == 0) tb_fail("INJECT was never refused with BUSY at the start of STOPPED");
    if (!value[3] || !status_inject_passed(status) || status_inject_mask(status) != 4'(1 << group))
      tb_fail($sformatf("injection of group %0d bit %0d after STOP: STATUS 0x%08h", group,
                        bit_index, status));
    command(CMD_RESUME);
    wait_mode(1, 2000, "RESUME");
  end
  wait_halt();
  stop_and_check();
endtask

// LS-18: RESUME after rst_ni with no START restores zeros and the reset value of BOOT_ADDR, even
// when BOOT_ADDR has been written since
task automatic resume_after_reset_run();
  /*verilator no_inline_task*/
  bit [31:0] words[MAX_STATE_WORDS];
  bit [31:0] pc;
  soc_random_timing();
  power_up();
  load_program("radar", test_seed);
  configure();
  reg_write(LS_REG_BOOT_ADDR, 32'h0000_0200);
  read_checkpoint(words, pc);
  for (int i = 0; i < STATE_WORDS; i++)
    if (words[i] != 0) tb_fail($sformatf("checkpoint word %0d after rst_ni: 0x%08h", i, words[i]));
  if (pc != BOOT_ADDR_RESET) tb_fail($sformatf("checkpoint PC after rst_ni: 0x%08h", pc));
  command(CMD_RESUME);
  wait_mode(1, 2000, "RESUME after rst_ni");
  if (restores != 1 || last_restore_n != 0)
    tb_fail($sformatf("RESUME after rst_ni: %0d restores, at instruction %0d", restores,
                      last_restore_n));
  wait_halt();
  stop_and_check();
endtask

// LS-19 and LS-20: a DRAIN_TIMEOUT below 2 ends a rollback's drain and STOP's drain in FATAL,
// START from FATAL sets the alarm pair back to 01, and a normal time-out then runs to HALT
task automatic start_from_fatal(string program_name, int unsigned seed);
  /*verilator no_inline_task*/
  fresh_program(program_name, seed);
  configure();
  start_command();
  wait_cycles(2);
  if (alarm_fatal !== 2'b01) tb_fail($sformatf("alarm_fatal_o %b after START from FATAL",
                                               alarm_fatal));
  wait_mode(1, 2000, "START from FATAL");
  if (alarm_fatal !== 2'b01) tb_fail($sformatf("alarm_fatal_o %b in RUN after FATAL",
                                               alarm_fatal));
endtask

task automatic drain_short_run();
  /*verilator no_inline_task*/
  soc_timing(1, 2, 1, 3);
  power_up();
  load_program("radar", test_seed);
  for (int round = 0; round < 4; round++) begin
    cfg_drain_timeout = 16'(round % 2);
    if (round == 0) boot();
    else start_from_fatal("radar", test_seed + round);
    wait_cycles($urandom_range(50, 150));
    if (round < 2) flip_core_output(SHADOW, GROUP_RETIRE, $urandom_range(0, RETIRE_BITS - 1));
    else command(CMD_STOP);
    expect_fatal(CAUSE_DRAIN_TIMEOUT, $sformatf("DRAIN_TIMEOUT %0d, %s", cfg_drain_timeout,
                                               round < 2 ? "rollback" : "STOP"), 2000);
    wait_not_busy();
    final_checks(1'b0);
  end
  cfg_drain_timeout = TIMEOUT_RESET;
  start_from_fatal("radar", test_seed + 9);
  wait_halt();
  stop_and_check();
endtask

// LS-20: with PROGRESS 0 the first verified record after a rollback clears the retry counter, so
// RETRY 1 allows one rollback after another as long as a record is verified in between
task automatic progress_zero_run();
  /*verilator no_inline_task*/
  int pulses;
  bit [31:0] records;
  bit [31:0] records_before;
  soc_timing(1, 2, 1, 3);
  power_up();
  load_program("long_loop", test_seed, 400);
  cfg_retry = 4'd1;
  cfg_progress = 16'd0;
  boot();
  for (int i = 0; i < 4; i++) begin
    wait_cycles($urandom_range(60, 200));
    pulses = rollback_pulses;
    flip_core_output($urandom_range(0, 1), GROUP_RETIRE, $urandom_range(0, RETIRE_BITS - 1));
    wait_recovered(pulses);
    reg_read(LS_REG_RECORDS, records_before);
    do reg_read(LS_REG_RECORDS, records);
    while (records == records_before);
  end
  expect_mode(1, "four faults with PROGRESS 0");
  if (rollback_pulses != 4) tb_fail($sformatf("%0d rollbacks for four faults", rollback_pulses));
  wait_halt();
  stop_and_check();
endtask

// LS-21: an event in the cycle of CLEAR or of a write-one-to-clear counts after it, FATAL wins
// over STOP, read-only registers ignore writes and CMD reads as zero
longint p_record_cycles[$];

always @(negedge clk)
  if (rst_n === 1'b1 && p_rst_n === 1'b1 && p_retire.valid === 1'b1)
    p_record_cycles.push_back(cycle_now());

// Records whose stage U cycle (the primary's cycle plus D + 2) lies in [first, last]
function automatic int records_verified_in(longint first, longint last);
  /*verilator no_inline_task*/
  int count;
  count = 0;
  foreach (p_record_cycles[i])
    if (p_record_cycles[i] + DELAY + 2 >= first && p_record_cycles[i] + DELAY + 2 <= last) count++;
  return count;
endfunction

bit [11:0] read_only_regs[] = '{LS_REG_ID, LS_REG_STATUS, LS_REG_MISMATCHES, LS_REG_ROLLBACKS,
                                LS_REG_RECORDS, LS_REG_FIRST_MASK, LS_REG_FIRST_CYCLE,
                                LS_REG_FIRST_PC, LS_REG_BUS_ERROR, LS_REG_BUS_ERROR_ADDR,
                                LS_REG_CKPT_DATA};

task automatic regs_events_run();
  /*verilator no_inline_task*/
  bit [31:0] value;
  bit [31:0] old_value;
  bit [31:0] status;
  bit [31:0] rdata;
  bit err;
  bit stop_err;
  longint clear_cycle;
  longint read_cycle;
  longint write_cycle;
  longint flag_cycle;
  longint stop_cycle;
  int flip_delay;
  int stop_delay;
  int expected;
  int offset;
  int pulses;
  bit covered[int];
  soc_timing(1, 2, 1, 3);
  power_up();
  load_program("long_loop", test_seed, 1000);
  lenient_retry();
  boot();

  // CLEAR against verified records, counted in almost every cycle. A STOP soon after ends the
  // counting: the block acts on it in the cycle before the primary's reset is first low, and
  // every record whose stage U cycle lies from the CLEAR's up to the cycle before that must be
  // counted.
  for (int i = 0; i < 10; i++) begin
    wait_cycles($urandom_range(5, 40));
    command(CMD_CLEAR);
    clear_cycle = apb_done_cycle - 1;
    wait_cycles($urandom_range(0, 3));
    command(CMD_STOP);
    write_cycle = apb_done_cycle - 1;
    wait_mode(0, 4000, "STOP after CLEAR");
    stop_cycle = stop_acted(write_cycle);
    if (i == 0)
      $display("STOP written in cycle %0d, primary reset low from cycle %0d", write_cycle,
               stop_cycle + 1);
    reg_read(LS_REG_RECORDS, value);
    expected = records_verified_in(clear_cycle, stop_cycle - 1);
    if (int'(value) != expected)
      tb_fail($sformatf("RECORDS %0d after CLEAR in cycle %0d and STOP acted on in cycle %0d, expected %0d",
                        value, clear_cycle, stop_cycle, expected));
    command(CMD_RESUME);
    wait_mode(1, 2000, "RESUME");
  end

  // Write-one-to-clear of the rollback interrupt against a new rollback, at offsets around it
  for (int i = 0;
       i < 80 && !(covered.exists(-1) && covered.exists(0) && covered.exists(1) && covered.exists(2));
       i++) begin
    wait_cycles($urandom_range(40, 120));
    pulses = rollback_pulses;
    @(negedge clk);
    flag_cycle = cycle_now() + 3;
    fork
      flip_core_output(SHADOW, GROUP_STATUS, 1);
      begin
        wait_cycles($urandom_range(0, 4));
        reg_write(LS_REG_IRQ_STATUS, IRQ_ROLLBACK);
        write_cycle = apb_done_cycle - 1;
      end
    join
    wait_recovered(pulses);
    if (last_flag_cycle != flag_cycle)
      tb_fail($sformatf("flag in cycle %0d, expected %0d", last_flag_cycle, flag_cycle));
    reg_read(LS_REG_IRQ_STATUS, value);
    offset = int'(write_cycle - flag_cycle);
    covered[offset] = 1'b1;
    // The bit may be set with the flag or with the alarm a cycle later
    if (offset == 1) $display("write-one-to-clear in the alarm's cycle leaves the bit at %b",
                              value[0]);
    else if (value[0] != (offset <= 0))
      tb_fail($sformatf("rollback interrupt %b after a write-one-to-clear %0d cycles from the flag",
                        value[0], offset));
  end
  for (int k = -1; k <= 2; k++)
    if (!covered.exists(k))
      tb_fail($sformatf("no write-one-to-clear %0d cycles from a rollback's flag", k));
  wait_halt(1_000_000);
  stop_and_check();

  // Read-only registers keep their values through writes, and CMD reads as zero
  foreach (read_only_regs[i]) begin
    reg_read(read_only_regs[i], old_value);
    reg_write(read_only_regs[i], ~old_value);
    reg_expect(read_only_regs[i], old_value, 32'hFFFF_FFFF,
               $sformatf("read-only 0x%03h after a write", read_only_regs[i]));
  end
  reg_read(LS_REG_CMD, value);
  if (value != 0) tb_fail($sformatf("CMD reads 0x%08h", value));

  // A fatal condition against STOP: RETRY 0 makes the flag of a mismatch fatal
  covered.delete();
  cfg_retry = 4'd0;
  command(CMD_CLEAR);
  rollback_pulses = 0;
  for (int i = 0;
       i < 60 && !(covered.exists(-2) && covered.exists(-1) && covered.exists(0) && covered.exists(1));
       i++) begin
    start_from_fatal("long_loop", test_seed + i + 1);
    wait_cycles($urandom_range(50, 150));
    // The STOP is written from two cycles before the flag to one after it
    flip_delay = $urandom_range(0, 1);
    stop_delay = flip_delay + $urandom_range(0, 3);
    fork
      begin
        wait_cycles(flip_delay);
        @(negedge clk);
        flag_cycle = cycle_now() + 3;
        flip_core_output(SHADOW, GROUP_STATUS, 1);
      end
      begin
        wait_cycles(stop_delay);
        apb_access(1'b1, LS_REG_CMD, CMD_STOP, 4'hF, rdata, stop_err);
        write_cycle = apb_done_cycle - 1;
      end
    join
    offset = int'(write_cycle - flag_cycle);
    $display("STOP written %0d cycles from the flag", offset);
    expect_fatal(CAUSE_RETRY, $sformatf("mismatch with RETRY 0, STOP %0d cycles from the flag",
                                        offset), 5000);
    if (rollback_pulses != 0) tb_fail("a rollback with RETRY 0");
    covered[offset] = 1'b1;
    if (stop_err != (offset > 0))
      tb_fail($sformatf("STOP %0d cycles from a fatal flag: pslverr_o %b", offset, stop_err));
    wait_not_busy();
    final_checks(1'b0);
    rollback_pulses = 0;
    reg_write(LS_REG_CMD, CMD_CLEAR);
  end
  for (int k = -2; k <= 1; k++)
    if (!covered.exists(k)) tb_fail($sformatf("no STOP %0d cycles from a fatal flag", k));
endtask

// LS-03: START or RESUME refused while a port owes something, taken once the SoC has answered.
// From FATAL the START boots a fresh program, swapped in before the restore ends. After STOP
// the RESUME is tried from the STOP on, and refused with MODE while the drain waits.
task automatic owed_start_attempts(bit fatal, string program_name);
  /*verilator no_inline_task*/
  bit [31:0] status;
  bit err;
  bit [31:0] rdata;
  int refusals;
  int code;
  refusals = 0;
  forever begin
    apb_access(1'b1, LS_REG_CMD, fatal ? CMD_START : CMD_RESUME, 4'hF, rdata, err);
    if (!err) break;
    refusals++;
    read_status(status);
    code = status_refusal(status);
    if (fatal && (status_mode(status) != 3 || code != REFUSE_BUSY))
      tb_fail($sformatf("START refused in mode %s with code %0d, expected FATAL and BUSY",
                        mode_name(status_mode(status)), code));
    if (!fatal && !(status_mode(status) == 2 && code == REFUSE_MODE) &&
        !(status_mode(status) == 0 && code == REFUSE_BUSY))
      tb_fail($sformatf("RESUME refused in mode %s with code %0d", mode_name(status_mode(status)),
                        code));
    if (refusals > 2000) begin
      tb_fail("START or RESUME still refused after 2000 tries");
      return;
    end
    wait_cycles($urandom_range(5, 40));
  end
  if (fatal) begin
    note_start();
    fresh_program(program_name, test_seed + 1);
  end
  if (u_soc.in_flight[FETCH_PORT] != 0 || u_soc.in_flight[DATA_PORT] != 0)
    tb_fail("START or RESUME taken with a transaction owed");
  $display("%0d refusals before the SoC answered", refusals);
  if (refusals == 0) tb_fail("nothing was owed when START or RESUME was first tried");
endtask

task automatic owed_run(string what, bit fatal);
  /*verilator no_inline_task*/
  soc_timing(1, 2, 1, 2);
  u_soc.slow_latency = 3000;
  power_up();
  load_program("polling", test_seed);
  cfg_drain_timeout = fatal ? 16'd200 : 16'd10000;
  boot();
  case (what)
    "fetch": begin
      wait_cycles($urandom_range(50, 200));
      u_soc.hold_responses[FETCH_PORT] = 1'b1;
      wait (u_soc.in_flight[FETCH_PORT] > 0);
    end
    "load": begin
      wait (u_soc.data_log.size() > 0 && u_soc.data_log[$].addr == 32'h8000_0010 &&
            !u_soc.data_log[$].write);
    end
    default: begin
      wait (u_soc.data_log.size() > 0 && u_soc.data_log[$].addr == 32'h8000_0010 &&
            u_soc.data_log[$].write);
    end
  endcase
  @(negedge clk);
  if (what == "fetch")
    fork
      begin
        wait_cycles($urandom_range(300, 600));
        u_soc.hold_responses[FETCH_PORT] = 1'b0;
      end
    join_none
  if (fatal) begin
    flip_core_output(SHADOW, GROUP_RETIRE, 1);
    expect_fatal(CAUSE_DRAIN_TIMEOUT, $sformatf("drain with a %s owed", what), 5000);
    expect_refusal(LS_REG_CMD, CMD_RESUME, REFUSE_MODE, "RESUME in FATAL");
  end else begin
    command(CMD_STOP);
  end
  owed_start_attempts(fatal, "radar");
  u_soc.slow_latency = 20;
  wait_mode(1, 4000, fatal ? "START after the drain time-out" : "RESUME after STOP");
  wait_halt(1_000_000);
  stop_and_check();
endtask

// Injection: every bit of every group flagged by that group alone, in STOPPED only
task automatic inject_one(int group, int bit_index);
  /*verilator no_inline_task*/
  bit [31:0] value;
  bit [31:0] status;
  int polls;
  reg_write(LS_REG_IRQ_STATUS, IRQ_INJECT_DONE);
  reg_write(LS_REG_INJECT, (32'(bit_index) << 8) | 32'(group));
  command(CMD_INJECT);
  polls = 0;
  do begin
    reg_read(LS_REG_IRQ_STATUS, value);
    polls++;
  end while (!value[3] && polls < 20);
  read_status(status);
  if (!value[3] || !status_inject_done(status) || !status_inject_passed(status) ||
      status_inject_mask(status) != 4'(1 << group))
    tb_fail($sformatf("injection of group %0d bit %0d: STATUS 0x%08h, IRQ_STATUS 0x%08h", group,
                      bit_index, status, value));
endtask

task automatic inject_walk();
  /*verilator no_inline_task*/
  bit [31:0] value;
  power_up();
  reg_write(LS_REG_IRQ_ENABLE, IRQ_INJECT_DONE);
  for (int group = 0; group < GROUPS; group++)
    for (int bit_index = 0; bit_index < int'(group_bits(2'(group))); bit_index++)
      inject_one(group, bit_index);
  for (int group = 0; group < GROUPS; group++) begin
    reg_write(LS_REG_INJECT, (32'(group_bits(2'(group))) << 8) | 32'(group));
    expect_refusal(LS_REG_CMD, CMD_INJECT, REFUSE_INDEX, "INJECT past its group");
  end
  reg_expect(LS_REG_MISMATCHES, 0, 32'hFFFF_FFFF, "MISMATCHES after injections");
  reg_expect(LS_REG_ROLLBACKS, 0, 32'hFFFF_FFFF, "ROLLBACKS after injections");
  if (rollback_pulses != 0) tb_fail("an injection in STOPPED pulsed the rollback alarm");
  if (irq !== 1'b1) tb_fail("irq_o low with the injection interrupt set and enabled");

  // Refused in RUN, RECOVER and FATAL, and a program still runs cleanly
  load_program("radar", test_seed);
  boot();
  reg_write(LS_REG_INJECT, 32'h0000_0102);
  expect_refusal(LS_REG_CMD, CMD_INJECT, REFUSE_MODE, "INJECT in RUN");
  wait_halt();
  stop_and_check();
  reg_read(LS_REG_MISMATCHES, value);
  if (value != 0) tb_fail($sformatf("MISMATCHES %0d after a clean run", value));
endtask

// Register map: reset values, strobes, unmapped offsets and read-only registers
bit [11:0] counter_regs[] = '{LS_REG_MISMATCHES, LS_REG_ROLLBACKS, LS_REG_RECORDS,
                              LS_REG_FIRST_MASK, LS_REG_FIRST_CYCLE, LS_REG_FIRST_PC,
                              LS_REG_BUS_ERROR, LS_REG_BUS_ERROR_ADDR};
bit [11:0] unmapped_regs[] = '{12'h018, 12'h01C, 12'h034, 12'h048, 12'h04C, 12'h05C, 12'h06C,
                               12'h080, 12'h100, 12'hFFC};
bit [11:0] config_regs[] = '{LS_REG_BOOT_ADDR, LS_REG_RETRY, LS_REG_PROGRESS,
                             LS_REG_DRAIN_TIMEOUT, LS_REG_REGION_ENABLE, LS_REG_REGION0_BASE,
                             LS_REG_REGION0_MASK, LS_REG_REGION1_BASE, LS_REG_REGION1_MASK};

task automatic regs_map();
  /*verilator no_inline_task*/
  bit [31:0] value;
  power_up();
  reg_expect(LS_REG_STATUS, 32'h0, 32'hFFFF_FFFF, "STATUS reset value");
  reg_expect(LS_REG_IRQ_STATUS, 32'h0, 32'hFFFF_FFFF, "IRQ_STATUS reset value");
  reg_expect(LS_REG_IRQ_ENABLE, 32'h0, 32'hFFFF_FFFF, "IRQ_ENABLE reset value");
  reg_expect(LS_REG_INJECT, 32'h0, 32'hFFFF_FFFF, "INJECT reset value");
  reg_expect(LS_REG_BOOT_ADDR, 32'h0, 32'hFFFF_FFFF, "BOOT_ADDR reset value");
  reg_expect(LS_REG_REGION_ENABLE, 32'h0, 32'hFFFF_FFFF, "REGION_ENABLE reset value");
  for (int r = 0; r < 4; r++)
    reg_expect(LS_REG_REGION0_BASE + 12'(4 * r), 32'h0, 32'hFFFF_FFFF, "region reset value");
  foreach (counter_regs[i])
    reg_expect(counter_regs[i], 32'h0, 32'hFFFF_FFFF, "counter reset value");
  reg_expect(LS_REG_CKPT_INDEX, 32'h0, 32'hFFFF_FFFF, "CKPT_INDEX reset value");

  // Byte strobes, read-as-zero bits
  reg_write(LS_REG_BOOT_ADDR, 32'hA5A5_5A5B);
  reg_expect(LS_REG_BOOT_ADDR, 32'hA5A5_5A58, 32'hFFFF_FFFF, "BOOT_ADDR bits 1:0");
  reg_write(LS_REG_BOOT_ADDR, 32'h1234_5678, 1'b0, 4'b0100);
  reg_expect(LS_REG_BOOT_ADDR, 32'hA534_5A58, 32'hFFFF_FFFF, "BOOT_ADDR byte strobe 2");
  reg_write(LS_REG_REGION1_MASK, 32'hFFFF_FFFF, 1'b0, 4'b1001);
  reg_expect(LS_REG_REGION1_MASK, 32'hFF00_00FF, 32'hFFFF_FFFF, "REGION1_MASK byte strobes");
  reg_write(LS_REG_RETRY, 32'hFFFF_FFFF);
  reg_expect(LS_REG_RETRY, 32'h0000_000F, 32'hFFFF_FFFF, "RETRY width");
  reg_write(LS_REG_INJECT, 32'hFFFF_FFFF);
  reg_expect(LS_REG_INJECT, 32'h0000_7F03, 32'hFFFF_FFFF, "INJECT fields");
  reg_write(LS_REG_CKPT_INDEX, 32'hFFFF_FFFF);
  reg_expect(LS_REG_CKPT_INDEX, 32'h0000_007F, 32'hFFFF_FFFF, "CKPT_INDEX width");

  // Read-only and unmapped offsets
  reg_write(LS_REG_ID, 32'h0);
  reg_expect(LS_REG_ID, LS_ID, 32'hFFFF_FFFF, "ID after a write");
  reg_write(LS_REG_ROLLBACKS, 32'h1234);
  reg_expect(LS_REG_ROLLBACKS, 32'h0, 32'hFFFF_FFFF, "ROLLBACKS after a write");
  foreach (unmapped_regs[i]) begin
    reg_write(unmapped_regs[i], 32'hFFFF_FFFF);
    reg_expect(unmapped_regs[i], 32'h0, 32'hFFFF_FFFF, $sformatf("unmapped 0x%03h",
                                                                  unmapped_regs[i]));
  end
  reg_read(LS_REG_CMD, value);
  if (value != 0) tb_fail($sformatf("CMD reads 0x%08h", value));
endtask

// Every refusal code, with the order of the checks where two apply
task automatic regs_refusals();
  /*verilator no_inline_task*/
  bit [31:0] value;
  power_up();
  load_program("long_loop", test_seed, 400);
  configure();

  // STOPPED
  expect_refusal(LS_REG_CMD, 32'h0, REFUSE_COMMAND, "CMD with no command");
  expect_refusal(LS_REG_CMD, CMD_START | CMD_STOP, REFUSE_COMMAND, "CMD with two commands");
  expect_refusal(LS_REG_CMD, CMD_STOP, REFUSE_MODE, "STOP in STOPPED");
  reg_write(LS_REG_INJECT, 32'h0000_2100);
  expect_refusal(LS_REG_CMD, CMD_INJECT, REFUSE_INDEX, "INJECT of fetch bit 33");
  reg_write(LS_REG_CKPT_INDEX, 32'd65);
  expect_read_refusal(LS_REG_CKPT_DATA, REFUSE_INDEX, "CKPT_DATA at index 65");
  if (STATE_WORDS < 64) begin
    reg_write(LS_REG_CKPT_INDEX, STATE_WORDS);
    expect_read_refusal(LS_REG_CKPT_DATA, REFUSE_INDEX, "CKPT_DATA at index W");
  end
  reg_write(LS_REG_CKPT_INDEX, 32'd64);
  reg_read(LS_REG_CKPT_DATA, value);

  // RUN
  start_command();
  wait_mode(1, 2000, "START");
  expect_refusal(LS_REG_CMD, CMD_START, REFUSE_MODE, "START in RUN");
  expect_refusal(LS_REG_CMD, CMD_RESUME, REFUSE_MODE, "RESUME in RUN");
  expect_refusal(LS_REG_CMD, CMD_INJECT, REFUSE_MODE, "INJECT in RUN");
  expect_refusal(LS_REG_CMD, CMD_START | CMD_RESUME, REFUSE_COMMAND,
                 "two commands in RUN, COMMAND first");
  reg_write(LS_REG_INJECT, 32'h0000_7F00);
  expect_refusal(LS_REG_CMD, CMD_INJECT, REFUSE_MODE, "bad INJECT in RUN, MODE first");
  foreach (config_regs[i]) begin
    bit [31:0] old_value;
    reg_read(config_regs[i], old_value);
    expect_refusal(config_regs[i], ~old_value, REFUSE_CONFIG,
                   $sformatf("config write to 0x%03h in RUN", config_regs[i]));
    reg_expect(config_regs[i], old_value, 32'hFFFF_FFFF, "refused config write changed it");
  end
  reg_write(LS_REG_CKPT_INDEX, 32'd3);
  expect_read_refusal(LS_REG_CKPT_DATA, REFUSE_WINDOW, "CKPT_DATA in RUN");
  reg_write(LS_REG_CKPT_INDEX, 32'd70);
  expect_read_refusal(LS_REG_CKPT_DATA, REFUSE_INDEX, "bad CKPT_DATA index in RUN, INDEX first");
  reg_write(LS_REG_IRQ_ENABLE, 32'hF);
  command(CMD_CLEAR);
  expect_mode(1, "CLEAR in RUN");

  // STOP, then the end of the program
  command(CMD_STOP);
  wait_mode(0, 4000, "STOP");
  command(CMD_RESUME);
  wait_mode(1, 4000, "RESUME");
  wait_halt(1_000_000);
  stop_and_check();
endtask

// Interrupts of the block and the first mismatch record after a fault
task automatic regs_irq_first();
  /*verilator no_inline_task*/
  bit [31:0] value;
  bit [31:0] first_pc;
  int pulses;
  soc_random_timing();
  power_up();
  load_program("radar", test_seed);
  boot();
  reg_write(LS_REG_IRQ_ENABLE, IRQ_ROLLBACK | IRQ_FATAL);
  wait_cycles($urandom_range(200, 600));
  pulses = rollback_pulses;
  flip_core_output(SHADOW, GROUP_DATA, 5);
  wait_recovered(pulses);
  reg_expect(LS_REG_IRQ_STATUS, IRQ_ROLLBACK, 32'hF, "IRQ_STATUS after a rollback");
  if (irq !== 1'b1) tb_fail("irq_o low after a rollback with its interrupt enabled");
  reg_expect(LS_REG_FIRST_MASK, 32'h8000_0000 | (32'h1 << GROUP_DATA), 32'h8000_000F,
             "FIRST_MASK after a data group fault");
  reg_read(LS_REG_FIRST_PC, first_pc);
  if (first_pc != lsm_state_at(last_restore_n, LSM_PC_INDEX))
    tb_fail($sformatf("FIRST_PC 0x%08h, the restore that followed wrote 0x%08h", first_pc,
                      lsm_state_at(last_restore_n, LSM_PC_INDEX)));
  reg_read(LS_REG_FIRST_CYCLE, value);
  $display("FIRST_CYCLE %0d, flag in cycle %0d, rst_ni released in cycle %0d", value,
           last_flag_cycle, rst_release_cycle);
  if (longint'(value) < last_flag_cycle - rst_release_cycle - 4 ||
      longint'(value) > last_flag_cycle - rst_release_cycle + 2)
    tb_fail("FIRST_CYCLE is not the cycle of the flag counted from rst_ni");
  reg_expect(LS_REG_MISMATCHES, 1, 32'hFFFF_FFFF, "MISMATCHES after one fault");
  reg_write(LS_REG_IRQ_STATUS, IRQ_ROLLBACK);
  reg_expect(LS_REG_IRQ_STATUS, 0, 32'hF, "IRQ_STATUS after write-one-to-clear");
  #1ns;
  if (irq !== 1'b0) tb_fail("irq_o high with no interrupt set");
  command(CMD_CLEAR);
  foreach (counter_regs[i])
    if (counter_regs[i] != LS_REG_RECORDS)
      reg_expect(counter_regs[i], 32'h0, 32'hFFFF_FFFF, "after CLEAR");
  rollback_pulses = 0;
  wait_halt();
  stop_and_check();
endtask

// Reset alone in mid-traffic, in mid-rollback and in FATAL. The SoC keeps what it owes across
// the reset, so its late responses reach a block that owes nothing.
task automatic reset_run(string where);
  /*verilator no_inline_task*/
  int pulses;
  int owed;
  soc_timing(4, 12, 4, 12, 10, 10);
  power_up();
  load_program("radar", test_seed);
  boot();
  wait_cycles($urandom_range(200, 600));
  u_soc.shares_reset = 1'b0;
  case (where)
    "traffic": ;
    "rollback": begin
      pulses = rollback_pulses;
      flip_core_output(PRIMARY, GROUP_RETIRE, 3);
      wait (rollback_pulses != pulses);
      wait_cycles($urandom_range(0, 2 * STATE_WORDS));
    end
    default: begin
      u_shadow.stick_output(GROUP_STATUS, 0, 1'b1);
      expect_fatal(CAUSE_RETRY, "stuck output before the reset", 100_000);
      u_shadow.unstick();
    end
  endcase
  if (where != "fatal")
    for (int i = 0; i < 1000; i++) begin
      if (u_soc.in_flight[FETCH_PORT] > 0 || u_soc.in_flight[DATA_PORT] > 0) break;
      @(negedge clk);
    end
  u_soc.hold_responses = '{1'b1, 1'b1};
  assert_rst();
  owed = u_soc.in_flight[FETCH_PORT] + u_soc.in_flight[DATA_PORT];
  $display("%0d responses owed by the SoC across rst_ni", owed);
  if (where == "traffic" && owed == 0) tb_fail("nothing owed at the SoC when rst_ni fell");
  wait_cycles($urandom_range(1, 3));

  // Release, with an APB access and what the SoC still owed in the first cycles after it
  u_soc.set_latency(FETCH_PORT, 1, 1);
  u_soc.set_latency(DATA_PORT, 1, 1);
  fork
    release_rst();
    begin
      bit [31:0] rdata;
      bit err;
      @(posedge rst_n);
      u_soc.hold_responses = '{1'b0, 1'b0};
      apb_wait_limit = 4;
      apb_access(1'b0, LS_REG_ID, 32'h0, 4'h0, rdata, err);
      apb_wait_limit = 1;
      if (rdata != LS_ID || err) tb_fail("APB read in the first cycle after rst_ni failed");
    end
  join
  wait_cycles(4);
  expect_mode(0, "after rst_ni");
  reg_expect(LS_REG_STATUS, 32'h0, 32'h0000_30F3, "STATUS after rst_ni");
  wait (u_soc.in_flight[FETCH_PORT] == 0 && u_soc.in_flight[DATA_PORT] == 0);
  u_soc.shares_reset = 1'b1;
  wait_cycles(4);

  // A clean boot of a fresh program
  rollback_pulses = 0;
  soc_timing(1, 3, 1, 3);
  fresh_program("polling", test_seed + 7);
  boot();
  wait_halt();
  stop_and_check();
endtask

// No response reaches the primary while it is in reset. In the cycle its reset falls the core
// has not yet sampled it, and a response there dies with the core's state at that edge.
logic p_rst_last = 1'b0;

always @(negedge clk) begin
  if (rst_n === 1'b1 && p_rst_n !== 1'b1 && p_rst_last !== 1'b1 &&
      (p_fetch_rsp.valid === 1'b1 || p_data_rsp.valid === 1'b1))
    check_fail("a response reached the primary in reset");
  p_rst_last = p_rst_n;
end

// A CLEAR or a write-one-to-clear of the rollback interrupt around the cycle f in which a
// mismatch is acted on. For the counters and the first mismatch record the mismatch is the event
// of cycle f, for the rollback interrupt that of cycle f + 1, and an event in the cycle of the
// write is counted or set after it.

// Records verified before cycle f: those whose stage U cycle comes earlier since the last restore
function automatic int verified_before(longint flag_cycle);
  /*verilator no_inline_task*/
  int verified;
  verified = last_restore_n;
  for (int k = last_restore_n + 1; k <= p_count; k++) begin
    if (!p_rec_cycle.exists(k) || p_rec_cycle[k] + DELAY + 2 >= flag_cycle) break;
    if (!rec_matched[k]) check_fail($sformatf("record %0d before the flag was not verified", k));
    verified = k;
  end
  return verified;
endfunction

// One flipped bit on the shadow's outputs in RUN, and a register write whose access cycle is the
// flag's plus offset
task automatic write_at_flag(bit [11:0] addr, bit [31:0] data, int offset, int group,
                             int bit_index, output longint flag_cycle, output int verified);
  /*verilator no_inline_task*/
  longint write_cycle;
  int pulses;
  wait_cycles($urandom_range(100, 300));
  pulses = rollback_pulses;
  @(negedge clk);
  flag_cycle = cycle_now() + 3;
  fork
    flip_core_output(SHADOW, group, bit_index);
    begin
      repeat (offset + 1) @(negedge clk);
      reg_write(addr, data);
      write_cycle = apb_done_cycle - 1;
    end
    begin
      for (int i = 0; i < 20 && rollback_pulses == pulses; i++) @(negedge clk);
      verified = verified_before(flag_cycle);
    end
  join
  wait_recovered(pulses);
  if (last_flag_cycle != flag_cycle || write_cycle != flag_cycle + offset)
    tb_fail($sformatf("flag in cycle %0d and write in cycle %0d, expected %0d and %0d",
                      last_flag_cycle, write_cycle, flag_cycle, flag_cycle + offset));
  if (last_restore_n != verified)
    tb_fail($sformatf("the rollback restored instruction %0d, %0d records were verified before the flag",
                      last_restore_n, verified));
endtask

task automatic expect_first_record(bit valid, int group, longint flag_cycle, int verified,
                                   string what);
  /*verilator no_inline_task*/
  reg_expect(LS_REG_FIRST_MASK, valid ? 32'h8000_0000 | (32'h1 << group) : 32'h0, 32'hFFFF_FFFF,
             {what, ": FIRST_MASK"});
  reg_expect(LS_REG_FIRST_PC, valid ? lsm_state_at(verified, LSM_PC_INDEX) : 32'h0, 32'hFFFF_FFFF,
             {what, ": FIRST_PC"});
  reg_expect(LS_REG_FIRST_CYCLE, valid ? 32'(flag_cycle - rst_release_cycle - 2) : 32'h0,
             32'hFFFF_FFFF, {what, ": FIRST_CYCLE"});
endtask

task automatic clear_at_mismatch_run();
  /*verilator no_inline_task*/
  int offsets[$];
  int group;
  int bit_index;
  int verified;
  int counted;
  longint flag_cycle;
  bit [31:0] value;
  string what;
  soc_timing(1, 2, 1, 3);
  power_up();
  load_program("long_loop", test_seed, 1000);
  lenient_retry();
  boot();
  reg_write(LS_REG_IRQ_ENABLE, IRQ_ROLLBACK);

  // CLEAR from the cycle before the flag to the one after it
  offsets = '{-1, 0, 1, -1, 0, 1};
  offsets.shuffle();
  foreach (offsets[i]) begin
    group = $urandom_range(0, GROUPS - 1);
    bit_index = $urandom_range(0, group_bits(2'(group)) - 1);
    write_at_flag(LS_REG_CMD, CMD_CLEAR, offsets[i], group, bit_index, flag_cycle, verified);
    what = $sformatf("CLEAR %0d cycles from the flag of cycle %0d, group %0d bit %0d", offsets[i],
                     flag_cycle, group, bit_index);
    $display("%s, %0d records verified before it", what, verified);
    counted = (offsets[i] <= 0) ? 1 : 0;
    reg_expect(LS_REG_MISMATCHES, counted, 32'hFFFF_FFFF, {what, ": MISMATCHES"});
    reg_expect(LS_REG_ROLLBACKS, counted, 32'hFFFF_FFFF, {what, ": ROLLBACKS"});
    expect_first_record(offsets[i] <= 0, group, flag_cycle, verified, what);
  end

  // Write-one-to-clear of the rollback interrupt from the flag's cycle to two cycles after it
  offsets = '{0, 1, 2};
  offsets.shuffle();
  foreach (offsets[i]) begin
    group = $urandom_range(0, GROUPS - 1);
    bit_index = $urandom_range(0, group_bits(2'(group)) - 1);
    write_at_flag(LS_REG_IRQ_STATUS, IRQ_ROLLBACK, offsets[i], group, bit_index, flag_cycle,
                  verified);
    what = $sformatf("write-one-to-clear %0d cycles from the flag of cycle %0d, group %0d bit %0d",
                     offsets[i], flag_cycle, group, bit_index);
    $display("%s, %0d records verified before it", what, verified);
    counted++;
    reg_read(LS_REG_IRQ_STATUS, value);
    if (value[0] != (offsets[i] <= 1))
      tb_fail($sformatf("%s: rollback interrupt %b, expected %b", what, value[0],
                        offsets[i] <= 1));
    #1ns;
    if (irq !== value[0]) tb_fail($sformatf("%s: irq_o %b with the rollback bit %b", what, irq,
                                            value[0]));
    reg_expect(LS_REG_MISMATCHES, counted, 32'hFFFF_FFFF, {what, ": MISMATCHES"});
    expect_first_record(1'b1, group, flag_cycle, verified, what);
  end

  wait_halt(1_000_000);
  command(CMD_STOP);
  wait_mode(0, 4000, "STOP");
  final_checks();
  reg_expect(LS_REG_ROLLBACKS, counted, 32'hFFFF_FFFF, "ROLLBACKS at the end");
  if (rollback_pulses != 9) tb_fail($sformatf("%0d rollbacks for nine faults", rollback_pulses));
endtask

task automatic run_control_test(string name, output bit found);
  /*verilator no_inline_task*/
  found = 1'b1;
  case (name)
    "stop_offsets": stop_offset_run();
    "stop_resume_quick": stop_resume_quick_run();
    "stop_drain": stop_drain_run();
    "inject_settle": inject_settle_run();
    "resume_after_reset": resume_after_reset_run();
    "drain_short": drain_short_run();
    "progress_zero": progress_zero_run();
    "regs_events": regs_events_run();
    "owed_fatal_fetch": owed_run("fetch", 1'b1);
    "owed_fatal_load": owed_run("load", 1'b1);
    "owed_fatal_store": owed_run("store", 1'b1);
    "owed_stopped_fetch": owed_run("fetch", 1'b0);
    "owed_stopped_load": owed_run("load", 1'b0);
    "owed_stopped_store": owed_run("store", 1'b0);
    "inject_walk": inject_walk();
    "regs_map": regs_map();
    "regs_refusals": regs_refusals();
    "regs_irq_first": regs_irq_first();
    "reset_traffic": reset_run("traffic");
    "reset_rollback": reset_run("rollback");
    "reset_fatal": reset_run("fatal");
    "clear_at_mismatch": clear_at_mismatch_run();
    default: found = 1'b0;
  endcase
endtask
