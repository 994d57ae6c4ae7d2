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
