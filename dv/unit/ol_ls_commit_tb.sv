// Unit testbench of the lockstep data port

`include "ol_assert.svh"

module ol_ls_commit_tb
  import ol_ls_pkg::*;
#(
    parameter int unsigned COMMIT_DEPTH = 8,
    parameter int unsigned OUTSTANDING  = 4,
    parameter int unsigned DELAY        = 2
);

  localparam realtime CLK_HALF = 7.812ns;
  localparam realtime SETTLE_DELAY = 1ns;
  localparam int unsigned STAGE_U_LAG = DELAY + 2;
  localparam int unsigned PROGRAM_MAX = 600;
  localparam int unsigned LOADS_OWED_MAX = 6;
  localparam int unsigned RESTORE_CYCLES = DELAY + 6;
  localparam int unsigned STALL_LIMIT = 5000;
  localparam int unsigned RUN_LIMIT = 200_000;
  // One access per cycle needs room for a store from acceptance to send (its record comes a
  // cycle after it), and for two transactions owed to a SoC that answers in one cycle
  localparam bit FULL_RATE = (COMMIT_DEPTH >= DELAY + 5) && (OUTSTANDING >= 3);

  // SoC address map: eight memory words, two device regions, and one error word of each kind
  localparam int unsigned MEM_WORDS = 8;
  localparam logic [ADDR_W-1:0] MEM_ERROR_ADDR = 32'h0000_0100;
  localparam logic [ADDR_W-1:0] DEV0_BASE = 32'h8000_0000;
  localparam logic [ADDR_W-1:0] DEV0_MASK = 32'hFFFF_FF00;
  localparam logic [ADDR_W-1:0] DEV1_BASE = 32'h4000_0000;
  localparam logic [ADDR_W-1:0] DEV1_MASK = 32'hFFFF_FFF0;
  localparam logic [ADDR_W-1:0] DEV_ERROR_ADDR = 32'h8000_0020;

  // DUT ports
  logic                    clk;
  logic                    rst_n;
  data_req_t               p_req;
  logic                    p_ready;
  rsp_t                    p_rsp;
  soc_req_t                soc_req;
  logic                    soc_ready;
  rsp_t                    soc_rsp;
  region_t   [REGIONS-1:0] regions;
  logic                    core_live;
  sample_t                 stage_u;
  logic                    u_run;
  logic                    u_open;
  logic                    flush;
  logic                    clear;
  logic                    replay_valid;
  fatal_t                  fatal;
  logic                    bus_error;
  logic      [ ADDR_W-1:0] bus_error_addr;
  logic                    busy;
  retire_t                 retire;

  ol_ls_commit #(
      .COMMIT_DEPTH(COMMIT_DEPTH),
      .OUTSTANDING (OUTSTANDING)
  ) u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .p_req_i         (p_req),
      .p_ready_o       (p_ready),
      .p_rsp_o         (p_rsp),
      .soc_req_o       (soc_req),
      .soc_ready_i     (soc_ready),
      .soc_rsp_i       (soc_rsp),
      .regions_i       (regions),
      .core_live_i     (core_live),
      .stage_u_i       (stage_u),
      .u_run_i         (u_run),
      .u_open_i        (u_open),
      .flush_i         (flush),
      .clear_i         (clear),
      .replay_valid_o  (replay_valid),
      .fatal_o         (fatal),
      .bus_error_o     (bus_error),
      .bus_error_addr_o(bus_error_addr),
      .busy_o          (busy)
  );

  // Stage U opens as in the top
  assign u_open = u_run && (fatal == '0);

  initial begin
    clk = 1'b0;
    forever #(CLK_HALF) clk = ~clk;
  end

  // Result
  string test_name;
  int unsigned seed;
  longint cycle;

  function automatic void fail(input string reason);
    $error("TEST FAILED: %s (cycle %0d, test %s)", reason, cycle, test_name);
    $finish;
  endfunction

  // Random numbers from the seed alone
  logic [63:0] rng_state;

  function automatic logic [63:0] rand64();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state;
  endfunction

  function automatic bit chance(input int unsigned percent);
    return (rand64() % 64'd100) < 64'(percent);
  endfunction

  function automatic bit chance_permille(input int unsigned permille);
    return (rand64() % 64'd1000) < 64'(permille);
  endfunction

  function automatic int unsigned pick(input int unsigned low, input int unsigned high);
    return low + int'(rand64() % 64'(high - low + 1));
  endfunction

  // Address map
  function automatic bit is_device(input logic [ADDR_W-1:0] addr);
    return ((addr & DEV0_MASK) == (DEV0_BASE & DEV0_MASK)) ||
        ((addr & DEV1_MASK) == (DEV1_BASE & DEV1_MASK));
  endfunction

  function automatic bit is_memory(input logic [ADDR_W-1:0] addr);
    return addr < ADDR_W'(4 * MEM_WORDS);
  endfunction

  function automatic logic [DATA_W-1:0] byte_mask(input logic [BE_W-1:0] be);
    logic [DATA_W-1:0] mask;
    for (int unsigned lane = 0; lane < BE_W; lane++) mask[8*lane+:8] = {8{be[lane]}};
    return mask;
  endfunction

  function automatic logic [DATA_W-1:0] device_value(input int unsigned index);
    return (DATA_W'(index) * 32'h9E37_79B9) ^ 32'h5A5A_0000;
  endfunction

  function automatic bit overlaps(input logic [ADDR_W-1:0] addr_a, input logic [BE_W-1:0] be_a,
                                  input logic [ADDR_W-1:0] addr_b, input logic [BE_W-1:0] be_b);
    return (addr_a[ADDR_W-1:2] == addr_b[ADDR_W-1:2]) && ((be_a & be_b) != '0);
  endfunction

  function automatic bit is_fence(input kind_e kind);
    return (kind == KIND_FENCE) || (kind == KIND_RESERVED);
  endfunction

  // ------------------------------------------------------------------------------------------
  // SoC model: in order, reads and writes at acceptance, answers after a random latency

  typedef struct {
    rsp_t   rsp;
    longint due;
  } soc_answer_t;

  logic        [DATA_W-1:0] soc_mem           [MEM_WORDS];
  int unsigned              soc_device_reads;
  int unsigned              soc_device_writes;
  soc_answer_t              soc_answers       [        $];
  longint                   soc_last_due;
  int unsigned              soc_ready_percent;
  int unsigned              soc_latency_min;
  int unsigned              soc_latency_max;
  bit                       soc_stray;

  function automatic rsp_t soc_access(input soc_req_t req);
    rsp_t rsp;
    rsp = '{valid: 1'b1, err: 1'b0, data: '0};
    if (req.addr == MEM_ERROR_ADDR || req.addr == DEV_ERROR_ADDR) begin
      rsp.err = 1'b1;
    end else if (is_device(req.addr)) begin
      if (req.write) begin
        soc_device_writes++;
      end else begin
        rsp.data = device_value(soc_device_reads);
        soc_device_reads++;
      end
    end else if (is_memory(req.addr)) begin
      if (req.write) begin
        soc_mem[req.addr[4:2]] = (soc_mem[req.addr[4:2]] & ~byte_mask(req.be)) |
            (req.wdata & byte_mask(req.be));
      end else begin
        rsp.data = soc_mem[req.addr[4:2]];
      end
    end else begin
      rsp.err = 1'b1;
    end
    return rsp;
  endfunction

  task automatic soc_accept(input soc_req_t req);
    soc_answer_t answer;
    answer.rsp = soc_access(req);
    answer.due = cycle + longint'(pick(soc_latency_min, soc_latency_max));
    if (answer.due <= soc_last_due) answer.due = soc_last_due + 1;
    soc_last_due = answer.due;
    soc_answers.push_back(answer);
  endtask

  // ------------------------------------------------------------------------------------------
  // Program of the core model and its sequential result

  typedef enum int unsigned {
    OP_PLAIN,
    OP_LOAD,
    OP_STORE,
    OP_FENCE,
    OP_SPECULATIVE
  } op_e;

  typedef struct {
    op_e               op;
    kind_e             kind;
    logic [ADDR_W-1:0] addr;
    logic [BE_W-1:0]   be;
    logic [DATA_W-1:0] wdata;
    bit                device;
    bit                attr;
    bit                no_flags;
    bit                store_flag;
    bit                in_order;
    bit                err;
    logic [DATA_W-1:0] value;
  } instr_t;

  instr_t prog[PROGRAM_MAX];
  int unsigned prog_len;
  logic [DATA_W-1:0] final_mem[MEM_WORDS];
  int unsigned final_device_reads;
  int unsigned final_device_writes;
  int unsigned program_device_accesses;

  // Mix of a program, in relative weights
  int unsigned mix_plain;
  int unsigned mix_load;
  int unsigned mix_store;
  int unsigned mix_device_load;
  int unsigned mix_device_store;
  int unsigned mix_fence;
  int unsigned mix_speculative;
  int unsigned mix_words;
  int unsigned mix_error_percent;

  function automatic logic [ADDR_W-1:0] memory_addr(input bit may_fail);
    if (may_fail && chance(mix_error_percent)) return MEM_ERROR_ADDR;
    return ADDR_W'(4 * pick(0, mix_words - 1));
  endfunction

  function automatic logic [ADDR_W-1:0] device_addr(input bit may_fail);
    if (may_fail && chance(mix_error_percent)) return DEV_ERROR_ADDR;
    return (chance(50) ? DEV0_BASE : DEV1_BASE) + ADDR_W'(4 * pick(0, 3));
  endfunction

  function automatic logic [BE_W-1:0] random_be();
    return chance(50) ? 4'hF : BE_W'(1 << pick(0, BE_W - 1));
  endfunction

  function automatic instr_t plain_instr();
    instr_t ins;
    ins = '{op: OP_PLAIN, kind: KIND_LOAD, default: '0};
    return ins;
  endfunction

  function automatic instr_t random_instr();
    instr_t ins;
    int unsigned total;
    int unsigned draw;
    ins = plain_instr();
    total = mix_plain + mix_load + mix_store + mix_device_load + mix_device_store + mix_fence +
        mix_speculative;
    draw = pick(0, total - 1);
    if (draw < mix_plain) return ins;
    draw -= mix_plain;
    ins.be = random_be();
    if (draw < mix_load) begin
      ins.op   = OP_LOAD;
      ins.addr = memory_addr(1'b1);
    end else if (draw < mix_load + mix_store) begin
      ins.op    = OP_STORE;
      ins.kind  = KIND_STORE;
      ins.addr  = memory_addr(1'b1);
      ins.wdata = DATA_W'(rand64());
    end else if (draw < mix_load + mix_store + mix_device_load) begin
      ins.op   = OP_LOAD;
      ins.addr = device_addr(1'b1);
    end else if (draw < mix_load + mix_store + mix_device_load + mix_device_store) begin
      ins.op    = OP_STORE;
      ins.kind  = KIND_STORE;
      ins.addr  = device_addr(1'b0);
      ins.wdata = DATA_W'(rand64());
    end else if (draw < mix_load + mix_store + mix_device_load + mix_device_store + mix_fence) begin
      // A fence may carry any address, and the region check must leave it alone
      ins.op   = OP_FENCE;
      ins.kind = chance(25) ? KIND_RESERVED : KIND_FENCE;
      ins.addr = chance(50) ? '0 : device_addr(1'b0);
      ins.be   = '0;
    end else begin
      ins.op   = OP_SPECULATIVE;
      ins.addr = memory_addr(1'b0);
    end
    ins.device = is_device(ins.addr);
    ins.attr   = (ins.op == OP_FENCE) ? 1'b0 : ins.device;
    return ins;
  endfunction

  task automatic generate_program(input int unsigned length);
    if (length + 1 > PROGRAM_MAX) fail("program too long");
    for (int unsigned i = 0; i < length; i++) prog[i] = random_instr();
    prog[length] = plain_instr();
    prog_len = length + 1;
  endtask

  // Values a sequential execution gives, from the SoC as it is at START
  task automatic plan_program();
    logic [DATA_W-1:0] image[MEM_WORDS];
    int unsigned reads;
    int unsigned writes;
    foreach (image[word]) image[word] = soc_mem[word];
    reads = soc_device_reads;
    writes = soc_device_writes;
    program_device_accesses = 0;
    for (int unsigned i = 0; i < prog_len; i++) begin
      prog[i].err   = 1'b0;
      prog[i].value = '0;
      if (prog[i].op == OP_LOAD || prog[i].op == OP_SPECULATIVE) begin
        if (prog[i].addr == MEM_ERROR_ADDR || prog[i].addr == DEV_ERROR_ADDR) begin
          prog[i].err = 1'b1;
        end else if (prog[i].device) begin
          prog[i].value = device_value(reads);
          reads++;
        end else begin
          prog[i].value = image[prog[i].addr[4:2]];
        end
        if (prog[i].device) program_device_accesses++;
      end else if (prog[i].op == OP_STORE) begin
        if (prog[i].device) begin
          writes++;
          program_device_accesses++;
        end else if (is_memory(prog[i].addr)) begin
          image[prog[i].addr[4:2]] = (image[prog[i].addr[4:2]] & ~byte_mask(prog[i].be)) |
              (prog[i].wdata & byte_mask(prog[i].be));
        end
      end
    end
    foreach (image[word]) final_mem[word] = image[word];
    final_device_reads  = reads;
    final_device_writes = writes;
  endtask

  // ------------------------------------------------------------------------------------------
  // Core model: program order, the contract's issue rules, one record per cycle

  typedef struct {
    int unsigned index;
    bit          ignore;
  } owed_t;

  bit          core_on;
  int unsigned issue_index;
  int unsigned retire_index;
  bit          held;
  int unsigned held_index;
  bit          held_ignore;
  data_req_t   held_req;
  owed_t       owed           [          $];
  bit          got            [PROGRAM_MAX];
  bit          got_err        [PROGRAM_MAX];
  bit          accepted       [PROGRAM_MAX];
  int unsigned issue_percent;
  int unsigned retire_percent;
  bit          tamper_replay;
  bit          tamper_next;
  bit          tampered;
  int unsigned core_checked;

  task automatic core_reset();
    core_on = 1'b0;
    held = 1'b0;
    held_ignore = 1'b0;
    owed.delete();
    tamper_next = 1'b0;
  endtask

  task automatic core_release(input int unsigned from);
    core_reset();
    core_on = 1'b1;
    tampered = 1'b0;
    issue_index = from;
    retire_index = from;
    for (int unsigned i = 0; i < PROGRAM_MAX; i++) begin
      got[i] = 1'b0;
      got_err[i] = 1'b0;
      accepted[i] = 1'b0;
    end
  endtask

  function automatic bit loads_settled(input int unsigned index);
    for (int unsigned i = retire_index; i < index; i++) begin
      if ((prog[i].op == OP_LOAD || prog[i].op == OP_SPECULATIVE) && !(got[i] && !got_err[i])) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic bit can_issue(input int unsigned index);
    if (prog[index].in_order && retire_index != index) return 1'b0;
    case (prog[index].op)
      OP_LOAD, OP_SPECULATIVE: begin
        if (prog[index].attr) return retire_index == index;
        return owed.size() < LOADS_OWED_MAX;
      end
      OP_STORE: begin
        if (prog[index].attr) return retire_index == index;
        return loads_settled(index);
      end
      OP_FENCE: return retire_index == index;
      default:  return 1'b0;
    endcase
  endfunction

  task automatic present(input int unsigned index);
    data_req_t req;
    req        = '0;
    req.valid  = 1'b1;
    req.kind   = prog[index].kind;
    req.device = prog[index].attr;
    req.addr   = prog[index].addr;
    req.be     = prog[index].be;
    req.wdata  = prog[index].wdata;
    if (tamper_next) begin
      req.addr = req.addr ^ 32'h4;
      tamper_next = 1'b0;
      tampered = 1'b1;
    end
    held = 1'b1;
    held_index = index;
    held_ignore = 1'b0;
    held_req = req;
    issue_index = index + 1;
  endtask

  // A load answered with an error traps: the younger loads already issued are dropped and the
  // core goes on after the load, as a handler would
  task automatic squash_after(input int unsigned index);
    foreach (owed[i]) if (owed[i].index > index) owed[i].ignore = 1'b1;
    if (held && held_index > index) held_ignore = 1'b1;
    for (int unsigned i = index + 1; i < PROGRAM_MAX; i++) begin
      if (accepted[i]) fail("a store was issued behind a load that could still trap");
      got[i] = 1'b0;
      got_err[i] = 1'b0;
    end
    issue_index = index + 1;
  endtask

  function automatic retire_t make_record(input int unsigned index, input bit store, input bit load,
                                          input bit device);
    retire_t record;
    record = '0;
    record.valid = 1'b1;
    record.flags = '{store: store, load: load, device: device};
    record.next_pc = ADDR_W'(index + 1);
    return record;
  endfunction

  task automatic core_step();
    retire_t     record;
    bit          accept_now;
    int unsigned skipped;
    record = '0;
    if (!core_on) begin
      p_req  = '0;
      retire = '0;
      return;
    end
    accept_now = held && p_ready;

    // Retire
    if (retire_index < issue_index && chance(retire_percent)) begin
      instr_t ins;
      ins = prog[retire_index];
      case (ins.op)
        OP_PLAIN: begin
          record = make_record(retire_index, ins.store_flag, 1'b0, 1'b0);
          retire_index++;
        end
        OP_STORE: begin
          if (accepted[retire_index] || (accept_now && held_index == retire_index && !held_ignore))
          begin
            record = make_record(retire_index, 1'b1, 1'b0, ins.attr);
            retire_index++;
          end
        end
        OP_LOAD: begin
          if (got[retire_index]) begin
            record = make_record(retire_index, 1'b0, 1'b1, ins.attr);
            if (ins.no_flags) record.flags = '0;
            if (got_err[retire_index]) squash_after(retire_index);
            retire_index++;
          end
        end
        OP_FENCE: begin
          if (got[retire_index]) begin
            record = make_record(retire_index, 1'b0, 1'b0, 1'b0);
            retire_index++;
          end
        end
        default: begin
          // A load whose value the program drops, as on a path that turned out wrong
          if (got[retire_index]) begin
            record = make_record(retire_index, 1'b0, 1'b0, 1'b0);
            retire_index++;
          end
        end
      endcase
    end

    // Issue
    if (!held) begin
      skipped = 0;
      while (issue_index < prog_len && prog[issue_index].op == OP_PLAIN && skipped < 3) begin
        issue_index++;
        skipped++;
      end
      if (issue_index < prog_len && chance(issue_percent) && can_issue(issue_index)) begin
        present(issue_index);
      end
    end

    p_req  = held ? held_req : '0;
    retire = record;
  endtask

  // Acceptance and responses as the core sees them
  task automatic core_observe();
    if (!core_on) return;
    if (p_req.valid && p_ready) begin
      if (p_req.kind == KIND_STORE) begin
        if (!held_ignore) accepted[held_index] = 1'b1;
      end else begin
        owed.push_back('{index: held_index, ignore: held_ignore});
      end
      held = 1'b0;
    end
  endtask

  task automatic core_response(input rsp_t rsp);
    owed_t  entry;
    instr_t ins;
    if (!core_on) return;
    if (owed.size() == 0) fail("response the core did not ask for");
    entry = owed.pop_front();
    // The block never answers a request that differs from the replay register
    if (entry.ignore || tampered) return;
    ins = prog[entry.index];
    if (ins.op == OP_FENCE) begin
      if (rsp.err || rsp.data != '0) fail("fence answered with data or an error");
    end else if (ins.op != OP_SPECULATIVE && !ins.no_flags) begin
      if (rsp.err != ins.err) begin
        fail($sformatf("load %0d: error %b, expected %b", entry.index, rsp.err, ins.err));
      end
      if (!rsp.err && ins.device && rsp.data != ins.value) begin
        fail($sformatf("device load %0d: %h, expected %h", entry.index, rsp.data, ins.value));
      end
      if (!rsp.err && !ins.device && ((rsp.data ^ ins.value) & byte_mask(ins.be)) != '0) begin
        fail($sformatf(
             "load %0d of %h: %h, expected %h under %b",
             entry.index,
             ins.addr,
             rsp.data,
             ins.value,
             ins.be
             ));
      end
      core_checked++;
    end
    got[entry.index] = 1'b1;
    got_err[entry.index] = rsp.err;
  endtask

  // ------------------------------------------------------------------------------------------
  // Model of the data port's queue rules

  typedef enum int unsigned {
    ENTRY_STORE,
    ENTRY_LOAD,
    ENTRY_FENCE
  } entry_kind_e;

  typedef struct {
    int unsigned       tag;
    entry_kind_e       kind;
    logic [ADDR_W-1:0] addr;
    logic [BE_W-1:0]   be;
    logic [DATA_W-1:0] wdata;
    bit                device;
    bit                verified;
    bit                released;
    bit                corrupt;
  } model_entry_t;

  typedef struct {
    int unsigned       tag;
    logic [ADDR_W-1:0] addr;
    logic [BE_W-1:0]   be;
    longint            accepted;
    bit                blocked;
  } model_load_t;

  typedef enum int unsigned {
    TXN_LOAD,
    TXN_DEVICE_LOAD,
    TXN_STORE
  } txn_kind_e;

  typedef struct {
    txn_kind_e         kind;
    int unsigned       tag;
    logic [ADDR_W-1:0] addr;
  } model_txn_t;

  typedef struct {
    bit                valid;
    bit                captured;
    bit                corrupt;
    int unsigned       tag;
    logic [ADDR_W-1:0] addr;
    logic [BE_W-1:0]   be;
    logic [DATA_W-1:0] data;
    bit                err;
  } model_replay_t;

  model_entry_t               m_queue                [$];
  model_load_t                m_loads                [$];
  model_txn_t                 m_flight               [$];
  model_txn_t                 m_out;
  model_replay_t              m_replay;
  bit                         m_armed;
  bit                         m_answered;
  bit                         m_held;
  bit                         m_poisoned;
  int unsigned                m_ckpt;
  int                         m_last_tag;
  int unsigned                m_device_sent;

  // What the DUT must show in the next cycle
  rsp_t                       exp_rsp;
  bit                         exp_bus_error;
  logic          [ADDR_W-1:0] exp_bus_error_addr;
  fatal_t                     exp_parity;
  bit                         fence_could_answer;
  soc_req_t                   prev_soc_req;
  bit                         prev_soc_stalled;

  // Measures and event counts
  bit                         check_latency;
  longint                     first_accept;
  longint                     last_accept;
  int unsigned                accepts;
  int unsigned                loads_past_held_stores;
  int unsigned                load_accepts;
  longint                     first_load_accept;
  longint                     last_load_accept;
  int unsigned                count_replay_answers;
  int unsigned                count_fences;
  int unsigned                count_bus_errors;
  int unsigned                count_blocked_loads;
  int unsigned                count_flushes;
  int unsigned                count_rollbacks;
  int unsigned                count_full;
  int unsigned                count_device_sends;
  int unsigned                count_records;
  int unsigned                count_stray;
  fatal_t                     fatals_seen;

  function automatic bit model_queued(input data_req_t req);
    return req.kind != KIND_LOAD || req.device || is_device(req.addr);
  endfunction

  function automatic bit model_unreleased_store();
    foreach (m_queue[i]) if (m_queue[i].kind == ENTRY_STORE && !m_queue[i].released) return 1'b1;
    return 1'b0;
  endfunction

  // The store that a record releases must be verified by the end of the cycle, since a store is
  // accepted at or before its own record. A record that finds only stores still unverified
  // belongs to none of them.
  function automatic bit model_release_target(input bit verifying);
    int store;
    int unverified;
    store = -1;
    unverified = -1;
    foreach (m_queue[i]) begin
      if (store < 0 && m_queue[i].kind == ENTRY_STORE && !m_queue[i].released) store = i;
      if (unverified < 0 && !m_queue[i].verified) unverified = i;
    end
    if (store < 0) return 1'b0;
    return m_queue[store].verified || (verifying && store == unverified);
  endfunction

  function automatic bit model_released_store();
    foreach (m_queue[i]) if (m_queue[i].released) return 1'b1;
    return 1'b0;
  endfunction

  task automatic model_reset();
    m_queue.delete();
    m_loads.delete();
    m_flight.delete();
    m_replay = '{default: '0};
    m_armed = 1'b0;
    m_answered = 1'b0;
    m_held = 1'b0;
    m_poisoned = 1'b0;
    m_ckpt = 0;
    m_last_tag = -1;
    m_device_sent = 0;
    exp_rsp = '0;
    exp_bus_error = 1'b0;
    exp_parity = '0;
    fence_could_answer = 1'b0;
    prev_soc_req = '0;
    prev_soc_stalled = 1'b0;
  endtask

  // A request that appears on the SoC port was chosen in the cycle before
  task automatic model_soc_request();
    if (!soc_req.write && !is_device(soc_req.addr)) begin
      model_load_t load;
      if (m_loads.size() == 0) fail($sformatf("memory load of %h that is not owed", soc_req.addr));
      load = m_loads.pop_front();
      if (soc_req.addr != load.addr || soc_req.be != load.be) begin
        fail($sformatf("memory load of %h, expected %h", soc_req.addr, load.addr));
      end
      foreach (m_queue[i]) begin
        if (m_queue[i].kind != ENTRY_STORE || m_queue[i].device) begin
          fail("memory load sent past a device access or fence");
        end
        if (overlaps(m_queue[i].addr, m_queue[i].be, load.addr, load.be)) begin
          fail($sformatf("memory load of %h sent past an overlapping store", load.addr));
        end
      end
      if (check_latency && cycle != load.accepted + 1) begin
        fail($sformatf(
             "memory load accepted in cycle %0d reached the SoC in cycle %0d", load.accepted, cycle
             ));
      end
      if (load.blocked) count_blocked_loads++;
      m_out = '{kind: TXN_LOAD, tag: load.tag, addr: load.addr};
    end else begin
      model_entry_t entry;
      if (m_queue.size() == 0) fail($sformatf("request to %h with nothing held", soc_req.addr));
      entry = m_queue[0];
      if (m_poisoned || entry.corrupt) fail("entry sent after a parity error");
      if (entry.kind == ENTRY_FENCE) fail("fence sent to the SoC");
      if (soc_req.write != (entry.kind == ENTRY_STORE)) fail("queue head sent as the wrong kind");
      if (soc_req.addr != entry.addr || soc_req.be != entry.be) begin
        fail($sformatf("queue head %h sent as %h", entry.addr, soc_req.addr));
      end
      if (soc_req.write && soc_req.wdata != entry.wdata) fail("store data changed in the queue");
      if (entry.kind == ENTRY_STORE && !(entry.released && entry.verified)) begin
        fail("store sent before its record was verified");
      end
      if (entry.kind == ENTRY_LOAD && !entry.verified) fail("device load sent before verification");
      if (int'(entry.tag) <= m_last_tag) fail("held request sent twice or out of order");
      m_last_tag = int'(entry.tag);
      if (is_device(entry.addr)) begin
        m_device_sent++;
        count_device_sends++;
      end
      if (entry.kind == ENTRY_LOAD) begin
        if (m_replay.valid) fail("replay register taken by a second device load");
        m_replay = '{valid: 1'b1, tag: entry.tag, addr: entry.addr, be: entry.be, default: '0};
        m_out = '{kind: TXN_DEVICE_LOAD, tag: entry.tag, addr: entry.addr};
        schedule_replay_flag();
      end else begin
        m_out = '{kind: TXN_STORE, tag: entry.tag, addr: entry.addr};
      end
      void'(m_queue.pop_front());
    end
  endtask

  // Responses and bus errors of this cycle, from last cycle's expectations
  task automatic model_responses();
    if (bus_error !== exp_bus_error)
      fail($sformatf("bus error %b, expected %b", bus_error, exp_bus_error));
    if (bus_error && bus_error_addr !== exp_bus_error_addr) begin
      fail($sformatf("bus error address %h, expected %h", bus_error_addr, exp_bus_error_addr));
    end
    if (bus_error) count_bus_errors++;
    if (exp_rsp.valid) begin
      if (p_rsp !== exp_rsp) begin
        fail($sformatf(
             "response %b/%b/%h, expected %b/%b/%h",
             p_rsp.valid,
             p_rsp.err,
             p_rsp.data,
             exp_rsp.valid,
             exp_rsp.err,
             exp_rsp.data
             ));
      end
      core_response(p_rsp);
    end else if (p_rsp.valid) begin
      if (!fence_could_answer) fail("response with nothing to answer");
      if (p_rsp.err || p_rsp.data != '0) fail("fence answered with data or an error");
      void'(m_queue.pop_front());
      count_fences++;
      core_response(p_rsp);
    end else if (fence_could_answer) begin
      fail("fence not answered once it could be");
    end
    exp_rsp = '0;
    exp_bus_error = 1'b0;
  endtask

  // Stage U conditions, from u_run as in the top
  function automatic fatal_t model_stage_u_fatal();
    fatal_t    predicted;
    data_req_t req;
    retire_t   record;
    bit        data_candidate;
    bit        record_candidate;
    predicted = '0;
    req = stage_u.out.data;
    record = stage_u.out.retire;
    data_candidate = u_run && req.valid && stage_u.data_ready;
    record_candidate = u_run && record.valid;
    predicted.config_error = data_candidate && !is_fence(req.kind) && !m_answered &&
        (req.device != is_device(req.addr));
    predicted.replay_mismatch = data_candidate && m_held;
    predicted.device_record = record_candidate && m_replay.valid &&
        !(record.flags.device && record.flags.load);
    predicted.store_unpaired = record_candidate && record.flags.store &&
        !model_release_target(data_candidate && model_queued(req) && !m_answered && !m_held);
    return predicted;
  endfunction

  task automatic model_stage_u();
    data_req_t req;
    retire_t   record;
    req = stage_u.out.data;
    record = stage_u.out.retire;
    if (req.valid && stage_u.data_ready) begin
      if (m_answered) begin
        if (!(req.kind == KIND_LOAD && req.addr == m_replay.addr && req.be == m_replay.be)) begin
          fail("replayed load verified out of turn");
        end
        m_answered = 1'b0;
      end else if (model_queued(req)) begin
        int found;
        found = -1;
        foreach (m_queue[i]) begin
          if (found < 0 && !m_queue[i].verified) found = i;
        end
        if (found < 0) fail("verified request without its entry");
        if (m_queue[found].addr != req.addr || m_queue[found].be != req.be ||
            (m_queue[found].kind == ENTRY_STORE) != (req.kind == KIND_STORE)) begin
          fail("request verified against another entry");
        end
        m_queue[found].verified = 1'b1;
        if (m_queue[found].kind == ENTRY_LOAD) schedule_replay_flag();
      end
    end
    if (record.valid) begin
      count_records++;
      if (m_replay.valid) m_replay = '{default: '0};
      if (record.flags.store) begin
        int found;
        found = -1;
        foreach (m_queue[i]) begin
          if (found < 0 && m_queue[i].kind == ENTRY_STORE && !m_queue[i].released) found = i;
        end
        if (found < 0) fail("store record released nothing");
        if (prog[int'(record.next_pc)-1].op == OP_STORE &&
            m_queue[found].tag != int'(record.next_pc) - 1) begin
          fail("record released another store");
        end
        m_queue[found].released = 1'b1;
      end
      m_ckpt = int'(record.next_pc);
    end
  endtask

  task automatic model_accept();
    data_req_t req;
    req = p_req;
    accepts++;
    if (first_accept < 0) first_accept = cycle;
    last_accept = cycle;
    if (m_queue.size() + 1 == COMMIT_DEPTH) count_full++;
    if (m_armed) begin
      m_armed = 1'b0;
      if (m_replay.corrupt) begin
        exp_parity.replay_parity = 1'b1;
        m_held = 1'b1;
      end else if (req.kind == KIND_LOAD && req.addr == m_replay.addr && req.be == m_replay.be)
      begin
        m_answered = 1'b1;
        exp_rsp = '{valid: 1'b1, err: m_replay.err, data: m_replay.data};
        count_replay_answers++;
      end else begin
        m_held = 1'b1;
      end
      return;
    end
    if (!model_queued(req)) begin
      bit blocked;
      blocked = 1'b0;
      foreach (m_queue[i]) begin
        if (m_queue[i].kind != ENTRY_STORE || m_queue[i].device || overlaps(
                m_queue[i].addr, m_queue[i].be, req.addr, req.be
            )) begin
          blocked = 1'b1;
        end
      end
      if (model_unreleased_store()) loads_past_held_stores++;
      load_accepts++;
      if (first_load_accept < 0) first_load_accept = cycle;
      last_load_accept = cycle;
      m_loads.push_back('{tag: held_index, addr: req.addr, be: req.be, accepted: cycle,
                        blocked: blocked});
    end else begin
      model_entry_t entry;
      entry = '{
          tag: held_index,
          kind: ENTRY_FENCE,
          addr: req.addr,
          be: req.be,
          wdata: req.wdata,
          device: req.kind != KIND_FENCE && req.kind != KIND_RESERVED &&
              (req.device || is_device(req.addr)),
          verified: 1'b0,
          released: 1'b0,
          corrupt: 1'b0
      };
      if (req.kind == KIND_STORE) entry.kind = ENTRY_STORE;
      else if (req.kind == KIND_LOAD) entry.kind = ENTRY_LOAD;
      m_queue.push_back(entry);
    end
  endtask

  task automatic model_soc_response();
    model_txn_t txn;
    if (m_flight.size() == 0) begin
      count_stray++;
      return;
    end
    txn = m_flight.pop_front();
    case (txn.kind)
      TXN_STORE: begin
        if (soc_rsp.err) begin
          exp_bus_error = 1'b1;
          exp_bus_error_addr = txn.addr;
        end
      end
      TXN_DEVICE_LOAD: begin
        if (exp_rsp.valid) fail("two responses due in one cycle");
        if (!(m_replay.valid && !m_replay.captured && m_replay.tag == txn.tag)) begin
          fail("device load data without its replay entry");
        end
        m_replay.captured = 1'b1;
        m_replay.data = soc_rsp.data;
        m_replay.err = soc_rsp.err;
        if (core_live) exp_rsp = soc_rsp;
      end
      default: begin
        if (exp_rsp.valid) fail("two responses due in one cycle");
        if (core_live) exp_rsp = soc_rsp;
      end
    endcase
  endtask

  // Unreleased entries go, and released stores stay at the front to be sent
  task automatic model_flush();
    int unsigned keep;
    keep = 0;
    while (keep < m_queue.size() && m_queue[keep].released) keep++;
    for (int unsigned i = keep; i < m_queue.size(); i++) begin
      if (m_queue[i].released) fail("released store behind an entry that was not released");
    end
    while (m_queue.size() > keep) void'(m_queue.pop_back());
    m_loads.delete();
    m_answered = 1'b0;
    m_held = 1'b0;
  endtask

  task automatic model_clear();
    m_queue.delete();
    m_loads.delete();
    m_replay = '{default: '0};
    m_armed = 1'b0;
    m_answered = 1'b0;
    m_held = 1'b0;
    m_poisoned = 1'b0;
    m_ckpt = 0;
    m_last_tag = -1;
    m_device_sent = 0;
  endtask

  // ------------------------------------------------------------------------------------------
  // Recovery controller model: modes as seen by the data port

  typedef enum int unsigned {
    CTL_STOPPED,
    CTL_FLAG,
    CTL_DRAIN,
    CTL_RESTORE,
    CTL_RUN,
    CTL_FATAL,
    CTL_CLEAR
  } ctl_e;

  ctl_e        ctl;
  ctl_e        drain_target;
  int unsigned ctl_cycles;
  bit          request_start;
  bit          request_resume;
  bit          request_stop;
  int unsigned flag_permille;
  int unsigned stop_permille;
  int unsigned replay_flag_percent;
  longint      flag_at;
  bit          auto_resume;
  bit          corrupt_replay_on_restore;
  bit          corrupt_replay_due;
  bit          program_pending;
  longint      last_progress;
  int unsigned progress_mark;

  task automatic schedule_replay_flag();
    if (flag_at < 0 && chance(replay_flag_percent)) flag_at = cycle + longint'(pick(0, 8));
  endtask

  task automatic ctl_leave_run(input ctl_e target);
    ctl = CTL_FLAG;
    drain_target = target;
    flag_at = -1;
  endtask

  task automatic ctl_step();
    if (fatal != '0 && ctl != CTL_FATAL) begin
      fatals_seen |= fatal;
      ctl = CTL_FATAL;
      core_reset();
      return;
    end
    case (ctl)
      CTL_RUN: begin
        if (request_stop) begin
          request_stop = 1'b0;
          ctl_leave_run(CTL_STOPPED);
        end else if ((flag_at >= 0 && cycle >= flag_at) || chance_permille(flag_permille)) begin
          count_rollbacks++;
          ctl_leave_run(CTL_RESTORE);
        end else if (chance_permille(stop_permille)) begin
          ctl_leave_run(CTL_STOPPED);
        end
      end
      CTL_FLAG: begin
        ctl = CTL_DRAIN;
        ctl_cycles = 0;
        core_reset();
      end
      CTL_DRAIN: begin
        ctl_cycles++;
        if (ctl_cycles >= 2 && !busy) begin
          ctl = drain_target;
          ctl_cycles = 0;
          count_flushes++;
        end
      end
      CTL_RESTORE: begin
        ctl_cycles++;
        if (ctl_cycles == 2 && corrupt_replay_on_restore && m_replay.valid)
          corrupt_replay_due = 1'b1;
        if (ctl_cycles == RESTORE_CYCLES) begin
          ctl = CTL_RUN;
          core_release(m_ckpt);
          tamper_next = tamper_replay && m_replay.valid;
        end
      end
      CTL_STOPPED: begin
        ctl_cycles++;
        if (auto_resume && ctl_cycles > 4 && chance(20)) request_resume = 1'b1;
        if (request_start && !busy) begin
          request_start = 1'b0;
          request_resume = 1'b0;
          ctl = CTL_CLEAR;
        end else if (request_resume && !busy) begin
          request_resume = 1'b0;
          ctl = CTL_RESTORE;
          ctl_cycles = 0;
        end
      end
      CTL_FATAL: begin
        if (request_start && !busy) begin
          request_start = 1'b0;
          ctl = CTL_CLEAR;
        end
      end
      CTL_CLEAR: begin
        ctl = CTL_RESTORE;
        ctl_cycles = 0;
      end
      default: ;
    endcase
  endtask

  task automatic ctl_drive();
    clear = 1'b0;
    case (ctl)
      CTL_RUN: begin
        u_run = 1'b1;
        core_live = 1'b1;
        flush = 1'b0;
      end
      CTL_FLAG, CTL_RESTORE: begin
        u_run = 1'b0;
        core_live = 1'b1;
        flush = 1'b0;
      end
      CTL_CLEAR: begin
        u_run = 1'b0;
        core_live = 1'b0;
        flush = 1'b1;
        clear = 1'b1;
      end
      default: begin
        u_run = 1'b0;
        core_live = 1'b0;
        flush = 1'b1;
      end
    endcase
  endtask

  // ------------------------------------------------------------------------------------------
  // Planted parity errors: the entries by constant index, as force needs

  logic [COMMIT_DEPTH-1:0] queue_flip;

  for (genvar entry = 0; entry < COMMIT_DEPTH; entry++) begin : g_queue_flip
    logic [127:0] value;
    always @(posedge queue_flip[entry]) begin
      value = 128'(u_dut.queue_q[entry]) ^ 128'h2;
      force u_dut.queue_q[entry] = value;
      #1ps release u_dut.queue_q[entry];
    end
  end

  // An entry already in the output register has left the queue
  task automatic corrupt_queue();
    int unsigned first;
    first = (soc_req.valid && !prev_soc_stalled && (soc_req.write || is_device(soc_req.addr))) ? 1 :
        0;
    for (int unsigned i = first; i < m_queue.size(); i++) m_queue[i].corrupt = 1'b1;
    queue_flip = '1;
    #2ps queue_flip = '0;
  endtask

  logic [127:0] replay_value;

  task automatic corrupt_replay();
    replay_value = 128'(u_dut.replay_q) ^ 128'h2;
    force u_dut.replay_q = replay_value;
    #1ps release u_dut.replay_q;
    m_replay.corrupt = 1'b1;
  endtask

  // ------------------------------------------------------------------------------------------
  // Cycle loop: inputs change after the falling edge, everything is checked at the rising edge

  sample_t pipe        [STAGE_U_LAG];
  sample_t last_sample;
  bit      running;

  task automatic drive();
    if (corrupt_replay_due) begin
      corrupt_replay();
      corrupt_replay_due = 1'b0;
    end
    ctl_drive();
    soc_ready = chance(soc_ready_percent);
    soc_rsp   = '0;
    if (soc_answers.size() != 0 && soc_answers[0].due <= cycle) begin
      soc_rsp = soc_answers[0].rsp;
      void'(soc_answers.pop_front());
    end else if (soc_stray) begin
      soc_rsp   = '{valid: 1'b1, err: 1'b1, data: 32'hDEAD_BEEF};
      soc_stray = 1'b0;
    end
    for (int unsigned stage = STAGE_U_LAG - 1; stage > 0; stage--) pipe[stage] = pipe[stage-1];
    pipe[0] = last_sample;
    stage_u = pipe[STAGE_U_LAG-1];
    #(SETTLE_DELAY);
    core_step();
  endtask

  bit trace;

  task automatic trace_cycle();
    $write("%0d: req %b k%0d %h be %h rdy %b | soc %b w%b %h rdy %b | ", cycle, p_req.valid,
           p_req.kind, p_req.addr, p_req.be, p_ready, soc_req.valid, soc_req.write, soc_req.addr,
           soc_ready);
    $display("srsp %b | prsp %b %h | U d%b r%b f%b | q %0d ld %0d fl %0d ctl %0d", soc_rsp.valid,
             p_rsp.valid, p_rsp.data, stage_u.out.data.valid && stage_u.data_ready,
             stage_u.out.retire.valid, stage_u.out.retire.flags, m_queue.size(), m_loads.size(),
             m_flight.size(), ctl);
  endtask

  task automatic observe();
    bit     expect_ready;
    bit     expect_busy;
    fatal_t expect_fatal;

    if (trace) trace_cycle();
    if ($isunknown(
            {p_ready, busy, replay_valid, fatal, soc_req.valid, p_rsp.valid, bus_error}
        )) begin
      fail("control output unknown");
    end

    // Request on the SoC port
    if (prev_soc_stalled) begin
      if (soc_req !== prev_soc_req) fail("SoC request changed while stalled");
    end else if (soc_req.valid) begin
      model_soc_request();
    end

    model_responses();

    // Ready, busy and the replay flag from the model's state
    expect_ready = core_live && (m_queue.size() < COMMIT_DEPTH) && (m_loads.size() == 0) &&
        !(m_armed && !m_replay.captured);
    if (p_ready !== expect_ready) fail($sformatf("ready %b, expected %b", p_ready, expect_ready));
    expect_busy = (m_flight.size() != 0) || soc_req.valid ||
        (!m_poisoned && model_released_store());
    if (busy !== expect_busy) fail($sformatf("busy %b, expected %b", busy, expect_busy));
    if (replay_valid !== m_replay.valid) fail("replay valid differs from the model");

    // Fatal conditions
    expect_fatal = model_stage_u_fatal() | exp_parity;
    if (fatal !== expect_fatal) fail($sformatf("fatal %b, expected %b", fatal, expect_fatal));
    exp_parity = '0;

    // The queue head as it stands in this cycle
    fence_could_answer = 1'b0;
    if (!m_poisoned && m_queue.size() != 0) begin
      model_entry_t head;
      bit           eligible;
      head = m_queue[0];
      case (head.kind)
        ENTRY_STORE: eligible = head.released && head.verified;
        ENTRY_LOAD: eligible = head.verified && !flush;
        default:
        eligible = head.verified && (m_flight.size() == 0) && !soc_req.valid && core_live && !flush;
      endcase
      if (eligible && head.corrupt) begin
        exp_parity.queue_parity = 1'b1;
        m_poisoned = 1'b1;
      end else if (eligible && head.kind == ENTRY_FENCE) begin
        fence_could_answer = 1'b1;
      end
    end

    // Events of this cycle
    core_observe();
    if (p_req.valid && p_ready) model_accept();
    if (u_open) model_stage_u();
    if (soc_req.valid && soc_ready) begin
      m_flight.push_back(m_out);
      soc_accept(soc_req);
    end
    if (soc_rsp.valid) model_soc_response();
    if (flush) model_flush();
    if (clear) begin
      model_clear();
      if (program_pending) begin
        plan_program();
        program_pending = 1'b0;
      end
    end
    if (!core_live && m_replay.valid) m_armed = 1'b1;

    prev_soc_req = soc_req;
    prev_soc_stalled = soc_req.valid && !soc_ready;
    last_sample = '0;
    last_sample.out.data = p_req;
    last_sample.out.retire = retire;
    last_sample.data_ready = p_ready;

    if (p_req.valid && p_ready || m_ckpt != progress_mark) begin
      last_progress = cycle;
      progress_mark = m_ckpt;
    end
    if (ctl == CTL_RUN && cycle - last_progress > STALL_LIMIT) fail("no progress");
    ctl_step();
  endtask

  always @(negedge clk) begin
    if (running) drive();
  end

  always @(posedge clk) begin
    if (running && rst_n) observe();
    cycle++;
  end

  // Port assertions that need no model
  `OL_ASSERT(a_ready_needs_live, p_ready |-> core_live, clk, rst_n)
  `OL_ASSERT(a_no_response_while_reset, !core_live && $past(!core_live) |-> !p_rsp.valid, clk,
             rst_n)

  // ------------------------------------------------------------------------------------------
  // Tests

  task automatic defaults();
    soc_ready_percent = 100;
    soc_latency_min = 1;
    soc_latency_max = 1;
    issue_percent = 100;
    retire_percent = 100;
    flag_permille = 0;
    stop_permille = 0;
    replay_flag_percent = 0;
    auto_resume = 1'b0;
    tamper_replay = 1'b0;
    corrupt_replay_on_restore = 1'b0;
    corrupt_replay_due = 1'b0;
    check_latency = 1'b0;
    mix_plain = 4;
    mix_load = 4;
    mix_store = 4;
    mix_device_load = 1;
    mix_device_store = 1;
    mix_fence = 1;
    mix_speculative = 1;
    mix_words = MEM_WORDS;
    mix_error_percent = 0;
  endtask

  task automatic wait_cycles(input int unsigned count);
    repeat (count) @(posedge clk);
    #(SETTLE_DELAY);
  endtask

  task automatic wait_ctl(input ctl_e state, input string what);
    longint start;
    start = cycle;
    while (ctl != state) begin
      wait_cycles(1);
      if (cycle - start > RUN_LIMIT) fail($sformatf("timed out waiting for %s", what));
    end
  endtask

  // Stop the run in progress and START a new program
  task automatic start_program();
    if (ctl == CTL_RUN || ctl == CTL_FLAG || ctl == CTL_DRAIN || ctl == CTL_RESTORE) begin
      request_stop  = 1'b1;
      flag_permille = 0;
      stop_permille = 0;
      while (ctl != CTL_STOPPED && ctl != CTL_FATAL) wait_cycles(1);
    end
    program_pending = 1'b1;
    request_start   = 1'b1;
    wait_ctl(CTL_RUN, "START");
  endtask

  // Run to the end of the program, or to FATAL
  task automatic finish_program(input bit may_end_fatal);
    longint start;
    start = cycle;
    forever begin
      wait_cycles(1);
      if (ctl == CTL_FATAL) begin
        if (!may_end_fatal) fail($sformatf("FATAL %b in a run without faults", fatals_seen));
        return;
      end
      if (ctl == CTL_RUN && m_ckpt == prog_len && retire_index == prog_len && !busy &&
          m_queue.size() == 0) begin
        break;
      end
      if (cycle - start > RUN_LIMIT) fail("program did not finish");
    end
    auto_resume = 1'b0;
    flag_permille = 0;
    stop_permille = 0;
    replay_flag_percent = 0;
    wait_cycles(4);
    foreach (final_mem[word]) begin
      if (soc_mem[word] != final_mem[word]) begin
        fail($sformatf("memory word %0d is %h, expected %h", word, soc_mem[word], final_mem[word]));
      end
    end
    if (soc_device_reads != final_device_reads || soc_device_writes != final_device_writes) begin
      fail($sformatf(
           "%0d device reads and %0d writes, expected %0d and %0d",
           soc_device_reads,
           soc_device_writes,
           final_device_reads,
           final_device_writes
           ));
    end
    if (m_device_sent != program_device_accesses) begin
      fail($sformatf(
           "%0d device accesses sent, the program has %0d", m_device_sent, program_device_accesses
           ));
    end
  endtask

  task automatic clear_measures();
    accepts = 0;
    first_accept = -1;
    last_accept = -1;
    load_accepts = 0;
    first_load_accept = -1;
    last_load_accept = -1;
    loads_past_held_stores = 0;
  endtask

  task automatic run_program(input int unsigned length);
    generate_program(length);
    start_program();
    finish_program(1'b0);
  endtask

  task automatic expect_fatal(input fatal_t cause, input string what);
    if (ctl != CTL_FATAL) fail($sformatf("%s did not end FATAL", what));
    if ((fatals_seen & cause) == '0) fail($sformatf("%s ended FATAL with %b", what, fatals_seen));
    fatals_seen = '0;
  endtask

  task automatic random_knobs();
    soc_ready_percent = pick(50, 100);
    soc_latency_min = pick(1, 2);
    soc_latency_max = soc_latency_min + pick(0, 5);
    issue_percent = pick(40, 100);
    retire_percent = pick(30, 100);
    mix_plain = pick(1, 6);
    mix_load = pick(1, 8);
    mix_store = pick(1, 8);
    mix_device_load = pick(1, 3);
    mix_device_store = pick(0, 2);
    mix_fence = pick(0, 2);
    mix_speculative = pick(0, 3);
    mix_words = pick(2, MEM_WORDS);
    mix_error_percent = pick(0, 4);
  endtask

  // Random traffic with rollbacks, STOP and RESUME, back-pressure and errors
  task automatic test_random();
    for (int unsigned run = 0; run < 8; run++) begin
      random_knobs();
      flag_permille = pick(0, 8);
      stop_permille = pick(0, 2);
      replay_flag_percent = pick(0, 60);
      auto_resume = 1'b1;
      run_program(pick(150, 400));
    end
    if (count_rollbacks == 0 || count_replay_answers == 0 || count_fences == 0) begin
      fail("random runs missed rollbacks, replays or fences");
    end
  endtask

  // One access per cycle and one added cycle each way
  task automatic test_throughput();
    int unsigned count;
    defaults();
    check_latency = FULL_RATE;

    // Stores back to back
    mix_plain = 0;
    mix_load = 0;
    mix_device_load = 0;
    mix_device_store = 0;
    mix_fence = 0;
    mix_speculative = 0;
    generate_program(200);
    clear_measures();
    start_program();
    finish_program(1'b0);
    if (FULL_RATE && last_accept - first_accept + 1 != longint'(accepts)) begin
      fail($sformatf("%0d stores took %0d cycles", accepts, last_accept - first_accept + 1));
    end
    $display("stores: %0d in %0d cycles", accepts, last_accept - first_accept + 1);

    // Memory loads back to back
    mix_store = 0;
    mix_load  = 1;
    generate_program(200);
    clear_measures();
    start_program();
    finish_program(1'b0);
    if (FULL_RATE && last_accept - first_accept + 1 != longint'(accepts)) begin
      fail($sformatf("%0d loads took %0d cycles", accepts, last_accept - first_accept + 1));
    end
    $display("loads: %0d in %0d cycles", accepts, last_accept - first_accept + 1);

    // Loads to other words while stores wait for their records
    for (int unsigned i = 0; i < 2; i++) begin
      prog[i] = plain_instr();
      prog[i].op = OP_STORE;
      prog[i].kind = KIND_STORE;
      prog[i].addr = ADDR_W'(4 * i);
      prog[i].be = 4'hF;
      prog[i].wdata = DATA_W'(rand64());
    end
    for (int unsigned i = 2; i < 152; i++) begin
      prog[i] = plain_instr();
      prog[i].op = OP_LOAD;
      prog[i].addr = ADDR_W'(4 * pick(2, MEM_WORDS - 1));
      prog[i].be = random_be();
    end
    prog[152] = plain_instr();
    prog_len = 153;
    retire_percent = 0;
    clear_measures();
    start_program();
    while (load_accepts < 150) wait_cycles(1);
    count = int'(last_load_accept - first_load_accept + 1);
    if (FULL_RATE && count != 150) begin
      fail($sformatf("150 loads beside held stores took %0d cycles", count));
    end
    if (loads_past_held_stores != 150) fail("loads did not pass the held stores");
    $display("loads past held stores: %0d, 150 loads in %0d cycles", loads_past_held_stores, count);
    retire_percent = 100;
    finish_program(1'b0);
  endtask

  // Loads and stores to few words, so that loads wait behind stores to the same word
  task automatic test_overlap();
    defaults();
    mix_words = 2;
    mix_device_load = 0;
    mix_device_store = 0;
    mix_fence = 0;
    for (int unsigned run = 0; run < 4; run++) begin
      soc_ready_percent = pick(50, 100);
      soc_latency_max = pick(1, 5);
      retire_percent = pick(20, 100);
      run_program(300);
    end
    if (count_blocked_loads == 0) fail("no load waited behind a store");
  endtask

  task automatic test_fence();
    defaults();
    mix_fence = 4;
    mix_device_load = 0;
    soc_latency_max = 8;
    soc_ready_percent = 70;
    for (int unsigned run = 0; run < 3; run++) run_program(300);
    if (count_fences < 20) fail("too few fences answered");
  endtask

  // Rollbacks timed from the sending of device loads, and STOP and RESUME with the register valid
  task automatic test_replay();
    defaults();
    mix_device_load = 6;
    mix_device_store = 2;
    soc_latency_max = 6;
    soc_ready_percent = 80;
    replay_flag_percent = 70;
    for (int unsigned run = 0; run < 4; run++) run_program(250);
    stop_permille = 10;
    auto_resume = 1'b1;
    replay_flag_percent = 30;
    run_program(300);
    if (count_replay_answers < 5) fail("too few loads answered from the replay register");
  endtask

  // Frequent rollbacks and stops with released stores still held
  task automatic test_flush();
    defaults();
    retire_percent = 100;
    soc_ready_percent = 30;
    soc_latency_max = 6;
    flag_permille = 20;
    stop_permille = 5;
    auto_resume = 1'b1;
    for (int unsigned run = 0; run < 3; run++) run_program(300);
    if (count_flushes < 10) fail("too few flushes");

    // Stores whose records are slow fill the queue, and rollbacks then empty it
    mix_plain = 0;
    mix_load = 0;
    mix_store = 1;
    mix_device_load = 0;
    mix_device_store = 0;
    mix_fence = 0;
    mix_speculative = 0;
    flag_permille = 0;
    stop_permille = 0;
    retire_percent = 0;
    count_full = 0;
    generate_program(200);
    start_program();
    while (m_queue.size() < COMMIT_DEPTH) wait_cycles(1);
    wait_cycles(20);
    retire_percent = 30;
    flag_permille  = 20;
    finish_program(1'b0);
    if (count_full == 0) fail("the queue never filled");
  endtask

  task automatic test_bus_error();
    defaults();
    mix_error_percent = 20;
    mix_load = 1;
    mix_store = 8;
    run_program(300);
    if (count_bus_errors == 0) fail("no bus error reported");
  endtask

  // A clean program after a fatal one
  task automatic recover_after_fatal();
    defaults();
    run_program(100);
  endtask

  task automatic test_config_error();
    fatal_t cause;
    for (int unsigned variant = 0; variant < 4; variant++) begin
      int unsigned bad;
      defaults();
      generate_program(120);
      bad = pick(10, 100);
      prog[bad] = plain_instr();
      prog[bad].be = 4'hF;
      case (variant)
        0: begin
          prog[bad].op = OP_STORE;
          prog[bad].kind = KIND_STORE;
          prog[bad].addr = DEV0_BASE;
          prog[bad].device = 1'b1;
        end
        1: begin
          prog[bad].op   = OP_STORE;
          prog[bad].kind = KIND_STORE;
          prog[bad].addr = ADDR_W'(4);
          prog[bad].attr = 1'b1;
        end
        2: begin
          prog[bad].op = OP_LOAD;
          prog[bad].addr = DEV1_BASE;
          prog[bad].device = 1'b1;
        end
        default: begin
          prog[bad].op   = OP_LOAD;
          prog[bad].addr = ADDR_W'(8);
          prog[bad].attr = 1'b1;
        end
      endcase
      prog[bad].no_flags = 1'b1;
      start_program();
      finish_program(1'b1);
      cause = '0;
      cause.config_error = 1'b1;
      expect_fatal(cause, "attribute against region");
    end
    recover_after_fatal();
  endtask

  // A store record with no store held, and one whose store is accepted after it
  task automatic test_store_unpaired();
    fatal_t cause;
    for (int unsigned variant = 0; variant < 2; variant++) begin
      defaults();
      generate_program(120);
      for (int unsigned i = 61; i < prog_len; i++) begin
        if (prog[i].op == OP_STORE) prog[i] = plain_instr();
      end
      prog[60] = plain_instr();
      prog[60].store_flag = 1'b1;
      if (variant == 1) begin
        prog[61] = plain_instr();
        prog[62] = plain_instr();
        prog[62].op = OP_STORE;
        prog[62].kind = KIND_STORE;
        prog[62].addr = ADDR_W'(4);
        prog[62].be = 4'hF;
        prog[62].wdata = DATA_W'(rand64());
        prog[62].in_order = 1'b1;
      end
      start_program();
      finish_program(1'b1);
      cause = '0;
      cause.store_unpaired = 1'b1;
      expect_fatal(cause, "store record without a store");
    end
    recover_after_fatal();
  endtask

  task automatic test_device_record();
    fatal_t cause;
    defaults();
    generate_program(120);
    prog[60] = plain_instr();
    prog[60].op = OP_LOAD;
    prog[60].addr = DEV0_BASE + 32'h8;
    prog[60].be = 4'hF;
    prog[60].device = 1'b1;
    prog[60].attr = 1'b1;
    prog[60].no_flags = 1'b1;
    start_program();
    finish_program(1'b1);
    cause = '0;
    cause.device_record = 1'b1;
    expect_fatal(cause, "record without the device load's flags");
    recover_after_fatal();
  endtask

  task automatic test_replay_mismatch();
    fatal_t cause;
    defaults();
    mix_device_load = 6;
    replay_flag_percent = 100;
    tamper_replay = 1'b1;
    generate_program(200);
    start_program();
    finish_program(1'b1);
    cause = '0;
    cause.replay_mismatch = 1'b1;
    expect_fatal(cause, "differing first request");
    recover_after_fatal();
  endtask

  task automatic test_replay_parity();
    fatal_t cause;
    defaults();
    mix_device_load = 6;
    replay_flag_percent = 100;
    corrupt_replay_on_restore = 1'b1;
    generate_program(200);
    start_program();
    finish_program(1'b1);
    cause = '0;
    cause.replay_parity = 1'b1;
    expect_fatal(cause, "replay register parity");
    recover_after_fatal();
  endtask

  task automatic test_queue_parity();
    fatal_t cause;
    defaults();
    mix_store = 10;
    retire_percent = 30;
    soc_ready_percent = 50;
    generate_program(200);
    start_program();
    while (m_queue.size() < 3) wait_cycles(1);
    @(negedge clk);
    #(SETTLE_DELAY / 2);
    corrupt_queue();
    finish_program(1'b1);
    cause = '0;
    cause.queue_parity = 1'b1;
    expect_fatal(cause, "queue parity");
    recover_after_fatal();
  endtask

  // rst_ni in mid-traffic, with the SoC reset too, and a late response that the SoC did not drop
  task automatic test_reset();
    defaults();
    random_knobs();
    generate_program(300);
    start_program();
    // Reset is asserted and released just after a rising edge, away from the falling edge
    // where the inputs change
    wait_cycles(pick(50, 150));
    rst_n   = 1'b0;
    running = 1'b0;
    p_req   = '0;
    retire  = '0;
    soc_rsp = '0;
    wait_cycles(3);
    soc_answers.delete();
    soc_last_due = 0;
    model_reset();
    core_reset();
    foreach (pipe[stage]) pipe[stage] = '0;
    last_sample = '0;
    ctl = CTL_STOPPED;
    ctl_cycles = 0;
    request_stop = 1'b0;
    ctl_drive();
    rst_n = 1'b1;
    running = 1'b1;
    soc_stray = 1'b1;
    wait_cycles(4);
    if (count_stray == 0) fail("late response not seen");
    defaults();
    run_program(200);
  endtask

  task automatic run_test(input string name);
    longint start;
    test_name = name;
    start = cycle;
    defaults();
    case (name)
      "random": test_random();
      "throughput": test_throughput();
      "overlap": test_overlap();
      "fence": test_fence();
      "replay": test_replay();
      "flush": test_flush();
      "bus_error": test_bus_error();
      "config_error": test_config_error();
      "store_unpaired": test_store_unpaired();
      "device_record": test_device_record();
      "replay_mismatch": test_replay_mismatch();
      "replay_parity": test_replay_parity();
      "queue_parity": test_queue_parity();
      "reset": test_reset();
      default: fail($sformatf("unknown test %s", name));
    endcase
    $display(
        "%s: %0d cycles, %0d responses checked, %0d replay answers, %0d fences, %0d rollbacks",
        name, cycle - start, core_checked, count_replay_answers, count_fences, count_rollbacks);
  endtask

  initial begin
    string names[$];
    string name;
    cycle   = 0;
    running = 1'b0;
    rst_n   = 1'b0;
    p_req   = '0;
    retire  = '0;
    soc_req_init();
    if (!$value$plusargs("test=%s", name)) name = "all";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    trace = $test$plusargs("trace");
    rng_state = 64'h2545_F491_4F6C_DD1D ^ (64'(seed) << 1);
    void'(rand64());
    $display("test %s, seed %0d", name, seed);

    regions = '0;
    regions[0] = '{enable: 1'b1, base: DEV0_BASE, mask: DEV0_MASK};
    regions[1] = '{enable: 1'b1, base: DEV1_BASE, mask: DEV1_MASK};
    foreach (soc_mem[word]) soc_mem[word] = DATA_W'(rand64());
    soc_device_reads = 0;
    soc_device_writes = 0;
    soc_last_due = 0;
    soc_stray = 1'b0;
    queue_flip = '0;
    model_reset();
    core_reset();
    foreach (pipe[stage]) pipe[stage] = '0;
    last_sample = '0;
    ctl = CTL_STOPPED;
    ctl_cycles = 0;
    request_start = 1'b0;
    request_resume = 1'b0;
    request_stop = 1'b0;
    program_pending = 1'b0;
    flag_at = -1;
    fatals_seen = '0;
    clear_measures();
    last_progress = 0;
    progress_mark = 0;
    defaults();
    ctl_drive();
    stage_u   = '0;
    soc_ready = 1'b0;
    soc_rsp   = '0;

    wait_cycles(3);
    rst_n   = 1'b1;
    running = 1'b1;

    if (name == "all") begin
      names = '{
          "throughput",
          "overlap",
          "fence",
          "replay",
          "flush",
          "bus_error",
          "config_error",
          "store_unpaired",
          "device_record",
          "replay_mismatch",
          "replay_parity",
          "queue_parity",
          "reset",
          "random"
      };
    end else begin
      names.push_back(name);
    end
    foreach (names[i]) run_test(names[i]);
    $display("TEST PASSED");
    $finish;
  end

  task automatic soc_req_init();
    soc_ready_percent = 100;
    soc_latency_min   = 1;
    soc_latency_max   = 1;
  endtask

endmodule
