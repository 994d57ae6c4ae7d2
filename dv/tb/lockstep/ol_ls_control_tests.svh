// Command, register, injection and reset tests of tb_lockstep

// Clean state of the SoC, the model and the checks for a fresh boot after an aborted run
task automatic fresh_program(string program_name, int unsigned seed, int length = 400,
                             int options = 0);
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
  load_program(program_name, seed, length, options);
endtask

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

task automatic stop_offset_run();
  /*verilator no_inline_task*/
  bit covered[int];
  int offset;
  int iterations;
  int wanted;
  wanted = DELAY + 4;
  soc_timing(1, 1, 1, 2);
  power_up();
  load_program("long_loop", test_seed, 2000);
  boot();
  iterations = 0;
  while (covered.size() < wanted && iterations < 400 && lsm_halted() == 0) begin
    iterations++;
    wait_primary_store();
    wait_cycles($urandom_range(0, wanted));
    command(CMD_STOP);
    offset = int'(apb_done_cycle - 1 - p_last_store_cycle);
    if (offset >= 0 && offset < wanted) covered[offset] = 1'b1;
    wait_mode(0, 4000, "STOP");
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

task automatic run_control_test(string name, output bit found);
  /*verilator no_inline_task*/
  found = 1'b1;
  case (name)
    "stop_offsets": stop_offset_run();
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
    default: found = 1'b0;
  endcase
endtask
