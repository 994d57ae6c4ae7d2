// Free-row software repairs that meet enabled entries, included in tb

// The memory left dirty by a production run
function automatic int swrep_dirty_mem();
  /*verilator no_inline_task*/
  return (NUM_MEMS > 1) ? 5 : 0;
endfunction

function automatic int rows_of(int m);
  /*verilator no_inline_task*/
  return mem_words(m) >> mem_col_bits(m);
endfunction

// A row that neither row entry of the register names
function automatic int unnamed_row(int m, int avoid = -1);
  /*verilator no_inline_task*/
  int row;
  do row = $urandom_range(rows_of(m) - 1);
  while ((repair[m].row0_en && row == repair[m].row0) ||
         (repair[m].row1_en && row == repair[m].row1) || row == avoid);
  return row;
endfunction

function automatic bit repair_outputs_differ(int m);
  /*verilator no_inline_task*/
  tb_repair_t rep;
  rep = repair[m];
  return func_vifs[m].cb.rep_row_en[0] != rep.row0_en ||
         func_vifs[m].cb.rep_row_en[1] != rep.row1_en ||
         (rep.row0_en && func_vifs[m].cb.rep_row0 != rep.row0) ||
         (rep.row1_en && func_vifs[m].cb.rep_row1 != rep.row1) ||
         func_vifs[m].cb.rep_io_en != rep.io_en || (rep.io_en && func_vifs[m].cb.rep_io != rep.io);
endfunction

// The macro's repair inputs must hold the register in every cycle until the request has ended.
// A run in progress is waited for first, since a request for its memory waits for the batch.
task automatic settle_holding_repair(int m, string what, longint run_budget = 0);
  /*verilator no_inline_task*/
  bit settled;
  longint first_change;
  settled = 1'b0;
  first_change = -1;
  fork
    begin
      if (run_budget > 0) wait_done(run_budget);
      wait_swrep_settled();
      settled = 1'b1;
    end
    begin
      while (!settled) begin
        @(tb_cb);
        if (first_change < 0 && repair_outputs_differ(m)) first_change = cycle_now();
      end
    end
  join
  tb_check(first_change < 0,
           $sformatf("%s: memory %0d repair outputs left %s in cycle %0d", what, m,
                     repair_text(repair[m]), first_change));
  check_repair_outputs(m, what);
endtask

task automatic wait_in_batch(int m);
  /*verilator no_inline_task*/
  bit [31:0] status;
  int polls;
  select_mem(m);
  polls = 0;
  do begin
    reg_read(ra("MEM_STATUS"), status);
    polls++;
  end while (status[6:4] != STATE_CLAIMED && status[6:4] != STATE_OFFLINE && polls < 500);
  tb_check(polls < 500, $sformatf("memory %0d never claimed by its batch", m));
endtask

task automatic expect_in_batch(int m, string what);
  /*verilator no_inline_task*/
  bit [31:0] status;
  select_mem(m);
  reg_read(ra("MEM_STATUS"), status);
  tb_check(status[6:4] == STATE_CLAIMED || status[6:4] == STATE_OFFLINE,
           $sformatf("%s: memory %0d in state %0d, its batch has ended", what, m, status[6:4]));
endtask

// A free-row request that must be refused with the register left alone. The repair interrupt
// follows the specification's rule: it is raised exactly when no entry is free.
task automatic refused_free_row(int m, int row, string what);
  /*verilator no_inline_task*/
  bit no_free;
  string text;
  no_free = repair[m].row0_en && repair[m].row1_en;
  text = $sformatf("%s: free-row request for row 0x%0h with %s", what, row, repair_text(repair[m]));
  tb_check(olm_sw_repair_free(m, row) < 0, {text, ": model takes a spare"});
  clear_irq();
  sw_repair(m, SWREP_ROW_ANY, 1'b1, row);
  settle_holding_repair(m, text);
  expect_swrep_status(SWREP_REFUSED, text);
  check_repair_words(m);
  expect_repair_irq(no_free, text);
endtask

// The same request written while the memory's batch runs, ended once the batch is over
task automatic refused_free_row_in_batch(int m, int row, string what);
  /*verilator no_inline_task*/
  bit no_free;
  string text;
  no_free = repair[m].row0_en && repair[m].row1_en;
  text = $sformatf("%s: free-row request for row 0x%0h with %s", what, row, repair_text(repair[m]));
  tb_check(olm_sw_repair_free(m, row) < 0, {text, ": model takes a spare"});
  predict_prod(1, 0);
  clear_irq();
  start_prod(1, 0);
  wait_in_batch(m);
  sw_repair(m, SWREP_ROW_ANY, 1'b1, row);
  expect_in_batch(m, text);
  settle_holding_repair(m, text, run_budget_cycles);
  if (irq_done_rise >= 0) scoreboards[m].expect_refused_reads = 1'b1;
  check_run(0);
  expect_swrep_status(SWREP_REFUSED, text);
  check_repair_words(m);
  expect_repair_irq(no_free, text);
endtask

// Memory m alone in group 1 and dirty after a production run
task automatic make_dirty(int m);
  /*verilator no_inline_task*/
  traffic_except(1 << m, 0.3);
  isolate(m);
  commit_idle();
  run_prod(1);
  tb_check(expect_state[m] == STATE_DIRTY, $sformatf("memory %0d not dirty after its run", m));
endtask

// Row entry 1 of a claimed or dirty memory written off, so the next step starts from a known
// register whatever the last one left
task automatic clear_row_entry1(int m, string what);
  /*verilator no_inline_task*/
  sw_repair(m, SWREP_ROW1, 1'b0, 0);
  wait_swrep_settled();
  expect_swrep_status(SWREP_DONE, {what, ": row entry 1 written off"});
  repair[m].row1_en = 1'b0;
  repair[m].row1 = 0;
  model_repair(m);
  check_repair_outputs(m, {what, ", row entry 1 written off"});
endtask

task automatic finish_swrepair_test(int m);
  /*verilator no_inline_task*/
  release_mems(1 << m);
  traffic_except(0, 0.3);
  wait_cycles(400);
  stop_traffic();
  check_traffic_seen(all_mems_mask());
endtask

//-------------------------------------------------------------------------------------------------
// Tests

// A free-row request for a row already in a spare is refused in every memory state, and the
// other spare stays free
task automatic test_sw_repair_free_row_named();
  int m;
  int svc;
  int row;
  int other;
  int entry;
  m = swrep_dirty_mem();
  svc = small_mem();
  bring_up();
  traffic_except(0, 0.3);
  wait_cycles(200);

  // in service: target 0 refused at the write, target 3 through a repair window, then again
  row = unnamed_row(svc);
  refused_repair(svc, SWREP_ROW0, 1'b1, row);
  check_repair_words(svc);
  entry = olm_sw_repair_free(svc, row);
  tb_check(entry == 0, $sformatf("model takes entry %0d of a fresh register", entry));
  sw_repair(svc, SWREP_ROW_ANY, 1'b1, row);
  wait_swrep_settled();
  expect_swrep_status(SWREP_DONE, $sformatf("in service: free-row request for row 0x%0h", row));
  load_model_repair(svc);
  check_repair_outputs(svc, "in service, after the repair window");
  check_repair_words(svc);
  refused_free_row(svc, row, "in service");

  // dirty: target 0 with the enable, then target 3 for the same row
  make_dirty(m);
  row = unnamed_row(m);
  sw_repair(m, SWREP_ROW0, 1'b1, row);
  wait_swrep_settled();
  expect_swrep_status(SWREP_DONE, $sformatf("dirty: row entry 0 on row 0x%0h", row));
  repair[m].row0_en = 1'b1;
  repair[m].row0 = row;
  model_repair(m);
  forget_repaired(m);
  check_repair_outputs(m, "dirty, after the row entry 0 write");
  check_repair_words(m);
  refused_free_row(m, row, "dirty");

  // claimed: the same request written while the memory's batch runs
  clear_row_entry1(m, "dirty");
  refused_free_row_in_batch(m, row, "claimed");

  // spare row 1 is still free, and a new row takes it
  clear_row_entry1(m, "dirty");
  other = unnamed_row(m);
  sw_repair(m, SWREP_ROW_ANY, 1'b1, other);
  wait_swrep_settled();
  expect_swrep_status(SWREP_DONE, $sformatf("dirty: free-row request for row 0x%0h", other));
  repair[m].row1_en = 1'b1;
  repair[m].row1 = other;
  model_repair(m);
  forget_repaired(m);
  check_repair_outputs(m, "dirty, after a free-row request for a new row");
  check_repair_words(m);
  finish_swrepair_test(m);
endtask

// With both row entries enabled every free-row request is refused and raises the repair
// interrupt, for a row that an entry names and for any other row
task automatic test_sw_repair_no_free_irq();
  int m;
  int svc;
  m = swrep_dirty_mem();
  svc = small_mem();
  for (int k = 0; k < NUM_MEMS; k++) begin
    tb_repair_t rep;
    rep = random_repair(k, 1'b1, 1'($urandom_range(1)));
    rep.row1_en = 1'b1;
    set_fuse_record(k, rep);
  end
  bring_up();
  for (int k = 0; k < NUM_MEMS; k++) check_repair_outputs(k, "after power-up");
  check_repair_words(svc);
  check_repair_words(m);
  traffic_except(0, 0.3);
  wait_cycles(200);

  // in service
  refused_free_row(svc, repair[svc].row0, "in service");
  refused_free_row(svc, repair[svc].row1, "in service");
  refused_free_row(svc, unnamed_row(svc), "in service");

  // dirty
  make_dirty(m);
  refused_free_row(m, repair[m].row0, "dirty");
  refused_free_row(m, repair[m].row1, "dirty");
  refused_free_row(m, unnamed_row(m), "dirty");

  // claimed
  refused_free_row_in_batch(m, repair[m].row0, "claimed");
  refused_free_row_in_batch(m, unnamed_row(m), "claimed");
  finish_swrepair_test(m);
endtask

function automatic bit is_swrepair_test(string name);
  /*verilator no_inline_task*/
  case (name)
    "sw_repair_free_row_named", "sw_repair_no_free_irq": return 1'b1;
    default: return 1'b0;
  endcase
endfunction

task automatic run_swrepair_test(string name);
  case (name)
    "sw_repair_free_row_named": test_sw_repair_free_row_named();
    "sw_repair_no_free_irq": test_sw_repair_no_free_irq();
    default: tb_fail($sformatf("no test named %s", name));
  endcase
endtask
