// Tests of the chain of four ol_mbist instances and one ol_lbist, included in tb_chain

//-------------------------------------------------------------------------------------------------
// Chain length and IDCODE after power-up and after trst_ni
task automatic test_chain_idcode();
  chain_power_up();
  check_idcodes("after power-up");
  check_lengths("after power-up");
  host.reset_all();
  check_idcodes("after the TMS reset");

  // every trst_ni together, then each alone with the others left in BYPASS
  for (int n = 0; n < TAPS; n++) set_trst_of(n, 1'b0);
  #($urandom_range(1, 3) * TCK_PERIOD_MIN);
  for (int n = 0; n < TAPS; n++) set_trst_of(n, 1'b1);
  host.leave_all_reset();
  check_idcodes("after trst_ni");
  check_lengths("after trst_ni");

  for (int n = 0; n < TAPS; n++) begin
    bit data[$];
    bit out[$];
    int offset;
    set_trst_of(n, 1'b0);
    #($urandom_range(1, 3) * TCK_PERIOD_MIN);
    set_trst_of(n, 1'b1);
    host.leave_reset();

    // the reset TAP shows its IDCODE, the other four stay in BYPASS
    for (int b = 0; b < 32 + TAPS - 1; b++) data.push_back(1'b0);
    host.scan(1'b0, data, out);
    offset = 0;
    for (int k = TAPS - 1; k >= 0; k--) begin
      if (k == n) begin
        bit [31:0] idcode;
        for (int b = 0; b < 32; b++) idcode[b] = out[offset + b];
        if (idcode !== idcode_of(n))
          tb_fail($sformatf("IDCODE of %s is 0x%08h after its own trst_ni", tap_name(n),
                            idcode));
        offset += 32;
      end else begin
        if (out[offset] !== 1'b0)
          tb_fail($sformatf("%s left BYPASS when %s saw trst_ni", tap_name(k), tap_name(n)));
        offset++;
      end
    end
    host.reset_all();
    check_lengths($sformatf("after trst_ni of %s", tap_name(n)));
  end
  host.reset_all();
  check_idcodes("at the end");
  tb_check(host.bad_tdo_en == 0, "tdo_en_o low during a shift");
endtask

//-------------------------------------------------------------------------------------------------
// Refused accesses to ol_lbist through the TAP, which change nothing
task automatic lbist_refused_access();
  bit [31:0] data;
  case ($urandom_range(4))
    0: lbist_write(lbist.REG_ID, $urandom, 1'b1);
    1: lbist_write(lbist.REG_STATUS, $urandom, 1'b1);
    2: lbist_write(lbist.reg_actual($urandom_range(15)), $urandom, 1'b1);
    3: lbist_read(12'h028 + 12'(4 * $urandom_range(1)), data, 1'b1);
    default: begin
      // EXT.ENABLE needs test_mode_i, which is low on this chain
      lbist_write(lbist.REG_EXT, lbist.EXT_ENABLE, 1'b1);
      lbist_expect(lbist.REG_EXT, 32'h0, "after a refused EXT write");
    end
  endcase
endtask

// One write and read-back of a read-write register of ol_lbist, then polls
task automatic lbist_plain_access(int step);
  int index;
  bit [31:0] value;
  index = $urandom_range(lbist.NUM_PLAIN - 1);
  value = $urandom;
  lbist_write(lbist.plain_addr(index), value);
  lbist_expect(lbist.plain_addr(index), value & lbist.plain_mask(index),
               $sformatf("access %0d", step));
  repeat ($urandom_range(0, 2)) begin
    jtag_result_t result;
    chain_poll(LBIST_TAP, result);
    if (result.rdata != (value & lbist.plain_mask(index)))
      tb_fail("ol_lbist: a poll changed the data");
  end
  lbist.plain[index] = value;
  if ($urandom_range(2) == 0) lbist_refused_access();
endtask

//-------------------------------------------------------------------------------------------------
// Register accesses to each TAP with the other four in BYPASS
task automatic test_chain_access();
  chain_power_up();
  fork
    node0.write_plain();
    node1.write_plain();
    node2.write_plain();
    node3.write_plain();
    lbist.write_plain();
  join
  all_traffic(0.3);

  // ID registers
  for (int n = 0; n < NODES; n++) begin
    bit [31:0] data;
    chain_read(n, node0.ra("ID"), data);
    tb_check(data == ID_VALUE, $sformatf("instance %0d: ID 0x%08h through the TAP", n, data));
  end
  lbist_expect(lbist.REG_ID, lbist.ID_VALUE, "ID");

  for (int i = 0; i < 40; i++) begin
    int node;
    int index;
    bit [31:0] value;
    bit [31:0] data;
    bit [31:0] mask;
    int unsigned addr;
    node = $urandom_range(TAPS - 1);
    if (node == LBIST_TAP) begin
      lbist_plain_access(i);
      if (i % 8 == 7) check_all_plain($sformatf("after access %0d", i));
      continue;
    end
    index = $urandom_range(node0.NUM_PLAIN - 1);
    addr = node0.plain_addr(index);
    mask = node0.plain_mask(index);
    value = node0.plain_value(index);
    chain_write(node, addr, value);
    chain_read(node, addr, data);
    if ((data ^ value) & mask)
      tb_fail($sformatf("instance %0d: TAP read back 0x%08h from 0x%03h, wrote 0x%08h", node,
                        data, addr, value));
    repeat ($urandom_range(0, 2)) begin
      jtag_result_t result;
      chain_poll(node, result);
      if (result.rdata != data) tb_fail($sformatf("instance %0d: a poll changed the data", node));
    end
    `ON_NODE(node, plain[index] = value)
    if ($urandom_range(3) == 0) chain_write(node, node0.ra("STATUS"), $urandom, 1'b1);
    if ($urandom_range(3) == 0) chain_read(node, 12'h050, data, 1'b1);
    if (i % 8 == 7) check_all_plain($sformatf("after access %0d", i));
  end
  check_all_plain("after the accesses");
  for (int i = 0; i < lbist.NUM_PLAIN; i++)
    lbist_expect(lbist.plain_addr(i), lbist.plain[i] & lbist.plain_mask(i), "after the accesses");

  // Fail FIFOs on every instance, popped in random order through the chain
  node0.fill_fifo();
  node1.fill_fifo();
  node2.fill_fifo();
  node3.fill_fifo();
  forever begin
    int left[$];
    for (int n = 0; n < NODES; n++) if (fifo_left_of(n) > 0) left.push_back(n);
    if (left.size() == 0) break;
    `ON_NODE(left[$urandom_range(left.size() - 1)], pop_through_chain())
  end
  for (int n = 0; n < NODES; n++) begin
    `ON_NODE(n, pop_through_chain())
    `ON_NODE(n, finish_fifo())
  end
  tb_check(host.bad_tdo_en == 0, "tdo_en_o low during a shift");
  finish_all_traffic();
endtask

//-------------------------------------------------------------------------------------------------
// An offline run started through the chain on one instance while another runs in-field
task automatic test_chain_concurrent_runs();
  int offline;
  int infield;
  bit [31:0] data;
  offline = $urandom_range(NODES - 1);
  infield = other_node(offline);
  $display("offline run on instance %0d, in-field run on instance %0d", offline, infield);
  chain_power_up();
  all_traffic(0.3);

  `ON_NODE(offline, prepare_offline(0, "sa0"))
  `ON_NODE(infield, prepare_infield(1))
  `ON_NODE(infield, start_infield_run())
  #($urandom_range(20, 200) * CLK_PERIOD);

  fork
    `ON_NODE(infield, finish_infield(1))
    begin
      `ON_NODE(offline, predict_offline())
      chain_write(offline, node0.ra("CMD"), CMD_RUN_PROD | (1 << CMD_GROUP_SHIFT));
      tb_check(done_rise_of(infield) < 0, "in-field run ended before the offline start");
      `ON_NODE(offline, finish_offline(0))
      chain_read(offline, node0.ra("VERDICT_LO"), data);
      tb_check(data[3:0] == VERDICT_FAIL,
               $sformatf("instance %0d: VERDICT_LO 0x%08h through the TAP", offline, data));
    end
  join

  `ON_NODE(infield, check_no_refusals(2))
  for (int n = 0; n < NODES; n++) `ON_NODE(n, check_verdicts())
  finish_all_traffic();
endtask

//-------------------------------------------------------------------------------------------------
// rst_ni, then trst_ni, of one instance in the middle of a chain access
task automatic test_chain_reset_one();
  int node;
  int runner;
  jtag_result_t result;
  bit [31:0] data;
  bit [31:0] value;
  chain_power_up();
  fork
    node0.write_plain();
    node1.write_plain();
    node2.write_plain();
    node3.write_plain();
    lbist.write_plain();
  join
  all_traffic(0.3);

  // rst_ni through the Update-DR and the capture of a write, with a run going on elsewhere
  node = $urandom_range(NODES - 1);
  runner = other_node(node);
  $display("rst_ni on instance %0d, offline run on instance %0d", node, runner);
  `ON_NODE(runner, prepare_offline(0, ""))
  `ON_NODE(runner, start_offline())
  host.target(node);
  value = $urandom;
  fork
    begin
      host.access_scan(node, ol_jtag_driver::access_word(1'b1, 1'b1, 12'(node0.ra("RET_DELAY")),
                                                         value), result, 4);
      host.access_scan(node, ol_jtag_driver::access_word(1'b0, 1'b0, 12'h0, 0), result, 1);
    end
    begin
      repeat ($urandom_range(4, 28)) @(posedge jtag_if.tck);
      `ON_NODE(node, hold_rst())
    end
  join
  tb_check(!result.ready && result.in_reset,
           $sformatf("instance %0d: access during rst_ni gave ready %0d and reset flag %0d", node,
                     result.ready, result.in_reset));
  `ON_NODE(node, end_rst())

  // configuration back at its reset values, the next access works, the others unchanged
  chain_read(node, node0.ra("RET_DELAY"), data);
  tb_check(data == 0, $sformatf("instance %0d: RET_DELAY 0x%08h after rst_ni", node, data));
  chain_read(node, node0.ra("BUDGET"), data);
  tb_check(data[7:0] == BUDGET_RESET,
           $sformatf("instance %0d: BUDGET 0x%08h after rst_ni", node, data));
  chain_write(node, node0.ra("RET_DELAY"), value);
  chain_read(node, node0.ra("RET_DELAY"), data);
  tb_check(data == value, $sformatf("instance %0d: RET_DELAY 0x%08h after rst_ni, wrote 0x%08h",
                                    node, data, value));
  `ON_NODE(node, write_plain())
  check_all_plain("after rst_ni of one instance");
  `ON_NODE(runner, finish_offline(0))

  // rst_ni of ol_lbist through the Update-DR and the capture of a CFG write
  do value = $urandom & 32'h0F77_1FFF; while (value == lbist.CFG_RESET);
  host.target(LBIST_TAP);
  fork
    begin
      host.access_scan(LBIST_TAP, ol_jtag_driver::access_word(1'b1, 1'b1, lbist.REG_CFG, value),
                       result, 4);
      host.access_scan(LBIST_TAP, ol_jtag_driver::access_word(1'b0, 1'b0, 12'h0, 0), result, 1);
    end
    begin
      repeat ($urandom_range(4, 28)) @(posedge jtag_if.tck);
      lbist.hold_rst();
    end
  join
  tb_check(!result.ready && result.in_reset,
           $sformatf("ol_lbist: access during rst_ni gave ready %0d and reset flag %0d",
                     result.ready, result.in_reset));
  lbist.end_rst();
  lbist_expect(lbist.REG_CFG, lbist.CFG_RESET, "after rst_ni");
  lbist_write(lbist.REG_CFG, value);
  lbist_expect(lbist.REG_CFG, value, "written after rst_ni");
  lbist.write_plain();
  check_all_plain("after rst_ni of ol_lbist");

  // trst_ni of one instance during a FIFO pop, before or after its Update-DR
  node = $urandom_range(NODES - 1);
  $display("trst_ni on instance %0d", node);
  `ON_NODE(node, fill_fifo())
  for (int i = 0; i < 6; i++) begin
    bit after_update;
    after_update = i % 2;
    if (fifo_left_of(node) == 0) break;
    host.target(node);
    fork
      host.access_scan(node, ol_jtag_driver::access_word(1'b1, 1'b0, 12'(node0.ra("FIFO_POP")),
                                                         0), result, 4);
      begin
        if (after_update) begin
          @(host.update_dr);
          #($urandom_range(1_000, 120_000) * 1ps);
        end else begin
          repeat ($urandom_range(4, 40)) @(posedge jtag_if.tck);
        end
        `ON_NODE(node, set_trst(1'b0))
        if (after_update) #($urandom_range(1, 2) * TCK_PERIOD_MIN);
        else @(host.update_dr);
        #($urandom_range(1_000, 20_000) * 1ps);
        `ON_NODE(node, set_trst(1'b1))
      end
    join
    $display("trst_ni %s the Update-DR of a FIFO pop", after_update ? "after" : "before");
    host.reset_all();
    check_idcodes($sformatf("after trst_ni of instance %0d", node));
    if (after_update) `ON_NODE(node, pop_lost())
    `ON_NODE(node, check_fifo_count(after_update ? "after a pop cut by trst_ni" :
                                                    "after trst_ni before the Update-DR"))
    `ON_NODE(node, pop_through_chain())
  end
  while (fifo_left_of(node) > 0) `ON_NODE(node, pop_through_chain())
  `ON_NODE(node, pop_through_chain())
  `ON_NODE(node, finish_fifo())
  check_all_plain("after trst_ni of one instance");
  finish_all_traffic();
endtask

//-------------------------------------------------------------------------------------------------
// A logic BIST self-test run configured, started and read out through the chain, while an
// offline run started through the chain goes on in one ol_mbist instance
task automatic test_chain_lbist_concurrent();
  int offline;
  bit [31:0] data;
  bit [31:0] status;
  bit [31:0] cfg;
  bit fail;
  longint batch_start;
  longint lbist_start;
  longint deadline;
  offline = $urandom_range(NODES - 1);
  $display("offline run on instance %0d, self-test run on ol_lbist", offline);
  chain_power_up();
  all_traffic(0.3);

  lbist.draw_run(240);
  lbist.build_cut();
  lbist.predict();

  // configuration through the TAP
  cfg = lbist.cfg_word(lbist.length, lbist.pulses, lbist.settle, lbist.divide);
  lbist_write(lbist.REG_CFG, cfg);
  lbist_write(lbist.REG_RANGE, {20'd0, 4'(lbist.last), 4'd0, 4'(lbist.first)});
  for (int w = 0; w < 4; w++) lbist_write(lbist.reg_mask(w), lbist.mask[w]);
  for (int i = lbist.first; i <= lbist.last; i++) begin
    lbist_write(lbist.reg_seed(i), lbist.seed[i]);
    lbist_write(lbist.reg_count(i), lbist.count[i]);
    lbist_write(lbist.reg_expected(i), lbist.expected[i]);
  end
  lbist_write(lbist.REG_IRQ_ENABLE, lbist.IRQ_DONE | lbist.IRQ_FAIL);
  lbist_expect(lbist.REG_CFG, cfg, "CFG");
  lbist_expect(lbist.reg_expected(lbist.last), lbist.expected[lbist.last], "EXPECTED");

  // the batch first, then the self-test run
  `ON_NODE(offline, prepare_offline(0, "sa0"))
  `ON_NODE(offline, predict_offline())
  chain_write(offline, node0.ra("CMD"), CMD_RUN_PROD | (1 << CMD_GROUP_SHIFT));
  batch_start = cycle_now();
  lbist_write(lbist.REG_CTRL, lbist.CTRL_START);
  lbist_start = cycle_now();
  lbist_read(lbist.REG_STATUS, status);
  tb_check(status[0] && status[19:16] == 0,
           $sformatf("ol_lbist: STATUS 0x%08h after START", status));
  tb_check(done_rise_of(offline) < 0, "the offline run ended before the self-test start");

  fork
    `ON_NODE(offline, finish_offline(0))
    begin
      deadline = cycle_now() + 2 * lbist.run_bound() + 20_000;
      do begin
        lbist.wait_cycles($urandom_range(200, 2_000));
        lbist_read(lbist.REG_STATUS, status);
      end while (status[0] && cycle_now() < deadline);
      tb_check(!status[0], $sformatf("ol_lbist: still busy %0d cycles after START",
                                     cycle_now() - lbist_start));
    end
  join
  $display("offline run from cycle %0d to %0d, self-test run from cycle %0d to %0d", batch_start,
           done_rise_of(offline), lbist_start, lbist.irq_done_rise);
  tb_check(lbist.irq_done_rise > lbist_start && done_rise_of(offline) > lbist_start,
           "the two runs did not overlap");

  // the batch's result through the chain
  chain_read(offline, node0.ra("VERDICT_LO"), data);
  tb_check(data[3:0] == VERDICT_FAIL,
           $sformatf("instance %0d: VERDICT_LO 0x%08h through the TAP", offline, data));

  // the self-test result through the chain against the model
  fail = lbist.verdict == lbist.VERDICT_FAIL;
  tb_check(status[6:4] == 3'(lbist.verdict) && status[8] == fail && status[19:16] == 0 &&
           status[21:20] == 2'b00 && (!fail || status[15:12] == 4'(lbist.fail_interval)),
           $sformatf("ol_lbist: STATUS 0x%08h, model verdict %0d first failing interval %0d",
                     status, lbist.verdict, lbist.fail_interval));
  for (int i = lbist.first; i <= lbist.last; i++)
    lbist_expect(lbist.reg_actual(i), lbist.actual[i], $sformatf("ACTUAL of interval %0d", i));
  if (lbist.first > 0) lbist_expect(lbist.reg_actual(0), 32'h0, "ACTUAL outside the run");
  else lbist_expect(lbist.reg_actual(15), 32'h0, "ACTUAL outside the run");
  lbist_expect(lbist.REG_IRQ_STATUS, lbist.IRQ_DONE | (fail ? lbist.IRQ_FAIL : 32'h0),
               "IRQ_STATUS");
  tb_check(lbist.irq_done === 1'b1 && lbist.irq_fail === fail,
           $sformatf("ol_lbist: irq_done_o %b irq_fail_o %b after a run with verdict %0d",
                     lbist.irq_done, lbist.irq_fail, lbist.verdict));
  lbist.wait_idle();
  lbist.check_models("after the self-test run");

  for (int n = 0; n < NODES; n++) `ON_NODE(n, check_verdicts())
  finish_all_traffic();
endtask

//-------------------------------------------------------------------------------------------------
task automatic run_chain_test(string name);
  case (name)
    "chain_idcode": test_chain_idcode();
    "chain_access": test_chain_access();
    "chain_concurrent_runs": test_chain_concurrent_runs();
    "chain_reset_one": test_chain_reset_one();
    "chain_lbist_concurrent": test_chain_lbist_concurrent();
    default: tb_fail($sformatf("no chain test named %s", name));
  endcase
endtask
