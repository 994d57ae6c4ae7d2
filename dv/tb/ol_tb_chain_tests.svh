// Tests of the four-instance chain, included in tb_chain

//-------------------------------------------------------------------------------------------------
// Chain length and IDCODE after power-up and after trst_ni
task automatic test_chain_idcode();
  chain_power_up();
  check_idcodes("after power-up");
  check_lengths("after power-up");
  host.reset_all();
  check_idcodes("after the TMS reset");

  // every trst_ni together, then each alone with the others left in BYPASS
  fork
    node0.set_trst(1'b0);
    node1.set_trst(1'b0);
    node2.set_trst(1'b0);
    node3.set_trst(1'b0);
  join
  #($urandom_range(1, 3) * TCK_PERIOD_MIN);
  fork
    node0.set_trst(1'b1);
    node1.set_trst(1'b1);
    node2.set_trst(1'b1);
    node3.set_trst(1'b1);
  join
  host.leave_all_reset();
  check_idcodes("after trst_ni");
  check_lengths("after trst_ni");

  for (int n = 0; n < NODES; n++) begin
    bit data[$];
    bit out[$];
    int offset;
    `ON_NODE(n, set_trst(1'b0))
    #($urandom_range(1, 3) * TCK_PERIOD_MIN);
    `ON_NODE(n, set_trst(1'b1))
    host.leave_reset();

    // the reset instance shows its IDCODE, the other three stay in BYPASS
    for (int b = 0; b < 32 + NODES - 1; b++) data.push_back(1'b0);
    host.scan(1'b0, data, out);
    offset = 0;
    for (int k = NODES - 1; k >= 0; k--) begin
      if (k == n) begin
        bit [31:0] idcode;
        for (int b = 0; b < 32; b++) idcode[b] = out[offset + b];
        if (idcode !== idcode_of(n))
          tb_fail($sformatf("IDCODE of instance %0d is 0x%08h after its own trst_ni", n, idcode));
        offset += 32;
      end else begin
        if (out[offset] !== 1'b0)
          tb_fail($sformatf("instance %0d left BYPASS when instance %0d saw trst_ni", k, n));
        offset++;
      end
    end
    host.reset_all();
    check_lengths($sformatf("after trst_ni of instance %0d", n));
  end
  host.reset_all();
  check_idcodes("at the end");
  tb_check(host.bad_tdo_en == 0, "tdo_en_o low during a shift");
endtask

//-------------------------------------------------------------------------------------------------
// Register accesses to each instance with the other three in BYPASS
task automatic test_chain_access();
  chain_power_up();
  fork
    node0.write_plain();
    node1.write_plain();
    node2.write_plain();
    node3.write_plain();
  join
  all_traffic(0.3);

  for (int i = 0; i < 40; i++) begin
    int node;
    int index;
    bit [31:0] value;
    bit [31:0] data;
    bit [31:0] mask;
    int unsigned addr;
    node = $urandom_range(NODES - 1);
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
task automatic run_chain_test(string name);
  case (name)
    "chain_idcode": test_chain_idcode();
    "chain_access": test_chain_access();
    "chain_concurrent_runs": test_chain_concurrent_runs();
    "chain_reset_one": test_chain_reset_one();
    default: tb_fail($sformatf("no chain test named %s", name));
  endcase
endtask
