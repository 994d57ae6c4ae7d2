// Setup, register access, configuration mirror and run checks, included in tb

// Geometry
function automatic int mem_words(int m);
  /*verilator no_inline_task*/
  return 1 << GEOM[m].addr_bits;
endfunction

function automatic int mem_width(int m);
  /*verilator no_inline_task*/
  return int'(GEOM[m].data_width);
endfunction

function automatic int mem_col_bits(int m);
  /*verilator no_inline_task*/
  return int'(GEOM[m].col_bits);
endfunction

function automatic int mem_addr_bits(int m);
  /*verilator no_inline_task*/
  return int'(GEOM[m].addr_bits);
endfunction

function automatic int mem_req_stages(int m);
  /*verilator no_inline_task*/
  return int'(GEOM[m].req_stages);
endfunction

function automatic int mem_rsp_stages(int m);
  /*verilator no_inline_task*/
  return int'(GEOM[m].rsp_stages);
endfunction

function automatic int all_mems_mask();
  /*verilator no_inline_task*/
  return (NUM_MEMS >= 32) ? -1 : ((1 << NUM_MEMS) - 1);
endfunction

// Expected results of a production run
typedef struct {
  int verdict;
  bit ff_valid;
  int ff_addr;
  int ff_element;
  int ff_step;
  bit ff_retention;
  longint unsigned ff_expected;
  longint unsigned ff_actual;
  longint unsigned misr;
} tb_result_t;

typedef struct {
  int mem;
  int addr;
  int element;
  int step;
  bit retention;
  longint unsigned mask;
} tb_log_t;

// The retention marks of FF_INFO and FIFO_POP are checked only where a test asks for them
bit check_retention_marks;

tb_result_t expect_result[MAX_MEMS];
int expect_verdict[MAX_MEMS];
int expect_state[MAX_MEMS];
bit in_run[MAX_MEMS];
tb_log_t expect_log[$];
tb_log_t popped_log[$];
bit expect_first_valid;
int expect_first_mem;
bit expect_any_fail;
int run_batches[$];
longint run_budget_cycles;
longint last_run_cycles;
longint last_cmd_cycle;

// Register map, by header name through the reference model
int unsigned reg_map[string];

function automatic int unsigned ra(string name);
  /*verilator no_inline_task*/
  if (!reg_map.exists(name)) begin
    tb_fail($sformatf("register %s is not in the register map", name));
    return 12'hFFC;
  end
  return reg_map[name];
endfunction

function automatic int unsigned ra_mem_cfg(int m);
  /*verilator no_inline_task*/
  return ra($sformatf("MEM_CFG(%0d)", m));
endfunction

function automatic int unsigned ra_ucode(int bank, int element);
  /*verilator no_inline_task*/
  return ra($sformatf("UCODE%0d(%0d)", bank, element));
endfunction

localparam int NUM_REG_NAMES = 32;
localparam string REG_NAMES[NUM_REG_NAMES] = '{
  "ID", "CMD", "STATUS", "IRQ_STATUS", "IRQ_ENABLE", "BUDGET", "ALG", "MODE", "SOFT_REPAIR",
  "RET_DELAY", "MEM_SEL", "RELEASE", "REFUSED", "VERDICT_LO", "VERDICT_HI", "FIFO_POP",
  "FIFO_MASK_LO", "FIFO_MASK_HI", "FUSE_ERR", "SW_REPAIR", "MEM_STATUS", "FF_INFO",
  "FF_EXP_LO", "FF_EXP_HI", "FF_ACT_LO", "FF_ACT_HI", "MISR_LO", "MISR_HI", "MISR_EXP_LO",
  "MISR_EXP_HI", "REPAIR_W0", "REPAIR_W1"
};

// Address map from the model. Every name must be known and every address aligned and distinct.
function automatic void load_register_map();
  /*verilator no_inline_task*/
  string names[$];
  int unsigned seen[int unsigned];
  foreach (REG_NAMES[i]) names.push_back(REG_NAMES[i]);
  for (int k = 0; k < MAX_MEMS; k++) names.push_back($sformatf("MEM_CFG(%0d)", k));
  for (int e = 0; e < NUM_ELEMS; e++) begin
    names.push_back($sformatf("UCODE0(%0d)", e));
    names.push_back($sformatf("UCODE1(%0d)", e));
  end
  foreach (names[i]) begin
    int unsigned addr;
    addr = olm_reg(names[i]);
    if (addr > 12'hFFC || addr[1:0] != 2'b00 || seen.exists(addr))
      tb_fail($sformatf("model address 0x%0h of %s is not a free aligned register address",
                        addr, names[i]));
    seen[addr] = 1;
    reg_map[names[i]] = addr;
  end
endfunction

// Drivers and per-memory classes
ol_apb_driver apb;
ol_jtag_driver jtag;

// Interrupt edge
longint irq_done_rise = -1;
bit irq_done_prev;

always @(tb_cb) begin
  if (tb_cb.irq_done && !irq_done_prev) irq_done_rise = cycle_now();
  irq_done_prev = tb_cb.irq_done;
end

// Register access over APB
task automatic reg_write(int unsigned addr, bit [31:0] data, bit expect_err = 1'b0,
                         bit [3:0] strb = 4'hF);
  /*verilator no_inline_task*/
  bit [31:0] rdata;
  bit err;
  apb.access(1'b1, 12'(addr), data, strb, rdata, err);
  if (err != expect_err)
    tb_fail($sformatf("APB write 0x%08h to 0x%03h: pslverr %0d, expected %0d", data, addr, err,
                      expect_err));
endtask

task automatic reg_read(int unsigned addr, output bit [31:0] data, input bit expect_err = 1'b0);
  /*verilator no_inline_task*/
  bit err;
  apb.access(1'b0, 12'(addr), 32'h0, 4'h0, data, err);
  if (err != expect_err)
    tb_fail($sformatf("APB read of 0x%03h: pslverr %0d, expected %0d", addr, err, expect_err));
endtask

task automatic reg_expect(int unsigned addr, bit [31:0] expected, bit [31:0] mask,
                          string what);
  /*verilator no_inline_task*/
  bit [31:0] data;
  reg_read(addr, data);
  if (((data ^ expected) & mask) != 0)
    tb_fail($sformatf("%s: read 0x%08h, expected 0x%08h under mask 0x%08h", what, data,
                      expected, mask));
endtask

// Configuration mirror: software's shadow copy and the active copy
typedef struct {
  int budget;
  int weight[MAX_MEMS];
  int group[MAX_MEMS];
  int alg;
  int background;
  int either_down;
  int addr_mode;
  int ret_delay;
} tb_cfg_t;

typedef struct {
  bit row0_en;
  int row0;
  bit row1_en;
  int row1;
  bit io_en;
  int io;
} tb_repair_t;

tb_cfg_t shadow_cfg;
tb_cfg_t active_cfg;
tb_repair_t repair[MAX_MEMS];

// Structs are printed field by field, because the coverage build cannot format an unpacked
// struct with %p.
function automatic string repair_text(tb_repair_t rep);
  /*verilator no_inline_task*/
  return $sformatf("rows %b/0x%0h %b/0x%0h io %b/%0d", rep.row0_en, rep.row0, rep.row1_en,
                   rep.row1, rep.io_en, rep.io);
endfunction

function automatic string log_text(tb_log_t entry);
  /*verilator no_inline_task*/
  return $sformatf("memory %0d address 0x%0h element %0d step %0d retention %0d mask 0x%0h",
                   entry.mem, entry.addr, entry.element, entry.step, entry.retention, entry.mask);
endfunction

function automatic string result_text(tb_result_t result);
  /*verilator no_inline_task*/
  return $sformatf({"verdict %0d, first fail %0d at 0x%0h element %0d step %0d retention %0d",
                    " expected 0x%0h actual 0x%0h, MISR 0x%0h"}, result.verdict,
                   result.ff_valid, result.ff_addr, result.ff_element, result.ff_step,
                   result.ff_retention, result.ff_expected, result.ff_actual, result.misr);
endfunction

int ucode[2][NUM_ELEMS];
longint unsigned misr_exp[MAX_MEMS];

// Production starts seen at the APB bus or the TAP. The memories of the started group, and those
// that a commit during the run moves into it, may be claimed from the start write on, so the
// functional monitor allows their refusals until RELEASE or a collar reset. The run counts as
// over at the done interrupt or a controller reset. A TAP write counts from its Update-DR,
// before the core has executed it.
int prod_group = -1;

function automatic void note_command(bit [31:0] command);
  /*verilator no_inline_task*/
  if (command[1:0] == CMD_RUN_PROD) prod_group = int'(command[7:4]);
  if (prod_group >= 0 && (command[1:0] == CMD_RUN_PROD || (command & CMD_COMMIT)))
    for (int m = 0; m < NUM_MEMS; m++)
      if (active_cfg.group[m] == prod_group || shadow_cfg.group[m] == prod_group)
        scoreboards[m].leave_service();
endfunction

always @(tb_cb) if (tb_cb.irq_done) prod_group = -1;

always @(negedge rst_n) prod_group = -1;

always @(apb_if.cb)
  if (apb_if.cb.pready && !apb_if.cb.pslverr && apb_if.psel && apb_if.penable &&
      apb_if.pwrite && apb_if.paddr == 12'(reg_map["CMD"]))
    note_command(apb_if.pwdata);

task automatic watch_tap_commands();
  /*verilator no_inline_task*/
  forever begin
    @(jtag.update_dr);
    if (jtag.updated[45] && jtag.updated[44] && jtag.updated[43:32] == 12'(reg_map["CMD"]))
      note_command(jtag.updated[31:0]);
  end
endtask

function automatic void reset_cfg_mirror();
  /*verilator no_inline_task*/
  shadow_cfg.budget = BUDGET_RESET;
  foreach (shadow_cfg.weight[m]) begin
    shadow_cfg.weight[m] = 0;
    shadow_cfg.group[m] = 0;
  end
  shadow_cfg.alg = ALG_ROM;
  shadow_cfg.background = 0;
  shadow_cfg.either_down = 0;
  shadow_cfg.addr_mode = 0;
  shadow_cfg.ret_delay = 0;
  active_cfg = shadow_cfg;
  foreach (misr_exp[m]) misr_exp[m] = 0;
endfunction

task automatic set_budget(int budget, bit expect_err = 1'b0);
  /*verilator no_inline_task*/
  reg_write(ra("BUDGET"), budget, expect_err);
  if (!expect_err) shadow_cfg.budget = budget & 8'hFF;
endtask

task automatic set_mem_cfg(int m, int weight, int group, bit expect_err = 1'b0);
  /*verilator no_inline_task*/
  reg_write(ra_mem_cfg(m), (group << MEMCFG_GROUP_SHIFT) | weight, expect_err);
  if (!expect_err) begin
    shadow_cfg.weight[m] = weight & 4'hF;
    shadow_cfg.group[m] = group & 4'hF;
  end
endtask

task automatic set_alg(int select, int background = 0, int either_down = 0,
                       bit expect_err = 1'b0);
  /*verilator no_inline_task*/
  reg_write(ra("ALG"), select | (background << ALG_BG_SHIFT) |
                       (either_down ? ALG_EITHER_DOWN : 0), expect_err);
  if (!expect_err) begin
    shadow_cfg.alg = select;
    shadow_cfg.background = background;
    shadow_cfg.either_down = either_down;
  end
endtask

task automatic set_ret_delay(int cycles);
  /*verilator no_inline_task*/
  reg_write(ra("RET_DELAY"), cycles);
  shadow_cfg.ret_delay = cycles;
endtask

task automatic set_mode(int addr_mode, bit expect_err = 1'b0);
  /*verilator no_inline_task*/
  reg_write(ra("MODE"), addr_mode ? MODE_ROW_FAST : 0, expect_err);
  if (!expect_err) shadow_cfg.addr_mode = addr_mode;
endtask

// A commit with no run active applies at once
task automatic commit_idle();
  /*verilator no_inline_task*/
  reg_write(ra("CMD"), CMD_COMMIT);
  active_cfg = shadow_cfg;
endtask

// Only memory m in group 1, every other memory in group 0 with weight 1
task automatic isolate(int m, int group = 1, int weight = 1);
  /*verilator no_inline_task*/
  for (int k = 0; k < NUM_MEMS; k++) set_mem_cfg(k, (k == m) ? weight : 1, (k == m) ? group : 0);
endtask

task automatic write_ucode(int bank, int element, int word, bit expect_err = 1'b0);
  /*verilator no_inline_task*/
  reg_write(ra_ucode(bank, element), word, expect_err);
  if (!expect_err) begin
    ucode[bank][element] = word & 16'h1FFF;
    olm_set_ucode(bank, element, word & 16'h1FFF);
  end
endtask

task automatic load_program(int bank, int words[$]);
  /*verilator no_inline_task*/
  for (int e = 0; e < NUM_ELEMS; e++) write_ucode(bank, e, (e < words.size()) ? words[e] : 0);
endtask

function automatic int uc_word(int order, int ops[$], bit last);
  /*verilator no_inline_task*/
  int word;
  word = order | ((ops.size() - 1) << UC_COUNT_SHIFT) | (last ? UC_LAST : 0);
  foreach (ops[k]) word |= ops[k] << (5 + 2 * k);
  return word;
endfunction

// Operation codes for uc_word: kind in bit 0, polarity in bit 1
localparam int OP_W0 = 0;
localparam int OP_R0 = 1;
localparam int OP_W1 = 2;
localparam int OP_R1 = 3;

// Repair
function automatic void model_repair(int m);
  /*verilator no_inline_task*/
  olm_set_repair(m, repair[m].row0_en, repair[m].row0, repair[m].row1_en, repair[m].row1,
                 repair[m].io_en, repair[m].io);
endfunction

function automatic bit [31:0] fuse_w0(tb_repair_t rep);
  /*verilator no_inline_task*/
  return 32'(rep.row0 & 12'hFFF) | (rep.row0_en ? FUSE_ROW0_EN : 0) |
         (32'(rep.row1 & 12'hFFF) << FUSE_ROW1_SHIFT) | (rep.row1_en ? FUSE_ROW1_EN : 0) |
         (32'(rep.io & 6'h3F) << FUSE_IO_SHIFT);
endfunction

function automatic bit [31:0] fuse_w1(tb_repair_t rep);
  /*verilator no_inline_task*/
  bit [31:0] word0;
  bit [31:0] word1;
  word0 = fuse_w0(rep);
  word1 = rep.io_en ? FUSE_W1_IO_EN : 0;
  word1[31:24] = word0[7:0] ^ word0[15:8] ^ word0[23:16] ^ word0[31:24] ^ word1[7:0] ^
                 word1[15:8] ^ word1[23:16];
  return word1;
endfunction

// Faults and contents

// Fault lists written at run time go to the folder that +scratch= names, which the test runner
// and the coverage script set to the run's own build folder
function automatic string scratch_file(string name);
  /*verilator no_inline_task*/
  string folder;
  if (!$value$plusargs("scratch=%s", folder)) begin
    tb_fail({"no +scratch= folder for the fault list ", name});
    folder = ".";
  end
  return {folder, "/", name};
endfunction

task automatic load_faults(string path);
  /*verilator no_inline_task*/
  if (olm_load_faults(path) < 0) tb_fail($sformatf("model refused the fault list %s", path));
  for (int m = 0; m < NUM_MEMS; m++) macro_command(m, MACRO_LOAD, 0, 0, path);
endtask

task automatic clear_faults();
  /*verilator no_inline_task*/
  olm_clear_faults();
  for (int m = 0; m < NUM_MEMS; m++) macro_command(m, MACRO_CLEAR);
endtask

task automatic preload_all();
  /*verilator no_inline_task*/
  for (int m = 0; m < NUM_MEMS; m++) begin
    for (int addr = 0; addr < mem_words(m); addr++) begin
      longint unsigned data;
      data = random_word(mem_width(m));
      scoreboards[m].preload(addr, data);
      olm_poke(m, addr, data);
    end
    macro_command(m, MACRO_PRELOAD);
  end
endtask

// Contents placed by the testbench, not through the DUT
task automatic preload_word(int m, int addr, longint unsigned data);
  /*verilator no_inline_task*/
  data &= width_mask(mem_width(m));
  scoreboards[m].preload(addr, data);
  olm_poke(m, addr, data);
  macro_command(m, MACRO_POKE, addr, data);
endtask

// Functional traffic
task automatic set_traffic(int m, real load, real write_share = 0.5);
  /*verilator no_inline_task*/
  traffic[m].set_load(load, write_share);
endtask

task automatic stop_traffic();
  /*verilator no_inline_task*/
  for (int m = 0; m < NUM_MEMS; m++) traffic[m].set_load(0.0);
  repeat (2) @(tb_cb);
endtask

task automatic traffic_except(int skip_mask, real load);
  /*verilator no_inline_task*/
  for (int m = 0; m < NUM_MEMS; m++)
    traffic[m].set_load(((skip_mask >> m) & 1) ? 0.0 : load);
endtask

task automatic wait_check_enable(bit enable);
  /*verilator no_inline_task*/
  for (int m = 0; m < NUM_MEMS; m++) traffic[m].check_wait = enable;
endtask

task automatic wait_cycles(int cycles);
  /*verilator no_inline_task*/
  repeat (cycles) @(tb_cb);
endtask

// Resets
longint rst_release_cycle;
longint mem_rst_release_cycle;

// Releases at a random point inside a clock cycle, as the inputs are asynchronous
task automatic release_at_random_phase(ref logic signal);
  #($urandom_range(1, 15_000) * 1ps);
  signal = 1'b1;
endtask

task automatic assert_at_random_phase(ref logic signal);
  #($urandom_range(1, 15_000) * 1ps);
  signal = 1'b0;
endtask

// func_ready_o is low from the moment mem_rst_ni falls, and once high after the release it stays
// high, since a collar that has reloaded its repair has no reason to drop it again
task automatic watch_ready_through_mem_rst();
  /*verilator no_inline_task*/
  bit was_high[NUM_MEMS];
  int stable;
  longint deadline;
  while (!mem_rst_n) begin
    @(tb_cb);
    if (!mem_rst_n && tb_cb.func_ready !== '0)
      tb_fail($sformatf("func_ready_o 0x%0h while mem_rst_ni is low", tb_cb.func_ready));
  end
  foreach (was_high[m]) was_high[m] = 1'b0;
  stable = 0;
  deadline = cycle_now() + 2048 + 64;
  while (stable < 64 && cycle_now() < deadline) begin
    @(tb_cb);
    if (!mem_rst_n) break;
    for (int m = 0; m < NUM_MEMS; m++) begin
      if (tb_cb.func_ready[m] === 1'b1) was_high[m] = 1'b1;
      else if (was_high[m])
        tb_fail($sformatf("memory %0d: func_ready_o fell again after the collar reset", m));
    end
    stable = (tb_cb.func_ready === {NUM_MEMS{1'b1}}) ? stable + 1 : 0;
  end
endtask

// A collar reset alone: functional data is void afterwards and every collar returns to service
task automatic pulse_mem_rst(int low_cycles);
  wait_check_enable(1'b0);
  assert_at_random_phase(mem_rst_n);
  fork
    watch_ready_through_mem_rst();
  join_none
  for (int m = 0; m < NUM_MEMS; m++) begin
    scoreboards[m].forget_all();
    scoreboards[m].expect_refused_reads = 1'b0;
    expect_state[m] = STATE_SERVICE;
  end
  $display("mem_rst_ni low at %0t (cycle %0d) for %0d cycles", $realtime, cycle_now(),
           low_cycles);
  wait_cycles(low_cycles);
  release_at_random_phase(mem_rst_n);
  mem_rst_release_cycle = cycle_now();
  $display("mem_rst_ni high at %0t (cycle %0d)", $realtime, mem_rst_release_cycle);
endtask

// pready_o rises within 6 cycles of the release and, the controller being out of reset, stays up
task automatic check_pready_rise();
  /*verilator no_inline_task*/
  int edges;
  edges = 0;
  do begin
    @(tb_cb);
    edges++;
  end while (!tb_cb.pready && edges < 64);
  if (edges > 6)
    tb_fail($sformatf("pready_o rose %0d cycles after rst_ni was released, at most 6 allowed",
                      edges));
  repeat (16) begin
    @(tb_cb);
    if (!rst_n) break;
    if (!tb_cb.pready) begin
      tb_fail("pready_o fell again after the controller reset");
      break;
    end
  end
endtask

task automatic wait_all_ready(longint from_cycle, int bound = 2048);
  /*verilator no_inline_task*/
  longint deadline;
  deadline = from_cycle + bound;
  while (tb_cb.func_ready !== {NUM_MEMS{1'b1}}) begin
    @(tb_cb);
    if (cycle_now() > deadline) begin
      tb_fail($sformatf("func_ready_o is 0x%0h %0d cycles after the later reset release",
                        tb_cb.func_ready, bound));
      return;
    end
  end
endtask

// order: 0 rst_ni first, 1 mem_rst_ni first, 2 both in one cycle
task automatic power_up(int order = -1);
  if (order < 0) order = $urandom_range(2);
  wait_check_enable(1'b0);
  if (rst_n || mem_rst_n) begin
    #($urandom_range(1, 15_000) * 1ps);
    for (int m = 0; m < NUM_MEMS; m++) begin
      scoreboards[m].forget_all();
      scoreboards[m].expect_refused_reads = 1'b0;
      expect_state[m] = STATE_SERVICE;
    end
  end
  rst_n = 1'b0;
  mem_rst_n = 1'b0;
  jtag_if.trst_n = 1'b0;
  wait_cycles(2);
  wait_cycles($urandom_range(4, 12));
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
  join
  wait_all_ready(rst_release_cycle > mem_rst_release_cycle ? rst_release_cycle :
                 mem_rst_release_cycle);
  apb.idle();
endtask

// Fuse box contents and the repair the collars must load
bit fuse_bad[MAX_MEMS];

task automatic set_fuse_record(int m, tb_repair_t rep, bit valid_record = 1'b1);
  /*verilator no_inline_task*/
  int word0;
  int word1;
  word0 = olm_fuse_word(0, valid_record, rep.row0_en, rep.row0, rep.row1_en, rep.row1, rep.io_en,
                        rep.io);
  word1 = olm_fuse_word(1, valid_record, rep.row0_en, rep.row0, rep.row1_en, rep.row1, rep.io_en,
                        rep.io);
  if (valid_record && (word0 != fuse_w0(rep) || word1 != fuse_w1(rep)))
    tb_fail($sformatf("fuse record of memory %0d: model 0x%08h 0x%08h, header fields 0x%08h 0x%08h",
                      m, word0, word1, fuse_w0(rep), fuse_w1(rep)));
  u_fuse.set_word(2 * m, word0);
  u_fuse.set_word(2 * m + 1, word1);
  fuse_bad[m] = !valid_record;
  if (valid_record) repair[m] = rep;
  else repair[m] = '{default: 0};
  model_repair(m);
endtask

// Words behind a spare that was never written are unknown to the scoreboard
function automatic void forget_repaired(int m);
  /*verilator no_inline_task*/
  if (repair[m].row0_en) scoreboards[m].forget_row(repair[m].row0, mem_col_bits(m));
  if (repair[m].row1_en) scoreboards[m].forget_row(repair[m].row1, mem_col_bits(m));
  if (repair[m].io_en && repair[m].io < mem_width(m)) scoreboards[m].forget_bit(repair[m].io);
endfunction

// Setup shared by every test
task automatic tb_setup();
  tck_period = TCK_PERIOD_MIN + $urandom_range(1, 400) * 1ps;
  tck_phase = $urandom_range(0, 62_000) * 1ps;
  tck_running = 1'b1;
  strap = 2'($urandom);

  olm_reset(NUM_MEMS);
  for (int m = 0; m < NUM_MEMS; m++)
    olm_set_geom(m, mem_addr_bits(m), mem_width(m), mem_col_bits(m));
  load_register_map();
  check_model_constants();
  reset_cfg_mirror();
  for (int m = 0; m < MAX_MEMS; m++) begin
    expect_state[m] = STATE_SERVICE;
    expect_verdict[m] = VERDICT_NONE;
    in_run[m] = 1'b0;
  end
  for (int e = 0; e < NUM_ELEMS; e++) begin
    ucode[0][e] = 0;
    ucode[1][e] = 0;
    olm_set_ucode(0, e, 0);
    olm_set_ucode(1, e, 0);
  end

  apb = new(apb_if);
  jtag = new(jtag_if);
  for (int m = 0; m < NUM_MEMS; m++) begin
    scoreboards[m] = new(m, mem_words(m), mem_width(m), mem_req_stages(m));
    monitors[m] = new(func_vifs[m], scoreboards[m], mem_col_bits(m));
    traffic[m] = new(func_vifs[m], m, mem_words(m), mem_width(m));
  end
  // Each object forks its own process. A fork here that named monitors[k] with a loop
  // variable k would hand every process the last k in Verilator.
  for (int m = 0; m < NUM_MEMS; m++) begin
    monitors[m].start();
    traffic[m].start();
  end
  fork
    watch_tap_commands();
  join_none

  preload_all();
  for (int m = 0; m < NUM_MEMS; m++) set_fuse_record(m, '{default: 0});
  apb.idle();
endtask

// Power-up with empty fuse records, interrupts on and the ID checked
task automatic bring_up();
  power_up();
  finish_bring_up();
endtask

task automatic finish_bring_up();
  /*verilator no_inline_task*/
  for (int m = 0; m < NUM_MEMS; m++) forget_repaired(m);
  reg_expect(ra("ID"), ID_VALUE, 32'hFFFF_FFFF, "ID");
  reg_write(ra("IRQ_ENABLE"), IRQ_DONE | IRQ_FAIL | IRQ_REPAIR);
  wait_check_enable(1'b1);
endtask

// The retention pass of the specification: write, pause, read, for each polarity
function automatic int retention_word(int element);
  /*verilator no_inline_task*/
  case (element)
    0: return uc_word(UC_ORDER_EITHER, '{OP_W0}, 1'b0);
    1: return uc_word(UC_ORDER_EITHER, '{OP_R0}, 1'b0);
    2: return uc_word(UC_ORDER_EITHER, '{OP_W1}, 1'b0);
    3: return uc_word(UC_ORDER_EITHER, '{OP_R1}, 1'b1);
    default: return 0;
  endcase
endfunction

function automatic int element_word(int alg, int element);
  /*verilator no_inline_task*/
  if (alg == ALG_ROM) return (element < 6) ? MARCH_CM_WORDS[element] : 0;
  if (alg == ALG_RAM0) return ucode[0][element];
  if (alg == ALG_RAM1) return ucode[1][element];
  return retention_word(element);
endfunction

function automatic int element_ops(int alg, int element);
  /*verilator no_inline_task*/
  return ((element_word(alg, element) >> UC_COUNT_SHIFT) & 3) + 1;
endfunction

function automatic int program_length(int alg);
  /*verilator no_inline_task*/
  for (int e = 0; e < NUM_ELEMS; e++)
    if (element_word(alg, e) & UC_LAST) return e + 1;
  return NUM_ELEMS;
endfunction

function automatic bit element_descending(int alg, int element, int either_down);
  /*verilator no_inline_task*/
  int order;
  order = element_word(alg, element) & 3;
  if (order == UC_ORDER_EITHER) return either_down != 0;
  return order == UC_ORDER_DOWN;
endfunction

function automatic int index_of_addr(int m, int addr, int addr_mode);
  /*verilator no_inline_task*/
  int row;
  int col;
  if (!addr_mode) return addr;
  row = addr >> mem_col_bits(m);
  col = addr & ((1 << mem_col_bits(m)) - 1);
  return (col << (mem_addr_bits(m) - mem_col_bits(m))) | row;
endfunction

// Issue order of an operation in a lockstep batch sized for batch_words
function automatic longint issue_key(int m, int element, int addr, int step, int batch_words,
                                     tb_cfg_t cfg);
  /*verilator no_inline_task*/
  int index;
  int position;
  index = index_of_addr(m, addr, cfg.addr_mode);
  position = element_descending(cfg.alg, element, cfg.either_down) ? batch_words - 1 - index :
                                                                   index;
  return ((longint'(element) << 16) | position) * 4 + step;
endfunction

// The scheduling rule of the specification, applied to the active configuration
function automatic void plan_batches(int group, bit log_on, ref int batches[$],
                                     ref int skipped_mask);
  int remaining[$];
  batches.delete();
  skipped_mask = 0;
  for (int m = 0; m < NUM_MEMS; m++) begin
    if (active_cfg.group[m] != group) continue;
    if (active_cfg.weight[m] > active_cfg.budget) skipped_mask |= 1 << m;
    else remaining.push_back(m);
  end
  while (remaining.size() > 0) begin
    int mask;
    int sum;
    mask = 0;
    sum = 0;
    while (remaining.size() > 0) begin
      if (log_on && mask != 0) break;
      if (sum + active_cfg.weight[remaining[0]] > active_cfg.budget) break;
      sum += active_cfg.weight[remaining[0]];
      mask |= 1 << remaining.pop_front();
    end
    batches.push_back(mask);
  end
endfunction

function automatic int batch_words(int mask);
  /*verilator no_inline_task*/
  int words;
  words = 0;
  for (int m = 0; m < NUM_MEMS; m++)
    if (((mask >> m) & 1) && mem_words(m) > words) words = mem_words(m);
  return words;
endfunction

function automatic int program_reads(int alg);
  /*verilator no_inline_task*/
  int reads;
  reads = 0;
  for (int e = 0; e < program_length(alg); e++)
    for (int k = 0; k < element_ops(alg, e); k++)
      reads += (element_word(alg, e) >> (5 + 2 * k)) & 1;
  return reads;
endfunction

function automatic longint program_cycles(int alg, int words);
  /*verilator no_inline_task*/
  longint cycles;
  cycles = 0;
  for (int e = 0; e < program_length(alg); e++) cycles += element_ops(alg, e) * words;
  return cycles;
endfunction

// One batch through the model; results go to expect_result and expect_log. With merge set the
// batch continues an earlier program of the same batch, as the retention option does.
function automatic void model_batch(int mask, int opts, tb_cfg_t cfg, bit merge = 1'b0);
  /*verilator no_inline_task*/
  bit misr_mode;
  bit log_on;
  int status;
  longint first_key;
  int words;
  misr_mode = (opts & CMD_MISR) != 0;
  log_on = (opts & CMD_LOG) != 0;
  words = batch_words(mask);
  // a BIRA batch runs with its repair outputs disabled
  for (int m = 0; m < NUM_MEMS; m++) begin
    if (!((mask >> m) & 1)) continue;
    if (opts & CMD_BIRA) olm_set_repair(m, 0, 0, 0, 0, 0, 0);
    else model_repair(m);
  end
  status = olm_run(mask, cfg.alg, cfg.background, cfg.either_down, cfg.addr_mode, misr_mode,
                   log_on);
  if (status < 0) tb_fail($sformatf("model run of mask 0x%0h returned %0d", mask, status));
  first_key = -1;
  for (int m = 0; m < NUM_MEMS; m++) begin
    tb_result_t result;
    if (!((mask >> m) & 1)) continue;
    result.verdict = olm_verdict(m);
    result.ff_valid = olm_ff_valid(m) != 0;
    result.ff_addr = olm_ff_addr(m);
    result.ff_element = olm_ff_element(m);
    result.ff_step = olm_ff_step(m);
    result.ff_retention = olm_ff_retention(m) == 1;
    result.ff_expected = olm_ff_expected(m);
    result.ff_actual = olm_ff_actual(m);
    result.misr = olm_misr(m) & width_mask(mem_width(m));
    if (opts & CMD_BIRA) olm_failmap_keep(m, !merge);
    // The signature runs on through the retention pass and is checked once, at the end. The
    // signature is linear, so the algorithm's part is carried over the pass's reads alone.
    if (misr_mode && merge) begin
      longint unsigned carried;
      carried = expect_result[m].misr;
      repeat (program_reads(cfg.alg) * mem_words(m))
        carried = ((carried << 1) ^ (carried[mem_width(m)-1] ? 64'h1B : 64'h0)) &
                  width_mask(mem_width(m));
      result.misr ^= carried;
    end
    if (misr_mode && (opts & CMD_MISR_CHECK) &&
        (merge || !(opts & CMD_RETENTION) || cfg.alg == ALG_RETENTION))
      result.verdict = (result.misr == (misr_exp[m] & width_mask(mem_width(m)))) ?
                       VERDICT_PASS : VERDICT_FAIL;
    if (merge) begin
      if (expect_result[m].verdict == VERDICT_FAIL) result.verdict = VERDICT_FAIL;
      if (expect_result[m].ff_valid) begin
        result.ff_valid = 1'b1;
        result.ff_addr = expect_result[m].ff_addr;
        result.ff_element = expect_result[m].ff_element;
        result.ff_step = expect_result[m].ff_step;
        result.ff_retention = expect_result[m].ff_retention;
        result.ff_expected = expect_result[m].ff_expected;
        result.ff_actual = expect_result[m].ff_actual;
      end
    end
    expect_result[m] = result;
    expect_verdict[m] = result.verdict;
    expect_state[m] = STATE_DIRTY;
    if (result.verdict == VERDICT_FAIL) expect_any_fail = 1'b1;
    if (!expect_first_valid && result.ff_valid) begin
      longint key;
      key = issue_key(m, result.ff_element, result.ff_addr, result.ff_step, words, cfg);
      if (first_key < 0 || key < first_key) begin
        first_key = key;
        expect_first_mem = m;
      end
    end
  end
  if (first_key >= 0) expect_first_valid = 1'b1;
  if (log_on) begin
    for (int i = 0; i < olm_log_count(); i++) begin
      tb_log_t entry;
      entry.mem = olm_log_mem(i);
      entry.addr = olm_log_addr(i);
      entry.element = olm_log_element(i);
      entry.step = olm_log_step(i);
      entry.retention = olm_log_retention(i) == 1;
      entry.mask = olm_log_mask(i);
      expect_log.push_back(entry);
    end
  end
endfunction

function automatic void predict_prod(int group, int opts);
  /*verilator no_inline_task*/
  int skipped_mask;
  expect_log.delete();
  expect_first_valid = 1'b0;
  expect_first_mem = 0;
  expect_any_fail = 1'b0;
  plan_batches(group, (opts & CMD_LOG) != 0, run_batches, skipped_mask);
  for (int m = 0; m < NUM_MEMS; m++) begin
    in_run[m] = active_cfg.group[m] == group;
    if (!in_run[m]) continue;
    expect_result[m] = '{default: 0};
    expect_verdict[m] = ((skipped_mask >> m) & 1) ? VERDICT_SKIPPED : VERDICT_NONE;
  end
  if (olm_set_retention_delay(active_cfg.ret_delay) < 0) tb_fail("model refused RET_DELAY");
  run_budget_cycles = 2000;
  foreach (run_batches[b]) begin
    model_batch(run_batches[b], opts, active_cfg);
    run_budget_cycles += 2 * program_cycles(active_cfg.alg, batch_words(run_batches[b])) + 500;
    if (active_cfg.alg == ALG_RETENTION) run_budget_cycles += 2 * active_cfg.ret_delay;
    // the retention option adds no second pass to the retention program
    if ((opts & CMD_RETENTION) && active_cfg.alg != ALG_RETENTION) begin
      tb_cfg_t retention_cfg;
      retention_cfg = active_cfg;
      retention_cfg.alg = ALG_RETENTION;
      model_batch(run_batches[b], opts, retention_cfg, 1'b1);
      run_budget_cycles += 2 * program_cycles(ALG_RETENTION, batch_words(run_batches[b])) +
                           2 * active_cfg.ret_delay + 500;
    end
  end
endfunction

task automatic clear_irq();
  /*verilator no_inline_task*/
  reg_write(ra("IRQ_STATUS"), IRQ_DONE | IRQ_FAIL | IRQ_REPAIR);
  @(tb_cb);
  irq_done_rise = -1;
endtask

task automatic start_prod(int group, int opts);
  /*verilator no_inline_task*/
  reg_write(ra("CMD"), CMD_RUN_PROD | (group << CMD_GROUP_SHIFT) | opts);
  last_cmd_cycle = apb.last_cycle;
endtask

// FIFO entries as software pops them
task automatic pop_one(output bit valid);
  /*verilator no_inline_task*/
  bit [31:0] entry;
  bit [31:0] mask_lo;
  bit [31:0] mask_hi;
  tb_log_t popped;
  reg_read(ra("FIFO_POP"), entry);
  valid = entry[31];
  if (!valid) begin
    if (entry != 0) tb_fail($sformatf("empty FIFO_POP read 0x%08h", entry));
    return;
  end
  reg_read(ra("FIFO_MASK_LO"), mask_lo);
  reg_read(ra("FIFO_MASK_HI"), mask_hi);
  popped.addr = entry[12:0];
  popped.element = entry[16:13];
  popped.step = entry[18:17];
  popped.retention = entry[19];
  popped.mem = entry[23:20];
  popped.mask = {mask_hi, mask_lo};
  popped_log.push_back(popped);
endtask

task automatic wait_done(longint budget);
  /*verilator no_inline_task*/
  longint deadline;
  deadline = cycle_now() + budget;
  while (irq_done_rise < 0) begin
    @(tb_cb);
    if (cycle_now() > deadline) begin
      tb_fail($sformatf("no done interrupt within %0d cycles", budget));
      return;
    end
  end
endtask

// Pops while the run goes on, pop_gap cycles apart, then drains the FIFO
task automatic wait_done_popping(longint budget, int pop_gap);
  /*verilator no_inline_task*/
  longint deadline;
  bit valid;
  deadline = cycle_now() + budget;
  while (irq_done_rise < 0) begin
    pop_one(valid);
    wait_cycles(pop_gap);
    if (cycle_now() > deadline) begin
      tb_fail($sformatf("no done interrupt within %0d cycles", budget));
      return;
    end
  end
  do pop_one(valid); while (valid);
endtask

task automatic check_log();
  /*verilator no_inline_task*/
  if (popped_log.size() != expect_log.size()) begin
    tb_fail($sformatf("fail log has %0d entries, model %0d", popped_log.size(),
                      expect_log.size()));
    foreach (popped_log[i]) $display("  popped %0d: %s", i, log_text(popped_log[i]));
    foreach (expect_log[i]) $display("  model  %0d: %s", i, log_text(expect_log[i]));
  end
  foreach (expect_log[i]) begin
    if (i >= popped_log.size()) break;
    if (popped_log[i].mem != expect_log[i].mem || popped_log[i].addr != expect_log[i].addr ||
        popped_log[i].element != expect_log[i].element ||
        popped_log[i].step != expect_log[i].step ||
        popped_log[i].mask != expect_log[i].mask ||
        (check_retention_marks && popped_log[i].retention != expect_log[i].retention)) begin
      tb_fail($sformatf({"fail log entry %0d: memory %0d address 0x%0h element %0d step %0d ",
                         "retention %0d mask 0x%0h, model %0d 0x%0h %0d %0d %0d 0x%0h"}, i,
                        popped_log[i].mem, popped_log[i].addr, popped_log[i].element,
                        popped_log[i].step, popped_log[i].retention, popped_log[i].mask,
                        expect_log[i].mem, expect_log[i].addr, expect_log[i].element,
                        expect_log[i].step, expect_log[i].retention, expect_log[i].mask));
    end
  end
endtask

task automatic check_verdicts();
  /*verilator no_inline_task*/
  bit [31:0] low;
  bit [31:0] high;
  reg_read(ra("VERDICT_LO"), low);
  reg_read(ra("VERDICT_HI"), high);
  for (int m = 0; m < MAX_MEMS; m++) begin
    int field;
    int expected;
    field = (m < 8) ? int'((low >> (4 * m)) & 4'hF) : int'((high >> (4 * (m - 8))) & 4'hF);
    expected = (m < NUM_MEMS) ? expect_verdict[m] : 0;
    if (field != expected)
      tb_fail($sformatf("memory %0d: verdict %0d, expected %0d", m, field, expected));
  end
endtask

task automatic select_mem(int m);
  /*verilator no_inline_task*/
  reg_write(ra("MEM_SEL"), m);
endtask

task automatic check_mem_view(int m, bit check_record, bit check_misr);
  /*verilator no_inline_task*/
  bit [31:0] status;
  bit [31:0] info;
  bit [31:0] low;
  bit [31:0] high;
  tb_result_t result;
  result = expect_result[m];
  select_mem(m);
  reg_read(ra("MEM_STATUS"), status);
  if (status[2:0] != expect_verdict[m])
    tb_fail($sformatf("memory %0d: MEM_STATUS verdict %0d, expected %0d", m, status[2:0],
                      expect_verdict[m]));
  if (status[6:4] != expect_state[m])
    tb_fail($sformatf("memory %0d: MEM_STATUS state %0d, expected %0d", m, status[6:4],
                      expect_state[m]));
  if (status[9] != fuse_bad[m])
    tb_fail($sformatf("memory %0d: MEM_STATUS fuse error %0d, expected %0d", m, status[9],
                      fuse_bad[m]));
  if (check_record) begin
    reg_read(ra("FF_INFO"), info);
    if (info[31] != result.ff_valid)
      tb_fail($sformatf("memory %0d: first-fail valid %0d, model %0d", m, info[31],
                        result.ff_valid));
    if (result.ff_valid) begin
      if (info[12:0] != result.ff_addr)
        tb_fail($sformatf("memory %0d: first-fail address 0x%0h, model 0x%0h", m, info[12:0],
                          result.ff_addr));
      if (info[19:16] != result.ff_element)
        tb_fail($sformatf("memory %0d: first-fail element %0d, model %0d", m, info[19:16],
                          result.ff_element));
      if (info[21:20] != result.ff_step)
        tb_fail($sformatf("memory %0d: first-fail step %0d, model %0d", m, info[21:20],
                          result.ff_step));
      if (check_retention_marks && info[22] != result.ff_retention)
        tb_fail($sformatf("memory %0d: first-fail retention bit %0d, model %0d", m, info[22],
                          result.ff_retention));
      reg_read(ra("FF_EXP_LO"), low);
      reg_read(ra("FF_EXP_HI"), high);
      if ({high, low} != result.ff_expected)
        tb_fail($sformatf("memory %0d: first-fail expected word 0x%0h, model 0x%0h", m,
                          {high, low}, result.ff_expected));
      reg_read(ra("FF_ACT_LO"), low);
      reg_read(ra("FF_ACT_HI"), high);
      if ({high, low} != result.ff_actual)
        tb_fail($sformatf("memory %0d: first-fail actual word 0x%0h, model 0x%0h", m,
                          {high, low}, result.ff_actual));
    end
  end
  if (check_misr) begin
    reg_read(ra("MISR_LO"), low);
    reg_read(ra("MISR_HI"), high);
    if ({high, low} != result.misr)
      tb_fail($sformatf("memory %0d: signature 0x%0h, model 0x%0h", m, {high, low},
                        result.misr));
    if (status[10] != (result.misr == (misr_exp[m] & width_mask(mem_width(m)))))
      tb_fail($sformatf("memory %0d: signature match bit %0d is wrong", m, status[10]));
  end
endtask

task automatic check_run(int opts);
  /*verilator no_inline_task*/
  bit [31:0] status;
  bit [31:0] irq_status;
  reg_read(ra("IRQ_STATUS"), irq_status);
  if (!irq_status[0]) tb_fail("done bit of IRQ_STATUS not set after the run");
  if (irq_status[1] != expect_any_fail)
    tb_fail($sformatf("fail bit of IRQ_STATUS is %0d, expected %0d", irq_status[1],
                      expect_any_fail));
  if (tb_cb.irq_fail !== irq_status[1]) tb_fail("irq_fail_o differs from its IRQ_STATUS bit");
  check_verdicts();
  reg_read(ra("STATUS"), status);
  if (status & STATUS_RUN_ACTIVE) tb_fail("STATUS shows a run active after the done interrupt");
  if (status[24] != expect_first_valid)
    tb_fail($sformatf("first failing memory valid %0d, expected %0d", status[24],
                      expect_first_valid));
  else if (expect_first_valid && status[31:28] != expect_first_mem)
    tb_fail($sformatf("first failing memory %0d, expected %0d", status[31:28], expect_first_mem));
  for (int m = 0; m < NUM_MEMS; m++) begin
    if (!in_run[m]) continue;
    check_mem_view(m, expect_verdict[m] != VERDICT_SKIPPED, (opts & CMD_MISR) != 0);
  end
  if (opts & CMD_LOG) begin
    check_log();
    if (!status[16]) tb_fail("fail FIFO not empty after draining it");
  end
endtask

// A run on the active configuration, with model prediction, timing and result checks
task automatic run_prod(int group, int opts = 0, int pop_gap = 0);
  /*verilator no_inline_task*/
  predict_prod(group, opts);
  popped_log.delete();
  clear_irq();
  start_prod(group, opts);
  if (opts & CMD_LOG) wait_done_popping(run_budget_cycles + 40 * expect_log.size(), pop_gap);
  else wait_done(run_budget_cycles);
  last_run_cycles = irq_done_rise - last_cmd_cycle;
  $display("run of group %0d: %0d batches, %0d cycles from the CMD access to irq_done_o", group,
           run_batches.size(), last_run_cycles);
  if (irq_done_rise >= 0)
    for (int m = 0; m < NUM_MEMS; m++)
      if (in_run[m] && expect_state[m] == STATE_DIRTY) scoreboards[m].expect_refused_reads = 1'b1;
  check_run(opts);
endtask

task automatic release_mems(int mask);
  /*verilator no_inline_task*/
  reg_write(ra("RELEASE"), mask);
  for (int m = 0; m < NUM_MEMS; m++) begin
    if (!((mask >> m) & 1) || expect_state[m] != STATE_DIRTY) continue;
    expect_state[m] = STATE_SERVICE;
    scoreboards[m].release_words(apb.last_cycle);
  end
endtask

function automatic int group_mask(int group);
  /*verilator no_inline_task*/
  int mask;
  mask = 0;
  for (int m = 0; m < NUM_MEMS; m++) if (active_cfg.group[m] == group) mask |= 1 << m;
  return mask;
endfunction

// Our field constants against what the model exposes: the ROM program and the fuse record
function automatic void check_model_constants();
  /*verilator no_inline_task*/
  int expected_rom[6];
  expected_rom[0] = uc_word(UC_ORDER_EITHER, '{OP_W0}, 1'b0);
  expected_rom[1] = uc_word(UC_ORDER_UP, '{OP_R0, OP_W1}, 1'b0);
  expected_rom[2] = uc_word(UC_ORDER_UP, '{OP_R1, OP_W0}, 1'b0);
  expected_rom[3] = uc_word(UC_ORDER_DOWN, '{OP_R0, OP_W1}, 1'b0);
  expected_rom[4] = uc_word(UC_ORDER_DOWN, '{OP_R1, OP_W0}, 1'b0);
  expected_rom[5] = uc_word(UC_ORDER_EITHER, '{OP_R0}, 1'b1);
  for (int e = 0; e < 6; e++) begin
    if (olm_program_word(ALG_ROM, e) != MARCH_CM_WORDS[e] || expected_rom[e] != MARCH_CM_WORDS[e])
      tb_fail($sformatf("March C- element %0d: model 0x%04h, table 0x%04h, built 0x%04h", e,
                        olm_program_word(ALG_ROM, e), MARCH_CM_WORDS[e], expected_rom[e]));
  end
  if (olm_program_word(ALG_ROM, 6) != 0) tb_fail("model ROM holds more than six elements");
  for (int e = 0; e < 5; e++)
    if (olm_program_word(ALG_RETENTION, e) != retention_word(e))
      tb_fail($sformatf("retention element %0d: model 0x%04h, built 0x%04h", e,
                        olm_program_word(ALG_RETENTION, e), retention_word(e)));
  for (int i = 0; i < 8; i++) begin
    tb_repair_t rep;
    rep.row0_en = $urandom;
    rep.row0 = $urandom_range(12'hFFF);
    rep.row1_en = $urandom;
    rep.row1 = $urandom_range(12'hFFF);
    rep.io_en = $urandom;
    rep.io = $urandom_range(63);
    if (olm_fuse_word(0, 1, rep.row0_en, rep.row0, rep.row1_en, rep.row1, rep.io_en, rep.io) !=
        fuse_w0(rep) ||
        olm_fuse_word(1, 1, rep.row0_en, rep.row0, rep.row1_en, rep.row1, rep.io_en, rep.io) !=
        fuse_w1(rep))
      tb_fail({"fuse record fields differ from the model for ", repair_text(rep)});
  end
endfunction
