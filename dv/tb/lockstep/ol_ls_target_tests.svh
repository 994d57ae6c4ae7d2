// Target measurements of tb_lockstep: throughput, added latency, detection and rollback time

// Transfers per cycle on the primary's and the SoC's data ports, and the latency pairs
bit measure_on = 1'b0;
longint p_data_cycles[$];
bit p_data_store[$];
bit p_data_held[$];
longint soc_data_cycles[$];
bit soc_data_write[$];
longint p_fetch_cycles[$];
longint soc_fetch_first[$];
longint soc_fetch_rsp_cycles[$];
bit [31:0] soc_fetch_rsp_data[$];
longint p_fetch_rsp_cycles[$];
bit [31:0] p_fetch_rsp_data[$];
longint p_load_cycles[$];
longint soc_load_first[$];
// The SoC port could take no request in the load's acceptance cycle
bit p_load_port_full[$];
longint soc_load_rsp_cycles[$];
bit [31:0] soc_load_rsp_data[$];
longint p_load_rsp_cycles[$];
bit [31:0] p_load_rsp_data[$];
bit soc_fetch_waiting = 1'b0;
bit soc_load_waiting = 1'b0;
bit soc_owed_write[$];

always @(negedge clk) begin
  longint c;
  c = cycle_now();
  if (measure_on && rst_n === 1'b1) begin
    if (p_data_req.valid === 1'b1 && p_data_ready === 1'b1) begin
      p_data_cycles.push_back(c);
      p_data_store.push_back(p_data_req.kind == KIND_STORE);
      p_data_held.push_back(p_stores_accepted > soc_stores);
      if (p_data_req.kind == KIND_LOAD) begin
        p_load_cycles.push_back(c);
        p_load_port_full.push_back(
            (u_soc.in_flight[DATA_PORT] + (soc_data_req.valid === 1'b1 ? 1 : 0) +
             (soc_data_rsp.valid === 1'b1 ? 1 : 0) >= OUTSTANDING) ||
            (soc_data_req.valid === 1'b1 && soc_data_ready !== 1'b1));
      end
    end
    if (soc_data_req.valid === 1'b1 && soc_data_ready === 1'b1) begin
      soc_data_cycles.push_back(c);
      soc_data_write.push_back(soc_data_req.write);
      soc_owed_write.push_back(soc_data_req.write);
    end
    if (soc_data_req.valid === 1'b1 && !soc_data_req.write && !soc_load_waiting)
      soc_load_first.push_back(c);
    soc_load_waiting = soc_data_req.valid === 1'b1 && !soc_data_req.write &&
        soc_data_ready !== 1'b1;
    if (soc_data_rsp.valid === 1'b1 && soc_owed_write.size() > 0) begin
      if (!soc_owed_write.pop_front()) begin
        soc_load_rsp_cycles.push_back(c);
        soc_load_rsp_data.push_back(soc_data_rsp.data);
      end
    end
    if (p_data_rsp.valid === 1'b1) begin
      p_load_rsp_cycles.push_back(c);
      p_load_rsp_data.push_back(p_data_rsp.data);
    end
    if (p_fetch_req.valid === 1'b1 && p_fetch_ready === 1'b1) p_fetch_cycles.push_back(c);
    if (soc_fetch_req.valid === 1'b1 && !soc_fetch_waiting) soc_fetch_first.push_back(c);
    soc_fetch_waiting = soc_fetch_req.valid === 1'b1 && soc_fetch_ready !== 1'b1;
    if (soc_fetch_rsp.valid === 1'b1) begin
      soc_fetch_rsp_cycles.push_back(c);
      soc_fetch_rsp_data.push_back(soc_fetch_rsp.data);
    end
    if (p_fetch_rsp.valid === 1'b1) begin
      p_fetch_rsp_cycles.push_back(c);
      p_fetch_rsp_data.push_back(p_fetch_rsp.data);
    end
  end
end

// LS-09: memory loads at the SoC while a released store waits. The j-th store at the SoC is the
// primary's j-th store record. It may reach the SoC from D + 3 cycles after its record, and is
// taken as waiting from one cycle later, so that the count of cycles it lost is never too high.
longint p_store_records[$];
int soc_writes_seen = 0;
int load_run = 0;
int loads_past_released = 0;
int longest_load_run = 0;

always @(negedge clk) begin
  bit waiting;
  longint c;
  c = cycle_now();
  if (measure_on && rst_n === 1'b1) begin
    waiting = soc_writes_seen < p_store_records.size() &&
        p_store_records[soc_writes_seen] + DELAY + 4 <= c;
    if (waiting && soc_data_req.valid === 1'b1 && soc_data_ready === 1'b1 && !soc_data_req.write)
    begin
      loads_past_released++;
      load_run++;
      if (load_run > longest_load_run) longest_load_run = load_run;
    end else begin
      load_run = 0;
    end
    if (soc_data_req.valid === 1'b1 && soc_data_ready === 1'b1 && soc_data_req.write)
      soc_writes_seen++;
    if (p_rst_n === 1'b1 && p_retire.valid === 1'b1 && p_retire.flags.store)
      p_store_records.push_back(c);
  end
end

// Longest run of transfers in consecutive cycles, of stores or loads, optionally while stores
// are held
function automatic int primary_streak(bit stores, bit only_held);
  /*verilator no_inline_task*/
  int best;
  int run;
  longint last;
  best = 0;
  run = 0;
  last = -2;
  foreach (p_data_cycles[i]) begin
    if (p_data_store[i] != stores || (only_held && !p_data_held[i])) begin
      run = 0;
      last = -2;
      continue;
    end
    run = (p_data_cycles[i] == last + 1) ? run + 1 : 1;
    last = p_data_cycles[i];
    if (run > best) best = run;
  end
  return best;
endfunction

function automatic int soc_streak(bit writes);
  /*verilator no_inline_task*/
  int best;
  int run;
  longint last;
  best = 0;
  run = 0;
  last = -2;
  foreach (soc_data_cycles[i]) begin
    if (soc_data_write[i] != writes) begin
      run = 0;
      last = -2;
      continue;
    end
    run = (soc_data_cycles[i] == last + 1) ? run + 1 : 1;
    last = soc_data_cycles[i];
    if (run > best) best = run;
  end
  return best;
endfunction

// One access per cycle: as long a run at the SoC as the primary gave, and a run of at least 16
task automatic throughput_run(string program_name, bit stores, bit starvation = 1'b0);
  /*verilator no_inline_task*/
  int primary;
  int soc;
  int held;
  soc_timing(1, 1, 1, 1);
  measure_on = 1'b1;
  run_program(program_name, test_seed);
  primary = primary_streak(stores, 1'b0);
  soc = soc_streak(stores);
  $display("target %s throughput: %0d in consecutive cycles at the SoC, %0d from the primary",
           stores ? "store" : "memory load", soc, primary);
  if (primary < 16)
    tb_fail($sformatf("the core gave at most %0d %s in consecutive cycles, too few to measure",
                      primary, stores ? "stores" : "loads"));
  if (soc < primary)
    tb_fail($sformatf("%0d %s in consecutive cycles at the SoC, fewer than the primary's %0d",
                      soc, stores ? "stores" : "loads", primary));
  if (!stores) begin
    held = primary_streak(1'b0, 1'b1);
    $display("target memory loads while stores are held: %0d in consecutive cycles", held);
    if (held < 4) tb_fail($sformatf("only %0d loads in consecutive cycles while stores were held",
                                    held));
    $display("target memory loads past a released store: %0d, at most %0d in consecutive cycles",
             loads_past_released, longest_load_run);
    if (loads_past_released == 0) tb_fail("no memory load went ahead of a released store");
    if (starvation && longest_load_run > 4)
      tb_fail($sformatf("a released store lost %0d cycles in a row to memory loads",
                        longest_load_run));
  end
  expect_no_rollback();
endtask

// Added latency: at most one cycle each way for fetches and memory loads
function automatic int worst_gap(longint from[$], longint to[$], string what);
  /*verilator no_inline_task*/
  int worst;
  worst = -1000;
  if (from.size() != to.size())
    tb_fail($sformatf("%s: %0d against %0d transfers", what, from.size(), to.size()));
  for (int i = 0; i < from.size() && i < to.size(); i++)
    if (int'(to[i] - from[i]) > worst) worst = int'(to[i] - from[i]);
  return worst;
endfunction

// The outgoing gap of the loads that waited for none of the specification's reasons. A load
// accepted while the SoC port owed OUTSTANDING transactions or was held back waits in the load
// slot, and so does one behind a released queue head that had lost four cycles in a row.
function automatic int worst_load_gap(output int passed_over);
  /*verilator no_inline_task*/
  int worst;
  int store_at;
  bit passed;
  worst = -1000;
  passed_over = 0;
  store_at = 0;
  if (p_load_cycles.size() != soc_load_first.size())
    tb_fail($sformatf("load requests: %0d against %0d transfers", p_load_cycles.size(),
                      soc_load_first.size()));
  for (int i = 0; i < p_load_cycles.size() && i < soc_load_first.size(); i++) begin
    passed = 1'b0;
    for (int k = 0; k < soc_data_cycles.size(); k++)
      if (soc_data_write[k] && soc_data_cycles[k] > p_load_cycles[i] &&
          soc_data_cycles[k] < soc_load_first[i])
        passed = 1'b1;
    if (i < p_load_port_full.size() && p_load_port_full[i]) passed = 1'b1;
    if (passed) passed_over++;
    else if (int'(soc_load_first[i] - p_load_cycles[i]) > worst)
      worst = int'(soc_load_first[i] - p_load_cycles[i]);
    if (!passed && soc_load_first[i] - p_load_cycles[i] > 1)
      $display("load %0d accepted in cycle %0d reached the SoC in cycle %0d", i, p_load_cycles[i],
               soc_load_first[i]);
  end
  return worst;
endfunction

task automatic latency_run();
  /*verilator no_inline_task*/
  int fetch_out;
  int fetch_back;
  int load_out;
  int load_back;
  int passed_over;
  soc_timing(1, 3, 1, 3);
  measure_on = 1'b1;
  run_program("load_burst", test_seed);
  measure_on = 1'b0;
  fetch_out = worst_gap(p_fetch_cycles, soc_fetch_first, "fetch requests");
  fetch_back = worst_gap(soc_fetch_rsp_cycles, p_fetch_rsp_cycles, "fetch responses");
  load_out = worst_load_gap(passed_over);
  load_back = worst_gap(soc_load_rsp_cycles, p_load_rsp_cycles, "load responses");
  for (int i = 0; i < soc_fetch_rsp_data.size() && i < p_fetch_rsp_data.size(); i++)
    if (soc_fetch_rsp_data[i] != p_fetch_rsp_data[i]) begin
      tb_fail($sformatf("fetch response %0d: SoC 0x%08h, primary 0x%08h", i,
                        soc_fetch_rsp_data[i], p_fetch_rsp_data[i]));
      break;
    end
  for (int i = 0; i < soc_load_rsp_data.size() && i < p_load_rsp_data.size(); i++)
    if (soc_load_rsp_data[i] != p_load_rsp_data[i]) begin
      tb_fail($sformatf("load response %0d: SoC 0x%08h, primary 0x%08h", i,
                        soc_load_rsp_data[i], p_load_rsp_data[i]));
      break;
    end
  $display("target added latency: fetch %0d out and %0d back, memory load %0d out and %0d back",
           fetch_out, fetch_back, load_out, load_back);
  $display("%0d of %0d loads waited for a full SoC port or a released store that went first",
           passed_over, p_load_cycles.size());
  if (passed_over * 2 > p_load_cycles.size())
    tb_fail("more than half of the loads waited, so the latency was hardly measured");
  if (fetch_out > 1 || fetch_back > 1 || load_out > 1 || load_back > 1)
    tb_fail("an added latency above one cycle");
  expect_no_rollback();
endtask

// Detection: a difference at the shadow's outputs in cycle t is flagged by t + 2, which shows
// as the alarm and the primary's reset in t + 3
bit diff_armed = 1'b0;
longint diff_cycle = -1;

always @(negedge clk) begin
  longint c;
  c = cycle_now();
  if (diff_armed && diff_cycle < 0 && s_rst_n === 1'b1 &&
      s_out_ring[c%RING] !== p_out_ring[(c-DELAY)%RING])
    diff_cycle = c;
end

task automatic detection_run();
  /*verilator no_inline_task*/
  int worst;
  int pulses;
  longint alarm_cycle;
  longint reset_cycle;
  soc_random_timing();
  power_up();
  load_program("long_loop", test_seed, 400);
  cfg_retry = 4'd15;
  cfg_progress = 16'd8;
  boot();
  worst = 0;
  for (int group = 0; group < GROUPS; group++) begin
    for (int i = 0; i < 3; i++) begin
      wait_cycles($urandom_range(60, 200));
      pulses = rollback_pulses;
      diff_cycle = -1;
      diff_armed = 1'b1;
      u_primary.mute_checks();
      flip_core_output(SHADOW, group, $urandom_range(0, group_bits(2'(group)) - 1));
      wait (rollback_pulses != pulses);
      alarm_cycle = last_flag_cycle + 1;
      @(negedge clk);
      reset_cycle = -1;
      for (longint k = alarm_cycle; k <= cycle_now(); k++)
        if (p_in_ring[k%RING][$bits(core_in_t)+IRQS-1] === 1'b0 && reset_cycle < 0)
          reset_cycle = k;
      diff_armed = 1'b0;
      if (diff_cycle < 0) begin
        tb_fail($sformatf("a flip of group %0d never showed at the shadow's outputs", group));
        continue;
      end
      if (int'(last_flag_cycle - diff_cycle) > worst) worst = int'(last_flag_cycle - diff_cycle);
      if (last_flag_cycle > diff_cycle + 2)
        tb_fail($sformatf("group %0d: difference in cycle %0d flagged in cycle %0d", group,
                          diff_cycle, last_flag_cycle));
      if (reset_cycle != alarm_cycle)
        tb_fail($sformatf("alarm in cycle %0d, primary reset low first in cycle %0d",
                          alarm_cycle, reset_cycle));
      wait_recovered(pulses);
    end
  end
  $display("target detection: flagged at most %0d cycles after the difference", worst);
  wait_halt(1_000_000);
  stop_and_check();
endtask

// Rollback time: at most W + 24 cycles from the flag to the primary's fetch enable, with nothing
// owed at the SoC
task automatic rollback_time_run();
  /*verilator no_inline_task*/
  int worst;
  int pulses;
  soc_timing(1, 1, 1, 1);
  power_up();
  load_program("radar", test_seed);
  lenient_retry();
  boot();
  worst = 0;
  for (int i = 0; i < 6; i++) begin
    wait_cycles($urandom_range(50, 150));
    do @(negedge clk);
    while (u_soc.in_flight[FETCH_PORT] != 0 || u_soc.in_flight[DATA_PORT] != 0 ||
           soc_fetch_req.valid === 1'b1 || soc_data_req.valid === 1'b1);
    pulses = rollback_pulses;
    u_primary.mute_checks();
    flip_core_output(SHADOW, GROUP_STATUS, 1);
    wait_recovered(pulses);
    if (int'(last_fetch_en_rise - last_flag_cycle) > worst)
      worst = int'(last_fetch_en_rise - last_flag_cycle);
  end
  $display("target rollback time: %0d cycles from the flag to the fetch enable, bound W + 24 = %0d",
           worst, STATE_WORDS + 24);
  if (worst > STATE_WORDS + 24) tb_fail("rollback time above W + 24 cycles");
  wait_halt();
  stop_and_check();
endtask

task automatic run_target_test(string name, output bit found);
  /*verilator no_inline_task*/
  found = 1'b1;
  case (name)
    "target_store_throughput": throughput_run("store_burst", 1'b1);
    "target_load_throughput": throughput_run("load_burst", 1'b0);
    "release_starvation": throughput_run("load_burst", 1'b0, 1'b1);
    "target_latency": latency_run();
    "target_detection": detection_run();
    "target_rollback_time": rollback_time_run();
    default: found = 1'b0;
  endcase
endtask
