// Tests of rst_ni against the fuse box handshake and RELEASE, included in tb

//-------------------------------------------------------------------------------------------------
// A controller reset that cuts a fuse read of a slow fuse box

localparam int SLOW_FUSE_MIN = 18;
localparam int SLOW_FUSE_MAX = 32;

// The ready bound of the specification holds for a box that answers within 16 cycles. Every
// request answered later can add the difference, and after a cut the controller may first wait
// for the answer to the request in flight, so that request is counted too.
function automatic int slow_boot_bound();
  /*verilator no_inline_task*/
  return 2048 + (2 * NUM_MEMS + 1) * (SLOW_FUSE_MAX - 16);
endfunction

// A boot run cut by a collar reset reads its remaining words and then runs again, so one more
// pass over every fuse word at the slow latency
function automatic int memrst_boot_bound();
  /*verilator no_inline_task*/
  return slow_boot_bound() + 2 * NUM_MEMS * (SLOW_FUSE_MAX + 2);
endfunction

// Every acknowledge must find its request still held
task automatic watch_fuse_acks();
  /*verilator no_inline_task*/
  forever begin
    @(tb_cb);
    if (tb_cb.fuse_ack === 1'b1 && tb_cb.fuse_req !== 1'b1)
      tb_fail("fuse acknowledge with no request held");
  end
endtask

// First cycle of the request for word, or -1 when the boot ends or stalls without one
task automatic wait_fuse_request(int word, output longint request_cycle);
  /*verilator no_inline_task*/
  bit was_high;
  longint deadline;
  was_high = 1'b0;
  deadline = cycle_now() + 20_000;
  request_cycle = -1;
  forever begin
    @(tb_cb);
    if (tb_cb.fuse_req === 1'b1 && !was_high && int'(fuse_addr) == word) begin
      request_cycle = cycle_now();
      return;
    end
    was_high = tb_cb.fuse_req === 1'b1;
    if (tb_cb.func_ready === {NUM_MEMS{1'b1}} || cycle_now() > deadline) begin
      tb_fail($sformatf("the boot run ended without a request for fuse word %0d", word));
      return;
    end
  end
endtask

// rst_ni low for 1 to 3 cycles, 0 to 2 cycles after the request for word starts
task automatic cut_fuse_request(int word);
  /*verilator no_inline_task*/
  longint request_cycle;
  int delay;
  wait_fuse_request(word, request_cycle);
  if (request_cycle < 0) return;
  delay = $urandom_range(0, 2);
  $display("fuse word %0d (memory %0d) requested in cycle %0d, rst_ni cut %0d cycles later", word,
           word / 2, request_cycle, delay);
  wait_cycles(delay);
  pulse_rst($urandom_range(1, 3));
  if (fuse_rst_n !== 1'b1) tb_fail("the fuse box was reset with rst_ni alone");
endtask

// Good records for every memory: row entry 0 on, the other two entries at random
task automatic set_good_fuse_records();
  /*verilator no_inline_task*/
  for (int m = 0; m < NUM_MEMS; m++) begin
    tb_repair_t rep;
    rep = random_repair(m, 1'b1, $urandom_range(1));
    set_fuse_record(m, rep);
    $display("memory %0d: fuse record %s", m, repair_text(rep));
  end
endtask

// Word of the record to cut: memory 0's word 1 on every third seed, else any word but the first
function automatic int pick_cut_word();
  /*verilator no_inline_task*/
  if (NUM_MEMS == 1 || test_seed % 3 == 0) return 1;
  return $urandom_range(1, 2 * NUM_MEMS - 1);
endfunction

// One stuck cell in every word of the rows that the records move to spares, never on the spare
// I/O bit, so a row that is not repaired reads wrong
int fused_addr[MAX_MEMS][$];
int fused_bit[MAX_MEMS][$];
bit fused_value[MAX_MEMS][$];

task automatic load_fused_row_faults(string tag);
  /*verilator no_inline_task*/
  string path;
  int file;
  path = scratch_file($sformatf("%s_m%0d_s%0d.faults", tag, NUM_MEMS, test_seed));
  file = $fopen(path, "w");
  if (file == 0) begin
    tb_fail($sformatf("cannot write the fault list %s", path));
    return;
  end
  $fdisplay(file, "# stuck cells in the fused rows, written by the test");
  for (int m = 0; m < NUM_MEMS; m++) begin
    int rows[$];
    fused_addr[m].delete();
    fused_bit[m].delete();
    fused_value[m].delete();
    if (repair[m].row0_en) rows.push_back(repair[m].row0);
    if (repair[m].row1_en) rows.push_back(repair[m].row1);
    foreach (rows[i])
      for (int col = 0; col < (1 << mem_col_bits(m)); col++) begin
        int bit_index;
        bit value;
        do bit_index = $urandom_range(mem_width(m) - 1);
        while (repair[m].io_en && bit_index == repair[m].io);
        value = $urandom_range(1);
        fused_addr[m].push_back((rows[i] << mem_col_bits(m)) | col);
        fused_bit[m].push_back(bit_index);
        fused_value[m].push_back(value);
        $fdisplay(file, "%0d sa%0d 0x%0h.%0d", m, value, fused_addr[m][$], bit_index);
      end
  end
  $fclose(file);
  load_faults(path);
endtask

// Each word of a fused row written with its stuck bit inverted, then read back
task automatic check_fused_rows(string what);
  /*verilator no_inline_task*/
  for (int m = 0; m < NUM_MEMS; m++)
    for (int i = 0; i < fused_addr[m].size(); i++) begin
      longint unsigned data;
      longint unsigned rdata;
      bit err;
      data = random_word(mem_width(m));
      data[fused_bit[m][i]] = !fused_value[m][i];
      traffic[m].access(1'b1, fused_addr[m][i], data, width_mask(mem_width(m)), err, rdata);
      if (err)
        tb_fail($sformatf("%s: memory %0d write of 0x%0h refused", what, m, fused_addr[m][i]));
      traffic[m].access(1'b0, fused_addr[m][i], 0, 0, err, rdata);
      if (err || rdata != data)
        tb_fail($sformatf("%s: memory %0d fused row word 0x%0h read 0x%0h (err %0d), wrote 0x%0h",
                          what, m, fused_addr[m][i], rdata, err, data));
    end
endtask

// After the boot that follows the cut: the records' repair everywhere, no fuse error, and the
// fused rows usable
task automatic check_after_cut_boot(string what);
  /*verilator no_inline_task*/
  $display("%s: func_ready_o high %0d cycles after rst_ni rose, bound %0d", what,
           cycle_now() - rst_release_cycle, slow_boot_bound());
  for (int m = 0; m < NUM_MEMS; m++) forget_repaired(m);
  wait_check_enable(1'b1);
  reg_write(ra("IRQ_ENABLE"), IRQ_DONE | IRQ_FAIL | IRQ_REPAIR);
  check_boot_state();
  load_fused_row_faults(what);
  check_fused_rows(what);
  for (int m = 0; m < NUM_MEMS; m++) aim_traffic_at_repair(m);
  traffic_except(0, 0.3);
  wait_cycles(1000);
endtask

task automatic test_fuse_slow_rst();
  int word;
  int order;
  fuse_reset_with_rst = 1'b0;
  u_fuse.set_latency(SLOW_FUSE_MIN, SLOW_FUSE_MAX);
  set_good_fuse_records();
  fork
    watch_fuse_acks();
  join_none

  // power-up, cut during the boot run
  word = pick_cut_word();
  order = $urandom_range(2);
  wait_check_enable(1'b0);
  wait_cycles($urandom_range(6, 14));
  fork
    begin
      if (order == 1) wait_cycles($urandom_range(1, 40));
      release_at_random_phase(rst_n);
      rst_release_cycle = cycle_now();
      check_pready_rise();
    end
    begin
      if (order == 0) wait_cycles($urandom_range(1, 40));
      release_at_random_phase(mem_rst_n);
      mem_rst_release_cycle = cycle_now();
    end
    begin
      wait_cycles($urandom_range(1, 8));
      release_at_random_phase(jtag_if.trst_n);
    end
    cut_fuse_request(word);
  join
  wait_all_ready(rst_release_cycle, slow_boot_bound());
  apb.idle();
  reg_expect(ra("ID"), ID_VALUE, 32'hFFFF_FFFF, "ID");
  check_after_cut_boot("boot after power-up");

  // new records, a collar reset alone, and a cut of its boot run
  stop_traffic();
  clear_faults();
  set_good_fuse_records();
  word = pick_cut_word();
  fork
    pulse_mem_rst($urandom_range(2, 10));
    begin
      wait (!mem_rst_n);
      @(tb_cb);
      cut_fuse_request(word);
    end
  join
  wait_all_ready(rst_release_cycle, slow_boot_bound());
  check_after_cut_boot("boot after mem_rst_ni");

  stop_traffic();
  check_traffic_seen(all_mems_mask());
endtask

//-------------------------------------------------------------------------------------------------
// RELEASE in the first cycles after rst_ni

// rst_ni low for low_cycles from a random point of the next cycle. rise is the cycle in which it
// rises, the one that ends at edge rise.
task automatic rst_low_for(int low_cycles, output longint rise);
  /*verilator no_inline_task*/
  assert_at_random_phase(rst_n);
  repeat (low_cycles) begin
    @(tb_cb);
    if (tb_cb.pready) tb_fail("pready_o high while rst_ni is low");
  end
  release_at_random_phase(rst_n);
  rst_release_cycle = cycle_now();
  rise = rst_release_cycle + 1;
  after_controller_reset();
  $display("rst_ni high in cycle %0d", rise);
endtask

// Cycle n after the release of the internal reset. The release is at the third edge after rst_ni
// rises in cycle rise, the edge that ends cycle rise + 2. Counting that edge as edge 0, cycle n
// lies between edges n and n + 1, so it ends at edge rise + 3 + n.
function automatic longint after_release(longint rise, int n);
  /*verilator no_inline_task*/
  return rise + 3 + n;
endfunction

// The cycle a RELEASE written in cycle written counts as. For a dirty memory it sets when reads
// are served, and for a claimed one also when MEM_STATUS shows service.
function automatic longint release_counted(bit claimed, longint rise, longint written);
  /*verilator no_inline_task*/
  longint last;
  last = after_release(rise, claimed ? 8 : 4);
  return (written > last) ? written : last;
endfunction

// MEM_STATUS state due in cycle c, or -1 while the state must read 0
function automatic int state_due(bit claimed, longint rise, longint written, longint c);
  /*verilator no_inline_task*/
  longint service_shown;
  if (c <= after_release(rise, 4)) return -1;
  if (claimed && c <= after_release(rise, 8)) return STATE_CLAIMED;
  service_shown = release_counted(claimed, rise, written) + 2;
  return (c >= service_shown) ? STATE_SERVICE : STATE_DIRTY;
endfunction

// A transfer right after the last one, with its access in cycle at
task automatic bus_op_at(bit write, int unsigned addr, bit [31:0] data, longint at);
  /*verilator no_inline_task*/
  longint earliest;
  earliest = accesses[$].cycle + 2;
  if (at < earliest) begin
    tb_fail($sformatf("access to 0x%03h aimed at cycle %0d, the bus is free from %0d", addr, at,
                      earliest));
    return;
  end
  bus_op(write, addr, data, int'(at - earliest));
  if (accesses[$].cycle != at)
    tb_fail($sformatf("access to 0x%03h in cycle %0d, aimed at %0d", addr, accesses[$].cycle, at));
endtask

// A transfer in every cycle of [from, to], each refused before served_from and served from it.
// Each rule broken adds its first break and how many followed to problems.
task automatic check_served_from(int m, longint from, longint to, longint served_from,
                                 string what, inout string problems);
  /*verilator no_inline_task*/
  longint first_served;
  longint early;
  longint late;
  int early_count;
  int late_count;
  int seen;
  first_served = -1;
  early = -1;
  late = -1;
  early_count = 0;
  late_count = 0;
  seen = 0;
  foreach (port_logs[m].transfers[i]) begin
    longint t;
    t = port_logs[m].transfers[i];
    if (t < from || t > to) continue;
    seen++;
    if (!port_logs[m].transfer_err[i] && first_served < 0) first_served = t;
    if (t < served_from && !port_logs[m].transfer_err[i]) begin
      if (early < 0) early = t;
      early_count++;
    end
    if (t >= served_from && port_logs[m].transfer_err[i]) begin
      if (late < 0) late = t;
      late_count++;
    end
  end
  $display("%s: memory %0d first served transfer in cycle %0d, due in %0d", what, m,
           first_served, served_from);
  if (early >= 0)
    problems = {problems, $sformatf("; %0d transfers served from cycle %0d, refusals due until %0d",
                                    early_count, early, served_from - 1)};
  if (late >= 0)
    problems = {problems, $sformatf("; %0d transfers refused in cycles %0d to %0d, due from %0d",
                                    late_count, late, to, served_from)};
  if (seen != to - from + 1)
    problems = {problems, $sformatf("; %0d transfers in cycles %0d to %0d, one a cycle expected",
                                    seen, from, to)};
endtask

// The memory's state through MEM_SEL
task automatic read_state(int m, output int state);
  /*verilator no_inline_task*/
  bit [31:0] status;
  select_mem(m);
  reg_read(ra("MEM_STATUS"), status);
  state = int'((status >> MEMST_STATE_SHIFT) & 7);
endtask

// Memory m alone in group 1 with reads in every cycle; a batch of it runs for 300 cycles, or to
// its end when finish is set. The scan of the chain after a controller reset delays a run
// start, so it is waited out first.
task automatic claim_for_reset(int m, bit finish);
  /*verilator no_inline_task*/
  int state;
  wait_cycles(1500);
  reg_write(ra("IRQ_ENABLE"), IRQ_DONE | IRQ_FAIL | IRQ_REPAIR);
  isolate(m);
  commit_idle();
  every_cycle(m, 0.0);
  if (finish) begin
    run_prod(1);
    return;
  end
  clear_irq();
  start_prod(1, 0);
  wait_cycles(300);
  read_state(m, state);
  tb_check(state == STATE_CLAIMED || state == STATE_OFFLINE,
           $sformatf("memory %0d in state %0d 300 cycles into its batch", m, state));
endtask

// The port log checks the first cycles after a RELEASE and the monitor the rest. A memory left
// out of service fails, and a second RELEASE brings it back so that the test goes on.
task automatic settle_service(int m, string what);
  /*verilator no_inline_task*/
  int state;
  read_state(m, state);
  if (state != STATE_SERVICE) begin
    tb_fail($sformatf("%s: memory %0d in state %0d, a second RELEASE follows", what, m, state));
    reg_write(ra("RELEASE"), 1 << m);
    scoreboards[m].release_words(apb.last_cycle);
    wait_cycles(mem_req_stages(m) + 4);
  end
  check_mem_view(m, 1'b0, 1'b0);
endtask

// First access after the rise, started in reset and held until the port is ready
task automatic held_first_write(int unsigned addr, bit [31:0] data, longint rise, string what);
  /*verilator no_inline_task*/
  apb.max_wait = 8;
  bus_begin();
  bus_op(1'b1, addr, data);
  apb.max_wait = 0;
  if (accesses[0].cycle < after_release(rise, 1) || accesses[0].cycle > rise + 5)
    tb_fail($sformatf("%s: first access after rst_ni in cycle %0d, due from %0d to %0d", what,
                      accesses[0].cycle, after_release(rise, 1), rise + 5));
endtask

// rst_ni low for 5 cycles with memory m dirty, or claimed in a running batch, and RELEASE of it
// with its access in cycle rise + offset. An offset of 0 holds the write from the rise until the
// port is ready. MEM_STATUS is read every other cycle from the first free slot after MEM_SEL,
// with one idle cycle more after the write when shift is set, so that a sweep reads both
// parities.
task automatic release_through_rst(int m, bit claimed, int offset, bit shift);
  /*verilator no_inline_task*/
  longint rise;
  longint written;
  longint counted;
  longint served_from;
  longint at;
  longint reads_until;
  string what;
  string problems;
  port_logs[m].clear();
  claim_for_reset(m, !claimed);
  rst_low_for(5, rise);
  what = $sformatf("%s at rst_ni, RELEASE %s", claimed ? "claimed" : "dirty",
                   (offset == 0) ? "held from the rise" : $sformatf("in rise + %0d", offset));

  // RELEASE ahead of MEM_SEL when no read fits before it
  if (offset == 0) begin
    held_first_write(ra("RELEASE"), 1 << m, rise, what);
  end else if (offset < 7) begin
    while (cycle_now() < rise + offset - 3) @(apb.vif.cb);
    bus_begin();
    bus_op(1'b1, ra("RELEASE"), 1 << m);
    if (accesses[0].cycle != rise + offset)
      tb_fail($sformatf("%s: the write had its access in cycle %0d", what, accesses[0].cycle));
  end else begin
    held_first_write(ra("MEM_SEL"), m, rise, what);
    at = rise + offset;
    while (at - 2 >= accesses[$].cycle + 2) at -= 2;
    for (; at < rise + offset; at += 2) bus_op_at(1'b0, ra("MEM_STATUS"), 0, at);
    bus_op_at(1'b1, ra("RELEASE"), 1 << m, rise + offset);
  end
  written = accesses[$].cycle;
  counted = release_counted(claimed, rise, written);
  served_from = counted + mem_req_stages(m) + 3;
  expect_state[m] = STATE_SERVICE;
  scoreboards[m].release_words(counted);

  // the port log checks the first 40 cycles of service and the monitor the rest
  scoreboards[m].service_from = served_from + 40;

  if (offset < 7) bus_op(1'b1, ra("MEM_SEL"), m);
  at = accesses[$].cycle + 2 + shift;
  reads_until = written + 6;
  if (reads_until < after_release(rise, 12)) reads_until = after_release(rise, 12);
  for (; at <= reads_until; at += 2) bus_op_at(1'b0, ra("MEM_STATUS"), 0, at);
  bus_end();

  $display("%s: RELEASE in cycle %0d (internal release + %0d), counted in %0d",
           what, written, written - after_release(rise, 0), counted);

  // MEM_STATUS in every read
  problems = "";
  foreach (accesses[i]) begin
    int due;
    bit wrong;
    if (accesses[i].write) continue;
    due = state_due(claimed, rise, written, accesses[i].cycle);
    wrong = state_of(accesses[i].data) != ((due < 0) ? 0 : due);
    if (wrong)
      problems = {problems, $sformatf("; MEM_STATUS 0x%08h in cycle %0d (release + %0d), %s due",
                                      accesses[i].data, accesses[i].cycle,
                                      accesses[i].cycle - after_release(rise, 0),
                                      (due < 0) ? "0" : $sformatf("state %0d", due))};
  end

  // refused up to the counted cycle + R + 2, served from the next one on
  while (cycle_now() <= served_from + 41) @(tb_cb);
  check_served_from(m, rise, served_from + 40, served_from, what, problems);
  if (problems != "") tb_fail({what, problems});
  settle_service(m, what);
endtask

task automatic test_release_after_rst();
  int m;
  int offsets[$];
  m = small_mem();
  start_port_logs();
  bring_up();
  traffic_except(1 << m, 0.3);
  $display("memory %0d: R=%0d S=%0d", m, mem_req_stages(m), mem_rsp_stages(m));

  // dirty through the reset, RELEASE in the four cycles and after them
  offsets = '{0, 5, 6, 7, 8, 9, 10};
  foreach (offsets[i]) release_through_rst(m, 1'b0, offsets[i], (offsets[i] / 2) % 2);

  // claimed in a running batch, RELEASE held from the rise
  release_through_rst(m, 1'b1, 0, 1'b0);

  set_traffic(m, 0.3);
  wait_cycles(300);
  stop_traffic();
  check_traffic_seen(all_mems_mask());
endtask

//-------------------------------------------------------------------------------------------------
// RELEASE of a memory claimed through rst_ni, written from the first cycle the port is ready
// until well after the memory shows dirty

task automatic test_release_claimed_after_rst();
  int m;
  m = small_mem();
  start_port_logs();
  bring_up();
  traffic_except(1 << m, 0.3);
  $display("memory %0d: R=%0d S=%0d", m, mem_req_stages(m), mem_rsp_stages(m));

  release_through_rst(m, 1'b1, 0, 1'b0);
  for (int offset = 5; offset <= 20; offset++)
    release_through_rst(m, 1'b1, offset, (offset / 2) % 2);

  set_traffic(m, 0.3);
  wait_cycles(300);
  stop_traffic();
  check_traffic_seen(all_mems_mask());
endtask

//-------------------------------------------------------------------------------------------------
function automatic bit is_reset_port_test(string name);
  /*verilator no_inline_task*/
  return name inside {"fuse_slow_rst", "release_after_rst", "release_claimed_after_rst",
                      "fuse_slow_memrst", "release_wait_sw_repair"};
endfunction

task automatic run_reset_port_test(string name);
  case (name)
    "fuse_slow_rst": test_fuse_slow_rst();
    "release_after_rst": test_release_after_rst();
    "release_claimed_after_rst": test_release_claimed_after_rst();
    "fuse_slow_memrst": test_fuse_slow_memrst();
    "release_wait_sw_repair": test_release_wait_sw_repair();
    default: tb_fail($sformatf("no test named %s", name));
  endcase
endtask

//-------------------------------------------------------------------------------------------------
// Collar resets that cut a fuse read of a slow fuse box

// The fuse pins sampled as the box sees them at the edge, address included
clocking fuse_cb @(posedge clk);
  default input #1step;
  input fuse_req, fuse_ack, fuse_addr;
endclocking

longint fuse_last_ack_cycle = -1;
int fuse_requests_seen;
int fuse_acks_seen;

// Request held with a stable address until its acknowledge, low in the cycle after it, no
// acknowledge without a request, and a box that only both resets low together may reset
task automatic watch_fuse_handshake();
  /*verilator no_inline_task*/
  bit req_before;
  bit ack_before;
  logic [4:0] addr_before;
  req_before = 1'b0;
  ack_before = 1'b0;
  addr_before = '0;
  wait (fuse_rst_n === 1'b1);
  forever begin
    @(fuse_cb);
    if (fuse_rst_n !== 1'b1) tb_fail("the fuse box was reset without both resets low together");
    if (fuse_cb.fuse_ack === 1'b1 && fuse_cb.fuse_req !== 1'b1)
      tb_fail("fuse acknowledge with no request held");
    if (req_before && !ack_before) begin
      if (fuse_cb.fuse_req !== 1'b1)
        tb_fail($sformatf("fuse request for word %0d dropped before its acknowledge",
                          addr_before));
      else if (fuse_cb.fuse_addr !== addr_before)
        tb_fail($sformatf("fuse address moved from %0d to %0d while requested", addr_before,
                          fuse_cb.fuse_addr));
    end
    if (ack_before && fuse_cb.fuse_req === 1'b1)
      tb_fail("fuse request high in the cycle after its acknowledge");
    if (fuse_cb.fuse_req === 1'b1 && !req_before) fuse_requests_seen++;
    if (fuse_cb.fuse_ack === 1'b1) begin
      fuse_acks_seen++;
      fuse_last_ack_cycle = cycle_now();
    end
    req_before = fuse_cb.fuse_req === 1'b1;
    ack_before = fuse_cb.fuse_ack === 1'b1;
    addr_before = fuse_cb.fuse_addr;
  end
endtask

// First cycle of the next request for word, or -1 when the boot ends without one
task automatic wait_word_request(int word, output longint request_cycle);
  /*verilator no_inline_task*/
  bit was_high;
  longint deadline;
  was_high = 1'b1;
  deadline = cycle_now() + 20_000;
  request_cycle = -1;
  forever begin
    @(fuse_cb);
    if (fuse_cb.fuse_req === 1'b1 && !was_high && int'(fuse_cb.fuse_addr) == word) begin
      request_cycle = cycle_now();
      return;
    end
    was_high = fuse_cb.fuse_req === 1'b1;
    if (tb_cb.func_ready === {NUM_MEMS{1'b1}} || cycle_now() > deadline) begin
      tb_fail($sformatf("the boot run ended without a request for fuse word %0d", word));
      return;
    end
  end
endtask

// The cut must fall inside the request, and the acknowledge owed to it must still come
task automatic expect_owed_ack(longint request_cycle, string what);
  /*verilator no_inline_task*/
  longint deadline;
  if (fuse_last_ack_cycle >= request_cycle) begin
    tb_fail($sformatf("%s: the request of cycle %0d was answered in cycle %0d, before the cut",
                      what, request_cycle, fuse_last_ack_cycle));
    return;
  end
  deadline = request_cycle + SLOW_FUSE_MAX + 2;
  while (fuse_last_ack_cycle < request_cycle && cycle_now() <= deadline) @(fuse_cb);
  if (fuse_last_ack_cycle < request_cycle)
    tb_fail($sformatf("%s: no acknowledge for the request of cycle %0d", what, request_cycle));
  else
    $display("%s: request of cycle %0d acknowledged in cycle %0d", what, request_cycle,
             fuse_last_ack_cycle);
endtask

// mem_rst_ni alone low for 1 to 3 cycles, 0 to 2 cycles after the request for word starts
task automatic cut_request_with_mem_rst(int word, string what);
  /*verilator no_inline_task*/
  longint request_cycle;
  int delay;
  wait (rst_n && mem_rst_n);
  wait_word_request(word, request_cycle);
  if (request_cycle < 0) return;
  delay = $urandom_range(0, 2);
  $display("%s: fuse word %0d (memory %0d) requested in cycle %0d, mem_rst_ni cut %0d cycles later",
           what, word, word / 2, request_cycle, delay);
  wait_cycles(delay);
  pulse_mem_rst($urandom_range(1, 3));
  if (!rst_n) tb_fail($sformatf("%s: rst_ni low during the collar reset", what));
  expect_owed_ack(request_cycle, what);
endtask

// rst_ni alone cuts the request for word, and mem_rst_ni alone pulses 1 to 4 cycles after
// rst_ni rises, while the acknowledge is still owed
task automatic cut_request_with_both(int word, string what);
  /*verilator no_inline_task*/
  longint request_cycle;
  int delay;
  wait (rst_n && mem_rst_n);
  wait_word_request(word, request_cycle);
  if (request_cycle < 0) return;
  delay = $urandom_range(0, 2);
  $display("%s: fuse word %0d (memory %0d) requested in cycle %0d, rst_ni cut %0d cycles later",
           what, word, word / 2, request_cycle, delay);
  wait_cycles(delay);
  assert_at_random_phase(rst_n);
  repeat ($urandom_range(1, 3)) begin
    @(tb_cb);
    if (tb_cb.pready) tb_fail("pready_o high while rst_ni is low");
  end
  release_at_random_phase(rst_n);
  rst_release_cycle = cycle_now();
  after_controller_reset();
  fork
    check_pready_rise();
    begin
      wait_cycles($urandom_range(1, 4));
      if (fuse_last_ack_cycle >= request_cycle || fuse_cb.fuse_req !== 1'b1)
        tb_fail($sformatf("%s: the request of cycle %0d owed no acknowledge at mem_rst_ni",
                          what, request_cycle));
      pulse_mem_rst($urandom_range(1, 3));
      expect_owed_ack(request_cycle, what);
    end
  join
endtask

function automatic longint later_release();
  /*verilator no_inline_task*/
  return (rst_release_cycle > mem_rst_release_cycle) ? rst_release_cycle : mem_rst_release_cycle;
endfunction

// The records' repair everywhere, no fuse error, and the fused rows usable
task automatic check_memrst_boot(string tag, longint later);
  /*verilator no_inline_task*/
  wait_all_ready(later, memrst_boot_bound());
  apb.idle();
  if (tb_cb.func_ready !== {NUM_MEMS{1'b1}}) begin
    string words;
    words = "";
    foreach (fuse_request_cycles[i])
      if (fuse_request_cycles[i] >= later - 64)
        words = {words, $sformatf(" %0d@%0d", fuse_request_addrs[i], fuse_request_cycles[i])};
    $display("%s: fuse requests (word@cycle) from cycle %0d:%s", tag, later - 64, words);
  end
  $display("%s: func_ready_o high %0d cycles after the later release, bound %0d", tag,
           cycle_now() - later, slow_boot_bound());
  $display("%s: %0d fuse requests and %0d acknowledges so far", tag, fuse_requests_seen,
           fuse_acks_seen);
  for (int m = 0; m < NUM_MEMS; m++) forget_repaired(m);
  wait_check_enable(1'b1);
  reg_write(ra("IRQ_ENABLE"), IRQ_DONE | IRQ_FAIL | IRQ_REPAIR);
  check_boot_state();
  load_fused_row_faults(tag);
  check_fused_rows(tag);
  for (int m = 0; m < NUM_MEMS; m++) aim_traffic_at_repair(m);
  traffic_except(0, 0.3);
  wait_cycles(1000);
endtask

task automatic test_fuse_slow_memrst();
  int word;
  int order;
  fuse_reset_with_rst = 1'b0;
  u_fuse.set_latency(SLOW_FUSE_MIN, SLOW_FUSE_MAX);
  set_good_fuse_records();
  fork
    watch_fuse_handshake();
  join_none

  // power-up, mem_rst_ni alone cuts the boot run
  word = pick_cut_word();
  order = $urandom_range(2);
  wait_check_enable(1'b0);
  wait_cycles($urandom_range(6, 14));
  fork
    begin
      if (order == 1) wait_cycles($urandom_range(1, 40));
      release_at_random_phase(rst_n);
      rst_release_cycle = cycle_now();
      check_pready_rise();
    end
    begin
      if (order == 0) wait_cycles($urandom_range(1, 40));
      release_at_random_phase(mem_rst_n);
      mem_rst_release_cycle = cycle_now();
    end
    begin
      wait_cycles($urandom_range(1, 8));
      release_at_random_phase(jtag_if.trst_n);
    end
    cut_request_with_mem_rst(word, "power-up");
  join
  apb.idle();
  reg_expect(ra("ID"), ID_VALUE, 32'hFFFF_FFFF, "ID");
  check_memrst_boot("power_up_cut", later_release());

  // new records, a collar reset alone, and mem_rst_ni alone again in its boot run
  stop_traffic();
  clear_faults();
  set_good_fuse_records();
  word = pick_cut_word();
  fork
    pulse_mem_rst($urandom_range(2, 10));
    begin
      wait (!mem_rst_n);
      wait (mem_rst_n);
      cut_request_with_mem_rst(word, "collar reset");
    end
  join
  check_memrst_boot("mem_rst_cut", later_release());

  // new records, a collar reset alone, then rst_ni and mem_rst_ni one after the other
  stop_traffic();
  clear_faults();
  set_good_fuse_records();
  word = pick_cut_word();
  fork
    pulse_mem_rst($urandom_range(2, 10));
    begin
      wait (!mem_rst_n);
      wait (mem_rst_n);
      cut_request_with_both(word, "rst_ni then mem_rst_ni");
    end
  join
  check_memrst_boot("both_cut", later_release());

  stop_traffic();
  tb_check(fuse_requests_seen > 0 && fuse_acks_seen > 0, "no fuse handshake was watched");
  check_traffic_seen(all_mems_mask());
endtask

//-------------------------------------------------------------------------------------------------
// Software repair of a memory whose RELEASE waits after rst_ni

// RELEASE of a memory claimed through rst_ni, in a cycle where it waits, and SW_REPAIR of the
// same memory in the next transfer. The request is taken as one for a claimed memory and meets
// the memory in service when it starts, so both target 0 and target 3 must end refused, with no
// repair window and no repair interrupt.
task automatic release_wait_sw_repair_round(int m, int target);
  /*verilator no_inline_task*/
  int offsets[$];
  int offset;
  int row;
  int words_in_row;
  int ops;
  int ops_outside;
  int changes;
  longint rise;
  longint written;
  longint requested;
  longint counted;
  longint served_from;
  longint first_op;
  longint last_op;
  longint to;
  longint at;
  longint unsigned row_data[];
  bit [31:0] request;
  bit [31:0] status;
  tb_repair_t old_repair;
  tb_repair_t new_repair;
  string what;
  string problems;

  // expected register from the model
  old_repair = repair[m];
  row = unnamed_row(m);
  model_repair(m);
  new_repair = decode_repair(olm_repair_word(m, 0), olm_repair_word(m, 1));
  tb_check(fuse_w0(new_repair) == fuse_w0(old_repair) && fuse_w1(new_repair) == fuse_w1(old_repair),
           "model register differs from the testbench's before the request");
  request = m | (target << SWREP_TARGET_SHIFT) | SWREP_ENABLE | (row << SWREP_VALUE_SHIFT);
  words_in_row = 1 << mem_col_bits(m);
  row_data = new[words_in_row];
  foreach (traffic[m].hot_words[i])
    traffic[m].hot_words[i] = (row << mem_col_bits(m)) | (i % words_in_row);

  // claimed in a running batch, rst_ni, then RELEASE and SW_REPAIR while the RELEASE waits
  port_logs[m].clear();
  claim_for_reset(m, 1'b0);
  rst_low_for(5, rise);
  offsets = '{0, 5, 6, 7, 8};
  offset = offsets[$urandom_range(offsets.size() - 1)];
  what = $sformatf("target %0d for row 0x%0h, RELEASE %s", target, row,
                   (offset == 0) ? "held from the rise" : $sformatf("in rise + %0d", offset));
  if (offset == 0) begin
    held_first_write(ra("RELEASE"), 1 << m, rise, what);
  end else begin
    while (cycle_now() < rise + offset - 3) @(apb.vif.cb);
    bus_begin();
    bus_op(1'b1, ra("RELEASE"), 1 << m);
    if (accesses[0].cycle != rise + offset)
      tb_fail($sformatf("%s: the write had its access in cycle %0d", what, accesses[0].cycle));
  end
  written = accesses[$].cycle;
  bus_op(1'b1, ra("SW_REPAIR"), request);
  requested = accesses[$].cycle;
  bus_op(1'b1, ra("MEM_SEL"), m);
  for (at = accesses[$].cycle + 2; at <= after_release(rise, 12); at += 2)
    bus_op_at(1'b0, ra("MEM_STATUS"), 0, at);
  bus_end();
  $display("%s: RELEASE in cycle %0d and SW_REPAIR in cycle %0d, internal release + %0d and %0d",
           what, written, requested, written - after_release(rise, 0),
           requested - after_release(rise, 0));
  tb_check(written >= after_release(rise, 1) && written <= after_release(rise, 8),
           $sformatf("%s: RELEASE in cycle %0d, outside the cycles in which it waits", what,
                     written));

  // the RELEASE counts as one written in the eighth cycle
  counted = release_counted(1'b1, rise, written);
  served_from = counted + mem_req_stages(m) + 3;
  expect_state[m] = STATE_SERVICE;
  scoreboards[m].release_words(counted);
  foreach (accesses[i]) begin
    int due;
    if (accesses[i].write || accesses[i].addr != ra("MEM_STATUS")) continue;
    due = state_due(1'b1, rise, written, accesses[i].cycle);
    if (due < 0 && state_of(accesses[i].data) != 0)
      tb_fail($sformatf("%s: MEM_STATUS 0x%08h in cycle %0d (rise + %0d), state 0 due", what,
                        accesses[i].data, accesses[i].cycle, accesses[i].cycle - rise));
    if (due >= 0 && state_of(accesses[i].data) != due)
      tb_fail($sformatf("%s: MEM_STATUS state %0d in cycle %0d (rise + %0d), %0d due", what,
                        state_of(accesses[i].data), accesses[i].cycle, accesses[i].cycle - rise,
                        due));
  end

  // the row written from the first served cycle on, ahead of the reads
  while (cycle_now() < served_from) @(tb_cb);
  foreach (row_data[i]) begin
    func_request_t write_request;
    row_data[i] = random_word(mem_width(m));
    write_request.we = 1'b1;
    write_request.addr = (row << mem_col_bits(m)) | i;
    write_request.wdata = row_data[i];
    write_request.mask = width_mask(mem_width(m));
    traffic[m].directed.push_back(write_request);
  end

  // served from the R + 3-th cycle after the eighth. A repair window steals cycles from the
  // reads, so the one-transfer-a-cycle check ends before its first operation.
  while (cycle_now() <= served_from + 41) @(tb_cb);
  first_op = -1;
  foreach (port_logs[m].test_ops[i])
    if (port_logs[m].test_ops[i] > rise) begin
      first_op = port_logs[m].test_ops[i];
      break;
    end
  if (first_op >= 0 && first_op < served_from)
    tb_fail($sformatf("%s: test operation in cycle %0d, before the collar serves (%0d)", what,
                      first_op, served_from));
  to = served_from + 40;
  if (first_op >= 0 && first_op <= to) to = first_op - 1;
  problems = "";
  check_served_from(m, rise, to, served_from, what, problems);
  if (problems != "") tb_fail({what, problems});
  settle_service(m, what);

  // outcome of the request
  wait_swrep_settled();
  reg_read(ra("STATUS"), status);
  tb_check(swrep_of(status) == SWREP_REFUSED,
           $sformatf("%s: software repair status %0d, %0d expected", what, swrep_of(status),
                     SWREP_REFUSED));
  expect_repair_irq(1'b0, what);
  wait_cycles(20);
  repair[m] = new_repair;
  check_repair_words(m);
  check_repair_outputs(m, what);

  // the repair inputs never change, and no test operation reaches the memory
  changes = 0;
  ops = 0;
  ops_outside = 0;
  last_op = -1;
  foreach (port_logs[m].repair_changes[i]) begin
    if (port_logs[m].repair_changes[i] <= rise) continue;
    changes++;
    if (port_logs[m].repair_values[i] != repair_value(new_repair))
      tb_fail($sformatf("%s: repair inputs 0x%09h in cycle %0d, 0x%09h expected", what,
                        port_logs[m].repair_values[i], port_logs[m].repair_changes[i],
                        repair_value(new_repair)));
  end
  foreach (port_logs[m].test_ops[i]) begin
    if (port_logs[m].test_ops[i] <= rise) continue;
    ops++;
    last_op = port_logs[m].test_ops[i];
    if ((port_logs[m].test_op_addr[i] >> mem_col_bits(m)) != row) ops_outside++;
  end
  $display("%s: %0d repair input changes, %0d test operations (%0d off the row), cycles %0d-%0d",
           what, changes, ops, ops_outside, first_op, last_op);
  tb_check(changes == 0, $sformatf("%s: repair inputs changed %0d times", what, changes));
  tb_check(ops == 0, $sformatf("%s: %0d test operations after the rise", what, ops));

  // the row keeps its data, then random traffic on it
  foreach (row_data[i]) begin
    bit err;
    longint unsigned rdata;
    traffic[m].access(1'b0, (row << mem_col_bits(m)) | i, 0, 0, err, rdata);
    if (err || rdata != row_data[i])
      tb_fail($sformatf("%s: row word 0x%0h read 0x%0h (err %0d), 0x%0h written", what,
                        (row << mem_col_bits(m)) | i, rdata, err, row_data[i]));
  end
  set_traffic(m, 0.5);
  wait_cycles(1000);
  set_traffic(m, 0.0);
  wait_cycles(5);
  foreach (row_data[i]) begin
    bit err;
    longint unsigned rdata;
    int addr;
    addr = (row << mem_col_bits(m)) | i;
    traffic[m].access(1'b0, addr, 0, 0, err, rdata);
    if (err || ((rdata ^ scoreboards[m].value[addr]) & scoreboards[m].known[addr]) != 0)
      tb_fail($sformatf("%s: row word 0x%0h read 0x%0h (err %0d), 0x%0h last written (bits 0x%0h)",
                        what, addr, rdata, err, scoreboards[m].value[addr],
                        scoreboards[m].known[addr]));
  end
endtask

task automatic test_release_wait_sw_repair();
  int m;
  tb_repair_t rep;
  m = small_mem();
  rep = random_repair(m, 1'($urandom_range(1)), 1'($urandom_range(1)));
  rep.row1_en = 1'b0;
  set_fuse_record(m, rep);
  start_port_logs();
  bring_up();
  check_repair_outputs(m, "after power-up");
  check_repair_words(m);
  traffic_except(1 << m, 0.3);
  $display("memory %0d: R=%0d S=%0d, fuse record %s", m, mem_req_stages(m), mem_rsp_stages(m),
           repair_text(rep));

  release_wait_sw_repair_round(m, SWREP_ROW0);
  release_wait_sw_repair_round(m, SWREP_ROW_ANY);

  set_traffic(m, 0.3);
  wait_cycles(300);
  stop_traffic();
  check_traffic_seen(all_mems_mask());
endtask
