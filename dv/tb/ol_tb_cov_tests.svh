// Directed corner tests, included in tb

//-------------------------------------------------------------------------------------------------
// Reference TAP

typedef enum int {
  TAP_RESET,
  TAP_IDLE,
  TAP_SELECT_DR,
  TAP_CAPTURE_DR,
  TAP_SHIFT_DR,
  TAP_EXIT1_DR,
  TAP_PAUSE_DR,
  TAP_EXIT2_DR,
  TAP_UPDATE_DR,
  TAP_SELECT_IR,
  TAP_CAPTURE_IR,
  TAP_SHIFT_IR,
  TAP_EXIT1_IR,
  TAP_PAUSE_IR,
  TAP_EXIT2_IR,
  TAP_UPDATE_IR
} tap_state_e;

localparam int TAP_STATES = 16;
localparam int IDCODE_BITS = 32;

tap_state_e tap_state;
bit [3:0] tap_ir;
bit [3:0] tap_ir_shift;
bit [63:0] tap_dr_shift;
int tap_dr_length;
bit [63:0] tap_access_capture;
bit tap_access_known;
int tap_state_hits[TAP_STATES];
int tap_ir_hits[16];

function automatic tap_state_e tap_next(tap_state_e state, bit tms);
  /*verilator no_inline_task*/
  case (state)
    TAP_RESET: return tms ? TAP_RESET : TAP_IDLE;
    TAP_IDLE: return tms ? TAP_SELECT_DR : TAP_IDLE;
    TAP_SELECT_DR: return tms ? TAP_SELECT_IR : TAP_CAPTURE_DR;
    TAP_CAPTURE_DR: return tms ? TAP_EXIT1_DR : TAP_SHIFT_DR;
    TAP_SHIFT_DR: return tms ? TAP_EXIT1_DR : TAP_SHIFT_DR;
    TAP_EXIT1_DR: return tms ? TAP_UPDATE_DR : TAP_PAUSE_DR;
    TAP_PAUSE_DR: return tms ? TAP_EXIT2_DR : TAP_PAUSE_DR;
    TAP_EXIT2_DR: return tms ? TAP_UPDATE_DR : TAP_SHIFT_DR;
    TAP_UPDATE_DR: return tms ? TAP_SELECT_DR : TAP_IDLE;
    TAP_SELECT_IR: return tms ? TAP_RESET : TAP_CAPTURE_IR;
    TAP_CAPTURE_IR: return tms ? TAP_EXIT1_IR : TAP_SHIFT_IR;
    TAP_SHIFT_IR: return tms ? TAP_EXIT1_IR : TAP_SHIFT_IR;
    TAP_EXIT1_IR: return tms ? TAP_UPDATE_IR : TAP_PAUSE_IR;
    TAP_PAUSE_IR: return tms ? TAP_EXIT2_IR : TAP_PAUSE_IR;
    TAP_EXIT2_IR: return tms ? TAP_UPDATE_IR : TAP_SHIFT_IR;
    default: return tms ? TAP_SELECT_DR : TAP_IDLE;
  endcase
endfunction

// Data register length
function automatic int tap_dr_bits(bit [3:0] ir);
  /*verilator no_inline_task*/
  if (ir == IR_IDCODE) return IDCODE_BITS;
  if (ir == IR_ACCESS) return ACCESS_BITS;
  return 1;
endfunction

// ACCESS capture after a read of ID
function automatic bit [63:0] access_capture_after_id();
  /*verilator no_inline_task*/
  bit [63:0] word;
  word = '0;
  word[31:0] = ID_VALUE;
  word[32] = 1'b1;
  return word;
endfunction

function automatic void tap_model_reset();
  /*verilator no_inline_task*/
  tap_state = TAP_RESET;
  tap_ir = IR_IDCODE;
endfunction

// One TCK cycle. TDO and its enable are sampled a quarter period after the falling edge, once
// both have settled. TDI is held at zero while an ACCESS word shifts, so that no Update-DR of the
// walk starts an access.
task automatic tap_step(bit tms, bit tdi);
  /*verilator no_inline_task*/
  bit shifting;
  bit expected_tdo;
  @(negedge jtag_if.tck);
  if (tap_state == TAP_SHIFT_DR && tap_ir == IR_ACCESS) tdi = 1'b0;
  jtag_if.tms = tms;
  jtag_if.tdi = tdi;
  #(tck_period / 4);
  shifting = tap_state inside {TAP_SHIFT_DR, TAP_SHIFT_IR};
  if (jtag_if.tdo_en !== shifting)
    tb_fail($sformatf("tdo_en_o %b in TAP state %s", jtag_if.tdo_en, tap_state.name()));
  if (shifting) begin
    expected_tdo = (tap_state == TAP_SHIFT_IR) ? tap_ir_shift[0] : tap_dr_shift[0];
    if (jtag_if.tdo !== expected_tdo && (tap_state == TAP_SHIFT_IR || tap_ir != IR_ACCESS ||
                                         tap_access_known))
      tb_fail($sformatf("TDO %b in %s with IR %b, expected %b", jtag_if.tdo, tap_state.name(),
                        tap_ir, expected_tdo));
  end

  @(posedge jtag_if.tck);
  case (tap_state)
    TAP_CAPTURE_IR: tap_ir_shift = IR_CAPTURE;
    TAP_SHIFT_IR: tap_ir_shift = {tdi, tap_ir_shift[3:1]};
    TAP_UPDATE_IR: begin
      tap_ir = tap_ir_shift;
      tap_ir_hits[tap_ir]++;
    end
    TAP_CAPTURE_DR: begin
      tap_dr_length = tap_dr_bits(tap_ir);
      if (tap_ir == IR_IDCODE) tap_dr_shift = 64'(idcode_value());
      else if (tap_ir == IR_ACCESS) tap_dr_shift = tap_access_capture;
      else tap_dr_shift = '0;
    end
    TAP_SHIFT_DR: begin
      tap_dr_shift >>= 1;
      tap_dr_shift[tap_dr_length-1] = tdi;
    end
    default: ;
  endcase
  tap_state = tap_next(tap_state, tms);
  if (tap_state == TAP_RESET) tap_ir = IR_IDCODE;
  tap_state_hits[tap_state]++;
endtask

// Back to Run-Test/Idle
task automatic tap_to_idle();
  /*verilator no_inline_task*/
  int guard;
  guard = 0;
  while (tap_state != TAP_IDLE && guard < 8) begin
    tap_step(tap_state inside {TAP_EXIT1_DR, TAP_EXIT2_DR, TAP_EXIT1_IR, TAP_EXIT2_IR,
                               TAP_PAUSE_DR, TAP_PAUSE_IR, TAP_SHIFT_DR, TAP_SHIFT_IR,
                               TAP_CAPTURE_DR, TAP_CAPTURE_IR, TAP_SELECT_IR}, $urandom);
    guard++;
  end
  if (tap_state != TAP_IDLE) tb_fail($sformatf("TAP walk stuck in %s", tap_state.name()));
endtask

// Instruction scan with a pause
task automatic tap_load_ir(bit [3:0] code);
  /*verilator no_inline_task*/
  int pause_after;
  pause_after = $urandom_range(0, 4);
  tap_step(1'b1, 1'b0);
  tap_step(1'b1, 1'b0);
  tap_step(1'b0, 1'b0);
  tap_step(1'b0, 1'b0);
  for (int i = 0; i < 4; i++) begin
    tap_step(i == 3 || i == pause_after, code[i]);
    if (i == pause_after && i != 3) begin
      tap_step(1'b0, 1'b0);
      repeat ($urandom_range(0, 3)) tap_step(1'b0, 1'b0);
      tap_step(1'b1, 1'b0);
      tap_step(1'b0, 1'b0);
    end
  end
  tap_step(1'b1, 1'b0);
  tap_step(1'b0, 1'b0);
endtask

// Data scan with a pause
task automatic tap_scan_dr(int length);
  /*verilator no_inline_task*/
  int pause_after;
  pause_after = $urandom_range(0, length - 1);
  tap_step(1'b1, 1'b0);
  tap_step(1'b0, 1'b0);
  tap_step(1'b0, 1'b0);
  for (int i = 0; i < length; i++) begin
    tap_step(i == length - 1 || i == pause_after, $urandom);
    if (i == pause_after && i != length - 1) begin
      tap_step(1'b0, 1'b0);
      repeat ($urandom_range(0, 3)) tap_step(1'b0, 1'b0);
      tap_step(1'b1, 1'b0);
      tap_step(1'b0, 1'b0);
    end
  end
  tap_step(1'b1, 1'b0);
  tap_step(1'b0, 1'b0);
endtask

// trst_ni in the middle of a walk, with TMS high so that the release edge cannot matter. The
// specification does not say what an ACCESS capture holds after it, so that is no longer checked.
task automatic tap_trst_pulse();
  /*verilator no_inline_task*/
  @(negedge jtag_if.tck);
  jtag_if.tms = 1'b1;
  #(tck_period / 8);
  jtag_if.trst_n = 1'b0;
  #($urandom_range(1, 3) * tck_period);
  @(negedge jtag_if.tck);
  #(tck_period / 8);
  jtag_if.trst_n = 1'b1;
  tap_model_reset();
  tap_access_known = 1'b0;
  tap_state_hits[TAP_RESET]++;
endtask

//-------------------------------------------------------------------------------------------------
// Every TAP state and instruction
task automatic test_tap_state_walk();
  bit [31:0] data;
  int codes[$];
  bring_up();
  jtag_identify();
  jtag_read(ra("ID"), data);
  tb_check(data == ID_VALUE, $sformatf("ID through the TAP 0x%08h", data));
  tap_access_capture = access_capture_after_id();
  tap_access_known = 1'b1;
  foreach (tap_state_hits[i]) tap_state_hits[i] = 0;
  foreach (tap_ir_hits[i]) tap_ir_hits[i] = 0;

  // start in step with the TAP
  tap_model_reset();
  repeat (5) tap_step(1'b1, 1'b0);
  tap_step(1'b0, 1'b0);

  // each code once
  for (int code = 0; code < 16; code++) codes.push_back(code);
  codes.shuffle();
  foreach (codes[i]) begin
    tap_load_ir(4'(codes[i]));
    tap_scan_dr(tap_dr_bits(4'(codes[i])) + $urandom_range(1, 12));
  end

  // random walk
  for (int i = 0; i < 2500; i++) begin
    if ($urandom_range(60) == 0) repeat (5) tap_step(1'b1, $urandom);
    else if (i > 2000 && $urandom_range(100) == 0) tap_trst_pulse();
    else tap_step(chance(0.4), $urandom);
  end
  tap_to_idle();

  foreach (tap_state_hits[s]) begin
    tap_state_e state;
    state = tap_state_e'(s);
    tb_check(tap_state_hits[s] > 0, $sformatf("the walk never reached %s", state.name()));
  end
  foreach (tap_ir_hits[code])
    tb_check(tap_ir_hits[code] > 0, $sformatf("the walk never loaded instruction %b", 4'(code)));

  // host back in charge
  jtag.ir = tap_ir;
  jtag.select(IR_ACCESS);
  jtag_write(ra("RET_DELAY"), 32'h0BAD_CAFE);
  reg_expect(ra("RET_DELAY"), 32'h0BAD_CAFE, 32'hFFFF_FFFF, "RET_DELAY written after the walk");
  tb_check(jtag.bad_tdo_en == 0, "tdo_en_o low during a shift");
endtask

//-------------------------------------------------------------------------------------------------
// Overrun, trst_ni and rst_ni against TAP accesses

// A write of RET_DELAY, then a second Update-DR five TCK cycles later. The second scan shifts
// one bit, so its valid bit lands over the captured flags. With no error and no overrun pending,
// that makes a read of address 0 (ID).
task automatic tap_back_to_back(bit [31:0] value, output jtag_result_t result);
  /*verilator no_inline_task*/
  bit tdo;
  bit [63:0] word;
  word = ol_jtag_driver::access_word(1'b1, 1'b1, 12'(ra("RET_DELAY")), value);
  jtag.step(1'b1, 1'b0, tdo);
  jtag.step(1'b0, 1'b0, tdo);
  jtag.step(1'b0, 1'b0, tdo);
  for (int i = 0; i < ACCESS_BITS; i++) jtag.step_shift(i == ACCESS_BITS - 1, word[i], tdo);
  jtag.step(1'b1, 1'b0, tdo);

  jtag.step(1'b1, 1'b0, tdo);
  jtag.step(1'b0, 1'b0, tdo);
  jtag.step(1'b0, 1'b0, tdo);
  jtag.step_shift(1'b1, 1'b1, tdo);
  jtag.step(1'b1, 1'b0, tdo);
  jtag.step(1'b0, 1'b0, tdo);
  repeat (8) jtag.step(1'b0, 1'b0, tdo);
  jtag.poll(result);
endtask

task automatic test_tap_overrun_reset();
  bit [31:0] data;
  jtag_result_t result;
  int overruns;
  int executed;
  bring_up();
  jtag_identify();

  overruns = 0;
  executed = 0;
  for (int i = 0; i < 16; i++) begin
    bit [31:0] value;
    value = $urandom;
    jtag_read(ra("ID"), data);
    tap_back_to_back(value, result);
    tb_check(result.ready && !result.error && !result.in_reset && result.zero == 0,
             $sformatf("back-to-back accesses %0d: ready %b error %b reset %b", i, result.ready,
                       result.error, result.in_reset));
    if (result.overrun) overruns++;
    else begin
      executed++;
      tb_check(result.rdata == ID_VALUE,
               $sformatf("second access %0d executed but read 0x%08h, not the ID", i,
                         result.rdata));
    end
    jtag.poll(result);
    tb_check(!result.overrun, "overrun flag not cleared by the capture that reported it");
    reg_expect(ra("RET_DELAY"), value, 32'hFFFF_FFFF, "RET_DELAY after back-to-back accesses");
  end
  $display("back-to-back accesses: %0d second updates dropped as overrun, %0d executed",
           overruns, executed);

  // trst_ni with a write in flight
  for (int i = 0; i < 4; i++) begin
    bit [31:0] value;
    bit [63:0] captured;
    value = $urandom;
    fork
      jtag.shift_dr(ol_jtag_driver::access_word(1'b1, 1'b1, 12'(ra("RET_DELAY")), value),
                    ACCESS_BITS, captured, 1);
      begin
        @(jtag.update_dr);
        #(i * tck_period / 2 + 1ns);
        jtag_if.trst_n = 1'b0;
        #(2 * tck_period);
        jtag_if.trst_n = 1'b1;
      end
    join
    jtag.leave_reset();
    jtag.select(IR_ACCESS);
    wait_cycles(40);
    reg_expect(ra("RET_DELAY"), value, 32'hFFFF_FFFF,
               $sformatf("RET_DELAY written through the TAP before trst_ni, case %0d", i));
  end

  // accesses in rst_ni
  reg_write(ra("RET_DELAY"), 32'h1234_5678);
  assert_at_random_phase(rst_n);
  wait_cycles(8);
  jtag.access(1'b1, 12'(ra("RET_DELAY")), 32'h0000_00AA, result);
  tb_check(!result.ready && result.in_reset,
           $sformatf("TAP write in reset: ready %b reset flag %b", result.ready, result.in_reset));
  jtag.access(1'b0, 12'(ra("ID")), 32'h0, result);
  tb_check(!result.ready && result.in_reset,
           $sformatf("TAP read in reset: ready %b reset flag %b", result.ready, result.in_reset));
  release_at_random_phase(rst_n);
  rst_release_cycle = cycle_now();
  check_pready_rise();
  after_controller_reset();
  wait_cycles(RESYNC_CYCLES + 50);
  reg_expect(ra("RET_DELAY"), 0, 32'hFFFF_FFFF, "RET_DELAY after a TAP write during rst_ni");
  jtag_read(ra("ID"), data);
  tb_check(data == ID_VALUE, $sformatf("ID through the TAP after rst_ni 0x%08h", data));
endtask

//-------------------------------------------------------------------------------------------------
// Cut in-field walks

// Scratch fault lists
task automatic write_fault_list(string path, string lines[$]);
  /*verilator no_inline_task*/
  int file;
  file = $fopen(path, "w");
  if (file == 0) begin
    tb_fail($sformatf("cannot write the fault list %s", path));
    return;
  end
  $fdisplay(file, "# written by the testbench");
  foreach (lines[i]) $fdisplay(file, "%s", lines[i]);
  $fclose(file);
endtask

function automatic string scratch_path(string name);
  /*verilator no_inline_task*/
  return scratch_file($sformatf("%s_m%0d_s%0d.faults", name, NUM_MEMS, test_seed));
endfunction

// Walk under way for delay cycles
task automatic start_walk_and_wait(int m, int delay);
  /*verilator no_inline_task*/
  bit [31:0] status;
  clear_irq();
  start_soft_walk();
  wait_cycles(delay);
  reg_read(ra("STATUS"), status);
  tb_check((status & STATUS_RUN_ACTIVE) && irq_done_rise < 0,
           $sformatf("walk of memory %0d over after %0d cycles, before its cut", m, delay));
endtask

// Part 0 aborts, part 1 commits and resets
task automatic test_infield_walk_cuts(int part);
  int m;
  longint walk_cycles;
  int cuts;
  bit [31:0] status;
  m = small_mem();
  soft_bring_up(m, "", 1'b0, 0.3);
  isolate(m, 1, 2);
  set_alg(ALG_ROM, $urandom_range(3), $urandom_range(1));
  set_infield_group(1);

  // whole walk for its length
  rule_hold[m] = 1'b0;
  run_soft(m);
  walk_cycles = last_run_cycles;
  tb_check(expect_verdict[m] == VERDICT_PASS, "model predicts no pass for a fault-free memory");

  // aborts
  cuts = (part == 0) ? 8 : 0;
  for (int k = 0; k < cuts; k++) begin
    int delay;
    delay = int'((walk_cycles - 400) * k / cuts) + $urandom_range(30, int'(walk_cycles / cuts));
    drain_traffic(m);
    predict_soft(m);
    expect_aborted(m);
    rule_hold[m] = 1'b0;
    start_walk_and_wait(m, delay);
    reg_write(ra("CMD"), CMD_ABORT);
    wait_done(4000);
    $display("abort %0d cycles into the walk, done %0d cycles later", delay,
             irq_done_rise - apb.last_cycle);
    check_run(0);
    wait_cycles(20);
    end_moves(m);
    check_service_state(m, $sformatf("after the abort %0d cycles into the walk", delay));
  end

  if (part == 0) begin
    finish_soft_test(m);
    return;
  end

  // power commits in and over budget
  for (int over = 0; over < 2; over++) begin
    drain_traffic(m);
    predict_soft(m);
    if (over) begin
      expect_verdict[m] = VERDICT_CANCELLED;
      expect_result[m] = '{default: 0};
    end
    rule_hold[m] = 1'b0;
    start_walk_and_wait(m, $urandom_range(200, int'(walk_cycles / 2)));
    set_budget(over ? 1 : $urandom_range(2, 200));
    reg_write(ra("CMD"), CMD_COMMIT);
    reg_read(ra("STATUS"), status);
    tb_check(status & STATUS_POWER_PENDING, "power group not pending after a commit in the walk");
    wait_done(run_budget_cycles);
    active_cfg = shadow_cfg;
    check_run(0);
    wait_cycles(20);
    end_moves(m);
    check_service_state(m, over ? "after a commit over the budget" : "after a commit in budget");
    reg_expect(ra("STATUS"), 0, STATUS_POWER_PENDING, "power group pending after the walk");
  end
  set_budget(BUDGET_RESET);
  commit_idle();

  // core resets in a walk
  drain_traffic(m);
  predict_soft(m);
  rule_hold[m] = 1'b0;
  start_walk_and_wait(m, $urandom_range(100, int'(walk_cycles) - 300));
  pulse_rst($urandom_range(1, 12));
  infield_group_shadow = 0;
  infield_group_active = 0;
  wait_cycles(RESYNC_CYCLES + 300);
  end_moves(m);
  check_verdicts();
  check_service_state(m, "after rst_ni in the walk");
  reg_write(ra("IRQ_ENABLE"), IRQ_DONE | IRQ_FAIL | IRQ_REPAIR);
  isolate(m, 1, 2);
  set_infield_group(1);

  drain_traffic(m);
  predict_soft(m);
  expect_aborted(m);
  rule_hold[m] = 1'b0;
  start_walk_and_wait(m, $urandom_range(100, int'(walk_cycles) - 300));
  pulse_mem_rst($urandom_range(1, 12));
  wait_all_ready(mem_rst_release_cycle);

  // Wait out the 64 quiet cycles of the ready watch, because a walk's steals would fail it.
  wait_cycles(100);
  wait_check_enable(1'b1);
  wait_done(run_budget_cycles);
  check_run(0);
  end_moves(m);
  check_service_state(m, "after mem_rst_ni in the walk");

  // whole walk again
  drain_traffic(m);
  rule_hold[m] = 1'b0;
  run_soft(m);
  tb_check(expect_verdict[m] == VERDICT_PASS, "model predicts no pass after the cuts");
  finish_soft_test(m);
endtask

//-------------------------------------------------------------------------------------------------
// Retention pauses

task automatic expect_offline_abort(int m);
  /*verilator no_inline_task*/
  expect_verdict[m] = VERDICT_ABORTED;
  expect_result[m] = '{default: 0};
  expect_first_valid = 1'b0;
  expect_any_fail = 1'b0;
endtask

task automatic test_retention_pause_cuts();
  int m;
  int hold;
  int cut;
  string lines[$];
  m = small_mem();

  // The macro model lets a cell decay while an element runs, the reference model only in a
  // pause, so the hold time must outlast an element and its neighbours.
  hold = 3 * mem_words(m) + 2000;
  bring_up();
  lines.push_back($sformatf("%0d ret 0x%0h.%0d 0 %0d", m, $urandom_range(mem_words(m) - 1),
                            $urandom_range(mem_width(m) - 1), hold));
  lines.push_back($sformatf("%0d ret 0x%0h.%0d 1 %0d", m, $urandom_range(mem_words(m) - 1),
                            $urandom_range(mem_width(m) - 1), hold));
  write_fault_list(scratch_path("retention_cuts"), lines);
  load_faults(scratch_path("retention_cuts"));
  isolate(m);
  traffic_except(1 << m, 0.3);

  set_alg(ALG_RETENTION);
  foreach (lines[i]) $display("fault: %s", lines[i]);
  for (int delay = 0; delay < 2; delay++) begin
    set_ret_delay(delay);
    commit_idle();
    run_prod(1);
    tb_check(expect_verdict[m] == VERDICT_PASS,
             $sformatf("model fails the retention pass with a pause of %0d", delay));
  end
  set_ret_delay(hold + $urandom_range(100, 800));
  commit_idle();
  run_prod(1, CMD_LOG);
  tb_check(expect_verdict[m] == VERDICT_FAIL, "model passes a pause longer than the hold time");

  set_alg(ALG_ROM, $urandom_range(3), $urandom_range(1));
  set_ret_delay($urandom_range(2, 60));
  commit_idle();
  set_misr_exp(m, random_word(mem_width(m)));
  run_prod(1, CMD_RETENTION | CMD_MISR | CMD_MISR_CHECK);
  run_prod(1, CMD_RETENTION | CMD_LOG);

  // cuts in the first pause
  set_alg(ALG_RETENTION);
  set_ret_delay(8000);
  commit_idle();
  for (int kind = 0; kind < 3; kind++) begin
    cut = $urandom_range(mem_words(m) + 300, 6000);
    predict_prod(1, 0);
    clear_irq();
    start_prod(1, 0);
    wait_cycles(cut);
    reg_expect(ra("STATUS"), STATUS_RUN_ACTIVE, STATUS_RUN_ACTIVE, "run active in the pause");
    case (kind)
      0: begin
        $display("abort %0d cycles into the retention run", cut);
        expect_offline_abort(m);
        reg_write(ra("CMD"), CMD_ABORT);
        wait_done(4000);
        scoreboards[m].expect_refused_reads = 1'b1;
        check_run(0);
      end
      1: begin
        $display("rst_ni %0d cycles into the retention run", cut);
        pulse_rst($urandom_range(1, 20));
        expect_state[m] = STATE_DIRTY;
        scoreboards[m].expect_refused_reads = 1'b1;
        wait_cycles(RESYNC_CYCLES + 300);
        tb_check(irq_done_rise < 0, "done interrupt after rst_ni");
        check_verdicts();
        check_mem_view(m, 1'b0, 1'b0);
        reg_write(ra("IRQ_ENABLE"), IRQ_DONE | IRQ_FAIL | IRQ_REPAIR);
        isolate(m);
        set_alg(ALG_RETENTION);
        set_ret_delay(8000);
        commit_idle();
      end
      default: begin
        $display("mem_rst_ni %0d cycles into the retention run", cut);
        expect_offline_abort(m);
        expect_state[m] = STATE_SERVICE;
        pulse_mem_rst($urandom_range(1, 20));
        wait_all_ready(mem_rst_release_cycle);
        wait_cycles(100);
        wait_check_enable(1'b1);
        wait_done(run_budget_cycles);
        check_run(0);
      end
    endcase
    release_mems(1 << m);
  end
  stop_traffic();
  check_traffic_seen(all_mems_mask() & ~(1 << m));
endtask

//-------------------------------------------------------------------------------------------------
// Refused and pending commands

task automatic expect_status(bit [31:0] expected, bit [31:0] mask, string what);
  /*verilator no_inline_task*/
  reg_expect(ra("STATUS"), expected, mask, what);
endtask

task automatic test_cmd_refusals();
  int m;
  localparam bit [31:0] RUN_BITS = STATUS_RUN_ACTIVE | STATUS_PROD_PENDING |
                                   STATUS_INFIELD_PENDING;
  m = small_mem();
  bring_up();
  isolate(m);
  set_infield_group(2);
  traffic_except(1 << m, 0.3);

  // pending starts in mem_rst_ni
  fork
    pulse_mem_rst(600);
  join_none
  wait_cycles(20);
  reg_write(ra("CMD"), CMD_RUN_PROD | (1 << CMD_GROUP_SHIFT));
  reg_write(ra("CMD"), CMD_RUN_PROD | (1 << CMD_GROUP_SHIFT), 1'b1);
  reg_write(ra("CMD"), CMD_RUN_INFIELD);
  reg_write(ra("CMD"), CMD_RUN_INFIELD, 1'b1);
  reg_write(ra("CMD"), 3 | (1 << CMD_GROUP_SHIFT), 1'b1);
  expect_status(STATUS_PROD_PENDING | STATUS_INFIELD_PENDING, RUN_BITS,
                "starts pending while the collars are in reset");
  reg_write(ra("CMD"), CMD_ABORT);
  expect_status(0, RUN_BITS, "pending starts after an abort with no run active");
  wait (mem_rst_n);
  wait_all_ready(mem_rst_release_cycle);
  wait_cycles(500);
  wait_check_enable(1'b1);
  tb_check(irq_done_rise < 0, "a start cleared by the abort still ran");
  expect_status(0, RUN_BITS, "STATUS once the collars have their repair again");
  check_verdicts();
  check_mem_view(m, 1'b0, 1'b0);

  // refused writes in a run
  set_alg(ALG_RETENTION);
  set_ret_delay(3000);
  commit_idle();
  predict_prod(1, 0);
  clear_irq();
  start_prod(1, 0);
  wait_run_active();
  set_budget(8'h40);
  reg_write(ra("CMD"), CMD_COMMIT | 3, 1'b1);
  reg_write(ra("CMD"), CMD_ABORT | 3, 1'b1);
  reg_write(ra("CMD"), CMD_COMMIT, 1'b1, 4'b0111);
  reg_write(ra("CMD"), CMD_ABORT, 1'b1, 4'b1011);
  reg_write(ra("CMD"), CMD_RUN_INFIELD);
  reg_write(ra("CMD"), CMD_ABORT | CMD_RUN_INFIELD, 1'b1);
  reg_write(ra("CMD"), CMD_COMMIT | CMD_RUN_INFIELD, 1'b1);
  expect_status(STATUS_RUN_ACTIVE | STATUS_INFIELD_PENDING, RUN_BITS | STATUS_POWER_PENDING,
                "run and pending start after refused commits and aborts");
  tb_check(irq_done_rise < 0, "a refused CMD write ended the run");

  // abort, then the empty walk
  expect_offline_abort(m);
  reg_write(ra("CMD"), CMD_ABORT);
  wait_done(4000);
  for (int polls = 0; polls < 200; polls++) begin
    bit [31:0] status;
    reg_read(ra("STATUS"), status);
    if (!(status & RUN_BITS)) break;
  end
  scoreboards[m].expect_refused_reads = 1'b1;
  check_run(0);
  reg_expect(ra("BUDGET"), 8'h40, 8'hFF, "shadow BUDGET after the refused commits");
  release_mems(1 << m);
  stop_traffic();
endtask

//-------------------------------------------------------------------------------------------------
// Budget fit and cancellation

int fit_members[5] = '{1, 5, 7, 11, 14};
int fit_weights[5] = '{2, 9, 3, 1, 4};

task automatic fit_configure();
  /*verilator no_inline_task*/
  for (int k = 0; k < NUM_MEMS; k++) set_mem_cfg(k, 1, 0);
  foreach (fit_members[i]) set_mem_cfg(fit_members[i], fit_weights[i], 1);
  set_budget(6);
  commit_idle();
endtask

// Power commit in the first batch
task automatic fit_run_with_commit(int change);
  int first_batch;
  int sum;
  int member_mask;
  bit [31:0] status;
  int polls;
  predict_prod(1, 0);
  first_batch = run_batches[0];
  clear_irq();
  start_prod(1, 0);
  wait_cycles($urandom_range(300, 1500));
  case (change)
    0: set_budget(5);
    1: set_mem_cfg(7, 3, 2);
    default: set_budget(15);
  endcase
  reg_write(ra("CMD"), CMD_COMMIT);
  polls = 0;
  do begin
    wait_cycles(16);
    reg_read(ra("STATUS"), status);
    polls++;
  end while ((status & STATUS_POWER_PENDING) && polls < 100);
  tb_check(!(status & STATUS_POWER_PENDING), "power group still pending after an element");
  tb_check(status & STATUS_RUN_ACTIVE, "run ended before the commit applied");
  active_cfg = shadow_cfg;

  sum = 0;
  for (int k = 0; k < NUM_MEMS; k++) begin
    if (!((first_batch >> k) & 1)) continue;
    if (active_cfg.group[k] != 1) expect_verdict[k] = VERDICT_CANCELLED;
    else if (sum + active_cfg.weight[k] > active_cfg.budget) begin
      expect_verdict[k] = VERDICT_CANCELLED;
      sum = 256;
    end else sum += active_cfg.weight[k];
  end
  foreach (fit_members[i])
    $display("commit case %0d: memory %0d weight %0d group %0d, expected verdict %0d", change,
             fit_members[i], active_cfg.weight[fit_members[i]], active_cfg.group[fit_members[i]],
             expect_verdict[fit_members[i]]);
  wait_done(run_budget_cycles);
  member_mask = 0;
  foreach (fit_members[i]) member_mask |= 1 << fit_members[i];
  check_run(0);
  release_mems(member_mask);
endtask

task automatic test_budget_fit_cases();
  int member_mask;
  if (NUM_MEMS < 16) begin
    tb_fail("budget_fit_cases needs the sixteen-memory build");
    return;
  end
  bring_up();
  member_mask = 0;
  foreach (fit_members[i]) member_mask |= 1 << fit_members[i];
  traffic_except(member_mask, 0.3);

  fit_configure();
  run_prod(1);
  tb_check(expect_verdict[5] == VERDICT_SKIPPED && run_batches.size() == 2,
           "the plan has no skipped memory or not two batches");
  release_mems(member_mask);

  for (int change = 0; change < 3; change++) begin
    fit_configure();
    fit_run_with_commit(change);
  end
  tb_check(expect_verdict[11] == VERDICT_PASS, "memory 11 was never tested after a commit");
  stop_traffic();
  check_traffic_seen(all_mems_mask() & ~member_mask);
endtask

//-------------------------------------------------------------------------------------------------
// Register sweep

typedef struct {
  int unsigned addr;
  bit [31:0] fields;
  bit [31:0] value;
} sweep_reg_t;

task automatic test_apb_register_sweep();
  sweep_reg_t regs[$];
  bit [31:0] data;
  int m;
  m = $urandom_range(NUM_MEMS - 1);
  bring_up();
  reg_write(ra("IRQ_ENABLE"), 0);
  select_mem(m);

  regs.push_back('{ra("IRQ_ENABLE"), 32'h7, 32'h0});
  regs.push_back('{ra("BUDGET"), 32'hFF, BUDGET_RESET});
  regs.push_back('{ra("ALG"), 32'h1F, 32'h0});
  regs.push_back('{ra("MODE"), 32'hF1, 32'h0});
  regs.push_back('{ra("SOFT_REPAIR"), 32'h1, 32'h0});
  regs.push_back('{ra("RET_DELAY"), 32'hFFFF_FFFF, 32'h0});
  regs.push_back('{ra("MISR_EXP_LO"), 32'hFFFF_FFFF, 32'h0});
  regs.push_back('{ra("MISR_EXP_HI"), 32'hFFFF_FFFF, 32'h0});
  for (int k = 0; k < NUM_MEMS; k++) regs.push_back('{ra_mem_cfg(k), 32'hF0F, 32'h0});
  for (int e = 0; e < NUM_ELEMS; e++) begin
    regs.push_back('{ra_ucode(0, e), 32'h1FFF, 32'h0});
    regs.push_back('{ra_ucode(1, e), 32'h1FFF, 32'h0});
  end

  // reset values and random writes
  foreach (regs[i])
    reg_expect(regs[i].addr, regs[i].value, regs[i].fields,
               $sformatf("register 0x%03h at reset", regs[i].addr));
  repeat (4) begin
    regs.shuffle();
    foreach (regs[i]) begin
      bit [31:0] value;
      bit [3:0] strb;
      bit ucode;
      value = $urandom;
      ucode = regs[i].addr >= ra_ucode(0, 0);
      strb = ucode ? 4'hF : 4'($urandom);
      if ($urandom_range(2) == 0) strb = 4'hF;
      reg_write(regs[i].addr, value, 1'b0, strb);
      regs[i].value = strobe_merge(regs[i].value, value, strb);
      reg_expect(regs[i].addr, regs[i].value, regs[i].fields,
                 $sformatf("register 0x%03h after 0x%08h with strobes %b", regs[i].addr, value,
                           strb));
    end
  end

  // microcode strobes
  reg_write(ra_ucode(1, 7), $urandom, 1'b1, 4'b0011);
  foreach (regs[i])
    if (regs[i].addr == ra_ucode(1, 7))
      reg_expect(regs[i].addr, regs[i].value, regs[i].fields, "UCODE1(7) after a refused write");

  // misaligned addresses
  for (int i = 0; i < 12; i++) begin
    int unsigned addr;
    addr = (regs[$urandom_range(regs.size() - 1)].addr & 12'hFFC) | $urandom_range(1, 3);
    reg_read(addr, data, 1'b1);
    reg_write(addr, $urandom, 1'b1);
  end
  foreach (regs[i])
    reg_expect(regs[i].addr, regs[i].value, regs[i].fields,
               $sformatf("register 0x%03h after misaligned writes", regs[i].addr));

  // write-one-to-clear
  reg_write(ra("REFUSED"), 32'hFFFF_FFFF);
  reg_expect(ra("REFUSED"), 0, 32'hFFFF, "REFUSED with nothing refused");
  reg_write(ra("IRQ_STATUS"), 32'h7);
  reg_expect(ra("IRQ_STATUS"), 0, 32'h7, "IRQ_STATUS with nothing raised");

  // back to reset values
  reg_write(ra("ALG"), 0);
  reg_write(ra("BUDGET"), BUDGET_RESET);
  for (int k = 0; k < NUM_MEMS; k++) reg_write(ra_mem_cfg(k), 0);
  reg_write(ra("MODE"), 0);
  reg_write(ra("SOFT_REPAIR"), 0);
  reg_write(ra("RET_DELAY"), 0);
  reg_write(ra("IRQ_ENABLE"), IRQ_DONE | IRQ_FAIL | IRQ_REPAIR);
  tb_check(tb_cb.irq_done === 1'b0 && tb_cb.irq_fail === 1'b0 && tb_cb.irq_repair === 1'b0,
           "an interrupt output is high with no run");
endtask

//-------------------------------------------------------------------------------------------------
// Soft repair on a small memory

task automatic soft_small_bring_up(int m, string path);
  bring_up();
  load_faults(path);
  start_model_watch(m);
  mark_fault_words(m);
  isolate(m);
  set_alg(ALG_ROM, 0, 0);
  set_soft_repair(1'b1);
  set_infield_group(1);
  traffic_except(1 << m, 0.3);
  start_rule_traffic(m, 0.4);
  wait_check_enable(1'b1);
  wait_cycles(50);
endtask

task automatic test_infield_soft_small();
  int m;
  int rows;
  string lines[$];
  m = small_mem();
  rows = mem_words(m) >> mem_col_bits(m);

  // two rows in one window, a far row, a bad spare cell
  lines.push_back($sformatf("%0d sa1 0x040.2", m));
  lines.push_back($sformatf("%0d sa0 0x043.5", m));
  lines.push_back($sformatf("%0d sa1 0x0%0h.1", m, (rows / 2 + 8) << mem_col_bits(m)));
  lines.push_back($sformatf("%0d sa1 s0.0.%0d", m, mem_width(m) - 1));
  write_fault_list(scratch_path("soft_small"), lines);
  soft_small_bring_up(m, scratch_path("soft_small"));

  run_soft(m);
  tb_check(expect_verdict[m] == VERDICT_FAIL && (expect_soft[m] & MEMST_SOFT_EXHAUSTED) &&
           olm_soft_count(m) == 2,
           $sformatf("model predicts verdict %0d, soft bits 0x%0h and %0d spares", expect_verdict[m],
                     expect_soft[m], olm_soft_count(m)));
  tb_check(tb_cb.irq_repair === 1'b1, "irq_repair_o low after an exhausted soft repair");

  // no spare left
  drain_traffic(m);
  rule_hold[m] = 1'b0;
  run_soft(m);
  tb_check(olm_soft_count(m) == 0, "model takes a spare in the second walk");
  finish_soft_test(m);
endtask

//-------------------------------------------------------------------------------------------------
// Cut BIRA runs

task automatic read_repair(int m, output tb_repair_t found, output bit [31:0] mem_status);
  /*verilator no_inline_task*/
  bit [31:0] word0;
  bit [31:0] word1;
  select_mem(m);
  reg_read(ra("MEM_STATUS"), mem_status);
  reg_read(ra("REPAIR_W0"), word0);
  reg_read(ra("REPAIR_W1"), word1);
  found = decode_repair(word0, word1);
  tb_check(word1 == fuse_w1(found),
           $sformatf("REPAIR_W1 0x%08h is not a valid record for REPAIR_W0 0x%08h", word1, word0));
endtask

function automatic bit repair_same(tb_repair_t a, tb_repair_t b);
  /*verilator no_inline_task*/
  return a.row0_en == b.row0_en && (!a.row0_en || a.row0 == b.row0) &&
         a.row1_en == b.row1_en && (!a.row1_en || a.row1 == b.row1) && a.io_en == b.io_en &&
         (!a.io_en || a.io == b.io);
endfunction

function automatic bit covers_kept_map(int m, tb_repair_t rep);
  /*verilator no_inline_task*/
  return olm_repair_covers(m, rep.row0_en, rep.row0, rep.row1_en, rep.row1, rep.io_en,
                           rep.io) == 1;
endfunction

// Old repair, or a covering one
task automatic check_cut_repair(int m, tb_repair_t old_rep, bit bits_may_show, string what);
  /*verilator no_inline_task*/
  tb_repair_t found;
  bit [31:0] mem_status;
  bit [2:0] bits;
  read_repair(m, found, mem_status);
  bits = mem_status[13:11];
  if (repair_same(found, old_rep) && (bits == 3'b000 || !bits_may_show)) begin
    $display("%s: old repair kept", what);
  end else if (covers_kept_map(m, found) && (bits == 3'b011 || !bits_may_show)) begin
    $display("%s: new repair %s loaded", what, repair_text(found));
  end else begin
    tb_fail($sformatf("%s: repair %s with BIRA bits %b, old repair %s", what, repair_text(found),
                      bits, repair_text(old_rep)));
  end
  repair[m] = found;
  model_repair(m);
endtask

// The cut lands after the last compare, so the first-fail records stand either way. Within two
// cycles of the cut the run may still have ended whole, so the verdict decides.
task automatic settle_cut_verdict(int m, longint cut_cycle);
  /*verilator no_inline_task*/
  bit [31:0] status;
  bit aborted;
  if (irq_done_rise < cut_cycle - 2) aborted = 1'b0;
  else if (irq_done_rise > cut_cycle + 2) aborted = 1'b1;
  else begin
    select_mem(m);
    reg_read(ra("MEM_STATUS"), status);
    aborted = status[2:0] == VERDICT_ABORTED;
  end
  $display("cut at cycle %0d, done at %0d: %s", cut_cycle, irq_done_rise,
           aborted ? "aborted" : "whole run");
  if (!aborted) return;
  expect_verdict[m] = VERDICT_ABORTED;
  expect_any_fail = 1'b0;
endtask

task automatic test_bira_small_cuts();
  int m;
  int words[$];
  int rows;
  longint march_span;
  string lines[$];
  tb_repair_t found;
  bit [31:0] mem_status;
  m = small_mem();
  rows = mem_words(m) >> mem_col_bits(m);
  bring_up();
  short_march_words(words);
  load_program(0, words);
  set_alg(ALG_RAM0);
  isolate(m);
  commit_idle();
  traffic_except(1 << m, 0.3);

  // repairable map
  lines.push_back($sformatf("%0d sa1 0x%0h.1", m, 8 << mem_col_bits(m)));
  lines.push_back($sformatf("%0d sa0 0x%0h.2", m, 8 << mem_col_bits(m)));
  lines.push_back($sformatf("%0d sa1 0x%0h.4", m, (rows / 4) << mem_col_bits(m)));
  lines.push_back($sformatf("%0d sa0 0x%0h.4", m, ((rows / 2) << mem_col_bits(m)) | 1));
  write_fault_list(scratch_path("bira_small"), lines);
  load_faults(scratch_path("bira_small"));
  monitors[m].test_cycles.delete();
  monitors[m].record_test_cycles = 1'b1;
  run_prod(1, CMD_BIRA);
  march_span = (monitors[m].test_cycles.size() > 0) ? monitors[m].test_cycles[$] - last_cmd_cycle :
                                                      -1;
  monitors[m].record_test_cycles = 1'b0;
  if (march_span <= 0) begin
    tb_fail($sformatf("memory %0d: the monitor saw no test operation of the BIRA batch", m));
    return;
  end
  read_repair(m, found, mem_status);
  tb_check(olm_bira_exhaustive(m) == 1, "model search finds the map unrepairable");
  tb_check(mem_status[13:11] == 3'b011,
           $sformatf("MEM_STATUS BIRA bits %b after a repairable map", mem_status[13:11]));
  tb_check(covers_kept_map(m, found), {"BIRA repair ", repair_text(found), " leaves a fail"});
  tb_check(tb_cb.irq_repair === 1'b0, "repair interrupt after a repairable map");
  repair[m] = found;
  model_repair(m);
  release_mems(1 << m);
  run_prod(1);
  tb_check(expect_verdict[m] == VERDICT_PASS, "model fails the memory under its BIRA repair");
  release_mems(1 << m);
  $display("BIRA batch: last test operation %0d cycles after the start", march_span);

  for (int cut = 0; cut < 6; cut++) begin
    tb_repair_t old_rep;
    longint cut_cycle;
    int kind;
    kind = cut % 3;
    old_rep = repair[m];
    predict_prod(1, CMD_BIRA);
    clear_irq();
    start_prod(1, CMD_BIRA);
    wait_cycles(int'(march_span) + $urandom_range(0, (cut < 3) ? 40 : 500));
    cut_cycle = cycle_now();
    case (kind)
      0: begin
        reg_write(ra("CMD"), CMD_ABORT);
        wait_done(4000);
        settle_cut_verdict(m, apb.last_cycle);
        check_run(0);
        check_cut_repair(m, old_rep, 1'b1, $sformatf("abort at cycle %0d", cut_cycle));
        release_mems(1 << m);
      end
      1: begin
        pulse_rst($urandom_range(1, 8));
        expect_state[m] = STATE_DIRTY;
        scoreboards[m].expect_refused_reads = 1'b1;
        wait_cycles(RESYNC_CYCLES + 600);
        check_verdicts();
        check_cut_repair(m, old_rep, 1'b0, $sformatf("rst_ni at cycle %0d", cut_cycle));
        reg_expect(ra("MEM_STATUS"), 0, 32'h3800, "BIRA bits after rst_ni");
        release_mems(1 << m);
        reg_write(ra("IRQ_ENABLE"), IRQ_DONE | IRQ_FAIL | IRQ_REPAIR);
        load_program(0, words);
        set_alg(ALG_RAM0);
        isolate(m);
        commit_idle();
      end
      default: begin
        pulse_mem_rst($urandom_range(1, 8));
        wait_all_ready(mem_rst_release_cycle);
        wait_cycles(100);
        wait_check_enable(1'b1);
        wait_done(run_budget_cycles);
        settle_cut_verdict(m, cut_cycle + 4);
        check_run(0);
        repair[m] = '{default: 0};
        model_repair(m);
        check_repair_words(m);
      end
    endcase
  end

  // unrepairable map
  lines.push_back($sformatf("%0d sa1 0x%0h.0", m, (rows / 3) << mem_col_bits(m)));
  lines.push_back($sformatf("%0d sa1 0x%0h.3", m, (rows / 3) << mem_col_bits(m)));
  lines.push_back($sformatf("%0d sa0 0x%0h.5", m, ((rows - 2) << mem_col_bits(m)) | 1));
  lines.push_back($sformatf("%0d sa0 0x%0h.6", m, ((rows - 2) << mem_col_bits(m)) | 1));
  write_fault_list(scratch_path("bira_small_bad"), lines);
  clear_faults();
  load_faults(scratch_path("bira_small_bad"));
  run_prod(1, CMD_BIRA);
  read_repair(m, found, mem_status);
  tb_check(olm_bira_exhaustive(m) == 0, "model search finds three bad rows repairable");
  tb_check(mem_status[13:11] == 3'b001,
           $sformatf("MEM_STATUS BIRA bits %b after an unrepairable map", mem_status[13:11]));
  tb_check(tb_cb.irq_repair === 1'b1, "no repair interrupt after an unrepairable map");
  tb_check(repair_same(found, repair[m]),
           {"repair changed to ", repair_text(found), " after an unrepairable map"});
  release_mems(1 << m);
  stop_traffic();
endtask

//-------------------------------------------------------------------------------------------------
// Reset input sequences

// Controller mark
task automatic mark_controller();
  /*verilator no_inline_task*/
  reg_write(ra("RET_DELAY"), 32'h5A5A_0000 | $urandom_range(16'hFFFF));
endtask

task automatic expect_controller_reset(string what);
  /*verilator no_inline_task*/
  after_controller_reset();
  reg_expect(ra("RET_DELAY"), 0, 32'hFFFF_FFFF, {"RET_DELAY after ", what});
  reg_write(ra("IRQ_ENABLE"), IRQ_DONE | IRQ_FAIL | IRQ_REPAIR);
endtask

// The clocking block samples just before an edge, so pready_o rose at the edge before its first
// high sample.
task automatic check_pready_after(realtime low_time);
  /*verilator no_inline_task*/
  realtime released;
  realtime rose;
  int edges;
  released = $realtime;
  edges = 0;
  do begin
    @(tb_cb);
    edges++;
  end while (!tb_cb.pready && edges < 64);
  rose = $realtime - CLK_PERIOD;
  tb_check(edges > 1, "pready_o high at the first edge after a short rst_ni pulse");
  $display("pready_o rose %0.3f ns after a %0.3f ns pulse on rst_ni ended", (rose - released) / 1ns,
           low_time / 1ns);
  if (rose - released > 6 * CLK_PERIOD)
    tb_fail($sformatf("pready_o rose %0.3f ns after rst_ni was released, at most 6 cycles",
                      (rose - released) / 1ns));
  repeat (16) begin
    @(tb_cb);
    if (!tb_cb.pready) begin
      tb_fail("pready_o fell again after a short rst_ni pulse");
      break;
    end
  end
endtask

task automatic test_reset_sequences();
  int m;
  realtime glitch;
  m = small_mem();
  bring_up();
  traffic_except(0, 0.3);

  // short rst_ni pulses
  repeat (3) begin
    mark_controller();
    @(tb_cb);
    #($urandom_range(1_000, 6_000) * 1ps);
    glitch = $urandom_range(300, 9_000) * 1ps;
    $display("rst_ni pulse of %0.3f ns at cycle %0d", glitch / 1ns, cycle_now());
    rst_n = 1'b0;
    #(glitch);
    rst_n = 1'b1;
    check_pready_after(glitch);
    wait_cycles(RESYNC_CYCLES + 50);
    expect_controller_reset("a short rst_ni pulse");
  end

  // rst_ni back into reset
  for (int gap = 1; gap <= 4; gap++) begin
    mark_controller();
    assert_at_random_phase(rst_n);
    wait_cycles($urandom_range(2, 6));
    release_at_random_phase(rst_n);
    wait_cycles(gap - 1);
    assert_at_random_phase(rst_n);
    $display("rst_ni low again %0d cycles after its release", gap);
    repeat ($urandom_range(2, 6)) begin
      @(tb_cb);
      if (tb_cb.pready) tb_fail("pready_o high while rst_ni is low");
    end
    release_at_random_phase(rst_n);
    rst_release_cycle = cycle_now();
    check_pready_rise();
    wait_cycles(RESYNC_CYCLES + 50);
    expect_controller_reset("rst_ni falling again");
  end

  // APB read across the release
  repeat (2) begin
    mark_controller();
    assert_at_random_phase(rst_n);
    wait_cycles($urandom_range(2, 5));
    apb.max_wait = 64;
    fork
      reg_expect(ra("ID"), ID_VALUE, 32'hFFFF_FFFF, "ID read started while rst_ni is low");
      begin
        wait_cycles($urandom_range(1, 4));
        release_at_random_phase(rst_n);
      end
    join
    $display("APB read started in the reset waited %0d cycles", apb.last_wait);
    apb.max_wait = 0;
    wait_cycles(RESYNC_CYCLES + 50);
    expect_controller_reset("an APB read across the release");
  end

  // rst_ni rising as mem_rst_ni falls
  repeat (3) begin
    mark_controller();
    assert_at_random_phase(rst_n);
    wait_cycles($urandom_range(2, 6));
    wait_check_enable(1'b0);
    for (int k = 0; k < NUM_MEMS; k++) begin
      scoreboards[k].forget_all();
      scoreboards[k].expect_refused_reads = 1'b0;
    end
    @(tb_cb);
    #($urandom_range(1_000, 14_000) * 1ps);
    fork
      begin
        #($urandom_range(0, 1_500) * 1ps);
        rst_n = 1'b1;
      end
      begin
        #($urandom_range(0, 1_500) * 1ps);
        mem_rst_n = 1'b0;
      end
    join
    rst_release_cycle = cycle_now();
    wait_cycles($urandom_range(2, 12));
    release_at_random_phase(mem_rst_n);
    mem_rst_release_cycle = cycle_now();
    wait_all_ready(mem_rst_release_cycle);
    wait_cycles(100);
    wait_check_enable(1'b1);
    expect_controller_reset("rst_ni rising as mem_rst_ni falls");
  end

  // short mem_rst_ni pulses
  repeat (2) begin
    wait_check_enable(1'b0);
    for (int k = 0; k < NUM_MEMS; k++) begin
      scoreboards[k].forget_all();
      scoreboards[k].expect_refused_reads = 1'b0;
    end
    for (int k = 0; k < NUM_MEMS; k++) monitors[k].wait_limit = 4096;
    @(tb_cb);
    #($urandom_range(1_000, 6_000) * 1ps);
    mem_rst_n = 1'b0;
    #($urandom_range(300, 9_000) * 1ps);
    mem_rst_n = 1'b1;
    mem_rst_release_cycle = cycle_now();
    wait_all_ready(mem_rst_release_cycle);
    wait_cycles(100);
    for (int k = 0; k < NUM_MEMS; k++) monitors[k].wait_limit = 4;
    wait_check_enable(1'b1);
  end
  stop_traffic();
  check_traffic_seen(all_mems_mask());
endtask

//-------------------------------------------------------------------------------------------------
// Commit bursts at boundaries. Every value keeps the memory in budget and the memory has no
// fault, so both runs pass whichever values apply where.

task automatic commit_burst(bit offline);
  /*verilator no_inline_task*/
  bit [31:0] status;
  reg_read(ra("STATUS"), status);
  if (!(status & STATUS_WINDOW_PENDING)) set_soft_repair(!soft_enable);
  if (!(status & STATUS_ALG_PENDING) && !offline) set_alg(ALG_ROM, $urandom_range(3), 0);
  if (!(status & STATUS_POWER_PENDING)) set_budget($urandom_range(2, 255));
  repeat ($urandom_range(4, 12)) reg_write(ra("CMD"), CMD_COMMIT);
endtask

task automatic test_commit_burst_boundaries();
  int m;
  bit [31:0] status;
  int bursts;
  m = small_mem();
  soft_bring_up(m, "", 1'b0, 0.3);
  isolate(m, 1, 2);
  set_infield_group(1);

  drain_traffic(m);
  predict_soft(m);
  rule_hold[m] = 1'b0;
  clear_irq();
  start_soft_walk();
  bursts = 0;
  while (irq_done_rise < 0 && bursts < 400) begin
    commit_burst(1'b0);
    bursts++;
  end
  wait_done(run_budget_cycles);
  $display("%0d commit bursts during the walk", bursts);
  check_run(0);
  end_moves(m);
  tb_check(expect_verdict[m] == VERDICT_PASS, "model predicts no pass for a fault-free memory");

  // offline run
  drain_traffic(m);
  stop_rule_traffic();
  predict_prod(1, 0);
  clear_irq();
  start_prod(1, 0);
  bursts = 0;
  while (irq_done_rise < 0 && bursts < 400) begin
    commit_burst(1'b1);
    bursts++;
  end
  wait_done(run_budget_cycles);
  $display("%0d commit bursts during the production run", bursts);
  scoreboards[m].expect_refused_reads = 1'b1;
  check_run(0);
  release_mems(1 << m);
  for (int polls = 0; polls < 100; polls++) begin
    reg_read(ra("STATUS"), status);
    if (!(status & 32'hF00)) break;
  end
  tb_check(!(status & 32'hF00), $sformatf("groups still pending with the block idle, 0x%08h",
                                          status));
  stop_traffic();
endtask

//-------------------------------------------------------------------------------------------------
// Software repairs beside a walk

task automatic test_infield_sw_repair_small();
  int m;
  int other;
  int row;
  int entry;
  int from;
  m = small_mem();
  other = (NUM_MEMS > 1) ? 11 : -1;
  soft_bring_up(m, "", 1'b0, 0.5, other);

  drain_traffic(m);
  predict_soft(m);
  clear_irq();
  start_soft_walk();
  rule_hold[m] = 1'b0;

  if (other >= 0) begin
    row = $urandom_range((mem_words(other) >> mem_col_bits(other)) - 1);
    while ((test_op_addrs[m].size() == 0 || test_op_addrs[m][$] < 12'h020) && irq_done_rise < 0)
      @(tb_cb);
    sw_repair_request(other, row, entry);
    tb_check(entry == 0, "model does not take entry 0 of the other memory");
    wait_swrep_done(other, row, entry);
    tb_check(irq_done_rise < 0, "walk ended before the other memory's repair was served");
    check_repair_outputs(other, "after the repair beside the walk");
    end_moves(other);
  end

  // row behind the window
  row = 4;
  while ((test_op_addrs[m].size() == 0 || test_op_addrs[m][$] < 12'h040) && irq_done_rise < 0)
    @(tb_cb);
  tb_check(irq_done_rise < 0, "walk ended before it reached word 0x40");
  from = test_op_addrs[m].size();
  sw_repair_request(m, row, entry);
  tb_check(entry == 0, "model does not take entry 0");
  wait_swrep_done(m, row, entry);
  wait_done(run_budget_cycles);
  check_run(0);
  wait_cycles(20);
  end_moves(m);
  tb_check(restores_in_row(m, row, from) >= 1, "no repair window for a row behind the walk");
  check_repair_outputs(m, "after the walk");
  check_repair_words(m);
  drain_traffic(m);
  check_row_reads(m, row);
  if (other >= 0) begin
    drain_traffic(other);
    check_repair_words(other);
  end
  finish_soft_test(m);
endtask

//-------------------------------------------------------------------------------------------------
// First fails in the same cycle

task automatic test_first_fail_same_op();
  int members[2] = '{1, 10};
  string lines[$];
  int addr;
  if (NUM_MEMS < 16) begin
    tb_fail("first_fail_same_op needs the sixteen-memory build");
    return;
  end
  bring_up();
  addr = $urandom_range(mem_words(members[0]) - 1);
  foreach (members[i]) lines.push_back($sformatf("%0d sa1 0x%0h.0", members[i], addr));
  write_fault_list(scratch_path("first_fail_same_op"), lines);
  load_faults(scratch_path("first_fail_same_op"));
  for (int k = 0; k < NUM_MEMS; k++) set_mem_cfg(k, 1, 0);
  foreach (members[i]) set_mem_cfg(members[i], 1, 1);
  set_alg(ALG_ROM, 0, $urandom_range(1));
  commit_idle();
  traffic_except(group_mask(1), 0.3);
  run_prod(1);
  tb_check(run_batches.size() == 1 && expect_first_valid && expect_first_mem == members[0],
           "the plan does not put both memories in one batch with memory 1 first");
  release_mems(group_mask(1));
  stop_traffic();
endtask

//-------------------------------------------------------------------------------------------------
// Abort behind a start

task automatic test_abort_at_start();
  int m;
  bit [31:0] status;
  int outcomes[2];
  m = small_mem();
  bring_up();
  isolate(m);
  commit_idle();
  traffic_except(0, 0.3);
  outcomes = '{0, 0};
  for (int i = 0; i < 12; i++) begin
    int gap;
    gap = i % 4;
    clear_irq();
    start_prod(1, 0);
    wait_cycles(gap);
    reg_write(ra("CMD"), CMD_ABORT);
    wait_done(4000);
    select_mem(m);
    reg_read(ra("MEM_STATUS"), status);
    $display("abort %0d cycles after the start: verdict %0d, state %0d", gap, status[2:0],
             status[6:4]);
    if (status[2:0] == VERDICT_ABORTED) begin
      outcomes[1]++;
      tb_check(status[6:4] == STATE_DIRTY, "aborted memory is not dirty");
      scoreboards[m].expect_refused_reads = 1'b1;
    end else begin
      outcomes[0]++;
      tb_check(status[2:0] == VERDICT_NONE && status[6:4] == STATE_SERVICE,
               $sformatf("memory %0d after an abort at the start: verdict %0d state %0d", m,
                         status[2:0], status[6:4]));
    end
    reg_expect(ra("STATUS"), 0, STATUS_RUN_ACTIVE | STATUS_PROD_PENDING, "STATUS after the abort");
    reg_expect(ra("IRQ_STATUS"), IRQ_DONE, IRQ_DONE | IRQ_FAIL, "IRQ_STATUS after the abort");
    release_mems(1 << m);
    scoreboards[m].expect_refused_reads = 1'b0;
    wait_cycles(mem_req_stages(m) + 3);
  end
  $display("aborts at the start: %0d before the claim, %0d after it", outcomes[0], outcomes[1]);
  stop_traffic();
  check_traffic_seen(all_mems_mask());
endtask

//-------------------------------------------------------------------------------------------------
// Walk corners: aborts in the select cycle and in the slide, a passing rerun, and a software
// repair served at the last window

// The walk gives the member the aborted verdict once it has opened a window on it. An abort that
// meets the walk while it still selects leaves the member unreached, with the none verdict and no
// test operation at its macro.
task automatic abort_walk_after(int m, int gap, output bit reached);
  /*verilator no_inline_task*/
  drain_traffic(m);
  predict_soft(m);
  expect_aborted(m);
  rule_hold[m] = 1'b0;
  clear_irq();
  start_soft_walk();
  wait_cycles(gap);
  reg_write(ra("CMD"), CMD_ABORT);
  wait_done(4000);
  wait_cycles(20);
  reached = test_op_addrs[m].size() != 0;
  if (!reached) expect_verdict[m] = VERDICT_NONE;
  check_run(0);
  end_moves(m);
  check_service_state(m, $sformatf("after an abort %0d cycles behind the start", gap));
endtask

task automatic test_infield_walk_corners();
  int m;
  int last;
  int outcomes[2];
  longint last_op;
  bit reached;

  // The last memory is walked after every lower one is passed over, one per cycle, so the
  // aborts right behind the start meet the walk while it selects
  last = NUM_MEMS - 1;
  m = small_mem();
  soft_bring_up(last, "", 1'b0, 0.3, (m != last) ? m : -1);
  outcomes = '{0, 0};
  for (int gap = 0; gap < 24; gap++) begin
    abort_walk_after(last, gap, reached);
    $display("abort %0d cycles behind the start: memory %0d %s", gap, last,
             reached ? "reached" : "not reached");
    outcomes[reached]++;
  end
  $display("aborts behind the start: %0d before the first window, %0d in it", outcomes[0],
           outcomes[1]);
  tb_check(outcomes[1] > 0, "no abort behind the start reached the first window");
  if (NUM_MEMS > 1)
    tb_check(outcomes[0] > 0, "every abort behind the start came after the select");

  // From the last operation of the first pass, one abort per cycle offset up to past the slide
  if (m != last) begin
    isolate(m);
    set_infield_group(1);
    start_rule_traffic(m, 0.3);
  end
  for (int offset = 0; offset < 24; offset++) begin
    drain_traffic(m);
    predict_soft(m);
    expect_aborted(m);
    rule_hold[m] = 1'b0;
    clear_irq();
    start_soft_walk();
    wait_ops(m, first_window_ops(m));
    last_op = infield_test_cycles[m][first_window_ops(m) - 1];
    while (cycle_now() < last_op + offset) @(tb_cb);
    reg_write(ra("CMD"), CMD_ABORT);
    wait_done(4000);
    $display("abort %0d cycles after the first pass: %0d test operations, done %0d cycles later",
             apb.last_cycle - last_op, test_op_addrs[m].size(), irq_done_rise - apb.last_cycle);
    check_run(0);
    wait_cycles(20);
    end_moves(m);
    check_service_state(m, $sformatf("after an abort %0d cycles after the first pass", offset));
  end

  // one stuck cell with soft repair on: the row takes entry 0 and the rerun passes
  begin
    int addrs[$];
    addrs.push_back(((mem_words(m) >> mem_col_bits(m)) / 4) << mem_col_bits(m) | 1);
    load_stuck_cells(m, addrs, "walk_corners");
  end
  set_soft_repair(1'b1);
  commit_idle();
  run_soft(m);
  tb_check(expect_verdict[m] == VERDICT_FAIL && expect_soft[m] == MEMST_SOFT_REPAIRED &&
           olm_soft_count(m) == 1 && expect_reruns[m] == 1,
           $sformatf("model predicts verdict %0d, soft bits 0x%0h, %0d spares and %0d reruns",
                     expect_verdict[m], expect_soft[m], olm_soft_count(m), expect_reruns[m]));
  expect_ops(m, window_program_ops(ALG_ROM), "walk with one soft repair");
  set_soft_repair(1'b0);
  commit_idle();

  // A request for a row far behind, written while the last window runs, is served at the last
  // boundary: the walk closes, runs the repair window and ends without a reopen
  begin
    int row;
    int entry;
    int from;
    row = 2;
    drain_traffic(m);
    predict_soft(m);
    clear_irq();
    start_soft_walk();
    rule_hold[m] = 1'b0;
    while ((test_op_addrs[m].size() == 0 || test_op_addrs[m][$] < mem_words(m) - WINDOW_SLIDE) &&
           irq_done_rise < 0)
      @(tb_cb);
    tb_check(irq_done_rise < 0, "walk ended before its last window");
    from = test_op_addrs[m].size();
    sw_repair_request(m, row, entry);
    tb_check(entry == 1, "model does not take entry 1");
    wait_swrep_done(m, row, entry);
    wait_done(run_budget_cycles);
    check_run(0);
    wait_cycles(20);
    end_moves(m);
    tb_check(restores_in_row(m, row, from) >= 1, "no repair window at the last window");
    expect_ops(m, 2 << mem_col_bits(m), "walk with a repair window at its last boundary");
    check_repair_outputs(m, "after the repair window at the last boundary");
    check_repair_words(m);
    drain_traffic(m);
    check_row_reads(m, row);
    rule_hold[m] = 1'b0;

    // both entries in use: refused with the repair interrupt
    clear_irq();
    sw_repair_free(m, row + 1, entry);
    tb_check(entry == -1, $sformatf("model takes entry %0d with both in use", entry));
    check_repair_outputs(m, "after a request with no free entry");
  end
  finish_soft_test(m);
endtask

//-------------------------------------------------------------------------------------------------
// Pops against a full fail FIFO

// The first logged fails after reset come from two retention cells in neighbouring words, so the
// first entry heads the FIFO with a second one behind it and both carry the retention mark. Then
// the last 48 words fail their only read, so the FIFO fills and every pop lets one more read
// issue. One run per gap from 0 to 12 cycles between pops moves the pop across the push that the
// freed entry takes, and each log must still be the model's.
task automatic test_fifo_pop_gaps();
  int m;
  int n;
  string lines[$];
  m = small_mem();
  n = mem_words(m);
  bring_up();
  isolate(m);
  traffic_except(1 << m, 0.3);
  check_retention_marks = 1'b1;

  // retention entries first
  lines.push_back($sformatf("%0d ret 0x%0h.0 1 2000", m, n / 2));
  lines.push_back($sformatf("%0d ret 0x%0h.0 1 2000", m, n / 2 + 1));
  write_fault_list(scratch_path("fifo_retention"), lines);
  load_faults(scratch_path("fifo_retention"));
  load_program(0, '{uc_word(UC_ORDER_UP, '{OP_W0}, 1'b1)});
  set_alg(ALG_RAM0);
  set_ret_delay(3000);
  commit_idle();
  run_prod(1, CMD_RETENTION | CMD_LOG, 4);
  foreach (expect_log[i]) $display("model log %0d: %s", i, log_text(expect_log[i]));
  tb_check(expect_log.size() == 2 && expect_log[0].retention && expect_log[1].retention,
           $sformatf("model logs %0d fails, two retention fails planned", expect_log.size()));
  release_mems(1 << m);
  clear_faults();

  load_program(0, '{uc_word(UC_ORDER_UP, '{OP_R0}, 1'b1)});
  commit_idle();
  for (int gap = 0; gap <= 12; gap++) begin
    preload_pattern(m, 0, 1'b0);
    for (int addr = n - 48; addr < n; addr++)
      preload_word(m, addr, random_word(mem_width(m)) |
                            (64'd1 << $urandom_range(mem_width(m) - 1)));
    predict_prod(1, CMD_LOG);
    tb_check(expect_log.size() == 48, $sformatf("model logs %0d fails, 48 planned",
                                                expect_log.size()));
    popped_log.delete();
    clear_irq();
    start_prod(1, CMD_LOG);
    pop_entries_only(gap, run_budget_cycles + 40 * expect_log.size());
    $display("pop gap %0d: %0d entries in %0d cycles", gap, popped_log.size(),
             irq_done_rise - last_cmd_cycle);
    check_run(0);
    check_log_entries();
    release_mems(1 << m);
  end
  stop_traffic();
  check_traffic_seen(all_mems_mask() & ~(1 << m));
endtask

// Pops by FIFO_POP reads alone, which take three cycles each, so that a pop can come within the
// latency of the read it lets issue. The masks are not read, so check_log_entries leaves them out.
task automatic pop_entries_only(int gap, longint budget);
  /*verilator no_inline_task*/
  bit [31:0] entry;
  bit done_seen;
  longint deadline;
  deadline = cycle_now() + budget;
  do begin
    done_seen = irq_done_rise >= 0;
    reg_read(ra("FIFO_POP"), entry);
    if (entry[31]) begin
      tb_log_t popped;
      popped = '{default: 0};
      popped.addr = entry[12:0];
      popped.element = entry[16:13];
      popped.step = entry[18:17];
      popped.retention = entry[19];
      popped.mem = entry[23:20];
      popped_log.push_back(popped);
    end else if (entry != 0) begin
      tb_fail($sformatf("empty FIFO_POP read 0x%08h", entry));
    end
    wait_cycles(gap);
    if (cycle_now() > deadline) begin
      tb_fail($sformatf("no done interrupt within %0d cycles", budget));
      return;
    end
  end while (!done_seen || entry[31]);
endtask

function automatic void check_log_entries();
  /*verilator no_inline_task*/
  if (popped_log.size() != expect_log.size())
    tb_fail($sformatf("fail log has %0d entries, model %0d", popped_log.size(),
                      expect_log.size()));
  foreach (expect_log[i]) begin
    if (i >= popped_log.size()) break;
    if (popped_log[i].mem != expect_log[i].mem || popped_log[i].addr != expect_log[i].addr ||
        popped_log[i].element != expect_log[i].element ||
        popped_log[i].step != expect_log[i].step ||
        popped_log[i].retention != expect_log[i].retention)
      tb_fail($sformatf("fail log entry %0d: %s, model %s", i, log_text(popped_log[i]),
                        log_text(expect_log[i])));
  end
endfunction

//-------------------------------------------------------------------------------------------------
function automatic bit is_cov_test(string name);
  /*verilator no_inline_task*/
  return name inside {"tap_state_walk", "tap_overrun_reset", "infield_walk_aborts",
                       "infield_walk_interrupts", "retention_pause_cuts", "cmd_refusals",
                       "budget_fit_cases", "apb_register_sweep", "infield_soft_small",
                       "bira_small_cuts", "reset_sequences", "commit_burst_boundaries",
                       "infield_sw_repair_small",
                       "first_fail_same_op", "abort_at_start", "infield_walk_corners",
                       "fifo_pop_gaps"};
endfunction

task automatic run_cov_test(string name);
  case (name)
    "tap_state_walk": test_tap_state_walk();
    "tap_overrun_reset": test_tap_overrun_reset();
    "infield_walk_aborts": test_infield_walk_cuts(0);
    "infield_walk_interrupts": test_infield_walk_cuts(1);
    "retention_pause_cuts": test_retention_pause_cuts();
    "cmd_refusals": test_cmd_refusals();
    "budget_fit_cases": test_budget_fit_cases();
    "apb_register_sweep": test_apb_register_sweep();
    "infield_soft_small": test_infield_soft_small();
    "bira_small_cuts": test_bira_small_cuts();
    "reset_sequences": test_reset_sequences();
    "commit_burst_boundaries": test_commit_burst_boundaries();
    "infield_sw_repair_small": test_infield_sw_repair_small();
    "first_fail_same_op": test_first_fail_same_op();
    "abort_at_start": test_abort_at_start();
    "infield_walk_corners": test_infield_walk_corners();
    "fifo_pop_gaps": test_fifo_pop_gaps();
    default: tb_fail($sformatf("no test named %s", name));
  endcase
  $display("%s ended at cycle %0d", name, cycle_now());
endtask
