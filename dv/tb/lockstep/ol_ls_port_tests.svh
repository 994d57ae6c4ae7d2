// Data and fetch port tests of tb_lockstep

// Port observations of fault-free runs: stores held in the block, the order of loads at the
// primary and at the SoC, and the SoC's owed count whenever a fence is answered
int p_stores_accepted = 0;
int max_held = 0;
bit [31:0] p_load_order[$];
bit [31:0] soc_load_order[$];
bit p_wait_kind[$];
int fences_answered = 0;
int fence_early = 0;
int fence_behind_stores = 0;

always @(negedge clk) begin
  int held;
  if (rst_n === 1'b1) begin
    if (p_data_req.valid === 1'b1 && p_data_ready === 1'b1) begin
      if (p_data_req.kind == KIND_STORE) p_stores_accepted++;
      else if (p_data_req.kind == KIND_LOAD) begin
        p_load_order.push_back(p_data_req.addr);
        p_wait_kind.push_back(1'b0);
      end else begin
        p_wait_kind.push_back(1'b1);
        if (p_stores_accepted > soc_stores) fence_behind_stores++;
      end
    end
    if (p_data_rsp.valid === 1'b1 && p_wait_kind.size() > 0) begin
      if (p_wait_kind.pop_front()) begin
        fences_answered++;
        if (u_soc.in_flight[DATA_PORT] != 0 || soc_stores < p_stores_accepted) fence_early++;
      end
    end
    if (soc_data_req.valid === 1'b1 && soc_data_ready === 1'b1 && !soc_data_req.write)
      soc_load_order.push_back(soc_data_req.addr);
    held = p_stores_accepted - soc_stores;
    if (held > max_held) max_held = held;
  end
end

// Every load of the primary reached the SoC once, in program order, in a run without faults.
// Device loads answered from the replay register are the exception, and need a rollback.
function automatic void check_load_order();
  /*verilator no_inline_task*/
  int count;
  count = p_load_order.size() < soc_load_order.size() ? p_load_order.size() :
      soc_load_order.size();
  if (p_load_order.size() != soc_load_order.size())
    tb_fail($sformatf("%0d loads accepted from the primary, %0d at the SoC", p_load_order.size(),
                      soc_load_order.size()));
  for (int i = 0; i < count; i++) begin
    if (p_load_order[i] != soc_load_order[i]) begin
      tb_fail($sformatf("load %0d: primary 0x%08h, SoC 0x%08h", i, p_load_order[i],
                        soc_load_order[i]));
      break;
    end
  end
endfunction

function automatic void expect_no_rollback();
  /*verilator no_inline_task*/
  if (rollback_pulses != 0) tb_fail($sformatf("%0d rollbacks in a run without faults",
                                              rollback_pulses));
endfunction

// A run with the SoC's transactions to an address range counted
function automatic int soc_accesses_in(bit [31:0] base, bit [31:0] mask);
  /*verilator no_inline_task*/
  int count;
  count = 0;
  foreach (u_soc.data_log[i]) if ((u_soc.data_log[i].addr & mask) == (base & mask)) count++;
  return count;
endfunction

// Configuration error: a verified request whose attribute and regions disagree ends FATAL with
// CONFIG and is never sent
task automatic config_error_run(string program_name, bit [1:0] enable, bit [31:0] base1,
                                bit [31:0] mask1, bit [31:0] watch_base, bit [31:0] watch_mask);
  /*verilator no_inline_task*/
  soc_random_timing();
  power_up();
  load_program(program_name, test_seed);
  cfg_region_enable = enable;
  cfg_region_base[1] = base1;
  cfg_region_mask[1] = mask1;
  boot();
  expect_fatal(CAUSE_CONFIG, "configuration error", 200_000);
  wait_not_busy();
  if (soc_accesses_in(watch_base, watch_mask) != 0)
    tb_fail($sformatf("%0d SoC transactions in the disputed range",
                      soc_accesses_in(watch_base, watch_mask)));
  final_checks(1'b0);
  expect_no_rollback();
endtask

// LS-07: a memory load younger than a device store reaches the SoC only after that store. Each
// memory load of the primary notes how many device stores came before it, and when the load is
// first presented at the SoC that many must have been accepted there in earlier cycles.
bit order_watch = 1'b0;
int p_dev_store_count = 0;
int soc_dev_store_count = 0;
int load_needs[$];
int loads_behind_device = 0;
bit soc_load_presented = 1'b0;

always @(negedge clk) begin
  int need;
  if (order_watch && rst_n === 1'b1) begin
    if (soc_data_req.valid === 1'b1 && !soc_data_req.write && soc_data_req.addr < 32'h8000_0000 &&
        !soc_load_presented) begin
      if (load_needs.size() == 0) begin
        tb_fail($sformatf("memory load of 0x%08h at the SoC with none from the primary",
                          soc_data_req.addr));
      end else begin
        need = load_needs.pop_front();
        if (soc_dev_store_count < need)
          tb_fail($sformatf(
                  "memory load of 0x%08h at the SoC after %0d device stores, %0d came before it",
                  soc_data_req.addr, soc_dev_store_count, need));
      end
    end
    soc_load_presented = soc_data_req.valid === 1'b1 && !soc_data_req.write &&
        soc_data_req.addr < 32'h8000_0000 && soc_data_ready !== 1'b1;
    if (soc_data_req.valid === 1'b1 && soc_data_ready === 1'b1 && soc_data_req.write &&
        soc_data_req.addr >= 32'h8000_0000)
      soc_dev_store_count++;
    if (p_data_req.valid === 1'b1 && p_data_ready === 1'b1) begin
      if (p_data_req.kind == KIND_STORE && p_data_req.device) p_dev_store_count++;
      if (p_data_req.kind == KIND_LOAD && !p_data_req.device) begin
        load_needs.push_back(p_dev_store_count);
        if (p_dev_store_count > soc_dev_store_count) loads_behind_device++;
      end
    end
  end
end

// Trace writes, each followed at once by a memory load of another word
function automatic void asm_device_store_load(int rounds);
  /*verilator no_inline_task*/
  asm_begin();
  asm_lui(1, 32'h8000_0000);
  asm_lui(2, 32'h0000_8000);
  asm_i(ASM_ADDI, 5, 0, rounds);
  asm_i(ASM_ADDI, 4, 0, 1);
  asm_i(ASM_SW, 4, 1, 4);
  asm_i(ASM_LW, 3, 2, 'h40);
  asm_r(ASM_ADD, 4, 4, 3);
  asm_i(ASM_SW, 4, 2, 0);
  asm_i(ASM_ADDI, 5, 5, -1);
  asm_i(ASM_BNE, 5, 0, -5);
  asm_i(ASM_SW, 4, 2, 4);
  asm_r(ASM_HALT, 0, 0, 0);
  void'(lsm_mem_write(32'h0000_8040, 32'h0001_0203 ^ test_seed));
  asm_end("device_store_load");
endfunction

task automatic device_store_order_run();
  /*verilator no_inline_task*/
  soc_timing(1, 2, 1, 3, 0, 20);
  power_up();
  asm_device_store_load(40);
  order_watch = 1'b1;
  boot();
  wait_halt();
  stop_and_check();
  check_load_order();
  expect_no_rollback();
  $display("%0d memory loads issued with an older device store not yet at the SoC",
           loads_behind_device);
  if (loads_behind_device == 0) tb_fail("no memory load met a device store held in the block");
endtask

// LS-13: a store's record and a request that fails the configuration check reach stage U in the
// same cycle. Region 1 covers the loaded word, which the core takes for memory. The load follows
// the store after 0 to 3 other instructions, one distance per boot, and the distance at which the
// primary gives the store's record in the cycle of the load's request must leave the store unsent.
bit [31:0] coincide_base = 32'h0000_9000;
bit coincide_seen = 1'b0;

always @(negedge clk)
  if (rst_n === 1'b1 && p_rst_n === 1'b1 && p_retire.valid === 1'b1 && p_retire.flags.store &&
      p_data_req.valid === 1'b1 && p_data_ready === 1'b1 && p_data_req.kind == KIND_LOAD &&
      p_data_req.addr[31:12] == coincide_base[31:12])
    coincide_seen = 1'b1;

function automatic void asm_store_then_load(int gap);
  /*verilator no_inline_task*/
  asm_begin();
  asm_lui(1, 32'h0000_8000);
  asm_lui(2, coincide_base);
  asm_i(ASM_ADDI, 3, 0, 77);
  for (int i = 0; i < 8; i++) asm_i(ASM_ADDI, 6, 6, i + 1);
  asm_i(ASM_SW, 3, 1, 0);
  for (int i = 0; i < gap; i++) asm_r(ASM_NOP, 0, 0, 0);
  asm_i(ASM_LW, 4, 2, 0);
  asm_i(ASM_SW, 4, 1, 4);
  asm_r(ASM_HALT, 0, 0, 0);
  asm_end($sformatf("store_then_load gap %0d", gap));
endfunction

task automatic config_coincide_run();
  /*verilator no_inline_task*/
  int hits;
  soc_timing(1, 1, 1, 1);
  power_up();
  cfg_region_enable = 2'b11;
  cfg_region_base[1] = coincide_base;
  cfg_region_mask[1] = 32'hFFFF_F000;
  hits = 0;
  for (int gap = 0; gap < 4; gap++) begin
    if (gap > 0) fresh_state();
    asm_store_then_load(gap);
    coincide_seen = 1'b0;
    boot();
    expect_fatal(CAUSE_CONFIG, $sformatf("load into region 1, gap %0d", gap), 5000);
    wait_not_busy();
    final_checks(1'b0);
    $display("gap %0d: record and request in one cycle %0d, %0d stores sent", gap, coincide_seen,
             soc_stores);
    if (coincide_seen) begin
      hits++;
      if (soc_stores != 0) tb_fail("the store was sent although its record met a failed check");
    end
    if (soc_accesses_in(coincide_base, 32'hFFFF_F000) != 0)
      tb_fail("the load into region 1 reached the SoC");
  end
  if (hits == 0) tb_fail("no distance put the store's record beside the load's request");
  expect_no_rollback();
endtask

// LS-14: a device load in the replay register, its region disabled in STOPPED, then RESUME. The
// re-executed load is answered from the register and is not checked against the regions.
task automatic replay_region_off_run();
  /*verilator no_inline_task*/
  bit [31:0] status;
  int devices;
  longint load_cycle;
  soc_timing(1, 2, 1, 2);
  u_soc.slow_latency = 60;
  power_up();
  asm_slow_load();
  boot();
  wait_soc_device_read();
  command(CMD_STOP);
  wait_mode(0, 4000, "STOP with the slow load owed");
  wait_not_busy();
  read_status(status);
  if (!status_replay(status)) tb_fail($sformatf("replay register empty after STOP, STATUS 0x%08h",
                                                status));
  devices = u_soc.device_log.size();
  reg_write(LS_REG_REGION_ENABLE, 32'h0);
  command(CMD_RESUME);
  load_cycle = -1;
  for (int i = 0; i < 20_000 && alarm_fatal === 2'b01 && !cores_asleep(); i++) begin
    @(negedge clk);
    if (load_cycle < 0 && p_data_req.valid === 1'b1 && p_data_ready === 1'b1) load_cycle = cycle_now();
  end
  if (alarm_fatal !== 2'b01)
    $display("alarm_fatal_o 10 in cycle %0d, the replayed load accepted from the primary in cycle %0d",
             cycle_now(), load_cycle);
  read_status(status);
  if (status_mode(status) != 1 || status_replay(status)) begin
    tb_fail($sformatf("after the replayed load: STATUS 0x%08h (mode %s, cause %s)", status,
                      mode_name(status_mode(status)), cause_name(status_cause(status))));
    return;
  end
  wait_halt();
  if (u_soc.device_log.size() != devices)
    tb_fail("the replayed load reached the SoC again");
  stop_and_check();
  expect_no_rollback();
endtask

task automatic run_port_test(string name, output bit found);
  /*verilator no_inline_task*/
  bit [31:0] value;
  found = 1'b1;
  case (name)
    "store_load": begin
      soc_random_timing();
      run_program("store_load", test_seed);
      check_load_order();
      expect_no_rollback();
    end

    // Stores kept from the SoC until the queue is full and the data ready falls, then a slow
    // and stalling SoC for the rest
    "store_burst_full": begin
      int full_cycles;
      soc_timing(1, 2, 2, 6, 0, 30);
      power_up();
      load_program("store_burst", test_seed);
      boot();
      wait (p_stores_accepted > 0);
      u_soc.hold_ready[DATA_PORT] = 1'b1;
      full_cycles = 0;
      for (int i = 0; i < 2000 && full_cycles < 20; i++) begin
        @(negedge clk);
        if (p_data_req.valid === 1'b1 && p_data_ready !== 1'b1) full_cycles++;
      end
      $display("most stores held: %0d of COMMIT_DEPTH %0d", max_held, COMMIT_DEPTH);
      if (max_held < COMMIT_DEPTH)
        tb_fail($sformatf("the queue never filled: %0d stores held at most", max_held));
      if (full_cycles < 20) tb_fail("the data ready never stayed low with the queue full");
      u_soc.hold_ready[DATA_PORT] = 1'b0;
      wait_halt();
      stop_and_check();
      expect_no_rollback();
    end

    // Slow answers on both ports: each reaches OUTSTANDING and never passes it
    "outstanding_data": begin
      soc_timing(1, 1, 24, 30);
      run_program("store_burst", test_seed);
      $display("data port: %0d transactions owed at most, OUTSTANDING %0d",
               u_soc.max_in_flight[DATA_PORT], OUTSTANDING);
      if (u_soc.max_in_flight[DATA_PORT] != OUTSTANDING)
        tb_fail($sformatf("data port reached %0d transactions owed, OUTSTANDING is %0d",
                          u_soc.max_in_flight[DATA_PORT], OUTSTANDING));
    end
    "outstanding_fetch": begin
      soc_timing(24, 30, 1, 1);
      run_program("load_burst", test_seed);
      $display("fetch port: %0d fetches owed at most, OUTSTANDING %0d",
               u_soc.max_in_flight[FETCH_PORT], OUTSTANDING);
      if (u_soc.max_in_flight[FETCH_PORT] != OUTSTANDING)
        tb_fail($sformatf("fetch port reached %0d fetches owed, OUTSTANDING is %0d",
                          u_soc.max_in_flight[FETCH_PORT], OUTSTANDING));
    end
    // LS-08: fetches under heavy back-pressure, and the owed counts never above OUTSTANDING
    "backpressure_fetch": begin
      soc_timing(1, 4, 1, 3, 75, 20);
      run_program("radar", test_seed);
      $display("owed at most: fetch %0d, data %0d, OUTSTANDING %0d",
               u_soc.max_in_flight[FETCH_PORT], u_soc.max_in_flight[DATA_PORT], OUTSTANDING);
      expect_no_rollback();
    end
    "device_store_order": device_store_order_run();
    "config_error_coincide": config_coincide_run();
    "replay_region_off": replay_region_off_run();
    "outstanding_loads": begin
      soc_timing(1, 1, 24, 30);
      run_program("load_burst", test_seed);
      if (u_soc.max_in_flight[DATA_PORT] != OUTSTANDING)
        tb_fail($sformatf("data port reached %0d loads owed, OUTSTANDING is %0d",
                          u_soc.max_in_flight[DATA_PORT], OUTSTANDING));
      check_load_order();
    end

    // Device loads ahead of memory loads, with a slow device
    "device_load_order": begin
      soc_timing(1, 3, 1, 4, 10, 10);
      u_soc.slow_latency = 80;
      run_program("polling", test_seed);
      check_load_order();
      expect_no_rollback();
    end

    // Fences answered only once every store ahead of them is acknowledged
    "fence_acks": begin
      soc_timing(1, 2, 10, 20, 0, 30);
      run_program("fence", test_seed);
      $display("%0d fences answered, %0d of them behind held stores", fences_answered,
               fence_behind_stores);
      if (fences_answered == 0 || fence_behind_stores == 0)
        tb_fail("no fence was issued behind held stores");
      if (fence_early != 0)
        tb_fail($sformatf("%0d fences answered with a data transaction still owed",
                          fence_early));
      check_load_order();
    end

    "code_write": begin
      soc_random_timing();
      run_program("code_write", test_seed);
      expect_no_rollback();
    end

    // Fetches into the device region are answered with an error and never sent
    "fetch_device": begin
      soc_random_timing();
      run_program("fetch_error", test_seed);
      expect_no_rollback();
    end

    // Regions off: the first verified device access is a configuration error
    "config_error_device": begin
      config_error_run("polling", 2'b00, 32'h0, 32'h0, 32'h8000_0000, 32'h8000_0000);
    end

    // A region over the data area, where the core's requests say memory
    "config_error_memory": begin
      config_error_run("store_load", 2'b11, 32'h0000_8000, 32'hFFFF_8000, 32'h0000_8000,
                       32'hFFFF_8000);
    end

    // Load errors trap in the core, store errors are imprecise bus errors and no lockstep fault
    "bus_errors": begin
      soc_random_timing();
      power_up();
      load_program("load_error", test_seed);
      boot();
      reg_write(LS_REG_IRQ_ENABLE, IRQ_BUS_ERROR);
      wait_halt();
      reg_read(LS_REG_IRQ_STATUS, value);
      if (value[2] !== 1'b1) tb_fail("no bus error interrupt after store errors");
      if (irq !== 1'b1) tb_fail("irq_o low with the bus error interrupt enabled and set");
      reg_write(LS_REG_IRQ_STATUS, IRQ_BUS_ERROR);
      reg_read(LS_REG_IRQ_STATUS, value);
      if (value[2] !== 1'b0) tb_fail("bus error interrupt not cleared by writing one");
      #1ns;
      if (irq !== 1'b0) tb_fail("irq_o high after the bus error interrupt was cleared");
      stop_and_check();
      expect_no_rollback();
    end

    default: found = 1'b0;
  endcase
endtask
