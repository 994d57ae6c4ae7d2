// Tests of the registered controller-to-collar interface, included in tb

// Port events of one memory, kept from start_port_logs on
class ol_port_log;
  virtual ol_func_if vif;
  int words;
  longint transfers[$];
  bit transfer_we[$];
  bit transfer_err[$];
  longint test_ops[$];
  int test_op_addr[$];
  bit test_op_write[$];
  longint ready_rises[$];
  longint repair_changes[$];
  bit [32:0] repair_values[$];

  function new(virtual ol_func_if vif, int words);
    this.vif = vif;
    this.words = words;
  endfunction

  function void clear();
    transfers.delete();
    transfer_we.delete();
    transfer_err.delete();
    test_ops.delete();
    test_op_addr.delete();
    test_op_write.delete();
    ready_rises.delete();
    repair_changes.delete();
    repair_values.delete();
  endfunction

  // Row and bit values count only while their enable is high
  function bit [32:0] repair_now();
    bit [32:0] value;
    value[32:31] = vif.cb.rep_row_en;
    value[30:19] = vif.cb.rep_row_en[0] ? vif.cb.rep_row0 : 12'h0;
    value[18:7] = vif.cb.rep_row_en[1] ? vif.cb.rep_row1 : 12'h0;
    value[6] = vif.cb.rep_io_en;
    value[5:0] = vif.cb.rep_io_en ? vif.cb.rep_io : 6'h0;
    return value;
  endfunction

  // A macro access in a cycle without an accepted transfer to the same word is a test operation.
  // The request side is read from the wires, which change one time step after the edge.
  task run();
    bit prev_transfer;
    bit prev_we;
    int prev_addr;
    bit prev_men;
    bit prev_wen;
    int prev_mem_addr;
    bit was_ready;
    bit [32:0] last_repair;
    longint cycle;
    prev_transfer = 1'b0;
    prev_men = 1'b0;
    @(vif.cb);
    was_ready = vif.cb.ready;
    last_repair = repair_now();
    forever begin
      bit functional;
      @(vif.cb);
      cycle = cycle_now();

      if (prev_transfer) begin
        transfers.push_back(cycle - 1);
        transfer_we.push_back(prev_we);
        transfer_err.push_back(vif.cb.err === 1'b1);
      end
      functional = prev_transfer && vif.cb.err !== 1'b1 && prev_mem_addr == prev_addr &&
                   prev_wen == prev_we;
      if (prev_men && !functional) begin
        test_ops.push_back(cycle - 1);
        test_op_addr.push_back(prev_mem_addr);
        test_op_write.push_back(prev_wen);
      end

      if (vif.cb.ready === 1'b1 && !was_ready) ready_rises.push_back(cycle);
      was_ready = vif.cb.ready === 1'b1;
      if (repair_now() !== last_repair) begin
        last_repair = repair_now();
        repair_changes.push_back(cycle);
        repair_values.push_back(last_repair);
      end

      prev_transfer = vif.req === 1'b1 && vif.cb.ready === 1'b1;
      prev_we = vif.we === 1'b1;
      prev_addr = int'(vif.addr) & (words - 1);
      prev_men = vif.cb.men === 1'b1;
      prev_wen = vif.cb.wen === 1'b1;
      prev_mem_addr = int'(vif.cb.mem_addr);
    end
  endtask

  // First transfer from cycle on, refused or accepted as asked; -1 if none
  function longint first_transfer(longint from, bit refused, int kind = -1);
    foreach (transfers[i])
      if (transfers[i] >= from && transfer_err[i] == refused && (kind < 0 || transfer_we[i] == kind))
        return transfers[i];
    return -1;
  endfunction

  function int transfer_at(longint cycle);
    foreach (transfers[i]) if (transfers[i] == cycle) return i;
    return -1;
  endfunction

  function int test_ops_between(longint from, longint to);
    int count;
    count = 0;
    foreach (test_ops[i]) if (test_ops[i] >= from && test_ops[i] <= to) count++;
    return count;
  endfunction
endclass

ol_port_log port_logs[NUM_MEMS];
bit port_logs_started;

task automatic start_port_logs();
  if (port_logs_started) return;
  port_logs_started = 1'b1;
  for (int m = 0; m < NUM_MEMS; m++) begin
    automatic int k = m;
    port_logs[k] = new(func_vifs[k], mem_words(k));
    fork
      port_logs[k].run();
    join_none
  end
  #0;
endtask

function automatic bit [32:0] repair_value(tb_repair_t rep);
  /*verilator no_inline_task*/
  bit [32:0] value;
  value = '0;
  value[32:31] = {rep.row1_en, rep.row0_en};
  value[30:19] = rep.row0_en ? 12'(rep.row0) : 12'h0;
  value[18:7] = rep.row1_en ? 12'(rep.row1) : 12'h0;
  value[6] = rep.io_en;
  value[5:0] = rep.io_en ? 6'(rep.io) : 6'h0;
  return value;
endfunction

// Fuse requests, one entry per rising edge of fuse_req_o, and acknowledges
longint fuse_request_cycles[$];
int fuse_request_addrs[$];
longint fuse_ack_cycles[$];
bit fuse_req_before;

always @(tb_cb) begin
  if (tb_cb.fuse_req === 1'b1 && !fuse_req_before) begin
    fuse_request_cycles.push_back(cycle_now());
    fuse_request_addrs.push_back(int'(fuse_addr));
  end
  fuse_req_before = tb_cb.fuse_req === 1'b1;
  if (tb_cb.fuse_ack === 1'b1) fuse_ack_cycles.push_back(cycle_now());
end

function automatic int fuse_requests_since(longint from);
  /*verilator no_inline_task*/
  int count;
  count = 0;
  foreach (fuse_request_cycles[i]) if (fuse_request_cycles[i] >= from) count++;
  return count;
endfunction

function automatic int fuse_acks_since(longint from);
  /*verilator no_inline_task*/
  int count;
  count = 0;
  foreach (fuse_ack_cycles[i]) if (fuse_ack_cycles[i] >= from) count++;
  return count;
endfunction

// The records of the memories in mask requested exactly once each in cycles from to to
task automatic check_load(longint from, longint to, int mask, string what);
  /*verilator no_inline_task*/
  int seen[int];
  int requests;
  string wrong;
  requests = 0;
  foreach (fuse_request_cycles[i]) begin
    if (fuse_request_cycles[i] < from || fuse_request_cycles[i] > to) continue;
    requests++;
    if (seen.exists(fuse_request_addrs[i])) seen[fuse_request_addrs[i]]++;
    else seen[fuse_request_addrs[i]] = 1;
  end
  wrong = "";
  for (int m = 0; m < NUM_MEMS; m++)
    for (int w = 2 * m; w <= 2 * m + 1; w++) begin
      int expected;
      expected = ((mask >> m) & 1) ? 1 : 0;
      if ((seen.exists(w) ? seen[w] : 0) != expected)
        wrong = {wrong, $sformatf(" %0d:%0d", w, seen.exists(w) ? seen[w] : 0)};
    end
  $display("%s: %0d fuse requests in cycles %0d to %0d", what, requests, from, to);
  if (wrong != "")
    tb_fail($sformatf("%s: fuse words requested other than once for memories 0x%0h (word:count)%s",
                      what, mask, wrong));
endtask

//-------------------------------------------------------------------------------------------------
// Back-to-back register accesses

typedef struct {
  longint cycle;
  bit write;
  int unsigned addr;
  bit [31:0] data;
  bit err;
} tb_access_t;

tb_access_t accesses[$];

task automatic bus_begin();
  /*verilator no_inline_task*/
  accesses.delete();
  @(apb.vif.cb);
endtask

// One transfer right after the previous one, or after gap idle cycles
task automatic bus_op(bit write, int unsigned addr, bit [31:0] data = 0, int gap = 0,
                      bit expect_err = 1'b0);
  /*verilator no_inline_task*/
  bit [31:0] rdata;
  bit err;
  if (gap > 0) begin
    apb.idle();
    repeat (gap) @(apb.vif.cb);
  end
  apb.transfer(write, 12'(addr), data, 4'hF, rdata, err);
  accesses.push_back('{apb.last_cycle, write, addr, write ? data : rdata, err});
  if (err != expect_err)
    tb_fail($sformatf("%s of 0x%03h in cycle %0d: pslverr %0d, expected %0d",
                      write ? "write" : "read", addr, apb.last_cycle, err, expect_err));
endtask

task automatic bus_end();
  /*verilator no_inline_task*/
  apb.idle();
endtask

function automatic int state_of(bit [31:0] mem_status);
  /*verilator no_inline_task*/
  return int'((mem_status >> MEMST_STATE_SHIFT) & 7);
endfunction

function automatic int swrep_of(bit [31:0] status);
  /*verilator no_inline_task*/
  return int'((status >> STATUS_SWREP_SHIFT) & 3);
endfunction

function automatic bit [31:0] last_read();
  /*verilator no_inline_task*/
  return accesses[$].data;
endfunction

// Reads of addr from index first on while the state field is what it was
task automatic poll_state_while(int unsigned addr, int state, int max_reads);
  /*verilator no_inline_task*/
  for (int i = 0; i < max_reads; i++) begin
    bus_op(1'b0, addr);
    if (state_of(last_read()) != state) return;
  end
  tb_fail($sformatf("state %0d still shown after %0d reads", state, max_reads));
endtask

task automatic poll_swrep_while_busy(int max_reads);
  /*verilator no_inline_task*/
  for (int i = 0; i < max_reads; i++) begin
    bus_op(1'b0, ra("STATUS"));
    if (swrep_of(last_read()) != SWREP_BUSY) return;
  end
  tb_fail($sformatf("software repair still busy after %0d reads", max_reads));
endtask

// Index of the first read of addr from index from on whose state is state; -1 if none
function automatic int first_state(int unsigned addr, int state, int from = 0);
  /*verilator no_inline_task*/
  for (int i = from; i < accesses.size(); i++)
    if (!accesses[i].write && accesses[i].addr == addr && state_of(accesses[i].data) == state)
      return i;
  return -1;
endfunction

// The read before index i of the same register, which bounds the cycle a change was first shown
function automatic longint read_before(int i);
  /*verilator no_inline_task*/
  for (int k = i - 1; k >= 0; k--)
    if (!accesses[k].write && accesses[k].addr == accesses[i].addr) return accesses[k].cycle;
  return -1;
endfunction

//-------------------------------------------------------------------------------------------------
// Setup shared by the tests

function automatic int req_stages(int m);
  /*verilator no_inline_task*/
  return int'(GEOM[m].req_stages);
endfunction

function automatic int rsp_stages(int m);
  /*verilator no_inline_task*/
  return int'(GEOM[m].rsp_stages);
endfunction

function automatic int mem_rows(int m);
  /*verilator no_inline_task*/
  return mem_words(m) >> mem_col_bits(m);
endfunction

// One memory with no, one and two stages each way; the one-memory build has memory 0 alone
function automatic void stage_mems(ref int mems[$]);
  mems.delete();
  if (NUM_MEMS == 1) mems.push_back(0);
  else mems = '{1, 11, 12};
endfunction

function automatic string stages_text(int m);
  /*verilator no_inline_task*/
  return $sformatf("memory %0d (R=%0d S=%0d)", m, req_stages(m), rsp_stages(m));
endfunction

// {⇕(w0); ⇕(r0)} on the solid background, so every word the test wrote holds zero
task automatic short_program();
  /*verilator no_inline_task*/
  load_program(0, '{uc_word(UC_ORDER_EITHER, '{OP_W0}, 1'b0),
                    uc_word(UC_ORDER_EITHER, '{OP_R0}, 1'b1)});
  set_alg(ALG_RAM0);
endtask

task automatic alone_in_group(int m);
  /*verilator no_inline_task*/
  reg_write(ra("IRQ_ENABLE"), IRQ_DONE | IRQ_FAIL | IRQ_REPAIR);
  isolate(m);
  short_program();
  commit_idle();
endtask

// The short program leaves zero in every bit the test side wrote. Taken before RELEASE, which
// forgets which bits those were.
function automatic void test_words_zero(int m);
  /*verilator no_inline_task*/
  for (int a = 0; a < mem_words(m); a++) begin
    scoreboards[m].value[a] &= ~scoreboards[m].tested[a];
    scoreboards[m].known[a] |= scoreboards[m].tested[a];
  end
endfunction

task automatic release_known(int m);
  /*verilator no_inline_task*/
  test_words_zero(m);
  release_mems(1 << m);
endtask

// A remapped row holds no defined data, whoever wrote it last
function automatic void void_row(int m, int row);
  /*verilator no_inline_task*/
  for (int c = 0; c < (1 << mem_col_bits(m)); c++) begin
    int addr;
    addr = (row << mem_col_bits(m)) | c;
    scoreboards[m].known[addr] = '0;
    scoreboards[m].tested[addr] = '0;
  end
endfunction

// A request in every cycle, reads only (0.0), writes only (1.0) or mixed
task automatic every_cycle(int m, real write_share);
  /*verilator no_inline_task*/
  set_traffic(m, 1.0, write_share);
endtask

task automatic quiet(int m);
  /*verilator no_inline_task*/
  set_traffic(m, 0.0);
  while (traffic[m].pending || traffic[m].directed.size() != 0) @(tb_cb);
  repeat (3) @(tb_cb);
endtask

// rst_ni low from a random point of the next cycle for low_cycles, released at a random point
task automatic short_rst(int low_cycles, output longint fall);
  /*verilator no_inline_task*/
  fall = cycle_now() + 1;
  assert_at_random_phase(rst_n);
  wait_cycles(low_cycles);
  release_at_random_phase(rst_n);
  rst_release_cycle = cycle_now();
  after_controller_reset();
  $display("rst_ni low in cycle %0d, high after edge %0d", fall, rst_release_cycle);
endtask

function automatic void race_counts(string what, string first, int first_count, string second,
                                    int second_count);
  /*verilator no_inline_task*/
  $display("RACE %s: %0d offsets %s, %0d offsets %s", what, first_count, first, second_count,
           second);
  if (first_count == 0 || second_count == 0)
    tb_fail($sformatf("%s: the sweep missed the race (%0d %s, %0d %s)", what, first_count, first,
                      second_count, second));
endfunction

// STATUS reads of accesses against the change of the repair outputs in cycle changed: busy
// before changed+4, done from it
function automatic void check_done_timing(longint changed, string what);
  /*verilator no_inline_task*/
  int reads;
  reads = 0;
  foreach (accesses[i]) begin
    if (accesses[i].write || accesses[i].addr != ra("STATUS")) continue;
    reads++;
    if (accesses[i].cycle < changed + 4 && swrep_of(accesses[i].data) != SWREP_BUSY)
      tb_fail($sformatf("%s: STATUS shows code %0d in cycle %0d, the outputs changed in %0d",
                        what, swrep_of(accesses[i].data), accesses[i].cycle, changed));
    if (accesses[i].cycle >= changed + 4 && swrep_of(accesses[i].data) != SWREP_DONE)
      tb_fail($sformatf("%s: STATUS shows code %0d in cycle %0d, done due from %0d", what,
                        swrep_of(accesses[i].data), accesses[i].cycle, changed + 4));
  end
  if (reads == 0) tb_fail({what, ": no STATUS read"});
endfunction

// The one change of the repair outputs from cycle from on, which must give value
function automatic longint single_repair_change(int m, longint from, bit [32:0] value,
                                                string what);
  /*verilator no_inline_task*/
  longint changed;
  int count;
  changed = -1;
  count = 0;
  foreach (port_logs[m].repair_changes[i]) begin
    if (port_logs[m].repair_changes[i] < from) continue;
    count++;
    changed = port_logs[m].repair_changes[i];
    if (port_logs[m].repair_values[i] != value)
      tb_fail($sformatf("%s: memory %0d repair outputs 0x%09h in cycle %0d, expected 0x%09h", what,
                        m, port_logs[m].repair_values[i], changed, value));
  end
  if (count != 1)
    tb_fail($sformatf("%s: memory %0d repair outputs changed %0d times, once expected", what, m,
                      count));
  return changed;
endfunction

//-------------------------------------------------------------------------------------------------
// SW_REPAIR of a dirty memory as the first access after rst_ni alone

task automatic test_collar_if_sw_repair_after_rst();
  int mems[$];
  stage_mems(mems);
  foreach (mems[i])
    set_fuse_record(mems[i], '{row0_en: 1'b0, row0: 0, row1_en: 1'b1, row1: 5, io_en: 1'b1,
                               io: 1});
  start_port_logs();
  bring_up();
  traffic_except(0, 0.3);

  foreach (mems[i]) begin
    int m;
    int early;
    int late;
    m = mems[i];
    alone_in_group(m);
    run_prod(1);
    early = 0;
    late = 0;
    for (int k = 0; k <= 12; k++) begin
      longint fall;
      longint written;
      longint changed;
      int row;
      row = 16 + k;
      short_rst($urandom_range(1, 3), fall);
      expect_state[m] = STATE_DIRTY;
      wait_cycles(k);

      apb.max_wait = 8;
      bus_begin();
      bus_op(1'b1, ra("SW_REPAIR"), m | (SWREP_ROW0 << SWREP_TARGET_SHIFT) | SWREP_ENABLE |
                                    (row << SWREP_VALUE_SHIFT));
      apb.max_wait = 0;
      written = accesses[0].cycle;
      poll_swrep_while_busy(6000);
      bus_end();

      // internal release at the third edge after rst_ni rises, the state read four cycles later
      if (written <= rst_release_cycle + 7) early++;
      else late++;
      $display("offset %0d: SW_REPAIR in cycle %0d, %0d after rst_ni rose, %0d STATUS reads", k,
               written, written - rst_release_cycle, accesses.size() - 1);
      tb_check(swrep_of(accesses[1].data) == SWREP_BUSY,
               $sformatf("offset %0d: first STATUS after the request shows code %0d, not busy", k,
                         swrep_of(accesses[1].data)));
      tb_check(swrep_of(last_read()) == SWREP_DONE,
               $sformatf("offset %0d: the request ended with code %0d, not done", k,
                         swrep_of(last_read())));
      foreach (accesses[a])
        if (!accesses[a].write && (accesses[a].data & STATUS_BOOT_PENDING))
          tb_fail($sformatf("offset %0d: boot pending in cycle %0d with every repair loaded", k,
                            accesses[a].cycle));

      if (repair[m].row0_en) void_row(m, repair[m].row0);
      repair[m].row0_en = 1'b1;
      repair[m].row0 = row;
      model_repair(m);
      void_row(m, row);
      changed = single_repair_change(m, written, repair_value(repair[m]),
                                     $sformatf("offset %0d", k));
      check_done_timing(changed, $sformatf("offset %0d", k));
      check_repair_outputs(m, $sformatf("offset %0d", k));
      check_repair_words(m);
      check_mem_view(m, 1'b0, 1'b0);
    end
    race_counts({"SW_REPAIR after rst_ni, ", stages_text(m)}, "before the collar state was read",
                early, "after it", late);
    reg_write(ra("IRQ_ENABLE"), IRQ_DONE | IRQ_FAIL | IRQ_REPAIR);
    release_known(m);
  end
  wait_cycles(200);
  stop_traffic();
  check_traffic_seen(all_mems_mask());
endtask

//-------------------------------------------------------------------------------------------------
// MEM_STATUS over two production batches in a row on one memory

// Claim episodes in the reads: claimed must come before offline, and both the first refused
// write and offline must follow the claim by the specified cycles
task automatic check_claim_episodes(int m, longint from, int episodes, string what);
  /*verilator no_inline_task*/
  int r;
  int s;
  int index;
  int found;
  r = req_stages(m);
  s = rsp_stages(m);
  begin
    int previous;
    previous = -1;
    foreach (accesses[i]) begin
      if (accesses[i].write || accesses[i].addr != ra("MEM_STATUS")) continue;
      if (previous >= 0 && state_of(accesses[i].data) == STATE_OFFLINE &&
          state_of(accesses[previous].data) != STATE_OFFLINE &&
          state_of(accesses[previous].data) != STATE_CLAIMED)
        tb_fail($sformatf("%s: offline in cycle %0d right after state %0d in cycle %0d", what,
                          accesses[i].cycle, state_of(accesses[previous].data),
                          accesses[previous].cycle));
      previous = i;
    end
  end

  index = 0;
  found = 0;
  while (found < episodes) begin
    int claimed;
    int offline;
    longint after;
    longint before_claimed;
    longint before_offline;
    longint refused;
    longint low;
    longint high;
    claimed = first_state(ra("MEM_STATUS"), STATE_CLAIMED, index);
    if (claimed < 0) break;
    offline = first_state(ra("MEM_STATUS"), STATE_OFFLINE, claimed);
    if (offline < 0) break;
    found++;
    before_claimed = read_before(claimed);
    before_offline = read_before(offline);
    after = (before_claimed < 0) ? from : before_claimed;
    refused = port_logs[m].first_transfer(after, 1'b1);

    // the claim was first shown in a cycle of (before_claimed, claimed]
    low = before_claimed + 1;
    high = accesses[claimed].cycle;
    if (before_offline + 1 - (r + s + 4) > low) low = before_offline + 1 - (r + s + 4);
    if (accesses[offline].cycle - (r + s + 4) < high) high = accesses[offline].cycle - (r + s + 4);
    $display("%s, episode %0d: claimed read in %0d (before %0d), offline in %0d (before %0d), first refusal %0d",
             what, found, accesses[claimed].cycle, before_claimed, accesses[offline].cycle,
             before_offline, refused);
    if (low > high)
      tb_fail($sformatf("%s: claimed first read in %0d and offline in %0d are not %0d cycles apart",
                        what, accesses[claimed].cycle, accesses[offline].cycle, r + s + 4));
    if (refused < 0 || refused - r - 1 < low || refused - r - 1 > high)
      tb_fail($sformatf("%s: first refused write in cycle %0d, expected %0d cycles after the claim was shown (%0d to %0d)",
                        what, refused, r + 1, low, high));
    if (refused >= accesses[offline].cycle)
      tb_fail($sformatf("%s: offline in %0d before the claim took effect in %0d", what,
                        accesses[offline].cycle, refused));
    index = offline;
  end
  if (found != episodes)
    tb_fail($sformatf("%s: %0d claim episodes shown, %0d expected", what, found, episodes));
endtask

task automatic test_collar_if_status_two_batches();
  int mems[$];
  stage_mems(mems);
  start_port_logs();
  bring_up();
  traffic_except(0, 0.3);

  foreach (mems[i]) begin
    int m;
    m = mems[i];
    alone_in_group(m);
    for (int phase = 0; phase < 2; phase++) begin
      longint started;
      int dirty;
      int writes_back;
      string what;
      what = $sformatf("%s phase %0d", stages_text(m), phase);
      every_cycle(m, 1.0);
      select_mem(m);
      predict_prod(1, 0);
      clear_irq();
      port_logs[m].clear();

      bus_begin();
      bus_op(1'b1, ra("CMD"), CMD_RUN_PROD | (1 << CMD_GROUP_SHIFT));
      last_cmd_cycle = accesses[0].cycle;
      started = last_cmd_cycle;
      bus_op(1'b0, ra("MEM_STATUS"), 0, phase);
      poll_state_while(ra("MEM_STATUS"), STATE_SERVICE, 200);
      poll_state_while(ra("MEM_STATUS"), STATE_CLAIMED, 200);
      bus_op(1'b1, ra("CMD"), CMD_RUN_PROD | (1 << CMD_GROUP_SHIFT));
      poll_state_while(ra("MEM_STATUS"), STATE_OFFLINE, 4 * mem_words(m));
      for (int k = 0; k < 16 && state_of(last_read()) != STATE_OFFLINE; k++)
        bus_op(1'b0, ra("MEM_STATUS"));
      repeat (4) bus_op(1'b0, ra("MEM_STATUS"));
      bus_end();
      check_claim_episodes(m, started, 2, what);

      // between the batches the collar takes writes only while MEM_STATUS allows it
      dirty = first_state(ra("MEM_STATUS"), STATE_DIRTY);
      writes_back = 0;
      if (dirty >= 0) begin
        longint shown_low;
        longint accepted;
        shown_low = read_before(dirty) + 1;
        accepted = port_logs[m].first_transfer(shown_low, 1'b0, 1);
        if (accepted >= 0 && accepted < accesses[$].cycle - 8) begin
          writes_back = 1;
          if (accepted < shown_low + req_stages(m) + 1)
            tb_fail($sformatf("%s: write accepted in %0d, dirty first read in %0d", what,
                              accepted, accesses[dirty].cycle));
        end
      end
      $display("%s: dirty read %0s between the batches, writes accepted %0d", what,
               (dirty >= 0) ? "seen" : "not seen", writes_back);

      begin
        bit [31:0] status;
        int polls;
        polls = 0;
        do begin
          reg_read(ra("STATUS"), status);
          polls++;
        end while ((status & (STATUS_RUN_ACTIVE | STATUS_PROD_PENDING)) && polls < 40_000);
        tb_check(!(status & (STATUS_RUN_ACTIVE | STATUS_PROD_PENDING)),
                 {what, ": the second run did not end"});
      end
      expect_state[m] = STATE_DIRTY;
      scoreboards[m].expect_refused_reads = 1'b1;
      check_run(0);
      release_known(m);
    end
    set_traffic(m, 0.3);
  end
  wait_cycles(200);
  stop_traffic();
  check_traffic_seen(all_mems_mask());
endtask

//-------------------------------------------------------------------------------------------------
// A functional read refused just before mem_rst_ni falls

task automatic test_collar_if_refused_before_memrst();
  int mems[$];
  stage_mems(mems);
  start_port_logs();
  bring_up();
  traffic_except(0, 0.3);

  foreach (mems[i]) begin
    int m;
    int before_due;
    int after_due;
    m = mems[i];
    before_due = 0;
    after_due = 0;
    alone_in_group(m);
    for (int k = 0; k <= 12; k++) begin
      bit err;
      longint unsigned rdata;
      longint refused_err;
      bit [31:0] refused;
      run_prod(1);
      quiet(m);
      reg_write(ra("REFUSED"), all_mems_mask());
      reg_expect(ra("REFUSED"), 0, all_mems_mask(), "REFUSED after its clear");

      traffic[m].access(1'b0, $urandom_range(mem_words(m) - 1), 0, 0, err, rdata);
      refused_err = traffic[m].last_transfer_cycle + 1;
      tb_check(err, $sformatf("offset %0d: read of the dirty memory not refused", k));
      wait_cycles(k);
      if (cycle_now() + 1 < refused_err + rsp_stages(m) + 3) before_due++;
      else after_due++;
      $display("offset %0d: func_err_o in cycle %0d, mem_rst_ni low in cycle %0d", k,
               refused_err, cycle_now() + 1);
      pulse_mem_rst($urandom_range(2, 4));
      wait_all_ready(mem_rst_release_cycle);
      wait_cycles(2);
      wait_check_enable(1'b1);
      wait_cycles(rsp_stages(m) + 4);

      reg_read(ra("REFUSED"), refused);
      tb_check(refused[15:0] == (1 << m),
               $sformatf("offset %0d: REFUSED 0x%04h after mem_rst_ni, expected 0x%04h", k,
                         refused[15:0], 1 << m));
      check_mem_view(m, 1'b0, 1'b0);
      traffic[m].access(1'b0, $urandom_range(mem_words(m) - 1), 0, 0, err, rdata);
      tb_check(!err, $sformatf("offset %0d: read refused after the collar reset", k));
      set_traffic(m, 0.3);
      wait_cycles(20);
    end
    race_counts({"refused read before mem_rst_ni, ", stages_text(m)},
                "before the REFUSED bit was due", before_due, "after it", after_due);
  end
  wait_cycles(200);
  stop_traffic();
  check_traffic_seen(all_mems_mask());
endtask

//-------------------------------------------------------------------------------------------------
// RELEASE in the last register access before rst_ni falls

task automatic test_collar_if_release_before_rst();
  int mems[$];
  stage_mems(mems);
  start_port_logs();
  bring_up();
  traffic_except(0, 0.3);

  foreach (mems[i]) begin
    int m;
    int prior;
    int after;
    m = mems[i];
    prior = 0;
    after = 0;
    for (int k = 0; k <= 12; k++) begin
      longint released;
      longint fall;
      longint late_refusal;
      bit err;
      longint unsigned rdata;
      alone_in_group(m);
      run_prod(1);
      every_cycle(m, 0.5);
      port_logs[m].clear();
      release_known(m);
      released = apb.last_cycle;
      wait_cycles(k);
      short_rst($urandom_range(1, 3), fall);
      if (fall < released + req_stages(m) + 3) prior++;
      else after++;
      check_pready_rise();
      wait_cycles(RESYNC_CYCLES + 20);

      $display("offset %0d: RELEASE in cycle %0d, rst_ni low in cycle %0d", k, released, fall);
      late_refusal = port_logs[m].first_transfer(released + req_stages(m) + 3, 1'b1);
      tb_check(late_refusal < 0,
               $sformatf("offset %0d: transfer refused in cycle %0d, service due from %0d", k,
                         late_refusal, released + req_stages(m) + 3));
      expect_state[m] = STATE_SERVICE;
      check_mem_view(m, 1'b0, 1'b0);
      traffic[m].access(1'b0, $urandom_range(mem_words(m) - 1), 0, 0, err, rdata);
      tb_check(!err, $sformatf("offset %0d: read refused after the reset", k));
      set_traffic(m, 0.3);
    end
    race_counts({"RELEASE before rst_ni, ", stages_text(m)},
                "with rst_ni before the collar's return to service", prior, "after it", after);
  end
  wait_cycles(200);
  stop_traffic();
  check_traffic_seen(all_mems_mask());
endtask

//-------------------------------------------------------------------------------------------------
// RELEASE during a collar reset that follows the end of a batch

task automatic test_collar_if_release_in_memrst();
  int mems[$];
  stage_mems(mems);
  start_port_logs();
  bring_up();
  traffic_except(0, 0.3);

  foreach (mems[i]) begin
    int m;
    int settling;
    int settled;
    m = mems[i];
    settling = 0;
    settled = 0;
    alone_in_group(m);
    for (int k = 0; k <= 12; k++) begin
      longint dirty_read;
      longint fall;
      longint rise;
      bit release_sent;
      bit err;
      longint unsigned rdata;
      string what;
      what = $sformatf("offset %0d", k);
      select_mem(m);
      predict_prod(1, 0);
      clear_irq();
      port_logs[m].clear();

      bus_begin();
      bus_op(1'b1, ra("CMD"), CMD_RUN_PROD | (1 << CMD_GROUP_SHIFT));
      last_cmd_cycle = accesses[0].cycle;
      poll_state_while(ra("MEM_STATUS"), STATE_SERVICE, 200);
      poll_state_while(ra("MEM_STATUS"), STATE_CLAIMED, 200);
      poll_state_while(ra("MEM_STATUS"), STATE_OFFLINE, 4 * mem_words(m));
      dirty_read = accesses[$].cycle;
      tb_check(state_of(last_read()) == STATE_DIRTY,
               $sformatf("%s: state %0d after offline", what, state_of(last_read())));

      // mem_rst_ni falls in cycle dirty_read+1+k, the RELEASE follows as the next access
      fall = dirty_read + 1 + k;
      if (fall < dirty_read + req_stages(m) + rsp_stages(m) + 3) settling++;
      else settled++;
      fork
        begin
          while (cycle_now() + 1 < fall) @(tb_cb);
          pulse_mem_rst($urandom_range(4, 8));
        end
      join_none
      release_sent = 1'b0;
      for (int n = 0; n < 1200; n++) begin
        if (!release_sent && !mem_rst_n) begin
          bus_op(1'b1, ra("RELEASE"), 1 << m);
          release_sent = 1'b1;
        end else begin
          bus_op(1'b0, ra("MEM_STATUS"));
        end
        if (release_sent && mem_rst_n && port_logs[m].ready_rises.size() > 0 &&
            accesses[$].cycle > port_logs[m].ready_rises[$] + rsp_stages(m) + 8)
          break;
      end
      bus_end();
      wait (mem_rst_n);
      wait_all_ready(mem_rst_release_cycle);
      wait_cycles(2);
      wait_check_enable(1'b1);

      // repairing from the fifth cycle after the fall, service S+3 after func_ready_o rises
      rise = (port_logs[m].ready_rises.size() > 0) ? port_logs[m].ready_rises[$] : -1;
      tb_check(rise > fall, $sformatf("%s: func_ready_o did not rise after the reset", what));
      foreach (accesses[a]) begin
        int expected;
        if (accesses[a].write || accesses[a].cycle < fall + 5) continue;
        expected = (accesses[a].cycle >= rise + rsp_stages(m) + 3) ? STATE_SERVICE :
                                                                     STATE_REPAIRING;
        if (state_of(accesses[a].data) != expected)
          tb_fail($sformatf("%s: MEM_STATUS state %0d in cycle %0d, expected %0d (fall %0d, func_ready_o %0d)",
                            what, state_of(accesses[a].data), accesses[a].cycle, expected, fall,
                            rise));
      end
      tb_check(release_sent, $sformatf("%s: no RELEASE during the collar reset", what));
      $display("%s: dirty read in %0d, mem_rst_ni low in %0d, func_ready_o in %0d", what,
               dirty_read, fall, rise);

      wait_done(run_budget_cycles);
      check_run(0);
      expect_state[m] = STATE_SERVICE;
      check_mem_view(m, 1'b0, 1'b0);
      traffic[m].access(1'b0, $urandom_range(mem_words(m) - 1), 0, 0, err, rdata);
      tb_check(!err, $sformatf("%s: read refused after the collar reset", what));
      tb_check(port_logs[m].first_transfer(rise, 1'b1) < 0,
               $sformatf("%s: transfer refused after the collar reset", what));
    end
    race_counts({"RELEASE in a collar reset after the batch, ", stages_text(m)},
                "with the reset before the view showed dirty", settling, "after it", settled);
  end
  wait_cycles(200);
  stop_traffic();
  check_traffic_seen(all_mems_mask());
endtask

//-------------------------------------------------------------------------------------------------
// Row repair in service cut by mem_rst_ni

task automatic test_collar_if_row_repair_memrst();
  int mems[$];
  tb_repair_t fuse[MAX_MEMS];
  stage_mems(mems);
  foreach (mems[i]) begin
    int m;
    m = mems[i];
    fuse[m] = '{row0_en: 1'b1, row0: mem_rows(m) - 2, row1_en: 1'b0, row1: 0, io_en: 1'b1,
                io: 2};
    set_fuse_record(m, fuse[m]);
  end
  start_port_logs();
  bring_up();
  traffic_except(0, 0.3);

  foreach (mems[i]) begin
    int m;
    int span;
    int update;
    int offsets[$];
    int in_open;
    int later;
    int worst;
    longint written;
    m = mems[i];
    in_open = 0;
    later = 0;
    worst = 0;

    // an undisturbed request gives the span to spread the offsets over, once the check that
    // func_ready_o stays high after the previous memory's last reload is over
    wait_cycles(100);
    port_logs[m].clear();
    bus_begin();
    bus_op(1'b1, ra("SW_REPAIR"), m | (SWREP_ROW_ANY << SWREP_TARGET_SHIFT) | SWREP_ENABLE |
                                  (3 << SWREP_VALUE_SHIFT));
    written = accesses[0].cycle;
    poll_swrep_while_busy(6000);
    bus_end();
    span = int'(accesses[$].cycle - written);
    update = (port_logs[m].repair_changes.size() > 0) ?
             int'(port_logs[m].repair_changes[$] - written) : 0;
    tb_check(swrep_of(last_read()) == SWREP_DONE,
             $sformatf("%s: undisturbed row repair ended with code %0d", stages_text(m),
                       swrep_of(last_read())));
    model_repair(m);
    tb_check(olm_sw_repair_free(m, 3) == 1, "model does not take entry 1");
    load_model_repair(m);
    check_repair_outputs(m, "after the undisturbed row repair");
    $display("%s: undisturbed row repair updated the outputs %0d and was done %0d cycles after the write",
             stages_text(m), update, span);
    tb_check(update > 12, "no update of the repair outputs in the undisturbed request");

    // spread up to the update, so the request is still busy when the reset falls
    for (int k = 0; k <= 12; k++) offsets.push_back(k);
    for (int j = 1; j <= 5; j++) offsets.push_back((update * j) / 6);
    foreach (offsets[o]) begin
      longint fall;
      longint rise;
      longint first_op;
      bit [31:0] status;
      string what;
      what = $sformatf("%s offset %0d", stages_text(m), offsets[o]);

      // back to the fuse repair, entry 1 free
      pulse_mem_rst($urandom_range(2, 4));
      wait_all_ready(mem_rst_release_cycle);
      wait_cycles(2);
      wait_check_enable(1'b1);
      repair[m] = fuse[m];
      model_repair(m);
      clear_irq();

      // func_ready_o may drop in the repair window, so the window waits until the check that
      // it stays high after the reload is over
      wait_cycles(100);
      port_logs[m].clear();

      sw_repair(m, SWREP_ROW_ANY, 1'b1, 7 + (o % 5));
      written = apb.last_cycle;
      wait_cycles(offsets[o]);
      fall = cycle_now() + 1;
      pulse_mem_rst($urandom_range(1, 3));
      wait_all_ready(mem_rst_release_cycle);
      wait_cycles(2);
      wait_check_enable(1'b1);
      rise = (port_logs[m].ready_rises.size() > 0) ? port_logs[m].ready_rises[$] : -1;
      if (rise - mem_rst_release_cycle > worst) worst = int'(rise - mem_rst_release_cycle);
      first_op = port_logs[m].test_ops.size() > 0 ? port_logs[m].test_ops[0] : -1;
      if (first_op < 0 || first_op >= fall) in_open++;
      else later++;
      $display("%s: request in %0d, mem_rst_ni low in %0d, first window op %0d, func_ready_o %0d cycles after the release",
               what, written, fall, first_op, rise - mem_rst_release_cycle);

      wait_swrep_settled();
      reg_read(ra("STATUS"), status);
      tb_check(swrep_of(status) == SWREP_REFUSED,
               $sformatf("%s: code %0d after mem_rst_ni cut the request, refused expected", what,
                         swrep_of(status)));
      expect_repair_irq(1'b0, what);
      repair[m] = fuse[m];
      model_repair(m);
      check_repair_outputs(m, what);
      check_repair_words(m);
      wait_cycles(rsp_stages(m) + 4);
      check_mem_view(m, 1'b0, 1'b0);
      check_verdicts();

      // the boot load drives the fuse repair in the cycle func_ready_o rises
      foreach (port_logs[m].repair_changes[c])
        if (port_logs[m].repair_changes[c] > fall &&
            port_logs[m].repair_values[c] == repair_value(fuse[m]) &&
            port_logs[m].repair_changes[c] != rise)
          tb_fail($sformatf("%s: fuse repair on the outputs in cycle %0d, func_ready_o rose in %0d",
                            what, port_logs[m].repair_changes[c], rise));
    end
    $display("%s: func_ready_o at most %0d cycles after the release of mem_rst_ni",
             stages_text(m), worst);
    race_counts({"row repair cut by mem_rst_ni, ", stages_text(m)},
                "before the repair window's first operation", in_open, "after it", later);
  end
  wait_cycles(200);
  stop_traffic();
  check_traffic_seen(all_mems_mask());
endtask

//-------------------------------------------------------------------------------------------------
// A claim in flight when rst_ni falls

// The scan of the chain after a controller reset delays a run start, so it is waited out
task automatic configure_claim(int m, int other);
  /*verilator no_inline_task*/
  wait_cycles(1500);
  reg_write(ra("IRQ_ENABLE"), IRQ_DONE | IRQ_FAIL | IRQ_REPAIR);
  for (int k = 0; k < NUM_MEMS; k++) set_mem_cfg(k, 2, (k == m || k == other) ? 1 : 0);
  set_budget(3);
  short_program();
  commit_idle();
endtask

task automatic test_collar_if_claim_at_rst();
  int mems[$];
  stage_mems(mems);
  start_port_logs();
  bring_up();
  traffic_except(0, 0.3);

  foreach (mems[i]) begin
    int m;
    int other;
    int group;
    longint effect;
    int taken;
    int dropped;
    m = mems[i];
    other = (NUM_MEMS == 1) ? -1 : (m == 1) ? 0 : 1;
    group = (1 << m) | ((other >= 0) ? (1 << other) : 0);
    taken = 0;
    dropped = 0;

    // with another memory's batch first, the claim of m does not follow the CMD write
    configure_claim(m, other);
    every_cycle(m, 0.5);
    port_logs[m].clear();
    run_prod(1);
    effect = port_logs[m].first_transfer(last_cmd_cycle, 1'b1) - last_cmd_cycle;
    $display("%s: first refused transfer %0d cycles after the CMD write", stages_text(m),
             effect);
    tb_check(effect > 0, "no refused transfer in the undisturbed run");
    test_words_zero(m);
    release_mems(group);

    for (int j = 0; j <= 12; j++) begin
      longint fall;
      longint target;
      longint refused;
      bit [31:0] status;
      bit err;
      longint unsigned rdata;
      string what;
      configure_claim(m, other);
      foreach (port_logs[k]) port_logs[k].clear();
      clear_irq();
      start_prod(1, 0);
      target = last_cmd_cycle + effect - 10;
      if (target < last_cmd_cycle + 1) target = last_cmd_cycle + 1;
      target += j;
      while (cycle_now() + 1 < target) @(tb_cb);
      pulse_rst($urandom_range(1, 3));
      fall = target;
      what = $sformatf("%s offset %0d", stages_text(m), fall - last_cmd_cycle);
      wait_cycles(RESYNC_CYCLES + 40);
      reg_write(ra("IRQ_ENABLE"), IRQ_DONE | IRQ_FAIL | IRQ_REPAIR);

      refused = port_logs[m].first_transfer(last_cmd_cycle, 1'b1);
      if (refused >= 0) taken++;
      else dropped++;
      $display("%s: rst_ni low in cycle %0d, first refused transfer %0d", what, fall, refused);
      check_verdicts();
      foreach (port_logs[k])
        if (port_logs[k].test_ops_between(fall + 4, cycle_now()) != 0)
          tb_fail($sformatf("%s: memory %0d has test operations after the controller reset", what,
                            k));
      if (other >= 0) begin
        select_mem(other);
        reg_expect(ra("MEM_STATUS"), STATE_DIRTY << MEMST_STATE_SHIFT, 32'h70,
                   {what, ": state of the first batch's memory"});
      end

      select_mem(m);
      reg_read(ra("MEM_STATUS"), status);
      if (refused >= 0) begin
        tb_check(state_of(status) == STATE_DIRTY,
                 $sformatf("%s: state %0d after a claim that took effect, dirty expected", what,
                           state_of(status)));
        scoreboards[m].expect_refused_reads = 1'b1;
        traffic[m].access(1'b0, $urandom_range(mem_words(m) - 1), 0, 0, err, rdata);
        tb_check(err, {what, ": read of the memory not refused"});
        expect_state[m] = STATE_DIRTY;
        if (other >= 0) expect_state[other] = STATE_DIRTY;
        test_words_zero(m);
        release_mems(group);
      end else begin
        tb_check(state_of(status) == STATE_SERVICE,
                 $sformatf("%s: state %0d after a dropped claim, service expected", what,
                           state_of(status)));
        scoreboards[m].in_service = 1'b1;
        scoreboards[m].service_from = cycle_now();
        traffic[m].access(1'b0, $urandom_range(mem_words(m) - 1), 0, 0, err, rdata);
        tb_check(!err, {what, ": read refused after a dropped claim"});
        if (other >= 0) begin
          expect_state[other] = STATE_DIRTY;
          release_mems(1 << other);
        end
      end
    end
    race_counts({"claim at rst_ni, ", stages_text(m)}, "with the claim taken", taken,
                "with it dropped", dropped);
    set_traffic(m, 0.3);
  end
  wait_cycles(200);
  stop_traffic();
  check_traffic_seen(all_mems_mask());
endtask

//-------------------------------------------------------------------------------------------------
// RELEASE followed at once by SW_REPAIR

task automatic test_collar_if_release_then_repair();
  int mems[$];
  tb_repair_t fuse[MAX_MEMS];
  stage_mems(mems);
  foreach (mems[i]) begin
    int m;
    m = mems[i];
    fuse[m] = '{row0_en: 1'b1, row0: 1, row1_en: 1'b0, row1: 0, io_en: 1'b0, io: 0};
    set_fuse_record(m, fuse[m]);
  end
  start_port_logs();
  bring_up();
  traffic_except(0, 0.3);

  foreach (mems[i]) begin
    int m;
    int r;
    int early;
    int late;
    m = mems[i];
    r = req_stages(m);
    early = 0;
    late = 0;
    alone_in_group(m);
    for (int k = 0; k <= 12; k++) begin
      for (int target3 = 0; target3 < 2; target3++) begin
        int row;
        longint released;
        longint requested;
        string what;
        row = 4 + k;
        what = $sformatf("%s gap %0d target %0d", stages_text(m), 2 + k, target3 ? 3 : 0);
        run_prod(1);

        // entry 1 free again, and the row's words hold data of their own
        if (repair[m].row1_en) begin
          sw_repair(m, SWREP_ROW1, 1'b0, 0);
          wait_swrep_settled();
          expect_swrep_status(SWREP_DONE, {what, ": clear of entry 1 of a dirty memory"});
          void_row(m, repair[m].row1);
          repair[m].row1_en = 1'b0;
          repair[m].row1 = 0;
          model_repair(m);
        end
        quiet(m);
        for (int c = 0; c < (1 << mem_col_bits(m)); c++) begin
          bit err;
          longint unsigned rdata;
          traffic[m].access(1'b1, (row << mem_col_bits(m)) | c, random_word(64), '1, err, rdata);
          tb_check(!err, {what, ": write to the dirty memory refused"});
        end
        clear_irq();
        port_logs[m].clear();

        // The access cycle of the RELEASE is known only once the bus has run, so the monitor
        // takes refusals until then and the port log checks them below.
        expect_state[m] = STATE_SERVICE;
        test_words_zero(m);
        scoreboards[m].release_words(cycle_now() + 1_000_000);
        set_traffic(m, 0.5);
        bus_begin();
        bus_op(1'b1, ra("RELEASE"), 1 << m);
        bus_op(1'b1, ra("SW_REPAIR"), m | ((target3 ? SWREP_ROW_ANY : SWREP_ROW0) <<
                                           SWREP_TARGET_SHIFT) | SWREP_ENABLE |
                                      (row << SWREP_VALUE_SHIFT), k);
        released = accesses[0].cycle;
        requested = accesses[1].cycle;
        scoreboards[m].service_from = released + r + 3;
        poll_swrep_while_busy(6000);
        bus_end();
        if (requested < released + r + 3) early++;
        else late++;
        tb_check(port_logs[m].first_transfer(released + r + 3, 1'b1) < 0,
                 $sformatf("%s: transfer refused in cycle %0d, service due from %0d", what,
                           port_logs[m].first_transfer(released + r + 3, 1'b1), released + r + 3));
        if (target3) begin
          int entry;
          int row_ops;
          tb_check(swrep_of(last_read()) == SWREP_DONE,
                   $sformatf("%s: free-row repair ended with code %0d", what,
                             swrep_of(last_read())));
          model_repair(m);
          entry = olm_sw_repair_free(m, row);
          tb_check(entry == 1, $sformatf("%s: model takes entry %0d", what, entry));
          load_model_repair(m);
          row_ops = 0;
          foreach (port_logs[m].test_ops[t]) begin
            if ((port_logs[m].test_op_addr[t] >> mem_col_bits(m)) == row) row_ops++;
            if (port_logs[m].test_ops[t] < released + r + 3)
              tb_fail($sformatf("%s: test operation in cycle %0d, collar in service from %0d",
                                what, port_logs[m].test_ops[t], released + r + 3));
          end
          tb_check(row_ops == 2 << mem_col_bits(m),
                   $sformatf("%s: %0d repair window operations in the row", what, row_ops));
        end else begin
          tb_check(swrep_of(last_read()) == SWREP_REFUSED,
                   $sformatf("%s: target 0 for a memory in service ended with code %0d", what,
                             swrep_of(last_read())));
          tb_check(port_logs[m].repair_changes.size() == 0,
                   {what, ": repair outputs changed after a refused request"});
        end
        expect_repair_irq(1'b0, what);
        check_repair_outputs(m, what);
        check_repair_words(m);

        // every word of the row reads back the data written before the RELEASE
        quiet(m);
        check_row_reads(m, row);
        set_traffic(m, 0.3);
      end
    end
    race_counts({"SW_REPAIR after RELEASE, ", stages_text(m)},
                "before the collar's return to service", early, "after it", late);
  end
  wait_cycles(200);
  stop_traffic();
  check_traffic_seen(all_mems_mask());
endtask

//-------------------------------------------------------------------------------------------------
// One boot load per collar reset

task automatic test_collar_if_single_boot();
  longint tail;
  int acks;
  int cut;
  int whole;
  for (int m = 0; m < NUM_MEMS; m++)
    set_fuse_record(m, random_repair(m, $urandom_range(1), $urandom_range(1)));
  start_port_logs();
  bring_up();
  traffic_except(0, 0.3);

  // power-up: one load, then nothing more
  check_load(0, cycle_now(), all_mems_mask(), "boot at power-up");
  tail = port_logs[0].ready_rises[$] - fuse_ack_cycles[$];
  $display("func_ready_o rose %0d cycles after the last fuse acknowledge", tail);
  tb_check(fuse_acks_since(0) == 2 * NUM_MEMS,
           $sformatf("%0d fuse acknowledges at power-up", fuse_acks_since(0)));
  begin
    longint from;
    from = cycle_now();
    wait_cycles(4000);
    check_load(from, cycle_now(), 0, "after the boot load");
  end
  check_boot_state();

  // rst_ni alone with every repair loaded loads nothing
  begin
    longint fall;
    short_rst(2, fall);
    check_pready_rise();
    wait_cycles(4000);
    check_load(fall, cycle_now(), 0, "after rst_ni alone");
    reg_write(ra("IRQ_ENABLE"), IRQ_DONE | IRQ_FAIL | IRQ_REPAIR);
  end

  // mem_rst_ni alone: one load of every collar
  begin
    longint from;
    from = cycle_now();
    pulse_mem_rst(2);
    wait_all_ready(mem_rst_release_cycle);
    wait_check_enable(1'b1);
    wait_cycles(4000);
    check_load(from, cycle_now(), all_mems_mask(), "after mem_rst_ni alone");
    foreach (fuse_request_cycles[i])
      if (fuse_request_cycles[i] >= from)
        $display("fuse request of word %0d in cycle %0d", fuse_request_addrs[i],
                 fuse_request_cycles[i]);

    // the sweep below counts from the last acknowledge of this sequence, however many it has
    acks = fuse_acks_since(from);
    tail = port_logs[0].ready_rises[$] - fuse_ack_cycles[$];
    $display("after mem_rst_ni alone: %0d acknowledges, func_ready_o %0d cycles after the last",
             acks, tail);
  end

  // rst_ni around the end of a boot load: collars without their repair get one more load
  cut = 0;
  whole = 0;
  for (int j = 0; j <= 12; j++) begin
    longint reset_from;
    longint last_ack;
    longint fall;
    int unloaded;
    string what;
    for (int m = 0; m < NUM_MEMS; m++)
      set_fuse_record(m, random_repair(m, $urandom_range(1), $urandom_range(1)));
    reset_from = cycle_now();
    pulse_mem_rst(2);
    while (fuse_acks_since(reset_from) < acks) @(tb_cb);
    last_ack = fuse_ack_cycles[$];
    wait_cycles(tail - 8 + j);
    short_rst(2, fall);
    what = $sformatf("rst_ni %0d cycles after the last fuse acknowledge", fall - last_ack);
    check_load(reset_from, fall, all_mems_mask(), {what, ", first load"});

    // the repair-loaded flags are final once the controller's internal reset is released
    wait_cycles(3);
    unloaded = 0;
    for (int m = 0; m < NUM_MEMS; m++) if (tb_cb.func_ready[m] !== 1'b1) unloaded |= 1 << m;
    if (unloaded != 0) cut++;
    else whole++;
    check_pready_rise();
    wait_all_ready(rst_release_cycle);
    wait_check_enable(1'b1);
    wait_cycles(4000);
    check_load(fall, cycle_now(), unloaded, $sformatf("%s, collars 0x%0h unloaded", what,
                                                     unloaded));
    reg_write(ra("IRQ_ENABLE"), IRQ_DONE | IRQ_FAIL | IRQ_REPAIR);
    check_boot_state();
  end
  race_counts("rst_ni at the end of a boot load", "with the load cut", cut, "with it whole",
              whole);
  stop_traffic();
  check_traffic_seen(all_mems_mask());
endtask

//-------------------------------------------------------------------------------------------------
// Latencies of the interface at the ports, for each stage count

task automatic test_collar_if_latency();
  int mems[$];
  if (NUM_MEMS == 1) mems = '{0};
  else mems = '{1, 11, 12, 3, 4};
  for (int m = 0; m < NUM_MEMS; m++)
    set_fuse_record(m, '{row0_en: 1'b1, row0: 2, row1_en: 1'b0, row1: 0, io_en: 1'b0, io: 0});
  start_port_logs();
  bring_up();
  traffic_except(0, 0.3);

  // a boot load drives the repair in the cycle func_ready_o rises
  begin
    longint fall;
    for (int m = 0; m < NUM_MEMS; m++) port_logs[m].clear();
    fall = cycle_now() + 1;
    pulse_mem_rst(3);
    wait_all_ready(mem_rst_release_cycle);
    wait_cycles(2);
    wait_check_enable(1'b1);
    for (int m = 0; m < NUM_MEMS; m++) begin
      longint rise;
      longint changed;
      rise = port_logs[m].ready_rises.size() > 0 ? port_logs[m].ready_rises[$] : -1;
      changed = port_logs[m].repair_changes.size() > 0 ? port_logs[m].repair_changes[$] : -1;
      tb_check(changed > 0 && port_logs[m].repair_values[$] == repair_value(repair[m]),
               $sformatf("memory %0d: outputs do not end on the fuse repair", m));
      tb_check(changed == rise && rise > 0,
               $sformatf("memory %0d: boot repair on the outputs in cycle %0d, func_ready_o rose in %0d",
                         m, changed, rise));
    end
  end

  foreach (mems[i]) begin
    int m;
    int r;
    int s;
    longint window_low;
    longint window_high;
    m = mems[i];
    r = req_stages(m);
    s = rsp_stages(m);
    window_low = -1;
    window_high = 1 << 30;
    alone_in_group(m);
    for (int run = 0; run < 4; run++) begin
      bit reads;
      int phase;
      int claimed;
      int offline;
      int dirty;
      int extra;
      longint refused;
      longint low;
      longint high;
      longint released;
      longint err_cycle;
      bit err;
      longint unsigned rdata;
      string what;
      reads = run >= 2;
      phase = run % 2;
      extra = reads ? 1 : 0;
      what = $sformatf("%s %s phase %0d", stages_text(m), reads ? "reads" : "writes", phase);

      // claim to the first refused transfer and to offline, and the batch's end to writes
      every_cycle(m, reads ? 0.0 : 1.0);
      select_mem(m);
      predict_prod(1, 0);
      clear_irq();
      port_logs[m].clear();
      bus_begin();
      bus_op(1'b1, ra("CMD"), CMD_RUN_PROD | (1 << CMD_GROUP_SHIFT));
      last_cmd_cycle = accesses[0].cycle;
      bus_op(1'b0, ra("MEM_STATUS"), 0, phase);
      poll_state_while(ra("MEM_STATUS"), STATE_SERVICE, 200);
      poll_state_while(ra("MEM_STATUS"), STATE_CLAIMED, 200);
      poll_state_while(ra("MEM_STATUS"), STATE_OFFLINE, 4 * mem_words(m));
      repeat (r + 4) bus_op(1'b0, ra("MEM_STATUS"));
      bus_end();

      claimed = first_state(ra("MEM_STATUS"), STATE_CLAIMED);
      offline = first_state(ra("MEM_STATUS"), STATE_OFFLINE);
      dirty = first_state(ra("MEM_STATUS"), STATE_DIRTY);
      refused = port_logs[m].first_transfer(last_cmd_cycle, 1'b1);
      low = read_before(claimed) + 1;
      high = accesses[claimed].cycle;
      if (read_before(offline) + 1 - (r + s + 4 + extra) > low)
        low = read_before(offline) + 1 - (r + s + 4 + extra);
      if (accesses[offline].cycle - (r + s + 4 + extra) < high)
        high = accesses[offline].cycle - (r + s + 4 + extra);
      $display("%s: claimed shown in %0d..%0d after CMD, first refusal %0d after CMD", what,
               low - last_cmd_cycle, high - last_cmd_cycle, refused - last_cmd_cycle);
      tb_check(low <= high,
               $sformatf("%s: claimed read in %0d, offline read in %0d, not %0d cycles apart", what,
                         accesses[claimed].cycle, accesses[offline].cycle, r + s + 4 + extra));
      tb_check(refused - r - 1 >= low && refused - r - 1 <= high,
               $sformatf("%s: first refused transfer in %0d, claim shown in %0d..%0d, %0d cycles expected",
                         what, refused, low, high, r + 1));
      begin
        int prior;
        prior = port_logs[m].transfer_at(refused - 1);
        tb_check(prior >= 0 && !port_logs[m].transfer_err[prior],
                 $sformatf("%s: no transfer accepted in cycle %0d, the one before the claim", what,
                           refused - 1));
      end
      if (low - last_cmd_cycle > window_low) window_low = low - last_cmd_cycle;
      if (high - last_cmd_cycle < window_high) window_high = high - last_cmd_cycle;
      if (!reads) begin
        longint accepted;
        accepted = port_logs[m].first_transfer(refused, 1'b0);
        tb_check(dirty >= 0, {what, ": dirty not shown after the batch"});
        tb_check(accepted - r - 1 > read_before(dirty) && accepted - r - 1 <= accesses[dirty].cycle,
                 $sformatf("%s: first write accepted in %0d, dirty shown in %0d..%0d, %0d cycles expected",
                           what, accepted, read_before(dirty) + 1, accesses[dirty].cycle, r + 1));
      end
      wait_done(run_budget_cycles);
      expect_state[m] = STATE_DIRTY;
      scoreboards[m].expect_refused_reads = 1'b1;
      check_run(0);

      // a refused read to the REFUSED bit
      quiet(m);
      reg_write(ra("REFUSED"), all_mems_mask());
      fork
        begin
          bus_begin();
          repeat (12) bus_op(1'b0, ra("REFUSED"), 0, (accesses.size() == 0) ? phase : 0);
          bus_end();
        end
        begin
          wait_cycles(2);
          traffic[m].access(1'b0, $urandom_range(mem_words(m) - 1), 0, 0, err, rdata);
        end
      join
      err_cycle = traffic[m].last_transfer_cycle + 1;
      tb_check(err, {what, ": read of the dirty memory not refused"});
      foreach (accesses[a])
        if (accesses[a].data[m] != (accesses[a].cycle >= err_cycle + s + 3))
          tb_fail($sformatf("%s: REFUSED bit %0d in cycle %0d, func_err_o in %0d, set from %0d",
                            what, accesses[a].data[m], accesses[a].cycle, err_cycle,
                            err_cycle + s + 3));

      // a chain update to STATUS done
      begin
        longint written;
        longint changed;
        int row;
        row = 8 + run;
        port_logs[m].clear();
        bus_begin();
        bus_op(1'b1, ra("SW_REPAIR"), m | (SWREP_ROW1 << SWREP_TARGET_SHIFT) | SWREP_ENABLE |
                                      (row << SWREP_VALUE_SHIFT));
        written = accesses[0].cycle;
        bus_op(1'b0, ra("STATUS"), 0, phase);
        poll_swrep_while_busy(6000);
        bus_end();
        if (repair[m].row1_en) void_row(m, repair[m].row1);
        repair[m].row1_en = 1'b1;
        repair[m].row1 = row;
        model_repair(m);
        void_row(m, row);
        changed = single_repair_change(m, written, repair_value(repair[m]), what);
        check_done_timing(changed, what);
        $display("%s: repair outputs changed %0d cycles after SW_REPAIR", what, changed - written);
      end

      // RELEASE to the first accepted read
      quiet(m);
      every_cycle(m, 0.0);
      wait_cycles(4);
      port_logs[m].clear();
      bus_begin();
      bus_op(1'b1, ra("RELEASE"), 1 << m, phase);
      bus_op(1'b0, ra("MEM_STATUS"));
      bus_end();
      released = accesses[0].cycle;
      expect_state[m] = STATE_SERVICE;
      test_words_zero(m);
      scoreboards[m].release_words(released);
      tb_check(state_of(accesses[1].data) == STATE_SERVICE,
               $sformatf("%s: MEM_STATUS state %0d two cycles after RELEASE", what,
                         state_of(accesses[1].data)));
      wait_cycles(r + 8);
      begin
        int prior;
        int at;
        prior = port_logs[m].transfer_at(released + r + 2);
        at = port_logs[m].transfer_at(released + r + 3);
        tb_check(prior >= 0 && port_logs[m].transfer_err[prior],
                 $sformatf("%s: read in cycle %0d not refused, RELEASE in %0d", what,
                           released + r + 2, released));
        tb_check(at >= 0 && !port_logs[m].transfer_err[at] &&
                 port_logs[m].first_transfer(released + r + 3, 1'b1) < 0,
                 $sformatf("%s: reads from cycle %0d not all accepted, RELEASE in %0d", what,
                           released + r + 3, released));
      end
      set_traffic(m, 0.3);
    end
    $display("%s: claim shown %0d..%0d cycles after the CMD write over all runs", stages_text(m),
             window_low, window_high);
    tb_check(window_low <= window_high,
             $sformatf("%s: the runs disagree on the cycle the claim was shown", stages_text(m)));
  end
  wait_cycles(200);
  stop_traffic();
  check_traffic_seen(all_mems_mask());
endtask

//-------------------------------------------------------------------------------------------------
function automatic bit is_collar_if_test(string name);
  /*verilator no_inline_task*/
  return name inside {"collar_if_sw_repair_after_rst", "collar_if_status_two_batches",
                      "collar_if_refused_before_memrst", "collar_if_release_before_rst",
                      "collar_if_release_in_memrst", "collar_if_row_repair_memrst",
                      "collar_if_claim_at_rst", "collar_if_release_then_repair",
                      "collar_if_single_boot", "collar_if_latency"};
endfunction

task automatic run_collar_if_test(string name);
  case (name)
    "collar_if_sw_repair_after_rst": test_collar_if_sw_repair_after_rst();
    "collar_if_status_two_batches": test_collar_if_status_two_batches();
    "collar_if_refused_before_memrst": test_collar_if_refused_before_memrst();
    "collar_if_release_before_rst": test_collar_if_release_before_rst();
    "collar_if_release_in_memrst": test_collar_if_release_in_memrst();
    "collar_if_row_repair_memrst": test_collar_if_row_repair_memrst();
    "collar_if_claim_at_rst": test_collar_if_claim_at_rst();
    "collar_if_release_then_repair": test_collar_if_release_then_repair();
    "collar_if_single_boot": test_collar_if_single_boot();
    "collar_if_latency": test_collar_if_latency();
    default: tb_fail($sformatf("no test named %s", name));
  endcase
endtask
