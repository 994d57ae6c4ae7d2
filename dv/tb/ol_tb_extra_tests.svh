// Register and commit corner cases, included in tb

localparam bit [31:0] MEMST_BIRA_BITS = MEMST_BIRA_DONE | MEMST_BIRA_REPAIRABLE |
                                        MEMST_BIRA_OVERFLOW;

// Macro accesses of one memory, counted at its port
bit macro_count_on;
longint macro_count;
longint macro_last_access;
int macro_count_mem;

// The counted memory is a module variable, because Verilator evaluates the event control of the
// forked loop before the fork has copied a task argument, and stops on a null pointer.
task automatic count_macro_accesses(int m);
  macro_count = 0;
  macro_last_access = -1;
  macro_count_mem = m;
  macro_count_on = 1'b1;
  fork
    while (macro_count_on) begin
      @(func_vifs[macro_count_mem].mon);
      if (func_vifs[macro_count_mem].mon.men === 1'b1) begin
        macro_count++;
        macro_last_access = cycle_now();
      end
    end
  join_none
endtask

task automatic check_bira_bits(int mask, bit [31:0] expected, string what);
  /*verilator no_inline_task*/
  bit [31:0] status;
  for (int m = 0; m < NUM_MEMS; m++) begin
    if (!((mask >> m) & 1)) continue;
    select_mem(m);
    reg_read(ra("MEM_STATUS"), status);
    if ((status & MEMST_BIRA_BITS) != expected)
      tb_fail($sformatf("memory %0d: MEM_STATUS BIRA bits %b %s, expected %b", m, status[13:11],
                        what, expected[13:11]));
  end
endtask

//-------------------------------------------------------------------------------------------------
// BIRA bits of MEM_STATUS
task automatic test_bira_status_clear();
  int n;
  n = mem_words(0);
  bring_up();
  check_bira_bits(all_mems_mask(), 0, "after power-up");

  // no BIRA
  isolate(0);
  commit_idle();
  traffic_except(1, 0.3);
  run_prod(1);
  check_bira_bits(all_mems_mask(), 0, "after a run without BIRA");
  release_mems(1);

  // BIRA run aborted in the March
  predict_prod(1, CMD_BIRA);
  expect_verdict[0] = VERDICT_ABORTED;
  expect_result[0] = '{default: 0};
  clear_irq();
  start_prod(1, CMD_BIRA);
  wait_cycles($urandom_range(200, 8 * n));
  reg_expect(ra("STATUS"), STATUS_RUN_ACTIVE, STATUS_RUN_ACTIVE, "run active at the abort");
  reg_write(ra("CMD"), CMD_ABORT);
  wait_done(4000);
  check_run(CMD_BIRA);
  check_bira_bits(all_mems_mask(), 0, "after an aborted BIRA run");
  release_mems(1);

  // A full BIRA run sets the bits, so the reset below has something to clear. No fault is
  // loaded, and a memory without fails is repairable with an empty assignment.
  run_prod(1, CMD_BIRA);
  check_bira_bits(1, MEMST_BIRA_DONE | MEMST_BIRA_REPAIRABLE, "after a clean BIRA run");
  check_bira_bits(all_mems_mask() & ~1, 0, "outside the BIRA group");

  // controller reset alone
  pulse_rst($urandom_range(1, 20));
  wait_cycles(RESYNC_CYCLES + 20);
  check_bira_bits(all_mems_mask(), 0, "after rst_ni");
  stop_traffic();
endtask

//-------------------------------------------------------------------------------------------------
// Power commit inside the last element
task automatic test_commit_last_element();
  int n;
  int budget;
  bit [31:0] status;
  int polls;
  n = mem_words(0);
  bring_up();
  isolate(0);
  commit_idle();
  traffic_except(1, 0.3);

  predict_prod(1, 0);
  clear_irq();
  count_macro_accesses(0);
  start_prod(1, 0);
  while (macro_count < 9 * n + n / 2 && irq_done_rise < 0) @(tb_cb);
  tb_check(irq_done_rise < 0, "run ended before its last element");

  // any budget from 1 up still holds weight 1, and 255 would match the active copy
  budget = $urandom_range(1, 254);
  set_budget(budget);
  reg_write(ra("CMD"), CMD_COMMIT);
  reg_read(ra("STATUS"), status);
  tb_check(status & STATUS_RUN_ACTIVE, "run not active at the commit");
  tb_check((status & STATUS_POWER_PENDING) != 0, "power group not pending after the commit");

  wait_done(run_budget_cycles);
  scoreboards[0].expect_refused_reads = 1'b1;
  wait_cycles(200);
  macro_count_on = 1'b0;
  $display("memory 0: %0d test operations, last at cycle %0d, done at cycle %0d", macro_count,
           macro_last_access, irq_done_rise);
  tb_check(macro_count == 10 * n,
           $sformatf("memory 0 saw %0d test operations, March C- has %0d", macro_count, 10 * n));
  tb_check(macro_last_access < irq_done_rise,
           $sformatf("test operation at cycle %0d, done interrupt at %0d", macro_last_access,
                     irq_done_rise));
  check_run(0);

  polls = 0;
  do begin
    reg_read(ra("STATUS"), status);
    polls++;
  end while ((status & (STATUS_RUN_ACTIVE | STATUS_POWER_PENDING)) && polls < 100);
  tb_check(!(status & STATUS_POWER_PENDING), "power group still pending with the block idle");
  active_cfg = shadow_cfg;
  reg_expect(ra("BUDGET"), budget, 32'hFF, "BUDGET after the run");
  stop_traffic();
endtask

//-------------------------------------------------------------------------------------------------
// Byte strobes on MISR_EXP_LO and MISR_EXP_HI
function automatic bit [31:0] strobe_merge(bit [31:0] old_value, bit [31:0] data,
                                           bit [3:0] strb);
  /*verilator no_inline_task*/
  bit [31:0] merged;
  merged = old_value;
  for (int lane = 0; lane < 4; lane++)
    if (strb[lane]) merged[8*lane +: 8] = data[8*lane +: 8];
  return merged;
endfunction

task automatic check_misr_exp_strobes(int m, string name);
  /*verilator no_inline_task*/
  int unsigned addr;
  bit [31:0] value;
  bit [3:0] strb;
  bit [31:0] data;
  addr = ra(name);
  select_mem(m);
  reg_expect(addr, 0, 32'hFFFF_FFFF, $sformatf("%s of memory %0d at reset", name, m));

  reg_write(addr, 32'h1122_3344, 1'b0, 4'hF);
  reg_expect(addr, 32'h1122_3344, 32'hFFFF_FFFF, $sformatf("%s, all lanes", name));
  reg_write(addr, 32'hAABB_CCDD, 1'b0, 4'b0101);
  reg_expect(addr, 32'h11BB_33DD, 32'hFFFF_FFFF, $sformatf("%s, lanes 0 and 2", name));
  reg_write(addr, $urandom, 1'b0, 4'b0000);
  reg_expect(addr, 32'h11BB_33DD, 32'hFFFF_FFFF, $sformatf("%s, no lane", name));

  value = 32'h11BB_33DD;
  repeat (6) begin
    data = $urandom;
    strb = 4'($urandom);
    reg_write(addr, data, 1'b0, strb);
    value = strobe_merge(value, data, strb);
    reg_expect(addr, value, 32'hFFFF_FFFF,
               $sformatf("%s after 0x%08h with strobes %b", name, data, strb));
  end

  if (NUM_MEMS > 1) begin
    int other;
    other = (m + $urandom_range(1, NUM_MEMS - 1)) % NUM_MEMS;
    select_mem(other);
    reg_expect(addr, 0, 32'hFFFF_FFFF, $sformatf("%s of memory %0d, never written", name, other));
    select_mem(m);
    reg_expect(addr, value, 32'hFFFF_FFFF, $sformatf("%s of memory %0d, read again", name, m));
  end
endtask

task automatic test_misr_exp_strobes();
  int m;
  m = $urandom_range(NUM_MEMS - 1);
  bring_up();
  $display("MISR_EXP strobes on memory %0d", m);
  check_misr_exp_strobes(m, "MISR_EXP_LO");
  check_misr_exp_strobes(m, "MISR_EXP_HI");
endtask

//-------------------------------------------------------------------------------------------------
function automatic bit is_extra_test(string name);
  /*verilator no_inline_task*/
  return name inside {"bira_status_clear", "commit_last_element", "misr_exp_strobes"};
endfunction

task automatic run_extra_test(string name);
  case (name)
    "bira_status_clear": test_bira_status_clear();
    "commit_last_element": test_commit_last_element();
    "misr_exp_strobes": test_misr_exp_strobes();
    default: tb_fail($sformatf("no test named %s", name));
  endcase
endtask
