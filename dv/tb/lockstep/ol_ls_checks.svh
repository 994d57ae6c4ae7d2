// Checks of every run of tb_lockstep, against the reference model

// Reference model and program builders
import "DPI-C" function int lsm_init(input int words, input int unsigned boot_addr);
import "DPI-C" function int lsm_reboot(input int unsigned boot_addr);
import "DPI-C" function int unsigned lsm_mem_read(input int unsigned addr);
import "DPI-C" function int lsm_mem_write(input int unsigned addr, input int unsigned data);
import "DPI-C" function int lsm_set_error_word(input int unsigned addr, input int on);
import "DPI-C" function int lsm_error_word(input int unsigned addr);
import "DPI-C" function void lsm_raise_irq(input int unsigned lines);
import "DPI-C" function int lsm_step();
import "DPI-C" function int lsm_interrupt();
import "DPI-C" function int lsm_steps();
import "DPI-C" function int lsm_halted();
import "DPI-C" function int unsigned lsm_pc();
import "DPI-C" function int unsigned lsm_reg(input int index);
import "DPI-C" function int lsm_record(
  input int n, output int unsigned pc, output int unsigned next_pc, output int flags,
  output int w0_valid, output int w0_index, output int unsigned w0_data, output int w1_valid,
  output int w1_index, output int unsigned w1_data);
import "DPI-C" function int lsm_access(
  input int n, output int kind, output int device, output int unsigned addr, output int be,
  output int unsigned data, output int err, output int replayed);
import "DPI-C" function int unsigned lsm_state_at(input int n, input int index);
import "DPI-C" function int lsm_stores_upto(input int n);
import "DPI-C" function int lsm_devices_upto(input int n);
import "DPI-C" function void lsm_query_clear();
import "DPI-C" function int lsm_query_set(input int index, input int unsigned data);
import "DPI-C" function int lsm_query_match(input int from);
import "DPI-C" function int lsm_query_first_diff(input int n);
import "DPI-C" function int lsm_rewind(input int n);
import "DPI-C" function int lsm_dev_count();
import "DPI-C" function int lsm_dev_at(
  input int i, output int write, output int unsigned addr, output int be,
  output int unsigned data, output int err);
import "DPI-C" function int lsm_trace_count();
import "DPI-C" function int lsm_fifo_pops();
import "DPI-C" function int lsm_slow_reads();
import "DPI-C" function int lsm_bus_errors(output int unsigned last_addr);
import "DPI-C" function int unsigned lsm_enc_r(input int op, input int a, input int b, input int c);
import "DPI-C" function int unsigned lsm_enc_i(input int op, input int a, input int b,
                                               input int imm14);
import "DPI-C" function int unsigned lsm_enc_j(input int op, input int a, input int imm20);
import "DPI-C" function int lsp_radar(input int unsigned seed, input int words,
                                      input int unsigned boot_addr);
import "DPI-C" function int lsp_polling(input int unsigned seed, input int words,
                                        input int unsigned boot_addr);
import "DPI-C" function int lsp_interrupt(input int unsigned seed, input int words,
                                          input int unsigned boot_addr);
import "DPI-C" function int lsp_store_load(input int unsigned seed, input int words,
                                           input int unsigned boot_addr);
import "DPI-C" function int lsp_store_burst(input int unsigned seed, input int words,
                                            input int unsigned boot_addr);
import "DPI-C" function int lsp_load_burst(input int unsigned seed, input int words,
                                           input int unsigned boot_addr);
import "DPI-C" function int lsp_fence(input int unsigned seed, input int words,
                                      input int unsigned boot_addr);
import "DPI-C" function int lsp_code_write(input int unsigned seed, input int words,
                                           input int unsigned boot_addr);
import "DPI-C" function int lsp_fetch_error(input int unsigned seed, input int words,
                                            input int unsigned boot_addr);
import "DPI-C" function int lsp_load_error(input int unsigned seed, input int words,
                                           input int unsigned boot_addr);
import "DPI-C" function int lsp_traps(input int unsigned seed, input int words,
                                      input int unsigned boot_addr);
import "DPI-C" function int lsp_long_loop(input int unsigned seed, input int words,
                                          input int unsigned boot_addr, input int iterations);
import "DPI-C" function int lsp_random(input int unsigned seed, input int words,
                                       input int unsigned boot_addr, input int length,
                                       input int options);
import "DPI-C" function int lsp_error_count();
import "DPI-C" function int unsigned lsp_error_at(input int i);

localparam int LSM_OK = 0;
localparam int LSM_ERR_HALTED = -4;
localparam int LSM_ERR_IE = -5;
localparam int LSM_NO_MATCH = -9;
localparam int LSM_PC_INDEX = 64;
localparam int LSM_KIND_LOAD = 0;
localparam int LSM_KIND_STORE = 1;
localparam int LSM_KIND_FENCE = 2;
localparam bit [31:0] TRAP_VECTOR = 32'h0000_0100;
localparam int STATUS_WORD = 15;
localparam int EPC_WORD = 14;
localparam int RING = 256;

// Histories of both cores: record k (1 up) of the current run since the last restore, the
// cycle it was seen, and whether the shadow gave the same record D cycles later with its whole
// compare cycle equal
retire_t p_rec[int];
longint p_rec_cycle[int];
bit rec_matched[int];
int p_count = 0;
int s_count = 0;

// Cycle samples of both cores, for the compare the testbench does itself
core_out_t p_out_ring[RING];
core_out_t s_out_ring[RING];
logic [$bits(core_in_t)+IRQS-1:0] p_in_ring[RING];

// The last restore and the checkpoint it showed
bit [31:0] restore_words[MAX_STATE_WORDS];
int restore_next = -1;
longint p_rst_rise = -1;
longint restore_last_cycle = -1;
longint restore_flag_cycle = -1;
int last_restore_n = 0;
int s_restore_n[$];
int restores = 0;
bit start_pending = 1'b0;
int unsigned boot_addr_model = 0;
bit model_ready = 1'b0;

// SoC side since the last START: stores sent, and device accesses since power-up
int soc_stores = 0;
int soc_devices = 0;
int dev_checked = 0;
bit soc_dev_write[int];
bit [31:0] soc_dev_addr[int];
bit [3:0] soc_dev_be[int];
bit [31:0] soc_dev_data[int];
bit soc_dev_err[int];
longint soc_data_first = -1;
soc_req_t soc_data_before = '0;
bit soc_data_waiting = 1'b0;

// The primary's device loads, for the send-after-verification check
longint p_devload_cycle[$];
bit [31:0] p_devload_addr[$];
bit p_devload_matched[$];

// Observations for the tests
int rollback_pulses = 0;
longint last_flag_cycle = -1;
longint last_fetch_en_rise = -1;
int model_divergences = 0;
int interrupts_taken = 0;
// Set by the tests that break the core contract on purpose, where a store may be released by the
// wrong record before the block sees the break
bit contract_broken = 1'b0;

function automatic void check_fail(string reason);
  /*verilator no_inline_task*/
  tb_fail(reason);
endfunction

// Model control
function automatic void model_start(int unsigned boot);
  /*verilator no_inline_task*/
  boot_addr_model = boot;
  model_ready = 1'b1;
endfunction

// A START that was taken: the model boots again, and the restore that follows must show state 0
function automatic void note_start();
  /*verilator no_inline_task*/
  start_pending = 1'b1;
endfunction

function automatic bit is_interrupt_entry(retire_t record);
  /*verilator no_inline_task*/
  return record.next_pc == TRAP_VECTOR && record.write1.valid &&
      record.write1.index == STATUS_WORD && record.write1.data[7:4] == 4'd1 &&
      record.write0.valid && record.write0.index == EPC_WORD;
endfunction

// Advance the model to record k of the primary, taking an interrupt where the record shows one
function automatic void model_follow(int k, retire_t record);
  /*verilator no_inline_task*/
  int result;
  if (!model_ready || lsm_steps() >= k) return;
  // A primary that runs past the model's HALT is wrong, and is judged when its records are
  // verified or undone
  if (lsm_steps() != k - 1) begin
    model_divergences++;
    return;
  end
  result = LSM_ERR_IE;
  if (is_interrupt_entry(record)) begin
    result = lsm_interrupt();
    if (result == LSM_OK) interrupts_taken++;
  end
  if (result != LSM_OK) result = lsm_step();
  if (result == LSM_ERR_HALTED) model_divergences++;
  else if (result != LSM_OK) check_fail($sformatf("model step %0d failed with %0d", k, result));
  check_devices();
endfunction

function automatic bit record_equal(int k, retire_t record, output string text);
  /*verilator no_inline_task*/
  int unsigned pc, next_pc, w0_data, w1_data;
  int flags, w0_valid, w0_index, w1_valid, w1_index;
  retire_t expected;
  if (lsm_record(k, pc, next_pc, flags, w0_valid, w0_index, w0_data, w1_valid, w1_index,
                 w1_data) < 0) begin
    text = $sformatf("record %0d is not in the model", k);
    return 1'b0;
  end
  expected = '0;
  expected.valid = 1'b1;
  expected.flags = retire_flags_t'(flags[2:0]);
  expected.next_pc = next_pc;
  expected.write0 = '{w0_valid[0], INDEX_W'(w0_index), w0_data};
  expected.write1 = '{w1_valid[0], INDEX_W'(w1_index), w1_data};
  text = $sformatf("record %0d (pc 0x%08h): 0x%0h, model 0x%0h", k, pc, record, expected);
  return record === expected;
endfunction

// Device accesses seen at the SoC against the model's, each once and in order
function automatic void check_devices();
  /*verilator no_inline_task*/
  int write, be, err;
  int unsigned addr, data;
  int available;
  if (!model_ready) return;
  available = lsm_dev_count();
  if (available < dev_checked)
    check_fail($sformatf("the model undid device access %0d, which the SoC has seen", available));
  while (dev_checked < soc_devices && dev_checked < available) begin
    void'(lsm_dev_at(dev_checked, write, addr, be, data, err));
    if (soc_dev_write[dev_checked] != write[0] || soc_dev_addr[dev_checked] != {addr[31:2], 2'b00} ||
        soc_dev_be[dev_checked] != 4'(be) || soc_dev_err[dev_checked] != err[0] ||
        (!err[0] && soc_dev_data[dev_checked] != data))
      check_fail($sformatf(
                 "device access %0d: SoC %s 0x%08h be %b data 0x%08h err %b, model %s 0x%08h be %b data 0x%08h err %b",
                 dev_checked, soc_dev_write[dev_checked] ? "write" : "read",
                 soc_dev_addr[dev_checked], soc_dev_be[dev_checked], soc_dev_data[dev_checked],
                 soc_dev_err[dev_checked], write[0] ? "write" : "read", addr, 4'(be), data,
                 err[0]));
    dev_checked++;
  end
endfunction

// Instruction of the j-th store (0 up) since boot, or 0 when the model has not reached it
function automatic int store_instruction(int j);
  /*verilator no_inline_task*/
  int low, high, middle;
  high = lsm_steps();
  if (high < 1 || lsm_stores_upto(high) < j + 1) return 0;
  low = 1;
  while (low < high) begin
    middle = (low + high) / 2;
    if (lsm_stores_upto(middle) >= j + 1) high = middle;
    else low = middle + 1;
  end
  return low;
endfunction

// A store accepted by the SoC: the model's next store, behind a verified record
function automatic void check_store(soc_req_t request, longint first_cycle);
  /*verilator no_inline_task*/
  int n, kind, device, be, err, replayed;
  int unsigned addr, data;
  if (!model_ready) return;
  n = store_instruction(soc_stores);
  if (n == 0) begin
    check_fail($sformatf("store %0d to 0x%08h sent before the primary retired a store for it",
                         soc_stores, request.addr));
    return;
  end
  void'(lsm_access(n, kind, device, addr, be, data, err, replayed));
  if (kind != LSM_KIND_STORE || request.addr[31:2] != addr[31:2] || request.be != 4'(be) ||
      request.wdata != data)
    check_fail($sformatf(
               "store %0d (instruction %0d): SoC 0x%08h be %b data 0x%08h, model 0x%08h be %b data 0x%08h",
               soc_stores, n, request.addr, request.be, request.wdata, addr, 4'(be), data));
  if (n > p_count || !p_rec_cycle.exists(n)) begin
    check_fail($sformatf("store of instruction %0d sent with no primary record for it", n));
  end else begin
    if ((!rec_matched.exists(n) || !rec_matched[n]) && !contract_broken)
      check_fail($sformatf("store of instruction %0d sent, but its record was never verified", n));
    else if (first_cycle < p_rec_cycle[n] + DELAY + 3 && !contract_broken)
      check_fail($sformatf(
                 "store of instruction %0d at the SoC in cycle %0d, its record at the primary in cycle %0d",
                 n, first_cycle, p_rec_cycle[n]));
  end
endfunction

// A device read must follow its own request, verified: the primary's request in cycle t with
// the shadow's equal in t + D reaches the SoC no earlier than t + D + 3. Device loads wait for
// everything older, so the newest load of the primary to that address is the one sent.
function automatic void check_device_read(soc_req_t request, longint first_cycle);
  /*verilator no_inline_task*/
  int found;
  found = -1;
  for (int i = p_devload_cycle.size() - 1; i >= 0; i--) begin
    if (p_devload_addr[i] == request.addr) begin
      found = i;
      break;
    end
  end
  if (found < 0) begin
    check_fail($sformatf("device read of 0x%08h with no device load of the primary",
                         request.addr));
    return;
  end
  if (!p_devload_matched[found])
    check_fail($sformatf("device read of 0x%08h whose request the shadow did not repeat",
                         request.addr));
  else if (p_devload_cycle[found] + DELAY + 3 > first_cycle)
    check_fail($sformatf("device read of 0x%08h at the SoC in cycle %0d, requested in cycle %0d",
                         request.addr, first_cycle, p_devload_cycle[found]));
  p_devload_cycle.delete(found);
  p_devload_addr.delete(found);
  p_devload_matched.delete(found);
endfunction

// A restore has written the checkpoint: it must be the model's state after some instruction n,
// with exactly the stores up to n sent
function automatic int match_checkpoint(bit [31:0] words[MAX_STATE_WORDS], bit [31:0] pc,
                                        int from, string what);
  /*verilator no_inline_task*/
  int n;
  int first;
  lsm_query_clear();
  for (int i = 0; i < STATE_WORDS; i++) void'(lsm_query_set(i, words[i]));
  void'(lsm_query_set(LSM_PC_INDEX, pc));
  n = lsm_query_match(from);
  while (n >= 0 && lsm_stores_upto(n) < soc_stores) n = lsm_query_match(n + 1);
  if (n < 0 || lsm_stores_upto(n) != soc_stores) begin
    first = lsm_query_first_diff(p_count < lsm_steps() ? p_count : lsm_steps());
    check_fail($sformatf(
               "%s: checkpoint (pc 0x%08h) is no model state from instruction %0d with %0d stores sent (model at %0d, primary at %0d, first difference from the last at index %0d)",
               what, pc, from, soc_stores, lsm_steps(), p_count, first));
    return -1;
  end
  return n;
endfunction

// Records up to n are verified: each must be the model's
int records_checked = 0;

function automatic void check_verified_records(int n);
  /*verilator no_inline_task*/
  string text;
  for (int k = records_checked + 1; k <= n; k++) begin
    if (!p_rec.exists(k)) continue;
    if (!record_equal(k, p_rec[k], text)) check_fail($sformatf("verified %s", text));
  end
  if (n > records_checked) records_checked = n;
endfunction

function automatic void restore_done(bit [31:0] pc);
  /*verilator no_inline_task*/
  int n;
  int from;
  restores++;
  if (!model_ready) begin
    s_restore_n.push_back(last_restore_n);
    return;
  end
  if (start_pending) begin
    void'(lsm_reboot(boot_addr_model));
    start_pending = 1'b0;
    last_restore_n = 0;
    records_checked = 0;
    soc_stores = 0;
  end
  from = last_restore_n;
  n = match_checkpoint(restore_words, pc, from, $sformatf("restore %0d", restores));
  if (n < 0) n = last_restore_n;
  check_verified_records(n);
  if (lsm_rewind(n) != LSM_OK) check_fail($sformatf("model rewind to %0d failed", n));
  check_devices();
  if (soc_devices > lsm_dev_count() + 1 ||
      (soc_devices == lsm_dev_count() + 1 && soc_dev_write[soc_devices-1]))
    check_fail($sformatf("restore at instruction %0d: %0d device accesses at the SoC, model %0d",
                         n, soc_devices, lsm_dev_count()));
  last_restore_n = n;
  p_count = n;
  s_restore_n.push_back(n);
endfunction

// Edges of clk_i with rst_ni high since its last assertion
int edges_out_of_reset = 0;

always @(posedge clk) begin
  if (rst_n !== 1'b1) edges_out_of_reset = 0;
  else edges_out_of_reset++;
end

always @(negedge rst_n) edges_out_of_reset = 0;

// Per-cycle sampling at the falling edge, where every signal of cycle c is stable
logic p_rst_before = 1'b0;
logic p_fetch_en_before = 1'b0;
int soc_device_seen = 0;
longint s_restore_cycle[$];

always @(negedge clk) begin
  longint c;
  core_out_t p_out;
  core_out_t s_out;
  core_in_t p_in;
  core_in_t s_in;
  c = cycle_now();

  // Alarm pair
  if (alarm_fatal !== 2'b01 && alarm_fatal !== 2'b10)
    check_fail($sformatf("alarm_fatal_o reads %b", alarm_fatal));

  // Reset values, and nothing accepted until two edges after the release
  if (rst_n !== 1'b1) begin
    if ({p_rst_n, s_rst_n, p_fetch_en, s_fetch_en, p_fetch_ready, p_data_ready, s_fetch_ready,
         s_data_ready, soc_fetch_req.valid, soc_data_req.valid, p_fetch_rsp.valid,
         p_data_rsp.valid, s_fetch_rsp.valid, s_data_rsp.valid, pready, pslverr, irq,
         alarm_rollback} !== '0 || p_irq !== '0 || s_irq !== '0 || alarm_fatal !== 2'b01)
      check_fail($sformatf(
                 "outputs in reset: resets %b%b, fetch enables %b%b, readies %b%b%b%b, SoC valids %b%b, responses %b%b%b%b, pready %b, pslverr %b, irq %b, alarms %b %b, core irqs %h %h",
                 p_rst_n, s_rst_n, p_fetch_en, s_fetch_en, p_fetch_ready, p_data_ready,
                 s_fetch_ready, s_data_ready, soc_fetch_req.valid, soc_data_req.valid,
                 p_fetch_rsp.valid, p_data_rsp.valid, s_fetch_rsp.valid, s_data_rsp.valid, pready,
                 pslverr, irq, alarm_rollback, alarm_fatal, p_irq, s_irq));
  end else if (edges_out_of_reset < 2) begin
    if ({p_fetch_ready, p_data_ready, soc_fetch_req.valid, soc_data_req.valid, pready} !== '0)
      check_fail($sformatf(
                 "before the block has left reset: readies %b%b, SoC valids %b%b, pready %b",
                 p_fetch_ready, p_data_ready, soc_fetch_req.valid, soc_data_req.valid, pready));
  end

  // Samples for the testbench's own compare
  p_out = '{p_fetch_req, p_data_req, p_retire, p_status};
  s_out = '{s_fetch_req, s_data_req, s_retire, s_status};
  p_in = '{p_rst_n, p_fetch_en, p_restore, p_fetch_ready, p_fetch_rsp, p_data_ready, p_data_rsp};
  s_in = '{s_rst_n, s_fetch_en, s_restore, s_fetch_ready, s_fetch_rsp, s_data_ready, s_data_rsp};
  p_out_ring[c%RING] = p_out;
  s_out_ring[c%RING] = s_out;
  p_in_ring[c%RING] = {p_in, p_irq};

  // Shadow inputs: the primary's, D cycles later
  if (rst_n === 1'b1 && edges_out_of_reset >= DELAY + 2 &&
      {s_in, s_irq} !== p_in_ring[(c-DELAY)%RING])
    check_fail($sformatf("shadow inputs 0x%0h differ from the primary's 0x%0h of cycle %0d",
                         {s_in, s_irq}, p_in_ring[(c-DELAY)%RING], c - DELAY));

  // Rollback alarm, one cycle after the flag
  if (alarm_rollback === 1'b1) begin
    rollback_pulses++;
    last_flag_cycle = c - 1;
  end

  // Restore writes: words 0 to W - 1, then the PC, in consecutive cycles from the reset's rise,
  // and the fetch enable in the cycle after the last
  if (p_rst_n === 1'b1 && p_rst_before !== 1'b1) begin
    p_rst_rise = c;
    restore_next = 0;
  end
  if (p_rst_n !== 1'b1) restore_next = -1;
  if (p_restore.valid === 1'b1) begin
    if (p_rst_n !== 1'b1 || p_fetch_en === 1'b1)
      check_fail("restore write with the primary in reset or fetching");
    else if (restore_next < 0 || restore_next > STATE_WORDS)
      check_fail("restore write outside a restore");
    else if (restore_next == 0 && c > p_rst_rise + 1)
      check_fail($sformatf("first restore write %0d cycles after the primary's reset rose",
                           c - p_rst_rise));
    else if (restore_next < STATE_WORDS &&
             (p_restore.pc || p_restore.index != INDEX_W'(restore_next)))
      check_fail($sformatf("restore write %0d has pc %b index %0d", restore_next, p_restore.pc,
                           p_restore.index));
    else if (restore_next == STATE_WORDS && !p_restore.pc)
      check_fail("the last restore write is not the PC");
    else if (restore_next > 0 && restore_last_cycle != c - 1)
      check_fail("restore writes are not in consecutive cycles");
    if (restore_next >= 0 && restore_next < STATE_WORDS)
      restore_words[restore_next] = p_restore.data;
    if (restore_next == STATE_WORDS) begin
      restore_next = -1;
      p_devload_cycle.delete();
      p_devload_addr.delete();
      p_devload_matched.delete();
      restore_done(p_restore.data);
      s_restore_cycle.push_back(c);
    end else if (restore_next >= 0) begin
      restore_next++;
    end
    restore_last_cycle = c;
  end
  if (p_fetch_en === 1'b1 && p_fetch_en_before !== 1'b1) begin
    last_fetch_en_rise = c;
    if (restore_last_cycle != c - 1 || restore_next >= 0)
      check_fail("fetch enable rose, but not in the cycle after the last restore write");
  end
  p_rst_before = p_rst_n;
  p_fetch_en_before = p_fetch_en;

  // Shadow restore: its history continues from the instruction of the primary's restore
  if (s_restore.valid === 1'b1 && s_restore.pc === 1'b1) begin
    while (s_restore_cycle.size() > 0 && s_restore_cycle[0] < c - DELAY) begin
      void'(s_restore_cycle.pop_front());
      void'(s_restore_n.pop_front());
    end
    if (s_restore_cycle.size() > 0 && s_restore_cycle[0] == c - DELAY) begin
      void'(s_restore_cycle.pop_front());
      s_count = s_restore_n.pop_front();
    end
  end

  // Primary records
  if (p_retire.valid === 1'b1 && p_rst_n === 1'b1) begin
    p_count++;
    p_rec[p_count] = p_retire;
    p_rec_cycle[p_count] = c;
    rec_matched[p_count] = 1'b0;
    model_follow(p_count, p_retire);
  end

  // Shadow records: verified only when the whole compare cycle matched
  if (s_retire.valid === 1'b1 && s_rst_n === 1'b1) begin
    s_count++;
    if (p_rec_cycle.exists(s_count) && p_rec_cycle[s_count] == c - DELAY &&
        p_out_ring[(c-DELAY)%RING] === s_out)
      rec_matched[s_count] = 1'b1;
  end

  // Device loads of the primary, and their shadow twins D cycles later
  if (p_data_req.valid === 1'b1 && p_data_ready === 1'b1 && p_data_req.kind == KIND_LOAD &&
      p_data_req.addr >= 32'h8000_0000) begin
    p_devload_cycle.push_back(c);
    p_devload_addr.push_back(p_data_req.addr);
    p_devload_matched.push_back(1'b0);
  end
  if (s_data_req.valid === 1'b1 && s_data_ready === 1'b1 && s_rst_n === 1'b1) begin
    for (int i = 0; i < p_devload_cycle.size(); i++)
      if (p_devload_cycle[i] == c - DELAY && p_out_ring[(c-DELAY)%RING] === s_out)
        p_devload_matched[i] = 1'b1;
  end

  // SoC data transactions: stores against the model when they are accepted
  if (soc_data_req.valid === 1'b1 && (!soc_data_waiting || soc_data_req !== soc_data_before))
    soc_data_first = c;
  if (soc_data_req.valid === 1'b1 && soc_data_ready === 1'b1 && rst_n === 1'b1) begin
    if (soc_data_req.write) begin
      check_store(soc_data_req, soc_data_first);
      soc_stores++;
    end else if (soc_data_req.addr >= 32'h8000_0000) begin
      check_device_read(soc_data_req, soc_data_first);
    end
    soc_data_waiting = 1'b0;
  end else begin
    soc_data_waiting = soc_data_req.valid === 1'b1;
  end
  soc_data_before = soc_data_req;

  // Device accesses as the SoC model logged them at acceptance
  while (soc_device_seen < u_soc.device_log.size()) begin
    soc_dev_write[soc_devices] = u_soc.device_log[soc_device_seen].write;
    soc_dev_addr[soc_devices] = u_soc.device_log[soc_device_seen].addr;
    soc_dev_be[soc_devices] = u_soc.device_log[soc_device_seen].be;
    soc_dev_data[soc_devices] = u_soc.device_log[soc_device_seen].data;
    soc_dev_err[soc_devices] = u_soc.device_log[soc_device_seen].err;
    soc_devices++;
    soc_device_seen++;
  end
  check_devices();
end

// End of a run: the checkpoint through the window, the memory image, the device trace and
// the counters against the model
task automatic final_checks(bit expect_halted = 1'b1);
  /*verilator no_inline_task*/
  bit [31:0] words[MAX_STATE_WORDS];
  bit [31:0] pc;
  bit [31:0] value;
  int unsigned last_addr;
  int n;
  int errors;
  int mismatched;
  bit extra_fifo_read;

  read_checkpoint(words, pc);
  n = match_checkpoint(words, pc, last_restore_n, "final checkpoint");
  if (n < 0) return;
  // HALT leaves the state of the instruction before it, so the match may stop one short
  if (expect_halted && (lsm_halted() == 0 || lsm_query_first_diff(lsm_steps()) != -1 ||
                        lsm_stores_upto(lsm_steps()) != soc_stores))
    check_fail($sformatf("final checkpoint at instruction %0d, model halted %0d at %0d", n,
                         lsm_halted(), lsm_steps()));
  if (expect_halted && lsm_query_first_diff(lsm_steps()) == -1) n = lsm_steps();
  check_verified_records(n);
  void'(lsm_rewind(n));
  check_devices();

  mismatched = 0;
  for (int i = 0; i < 16384; i++) begin
    value = lsm_mem_read(i * 4);
    if (u_soc.mem[i] !== value) begin
      if (mismatched < 5)
        check_fail($sformatf("memory word 0x%04h: SoC 0x%08h, model 0x%08h", i * 4, u_soc.mem[i],
                             value));
      mismatched++;
    end
  end
  if (mismatched > 0) check_fail($sformatf("%0d memory words differ from the model", mismatched));

  // A run that ends without HALT may leave one device load sent and never retired
  extra_fifo_read = !expect_halted && soc_devices == lsm_dev_count() + 1 &&
      soc_dev_addr[soc_devices-1][31:2] == 30'h2000_0000 && !soc_dev_write[soc_devices-1];
  if (!(soc_devices == lsm_dev_count() && dev_checked == soc_devices) &&
      !(!expect_halted && soc_devices == lsm_dev_count() + 1 && !soc_dev_write[soc_devices-1]))
    check_fail($sformatf("%0d device accesses at the SoC, model %0d", soc_devices,
                         lsm_dev_count()));
  if (u_soc.trace_writes != lsm_trace_count())
    check_fail($sformatf("%0d traced device writes, model %0d", u_soc.trace_writes,
                         lsm_trace_count()));
  if (u_soc.fifo_reads != lsm_fifo_pops() + (extra_fifo_read ? 1 : 0))
    check_fail($sformatf("%0d FIFO pops, model %0d", u_soc.fifo_reads, lsm_fifo_pops()));
  errors = lsm_bus_errors(last_addr);
  reg_read(LS_REG_BUS_ERROR, value);
  if (int'(value[15:0]) != errors || value[31] != (errors > 0))
    check_fail($sformatf("BUS_ERROR 0x%08h, model %0d store bus errors", value, errors));
  if (errors > 0) reg_expect(LS_REG_BUS_ERROR_ADDR, last_addr, 32'hFFFF_FFFC, "BUS_ERROR_ADDR");
  $display("final checkpoint at instruction %0d: %0d stores, %0d device accesses, %0d restores",
           n, soc_stores, soc_devices, restores);
endtask

// Pin checks of the models, and the result line
function automatic void final_report();
  /*verilator no_inline_task*/
  if (u_soc.errors != 0) tb_fail($sformatf("%0d SoC port rule errors", u_soc.errors));
  if (u_soc.fetches_into_device != 0)
    tb_fail($sformatf("%0d fetches sent into the device range", u_soc.fetches_into_device));
  if (fail_count == 0) $display("TEST PASSED");
  else $display("TEST FAILED: %0d failures", fail_count);
endfunction
