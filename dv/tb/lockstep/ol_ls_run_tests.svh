// Program runs of tb_lockstep: boot, radar-style programs, interrupts, random programs

localparam int FETCH_PORT = 0;
localparam int DATA_PORT = 1;

// SoC timing of a run
task automatic soc_timing(int fetch_low, int fetch_high, int data_low, int data_high,
                          int fetch_stall = 0, int data_stall = 0);
  /*verilator no_inline_task*/
  u_soc.set_latency(FETCH_PORT, fetch_low, fetch_high);
  u_soc.set_latency(DATA_PORT, data_low, data_high);
  u_soc.set_stall(FETCH_PORT, fetch_stall);
  u_soc.set_stall(DATA_PORT, data_stall);
endtask

task automatic soc_random_timing();
  /*verilator no_inline_task*/
  int fetch_high;
  int data_high;
  fetch_high = $urandom_range(1, 6);
  data_high = $urandom_range(1, 8);
  soc_timing($urandom_range(1, fetch_high), fetch_high, $urandom_range(1, data_high), data_high,
             $urandom_range(0, 40), $urandom_range(0, 40));
endtask

// Build a program in the model and copy it, with its error words, into the SoC model
function automatic void load_program(string program_name, int unsigned seed, int length = 400,
                                     int options = 0);
  /*verilator no_inline_task*/
  int result;
  case (program_name)
    "radar": result = lsp_radar(seed, STATE_WORDS, cfg_boot_addr);
    "polling": result = lsp_polling(seed, STATE_WORDS, cfg_boot_addr);
    "interrupt": result = lsp_interrupt(seed, STATE_WORDS, cfg_boot_addr);
    "store_load": result = lsp_store_load(seed, STATE_WORDS, cfg_boot_addr);
    "store_burst": result = lsp_store_burst(seed, STATE_WORDS, cfg_boot_addr);
    "load_burst": result = lsp_load_burst(seed, STATE_WORDS, cfg_boot_addr);
    "fence": result = lsp_fence(seed, STATE_WORDS, cfg_boot_addr);
    "code_write": result = lsp_code_write(seed, STATE_WORDS, cfg_boot_addr);
    "fetch_error": result = lsp_fetch_error(seed, STATE_WORDS, cfg_boot_addr);
    "load_error": result = lsp_load_error(seed, STATE_WORDS, cfg_boot_addr);
    "traps": result = lsp_traps(seed, STATE_WORDS, cfg_boot_addr);
    "long_loop": result = lsp_long_loop(seed, STATE_WORDS, cfg_boot_addr, length);
    "random": result = lsp_random(seed, STATE_WORDS, cfg_boot_addr, length, options);
    default: begin
      tb_fail($sformatf("unknown program %s", program_name));
      return;
    end
  endcase
  if (result < 0) begin
    tb_fail($sformatf("program %s did not build: %0d", program_name, result));
    return;
  end
  for (int i = 0; i < 16384; i++) u_soc.mem[i] = lsm_mem_read(i * 4);
  u_soc.error_word.delete();
  for (int i = 0; i < lsp_error_count(); i++) u_soc.set_error_word(lsp_error_at(i), 1'b1);
  model_start(cfg_boot_addr);
  $display("program %s, seed %0d: %0d code words, %0d error words", program_name, seed, result,
           lsp_error_count());
endfunction

// Short directed programs, written word by word into the model from the boot address. A HALT at
// the trap vector ends any trap they were not written to take.
localparam int ASM_NOP = 'h00;
localparam int ASM_ADD = 'h01;
localparam int ASM_ADDI = 'h10;
localparam int ASM_LUI = 'h14;
localparam int ASM_LW = 'h18;
localparam int ASM_SW = 'h1A;
localparam int ASM_BNE = 'h21;
localparam int ASM_HALT = 'h3F;

int unsigned asm_at = 0;

function automatic void asm_begin();
  /*verilator no_inline_task*/
  if (lsm_init(STATE_WORDS, cfg_boot_addr) != LSM_OK) tb_fail("model init failed");
  asm_at = cfg_boot_addr;
endfunction

function automatic void asm_r(int op, int a, int b, int c);
  /*verilator no_inline_task*/
  void'(lsm_mem_write(asm_at, lsm_enc_r(op, a, b, c)));
  asm_at += 4;
endfunction

function automatic void asm_i(int op, int a, int b, int imm14);
  /*verilator no_inline_task*/
  void'(lsm_mem_write(asm_at, lsm_enc_i(op, a, b, imm14 & 'h3FFF)));
  asm_at += 4;
endfunction

function automatic void asm_lui(int a, int unsigned value);
  /*verilator no_inline_task*/
  void'(lsm_mem_write(asm_at, lsm_enc_j(ASM_LUI, a, int'(value >> 12))));
  asm_at += 4;
endfunction

function automatic void asm_end(string program_name);
  /*verilator no_inline_task*/
  if (asm_at > TRAP_VECTOR && cfg_boot_addr < TRAP_VECTOR)
    tb_fail($sformatf("program %s runs into the trap vector", program_name));
  void'(lsm_mem_write(TRAP_VECTOR, lsm_enc_r(ASM_HALT, 0, 0, 0)));
  for (int i = 0; i < 16384; i++) u_soc.mem[i] = lsm_mem_read(i * 4);
  u_soc.error_word.delete();
  model_start(cfg_boot_addr);
  $display("program %s: %0d code words", program_name, (asm_at - cfg_boot_addr) / 4);
endfunction

// A device load of the slow target, then a loop of stores that uses its value
function automatic void asm_slow_load();
  /*verilator no_inline_task*/
  asm_begin();
  asm_lui(1, 32'h8000_0000);
  asm_lui(6, 32'h0000_8000);
  asm_i(ASM_LW, 2, 1, 'h10);
  asm_i(ASM_ADDI, 5, 0, 60);
  asm_r(ASM_ADD, 3, 3, 2);
  asm_i(ASM_ADDI, 3, 3, 3);
  asm_i(ASM_SW, 3, 6, 0);
  asm_i(ASM_ADDI, 5, 5, -1);
  asm_i(ASM_BNE, 5, 0, -4);
  asm_i(ASM_SW, 3, 6, 4);
  asm_r(ASM_HALT, 0, 0, 0);
  asm_end("slow_load");
endfunction

// Configuration and START, then RUN
task automatic boot();
  /*verilator no_inline_task*/
  configure();
  start_command();
  wait_mode(1, 2000, "START");
endtask

// The restore of a START comes W cycles or more after the write, so the checks hear of it in
// time to boot the model
task automatic start_command(bit expect_err = 1'b0);
  /*verilator no_inline_task*/
  bit [31:0] rdata;
  bit err;
  apb_access(1'b1, LS_REG_CMD, CMD_START, 4'hF, rdata, err);
  if (!err) note_start();
  if (err !== expect_err) tb_fail($sformatf("START: pslverr_o %b, expected %b", err, expect_err));
endtask

// Both cores have retired the model's HALT and sleep, with nothing pending
function automatic bit cores_asleep();
  /*verilator no_inline_task*/
  return lsm_halted() != 0 && p_count == lsm_steps() && p_status.sleep === 1'b1 &&
      s_status.sleep === 1'b1 && p_fetch_en === 1'b1 && s_fetch_en === 1'b1;
endfunction

task automatic wait_halt(int limit = 400_000);
  /*verilator no_inline_task*/
  longint deadline;
  int quiet;
  deadline = cycle_now() + limit;
  quiet = 0;
  while (quiet < 2 * DELAY + 16) begin
    @(negedge clk);
    if (cores_asleep() && alarm_rollback !== 1'b1) quiet++;
    else quiet = 0;
    if (cycle_now() > deadline) begin
      tb_fail($sformatf("program not halted after %0d cycles (model at %0d, halted %0d, primary at %0d)",
                        limit, lsm_steps(), lsm_halted(), p_count));
      break;
    end
  end
endtask

// STOP, then the end checks in STOPPED
task automatic stop_and_check(bit expect_halted = 1'b1);
  /*verilator no_inline_task*/
  command(CMD_STOP);
  wait_mode(0, 4000, "STOP");
  final_checks(expect_halted);
  check_counters();
endtask

// The block's rollback count against the alarm pulses seen
task automatic check_counters();
  /*verilator no_inline_task*/
  bit [31:0] value;
  reg_read(LS_REG_ROLLBACKS, value);
  if (value != rollback_pulses)
    tb_fail($sformatf("ROLLBACKS reads %0d, %0d alarm pulses seen", value, rollback_pulses));
  reg_read(LS_REG_RECORDS, value);
  if (value < last_restore_n)
    tb_fail($sformatf("RECORDS reads %0d, fewer than the %0d instructions checkpointed", value,
                      last_restore_n));
endtask

// Interrupt lines raised at random while a program runs, for the model's status reads too
bit irq_stimulus = 1'b0;

task automatic raise_irq(logic [IRQS-1:0] lines);
  /*verilator no_inline_task*/
  u_soc.raise_irq(lines);
  lsm_raise_irq(32'(lines));
endtask

task automatic irq_driver(int gap_low, int gap_high);
  /*verilator no_inline_task*/
  while (irq_stimulus && lsm_halted() == 0) begin
    wait_cycles($urandom_range(gap_low, gap_high));
    if (irq_stimulus && lsm_halted() == 0 && u_soc.irq_lines == '0)
      raise_irq(IRQS'(1) << $urandom_range(0, IRQS - 1));
  end
endtask

// One program from boot to HALT, with the end checks
task automatic run_program(string program_name, int unsigned seed, int length = 400, int options = 0,
                           int limit = 400_000);
  /*verilator no_inline_task*/
  power_up();
  load_program(program_name, seed, length, options);
  boot();
  wait_halt(limit);
  stop_and_check();
endtask

task automatic run_with_irqs(string program_name, int unsigned seed, int gap_low, int gap_high,
                             int length = 400, int options = 0);
  /*verilator no_inline_task*/
  power_up();
  load_program(program_name, seed, length, options);
  boot();
  irq_stimulus = 1'b1;
  fork
    irq_driver(gap_low, gap_high);
  join_none
  wait_halt();
  irq_stimulus = 1'b0;
  stop_and_check();
  if (interrupts_taken == 0) tb_fail("no interrupt was taken");
  $display("%0d interrupts taken", interrupts_taken);
endtask

// LS-01: an interrupt line raised in the cycle the SoC accepts each device load, so that the
// interrupt arrives while the load is in flight
task automatic irq_on_device_loads();
  /*verilator no_inline_task*/
  int raised;
  soc_timing(1, 3, 8, 12);
  power_up();
  load_program("interrupt", test_seed);
  boot();
  raised = 0;
  while (!cores_asleep()) begin
    @(negedge clk);
    if (soc_data_req.valid === 1'b1 && soc_data_ready === 1'b1 && !soc_data_req.write &&
        soc_data_req.addr >= 32'h8000_0000 && u_soc.irq_lines == '0 && lsm_halted() == 0) begin
      raise_irq(IRQS'(1) << $urandom_range(0, IRQS - 1));
      raised++;
    end
  end
  wait_halt();
  stop_and_check();
  $display("%0d lines raised with a device load in flight, %0d interrupts taken", raised,
           interrupts_taken);
  if (raised == 0 || interrupts_taken == 0) tb_fail("no interrupt met a device load in flight");
endtask

task automatic run_run_test(string name, output bit found);
  /*verilator no_inline_task*/
  found = 1'b1;
  case (name)
    "boot": begin
      soc_timing(1, 1, 1, 1);
      run_program("radar", test_seed);
    end
    "radar": begin
      soc_random_timing();
      run_program("radar", test_seed);
    end
    "polling": begin
      soc_random_timing();
      u_soc.slow_latency = $urandom_range(5, 60);
      run_program("polling", test_seed);
    end
    "irq_device_load": irq_on_device_loads();
    "interrupts": begin
      soc_random_timing();
      run_with_irqs("interrupt", test_seed, 50, 400);
    end
    "long_loop": begin
      soc_random_timing();
      run_program("long_loop", test_seed, 200);
    end
    "traps": begin
      soc_random_timing();
      run_program("traps", test_seed);
    end
    "random": begin
      soc_random_timing();
      run_program("random", test_seed, 800, 1);
    end
    "random_traps": begin
      soc_random_timing();
      run_program("random", test_seed, 800, 3);
    end
    "random_irq": begin
      soc_random_timing();
      run_with_irqs("random", test_seed, 100, 800, 1500, 7);
    end
    "random_errors": begin
      soc_random_timing();
      power_up();
      load_program("random", test_seed, 800, 3);
      for (int i = 0; i < 4; i++) begin
        bit [31:0] addr;
        addr = 32'h0000_8100 + 32'($urandom_range(0, 255)) * 4;
        u_soc.set_error_word(addr, 1'b1);
        void'(lsm_set_error_word(addr, 1));
      end
      boot();
      wait_halt();
      stop_and_check();
    end
    default: found = 1'b0;
  endcase
endtask
