// Repair words of every memory around software repairs

task automatic check_every_repair(string what);
  for (int k = 0; k < NUM_MEMS; k++) begin
    check_repair_outputs(k, what);
    check_repair_words(k);
  end
endtask

task automatic sw_repair_entry(int m, int target, bit enable, int value);
  sw_repair(m, target, enable, value);
  wait_swrep_settled();
  expect_swrep_status(SWREP_DONE, $sformatf("memory %0d: software repair of target %0d", m,
                                            target));
  case (target)
    SWREP_ROW0: begin
      repair[m].row0_en = enable;
      repair[m].row0 = value;
    end
    SWREP_ROW1: begin
      repair[m].row1_en = enable;
      repair[m].row1 = value;
    end
    default: begin
      repair[m].io_en = enable;
      repair[m].io = value;
    end
  endcase
  forget_repaired(m);
endtask

// Entry from the model, -1 or -2 for a refused request
task automatic sw_repair_row_any(int m, int row, int entry);
  sw_repair(m, SWREP_ROW_ANY, 1'b1, row);
  wait_swrep_done(m, row, entry);
  if (entry == 0) begin
    repair[m].row0_en = 1'b1;
    repair[m].row0 = row;
  end else if (entry == 1) begin
    repair[m].row1_en = 1'b1;
    repair[m].row1 = row;
  end
  forget_repaired(m);
endtask

task automatic test_repair_words_sw_repair();
  int dirty;
  int served;
  int rows_in_mem;
  int row;
  int entry;

  // fuse repairs on every memory, entry 1 free on the one served in service
  dirty = 0;
  served = small_mem();
  for (int m = 0; m < NUM_MEMS; m++) begin
    tb_repair_t rep;
    rep = random_repair(m, 1'b1, 1'b1);
    if (m == served) rep.row1_en = 1'b0;
    set_fuse_record(m, rep);
  end
  bring_up();
  check_boot_state();

  // offline repairs of a dirty memory, one entry at a time
  isolate(dirty);
  commit_idle();
  traffic_except(1 << dirty, 0.3);
  run_prod(1);
  rows_in_mem = mem_words(dirty) >> mem_col_bits(dirty);
  for (int round = 0; round < 6; round++) begin
    int target;
    int value;
    target = $urandom_range(SWREP_IO, SWREP_ROW0);
    value = (target == SWREP_IO) ? $urandom_range(mem_width(dirty) - 1) :
        $urandom_range(rows_in_mem - 1);
    sw_repair_entry(dirty, target, 1'b1, value);
    check_every_repair($sformatf("offline software repair %0d", round));
  end
  sw_repair_entry(dirty, SWREP_ROW0, 1'b0, repair[dirty].row0);
  sw_repair_entry(dirty, SWREP_IO, 1'b0, repair[dirty].io);
  check_every_repair("entries cleared");
  release_mems(1 << dirty);

  // a free row taken in service
  stop_traffic();
  row = $urandom_range((mem_words(served) >> mem_col_bits(served)) - 1);
  while ((repair[served].row0_en && row == repair[served].row0) ||
         (repair[served].row1_en && row == repair[served].row1))
    row = (row + 1) % (mem_words(served) >> mem_col_bits(served));
  model_repair(served);
  entry = olm_sw_repair_free(served, row);
  tb_check(entry >= 0, $sformatf("model finds no free entry for row 0x%0h", row));
  sw_repair_row_any(served, row, entry);
  check_every_repair("free row in service");

  // a free-row request after rst_ni, decided from the refilled image
  pulse_rst($urandom_range(2, 10));
  reg_write(ra("IRQ_ENABLE"), IRQ_DONE | IRQ_FAIL | IRQ_REPAIR);
  row = $urandom_range((mem_words(served) >> mem_col_bits(served)) - 1);
  while ((repair[served].row0_en && row == repair[served].row0) ||
         (repair[served].row1_en && row == repair[served].row1))
    row = (row + 1) % (mem_words(served) >> mem_col_bits(served));
  model_repair(served);
  entry = olm_sw_repair_free(served, row);
  sw_repair_row_any(served, row, entry);
  check_every_repair("after rst_ni");
endtask
