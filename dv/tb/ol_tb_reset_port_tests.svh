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

// A write whose APB access cycle is at. The driver raises psel after the edge three before it.
task automatic write_in_cycle(int unsigned addr, bit [31:0] data, longint at);
  /*verilator no_inline_task*/
  if (cycle_now() > at - 3) begin
    tb_fail($sformatf("write to 0x%03h aimed at cycle %0d started too late, in %0d", addr, at,
                      cycle_now()));
    return;
  end
  while (cycle_now() < at - 3) @(apb.vif.cb);
  reg_write(addr, data);
  if (apb.last_cycle != at)
    tb_fail($sformatf("write to 0x%03h had its access in cycle %0d, aimed at %0d", addr,
                      apb.last_cycle, at));
endtask

// The internal reset is released at the third edge after rst_ni rises in cycle rise, the edge
// between cycles rise + 2 and rise + 3. A RELEASE written before the controller has read the
// collars' state takes effect R + 3 cycles after the fourth cycle after that release, which is
// rise + 6 or rise + 7 depending on which side of the edge the count starts, so service may
// begin in either of two cycles.
function automatic longint fourth_after_rst(longint rise);
  /*verilator no_inline_task*/
  return rise + 7;
endfunction

// A transfer in every cycle of [from, to], every one refused before refused_before, none from
// served_from on. Each rule reports its first break and how many followed.
task automatic check_served_from(int m, longint from, longint to, longint refused_before,
                                 longint served_from, string what);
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
    if (t < refused_before && !port_logs[m].transfer_err[i]) begin
      if (early < 0) early = t;
      early_count++;
    end
    if (t >= served_from && port_logs[m].transfer_err[i]) begin
      if (late < 0) late = t;
      late_count++;
    end
  end
  $display("%s: memory %0d first served transfer in cycle %0d, due from %0d or %0d", what, m,
           first_served, refused_before, served_from);
  if (early >= 0)
    tb_fail($sformatf("%s: memory %0d served %0d transfers from cycle %0d, refusals due until %0d",
                      what, m, early_count, early, refused_before - 1));
  if (late >= 0)
    tb_fail($sformatf("%s: memory %0d refused %0d transfers in cycles %0d to %0d, due from %0d",
                      what, m, late_count, late, to, served_from));
  if (seen != to - from + 1)
    tb_fail($sformatf("%s: %0d transfers in cycles %0d to %0d, one a cycle expected", what, seen,
                      from, to));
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
  end else begin
    scoreboards[m].in_service = 1'b1;
    scoreboards[m].service_from = cycle_now();
  end
  check_mem_view(m, 1'b0, 1'b0);
endtask

// rst_ni low for 5 cycles and RELEASE in the fourth cycle after it rises
task automatic release_at_rise_plus_4(int m, bit finish, string what);
  /*verilator no_inline_task*/
  longint rise;
  longint served_from;
  port_logs[m].clear();
  claim_for_reset(m, finish);
  rst_low_for(5, rise);
  write_in_cycle(ra("RELEASE"), 1 << m, rise + 4);
  served_from = fourth_after_rst(rise) + mem_req_stages(m) + 3;
  expect_state[m] = STATE_SERVICE;
  scoreboards[m].release_words(fourth_after_rst(rise));
  scoreboards[m].in_service = 1'b0;
  wait_cycles(40);
  check_served_from(m, rise, rise + 40, served_from - 1, served_from, what);
  settle_service(m, what);
endtask

task automatic test_release_after_rst();
  int m;
  m = small_mem();
  start_port_logs();
  bring_up();
  traffic_except(1 << m, 0.3);
  $display("memory %0d: R=%0d S=%0d", m, mem_req_stages(m), mem_rsp_stages(m));

  // dirty through the reset, then claimed in a running batch
  release_at_rise_plus_4(m, 1'b1, "dirty at rst_ni");
  release_at_rise_plus_4(m, 1'b0, "claimed at rst_ni");

  set_traffic(m, 0.3);
  wait_cycles(300);
  stop_traffic();
  check_traffic_seen(all_mems_mask());
endtask

//-------------------------------------------------------------------------------------------------
// RELEASE of a memory claimed through rst_ni, written in each cycle from the fourth after the
// rise until well after the memory shows dirty

task automatic test_release_claimed_after_rst();
  int m;
  int shown[int];
  m = small_mem();
  start_port_logs();
  bring_up();
  traffic_except(1 << m, 0.3);

  for (int d = 6; d <= 20; d++) begin
    longint rise;
    longint written;
    longint first_served;
    longint lost;
    int shown_before;
    string what;
    port_logs[m].clear();
    claim_for_reset(m, 1'b0);
    rst_low_for(5, rise);

    // MEM_SEL, then MEM_STATUS every other cycle up to the RELEASE
    while (cycle_now() < rise + 1) @(apb.vif.cb);
    bus_begin();
    bus_op(1'b1, ra("MEM_SEL"), m);
    for (longint at = rise + 6 + (d % 2); at <= rise + d - 2; at += 2)
      bus_op(1'b0, ra("MEM_STATUS"), 0, (at == rise + 7) ? 1 : 0);
    bus_op(1'b1, ra("RELEASE"), 1 << m, (d == 7) ? 1 : 0);
    bus_end();
    written = accesses[$].cycle;
    shown_before = (accesses.size() > 2) ? state_of(accesses[accesses.size() - 2].data) : -1;
    what = $sformatf("RELEASE in cycle rise + %0d, state %0d shown two cycles before", d,
                     shown_before);
    if (written != rise + d)
      tb_fail($sformatf("%s: the write had its access in cycle %0d", what, written));
    foreach (accesses[i]) begin
      int state;
      if (accesses[i].write) continue;
      state = state_of(accesses[i].data);
      if (accesses[i].cycle <= rise + 6 && state != STATE_SERVICE)
        tb_fail($sformatf("%s: MEM_STATUS state %0d in cycle %0d, before the state was read",
                          what, state, accesses[i].cycle));
      if (accesses[i].cycle >= rise + 8 && state != STATE_CLAIMED && state != STATE_DIRTY)
        tb_fail($sformatf("%s: MEM_STATUS state %0d in cycle %0d, claimed or dirty expected",
                          what, state, accesses[i].cycle));
    end
    expect_state[m] = STATE_SERVICE;
    scoreboards[m].release_words(written);
    scoreboards[m].in_service = 1'b0;
    wait_cycles(60);

    // service within the bound, and kept from then on
    first_served = -1;
    lost = -1;
    foreach (port_logs[m].transfers[i]) begin
      longint t;
      t = port_logs[m].transfers[i];
      if (t < written) continue;
      if (!port_logs[m].transfer_err[i] && first_served < 0) first_served = t;
      if (first_served >= 0 && port_logs[m].transfer_err[i] && lost < 0) lost = t;
    end
    if (lost >= 0)
      tb_fail($sformatf("%s: memory %0d refused a transfer in cycle %0d after serving from %0d",
                        what, m, lost, first_served));
    $display("%s: RELEASE in cycle %0d, first served transfer in %0d (write + %0d, rise + %0d)",
             what, written, first_served, first_served - written, first_served - rise);
    if (first_served < 0 || first_served > written + 40)
      tb_fail($sformatf("%s: memory %0d first served in cycle %0d, due within 40 cycles of %0d",
                        what, m, first_served, written));
    if (d == 6)
      check_served_from(m, rise, written + 40, fourth_after_rst(rise) + mem_req_stages(m) + 2,
                        fourth_after_rst(rise) + mem_req_stages(m) + 3, what);
    else if (shown_before == STATE_DIRTY)
      check_served_from(m, rise, written + 40, written + mem_req_stages(m) + 3,
                        written + mem_req_stages(m) + 3, what);
    if (shown.exists(shown_before)) shown[shown_before]++;
    else shown[shown_before] = 1;
    settle_service(m, what);
  end
  race_counts("RELEASE after rst_ni", "while claimed was shown",
              shown.exists(STATE_CLAIMED) ? shown[STATE_CLAIMED] : 0, "while dirty was shown",
              shown.exists(STATE_DIRTY) ? shown[STATE_DIRTY] : 0);
  set_traffic(m, 0.3);
  wait_cycles(300);
  stop_traffic();
  check_traffic_seen(all_mems_mask());
endtask

//-------------------------------------------------------------------------------------------------
function automatic bit is_reset_port_test(string name);
  /*verilator no_inline_task*/
  return name inside {"fuse_slow_rst", "release_after_rst", "release_claimed_after_rst"};
endfunction

task automatic run_reset_port_test(string name);
  case (name)
    "fuse_slow_rst": test_fuse_slow_rst();
    "release_after_rst": test_release_after_rst();
    "release_claimed_after_rst": test_release_claimed_after_rst();
    default: tb_fail($sformatf("no test named %s", name));
  endcase
endtask
