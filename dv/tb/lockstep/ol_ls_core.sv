// Testbench model of one core of the lockstep pair, with its contract checks and a fault injector.
// Instructions are fetched up to four ahead, executed straight from the fetch buffer, and pass a
// memory stage that issues data requests and a four-entry writeback queue whose oldest entry waits
// for its load or fence response and then writes the retire register and the state words. Memory
// loads issue speculatively, a store waits until no older load or fence is unanswered, and a
// device access or fence waits until every older instruction has retired. Traps are taken in
// execute, or at the head of the writeback queue for a load answered with an error, which flushes
// everything younger.

`include "ol_assert.svh"

module ol_ls_core
  import ol_ls_pkg::*;
#(
    parameter int unsigned STATE_WORDS = 64,
    parameter int unsigned IRQS = 8
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    fetch_en_i,
    input  restore_t                restore_i,
    output fetch_req_t              fetch_req_o,
    input  logic                    fetch_ready_i,
    input  rsp_t                    fetch_rsp_i,
    output data_req_t               data_req_o,
    input  logic                    data_ready_i,
    input  rsp_t                    data_rsp_i,
    output retire_t                 retire_o,
    output core_status_t            status_o,
    input  logic         [IRQS-1:0] irq_i
);

  // Opcodes
  localparam logic [5:0] OP_NOP = 6'h00;
  localparam logic [5:0] OP_ADD = 6'h01;
  localparam logic [5:0] OP_SUB = 6'h02;
  localparam logic [5:0] OP_AND = 6'h03;
  localparam logic [5:0] OP_OR = 6'h04;
  localparam logic [5:0] OP_XOR = 6'h05;
  localparam logic [5:0] OP_SLL = 6'h06;
  localparam logic [5:0] OP_SRL = 6'h07;
  localparam logic [5:0] OP_SLT = 6'h08;
  localparam logic [5:0] OP_MUL = 6'h09;
  localparam logic [5:0] OP_MAC = 6'h0A;
  localparam logic [5:0] OP_MACZ = 6'h0B;
  localparam logic [5:0] OP_ADDI = 6'h10;
  localparam logic [5:0] OP_ANDI = 6'h11;
  localparam logic [5:0] OP_ORI = 6'h12;
  localparam logic [5:0] OP_XORI = 6'h13;
  localparam logic [5:0] OP_LUI = 6'h14;
  localparam logic [5:0] OP_LW = 6'h18;
  localparam logic [5:0] OP_LBU = 6'h19;
  localparam logic [5:0] OP_SW = 6'h1A;
  localparam logic [5:0] OP_SB = 6'h1B;
  localparam logic [5:0] OP_BEQ = 6'h20;
  localparam logic [5:0] OP_BNE = 6'h21;
  localparam logic [5:0] OP_BLT = 6'h22;
  localparam logic [5:0] OP_BGE = 6'h23;
  localparam logic [5:0] OP_JAL = 6'h24;
  localparam logic [5:0] OP_JALR = 6'h25;
  localparam logic [5:0] OP_FENCE = 6'h28;
  localparam logic [5:0] OP_IBAR = 6'h29;
  localparam logic [5:0] OP_TRAP = 6'h2A;
  localparam logic [5:0] OP_ERET = 6'h2B;
  localparam logic [5:0] OP_HALT = 6'h3F;

  // State words with a fixed use
  localparam logic [INDEX_W-1:0] WORD_ACC_LO = 6'd12;
  localparam logic [INDEX_W-1:0] WORD_ACC_HI = 6'd13;
  localparam logic [INDEX_W-1:0] WORD_EPC = 6'd14;
  localparam logic [INDEX_W-1:0] WORD_STATUS = 6'd15;

  // Traps
  localparam logic [ADDR_W-1:0] TRAP_VECTOR = 32'h0000_0100;
  localparam logic [3:0] TRAP_IRQ = 4'd1;
  localparam logic [3:0] TRAP_LOAD_ERROR = 4'd2;
  localparam logic [3:0] TRAP_FETCH_ERROR = 4'd3;
  localparam logic [3:0] TRAP_ILLEGAL = 4'd4;
  localparam logic [3:0] TRAP_MISALIGNED = 4'd5;
  localparam logic [3:0] TRAP_SOFTWARE = 4'd6;

  // Fault injector: pipeline registers of flip_pipeline and contract breaks of break_contract
  localparam int unsigned STAGE_FETCH_BUFFER = 0;
  localparam int unsigned STAGE_MEMORY = 1;
  localparam int unsigned STAGE_WRITEBACK = 2;
  localparam int unsigned STAGE_DATA_REQUEST = 3;
  localparam int unsigned STAGE_FETCH_REQUEST = 4;
  localparam int unsigned STAGE_FETCH_ADDRESS = 5;
  localparam int unsigned STAGES = 6;

  localparam int unsigned BREAK_NONE = 0;
  localparam int unsigned BREAK_STORE_RECORD = 1;
  localparam int unsigned BREAK_DEVICE_IRQ = 2;
  localparam int unsigned BREAK_EARLY_STORE = 3;
  localparam int unsigned BREAK_REPLAY = 4;

  localparam int unsigned STATE_PC_INDEX = 64;
  localparam int unsigned FAULT_W = 512;

  // Fetches in flight and buffered, and instructions between the memory stage and retirement
  localparam int unsigned FETCH_DEPTH = 4;
  localparam int unsigned WB_DEPTH = 4;

  typedef logic [DATA_W-1:0] word_t;
  typedef logic [ADDR_W-1:0] addr_t;

  typedef struct packed {
    addr_t pc;
    word_t word;
    logic  err;
  } fetch_entry_t;

  typedef struct packed {
    logic            valid;
    addr_t           pc;
    addr_t           next_pc;
    logic access;
    kind_e           kind;
    logic            device;
    addr_t           addr;
    logic [BE_W-1:0] be;
    word_t           wdata;
    logic            byte_load;
    logic [1:0]      lane;
    logic            issued;
    retire_flags_t   flags;
    state_write_t    write0;
    state_write_t    write1;
    logic            barrier;
    logic            halt;
  } stage_t;

  // Instruction number (never reused) and retire position, for the checks only
  typedef struct packed {
    logic [31:0] uid;
    logic [31:0] seq;
  } tag_t;

  typedef logic [2:0] count_t;
  typedef stage_t [WB_DEPTH-1:0] queue_t;
  typedef tag_t [WB_DEPTH-1:0] queue_tags_t;
  typedef word_t [WB_DEPTH-1:0] queue_words_t;

  localparam int unsigned FETCH_BUFFER_BITS = FETCH_DEPTH * $bits(fetch_entry_t);
  localparam int unsigned STAGE_BITS = $bits(stage_t);
  localparam int unsigned FETCH_ADDRESS_BITS = FETCH_DEPTH * ADDR_W;

  // Helpers
  // The youngest write of the index wins, and a load's value is ready once it is answered
  function automatic logic [DATA_W:0] forward(input logic [INDEX_W-1:0] index, input stage_t mem,
                                              input queue_t queue, input logic [WB_DEPTH-1:0] ready,
                                              input queue_words_t value, input word_t arch);
    if (mem.valid && mem.write0.valid && mem.write0.index == index)
      return {!(mem.access && mem.kind == KIND_LOAD), mem.write0.data};
    if (mem.valid && mem.write1.valid && mem.write1.index == index) return {1'b1, mem.write1.data};
    for (int i = WB_DEPTH - 1; i >= 0; i--) begin
      if (queue[i].valid && queue[i].write0.valid && queue[i].write0.index == index)
        return (queue[i].access && queue[i].kind == KIND_LOAD) ? {ready[i], value[i]} :
            {1'b1, queue[i].write0.data};
      if (queue[i].valid && queue[i].write1.valid && queue[i].write1.index == index)
        return {1'b1, queue[i].write1.data};
    end
    return {1'b1, arch};
  endfunction

  function automatic word_t load_value(input word_t data, input logic byte_load,
                                       input logic [1:0] lane);
    if (!byte_load) return data;
    return {24'd0, data[8*lane+:8]};
  endfunction

  function automatic word_t trap_status(input word_t status, input logic [3:0] cause);
    return {status[31:8], cause, status[3:1], 1'b0};
  endfunction

  function automatic logic [FAULT_W-1:0] bit_mask(input logic on, input int unsigned bit_index);
    return on ? (FAULT_W'(1) << bit_index) : '0;
  endfunction

  // Architectural state
  word_t                  state_q                    [STATE_WORDS];
  addr_t                  arch_pc_q;
  logic                   started_q;
  logic                   sleep_q;
  logic            [31:0] retired_q;
  retire_t                retire_q;
  tag_t                   retire_tag_q;
  addr_t                  retire_pc_q;

  // Fetch
  fetch_req_t             fetch_req_q;
  logic                   fetch_dead_q;
  addr_t                  fetch_pc_q;
  logic                   fetch_run_q;
  count_t                 fetch_owed_q;
  count_t                 fetch_drop_q;
  addr_t           [FETCH_DEPTH-1:0] fetch_addr_q;
  fetch_entry_t    [FETCH_DEPTH-1:0] fetch_buf_q;
  count_t                 fetch_count_q;

  // Memory stage, and the writeback queue with its head as wb_q
  stage_t                 mem_q;
  tag_t                   mem_tag_q;
  queue_t                 wbq_q;
  queue_tags_t            wbq_tag_q;
  logic            [WB_DEPTH-1:0] wbq_done_q;
  rsp_t            [WB_DEPTH-1:0] wbq_rsp_q;
  stage_t                 wb_q;
  tag_t                   wb_tag_q;
  data_req_t              data_req_q;
  logic                   data_dead_q;
  tag_t                   data_tag_q;
  addr_t                  data_pc_q;
  logic                   data_barrier_q;
  count_t                 data_drop_q;
  logic            [31:0] uid_q;
  logic            [31:0] seq_q;

  // Injector requests, written by the tasks below only. Declaration initializers run before any
  // initial block, so a testbench may call the tasks at time zero.
  bit                     state_flip_req = 1'b0;
  bit                     state_flip_ack = 1'b0;
  int unsigned            state_flip_index = 0;
  int unsigned            state_flip_bit = 0;
  bit                     pipe_flip_req = 1'b0;
  bit                     pipe_flip_ack = 1'b0;
  int unsigned            pipe_flip_stage = 0;
  int unsigned            pipe_flip_bit = 0;
  bit                     out_flip_req = 1'b0;
  bit                     out_flip_ack = 1'b0;
  int unsigned            out_flip_group = 0;
  int unsigned            out_flip_bit = 0;
  bit                     stick_req = 1'b0;
  bit                     stick_ack = 1'b0;
  bit                     stick_on = 1'b0;
  int unsigned            stick_group = 0;
  int unsigned            stick_bit = 0;
  bit                     stick_value = 1'b0;
  bit                     break_req = 1'b0;
  bit                     break_ack = 1'b0;
  int unsigned            break_item = 0;
  bit                     mute_req = 1'b0;
  bit                     mute_ack = 1'b0;
  int unsigned            check_mode = 1;

  // Injector state
  bit                     out_flip_on_q = 1'b0;
  int unsigned            out_flip_group_q = 0;
  int unsigned            out_flip_bit_q = 0;
  bit                     stuck_on_q = 1'b0;
  int unsigned            stuck_group_q = 0;
  int unsigned            stuck_bit_q = 0;
  bit                     stuck_value_q = 1'b0;
  bit                     break_store_q = 1'b0;
  bit                     break_irq_q = 1'b0;
  bit                     break_early_q = 1'b0;
  bit                     break_replay_q = 1'b0;
  bit                     break_replay_live_q = 1'b0;
  bit                     mute_q = 1'b0;

  // Hooks
  longint unsigned        cycle_count = 0;
  longint unsigned        retired_total = 0;

  logic state_flip_now, pipe_flip_now;
  assign state_flip_now = state_flip_req != state_flip_ack;
  assign pipe_flip_now  = pipe_flip_req != pipe_flip_ack;

  // Execute
  logic fetch_accept, fetch_rsp_take, fetch_rsp_dead, fetch_rsp_live;
  fetch_entry_t fetch_rsp_entry;
  logic exec_valid;
  fetch_entry_t exec_entry;
  logic [5:0] op;
  logic [INDEX_W-1:0] field_a, field_b, field_c;
  logic [13:0] imm14;
  logic [19:0] imm20;
  word_t imm14_sx, imm14_zx, imm20_sx;
  logic known_op, uses_a, uses_b, uses_c, legal;
  word_t arch_a, arch_b, arch_c;
  logic [DATA_W:0] src_a, src_b, src_c, src_lo, src_hi, src_epc, src_status;
  word_t value_a, value_b, value_c, status, effective;
  logic [63:0] accumulator;
  logic operands_ready, misaligned, taken;
  logic exec_stall, exec_trap, exec_redirect, exec_stop;
  logic [3:0] exec_cause;
  addr_t exec_target;
  stage_t exec_stage;

  // Memory, writeback and retire
  logic data_accept, mem_accept, mem_done, mem_move, mem_stays;
  logic data_rsp_dead, data_rsp_live, rsp_owned;
  logic [WB_DEPTH-1:0] wbq_waits, wbq_answer_now, wbq_ready;
  queue_words_t wbq_value;
  count_t wbq_count;
  rsp_t wb_rsp;
  logic wb_waits, wb_answer, wb_load, wb_error, wb_flush, wb_move, wb_barrier_done;
  word_t wb_value;
  logic exec_move;
  retire_t record;
  stage_t mem_d;
  tag_t mem_tag_d;
  queue_t wbq_d;
  queue_tags_t wbq_tag_d;
  logic [WB_DEPTH-1:0] wbq_done_d;
  rsp_t [WB_DEPTH-1:0] wbq_rsp_d;
  count_t wbq_count_d;
  logic store_blocked, fence_open, ordered, issue;
  data_req_t data_req_d;
  logic data_dead_d;
  tag_t data_tag_d;
  addr_t data_pc_d;
  logic data_barrier_d;
  count_t data_drop_d;
  logic break_store_fire, break_irq_fire, break_early_fire, break_replay_fire;

  // Fetch control
  logic redirect, start;
  addr_t redirect_target, next_fetch_pc;
  logic fetch_run_d;
  count_t fetch_owed_d, fetch_drop_d, fetch_count_d;
  addr_t [FETCH_DEPTH-1:0] fetch_addr_d;
  fetch_entry_t [FETCH_DEPTH-1:0] fetch_buf_d;
  fetch_req_t fetch_req_d;
  logic fetch_dead_d;
  addr_t fetch_pc_d;
  logic sleep_d;

  // Fetch response and the instruction at execute
  always_comb begin
    fetch_accept = fetch_req_q.valid && fetch_ready_i;
    fetch_rsp_take = fetch_rsp_i.valid && fetch_owed_q != '0;
    fetch_rsp_dead = fetch_rsp_take && fetch_drop_q != '0;
    fetch_rsp_live = fetch_rsp_take && fetch_drop_q == '0;
    fetch_rsp_entry = '{pc: fetch_addr_q[0], word: fetch_rsp_i.data, err: fetch_rsp_i.err};
    exec_valid = fetch_count_q != '0 || fetch_rsp_live;
    exec_entry = fetch_count_q != '0 ? fetch_buf_q[0] : fetch_rsp_entry;
  end

  // Writeback queue. A data response belongs to the oldest entry still waiting, which is the head
  // unless the head needs none: memory loads behind an older record can be answered before they
  // reach the head, and keep their answer until then. Fences and device accesses issue only with
  // the queue empty, so they are always answered at the head.
  assign wb_q = wbq_q[0];
  assign wb_tag_q = wbq_tag_q[0];

  always_comb begin
    data_accept = data_req_q.valid && data_ready_i;
    mem_accept = data_accept && !data_dead_q;
    data_rsp_dead = data_rsp_i.valid && data_drop_q != '0;
    data_rsp_live = data_rsp_i.valid && data_drop_q == '0;
    rsp_owned = 1'b0;
    wbq_count = count_t'(WB_DEPTH);
    for (int i = WB_DEPTH - 1; i >= 0; i--) if (!wbq_q[i].valid) wbq_count = count_t'(i);
    for (int i = 0; i < WB_DEPTH; i++) begin
      wbq_waits[i] = wbq_q[i].valid && wbq_q[i].access && wbq_q[i].kind != KIND_STORE;
      wbq_answer_now[i] = 1'b0;
      if (data_rsp_live && !rsp_owned && wbq_waits[i] && !wbq_done_q[i]) begin
        wbq_answer_now[i] = 1'b1;
        rsp_owned = 1'b1;
      end
      wbq_ready[i] = wbq_done_q[i] || wbq_answer_now[i];
      wbq_value[i] = load_value(wbq_done_q[i] ? wbq_rsp_q[i].data : data_rsp_i.data,
                                wbq_q[i].byte_load, wbq_q[i].lane);
    end

    wb_waits = wbq_waits[0];
    wb_answer = wb_waits && wbq_ready[0];
    wb_rsp = wbq_done_q[0] ? wbq_rsp_q[0] : data_rsp_i;
    wb_load = wb_q.access && wb_q.kind == KIND_LOAD;
    wb_value = wbq_value[0];
    wb_error = wb_answer && wb_load && wb_rsp.err;
    break_irq_fire = rst_ni && break_irq_q && wb_answer && wb_load && wb_q.device && !wb_rsp.err;
    wb_flush = wb_error || break_irq_fire;
    wb_barrier_done = wb_answer && wb_q.barrier;
    wb_move = wb_q.valid && (!wb_waits || wb_answer);
    mem_done = mem_q.valid && (!mem_q.access || mem_q.issued || mem_accept);
    mem_move = mem_done && (wbq_count < count_t'(WB_DEPTH) || wb_move);
  end

  // Decode and execute
  always_comb begin
    op = exec_entry.word[31:26];
    field_a = exec_entry.word[25:20];
    field_b = exec_entry.word[19:14];
    field_c = exec_entry.word[13:8];
    imm14 = exec_entry.word[13:0];
    imm20 = exec_entry.word[19:0];
    imm14_sx = {{18{imm14[13]}}, imm14};
    imm14_zx = {18'd0, imm14};
    imm20_sx = {{12{imm20[19]}}, imm20};

    known_op = 1'b1;
    uses_a = 1'b0;
    uses_b = 1'b0;
    uses_c = 1'b0;
    case (op)
      OP_NOP, OP_MACZ, OP_FENCE, OP_IBAR, OP_TRAP, OP_ERET, OP_HALT: ;
      OP_ADD, OP_SUB, OP_AND, OP_OR, OP_XOR, OP_SLL, OP_SRL, OP_SLT, OP_MUL: begin
        uses_a = 1'b1;
        uses_b = 1'b1;
        uses_c = 1'b1;
      end
      OP_MAC: begin
        uses_b = 1'b1;
        uses_c = 1'b1;
      end
      OP_ADDI, OP_ANDI, OP_ORI, OP_XORI, OP_LW, OP_LBU, OP_SW, OP_SB, OP_BEQ, OP_BNE, OP_BLT,
      OP_BGE, OP_JALR: begin
        uses_a = 1'b1;
        uses_b = 1'b1;
      end
      OP_LUI, OP_JAL: uses_a = 1'b1;
      default: known_op = 1'b0;
    endcase
    legal = known_op && !(uses_a && 32'(field_a) >= STATE_WORDS) &&
        !(uses_b && 32'(field_b) >= STATE_WORDS) && !(uses_c && 32'(field_c) >= STATE_WORDS);

    // Operands, forwarded from memory and writeback
    arch_a = 32'(field_a) < STATE_WORDS ? state_q[field_a] : '0;
    arch_b = 32'(field_b) < STATE_WORDS ? state_q[field_b] : '0;
    arch_c = 32'(field_c) < STATE_WORDS ? state_q[field_c] : '0;
    src_a = forward(field_a, mem_q, wbq_q, wbq_ready, wbq_value, arch_a);
    src_b = forward(field_b, mem_q, wbq_q, wbq_ready, wbq_value, arch_b);
    src_c = forward(field_c, mem_q, wbq_q, wbq_ready, wbq_value, arch_c);
    src_lo = forward(WORD_ACC_LO, mem_q, wbq_q, wbq_ready, wbq_value, state_q[WORD_ACC_LO]);
    src_hi = forward(WORD_ACC_HI, mem_q, wbq_q, wbq_ready, wbq_value, state_q[WORD_ACC_HI]);
    src_epc = forward(WORD_EPC, mem_q, wbq_q, wbq_ready, wbq_value, state_q[WORD_EPC]);
    src_status = forward(WORD_STATUS, mem_q, wbq_q, wbq_ready, wbq_value, state_q[WORD_STATUS]);
    value_a = src_a[DATA_W-1:0];
    value_b = src_b[DATA_W-1:0];
    value_c = src_c[DATA_W-1:0];
    status = src_status[DATA_W-1:0];
    operands_ready = !(uses_a && !src_a[DATA_W]) && !(uses_b && !src_b[DATA_W]) &&
        !(uses_c && !src_c[DATA_W]) && !(op == OP_MAC && !(src_lo[DATA_W] && src_hi[DATA_W])) &&
        !(op == OP_ERET && !src_epc[DATA_W]);
    effective = value_b + imm14_sx;
    misaligned = (op == OP_LW || op == OP_SW) && effective[1:0] != 2'b00;
    accumulator = {src_hi[DATA_W-1:0], src_lo[DATA_W-1:0]} +
        ($signed({{32{value_b[31]}}, value_b}) * $signed({{32{value_c[31]}}, value_c}));

    // Interrupts are decided here, at the instruction boundary, before anything is issued
    exec_stall = 1'b0;
    exec_trap = 1'b0;
    exec_cause = 4'd0;
    if (!src_status[DATA_W]) begin
      exec_stall = 1'b1;
    end else if ((|irq_i) && status[0]) begin
      exec_trap  = 1'b1;
      exec_cause = TRAP_IRQ;
    end else if (exec_entry.err) begin
      exec_trap  = 1'b1;
      exec_cause = TRAP_FETCH_ERROR;
    end else if (!legal) begin
      exec_trap  = 1'b1;
      exec_cause = TRAP_ILLEGAL;
    end else if (!operands_ready) begin
      exec_stall = 1'b1;
    end else if (misaligned) begin
      exec_trap  = 1'b1;
      exec_cause = TRAP_MISALIGNED;
    end else if (op == OP_TRAP) begin
      exec_trap  = 1'b1;
      exec_cause = TRAP_SOFTWARE;
    end

    exec_stage = '0;
    exec_stage.valid = 1'b1;
    exec_stage.pc = exec_entry.pc;
    exec_stage.next_pc = exec_entry.pc + 32'd4;
    exec_redirect = 1'b0;
    exec_stop = 1'b0;
    taken = 1'b0;
    if (exec_trap) begin
      exec_stage.next_pc = TRAP_VECTOR;
      exec_stage.write0 = '{
          valid: 1'b1,
          index: WORD_EPC,
          data: exec_cause == TRAP_SOFTWARE ? exec_entry.pc + 32'd4 : exec_entry.pc
      };
      exec_stage.write1 = '{
          valid: 1'b1,
          index: WORD_STATUS,
          data: trap_status(status, exec_cause)
      };
      exec_redirect = 1'b1;
    end else begin
      case (op)
        OP_ADD:  exec_stage.write0 = '{1'b1, field_a, value_b + value_c};
        OP_SUB:  exec_stage.write0 = '{1'b1, field_a, value_b - value_c};
        OP_AND:  exec_stage.write0 = '{1'b1, field_a, value_b & value_c};
        OP_OR:   exec_stage.write0 = '{1'b1, field_a, value_b | value_c};
        OP_XOR:  exec_stage.write0 = '{1'b1, field_a, value_b ^ value_c};
        OP_SLL:  exec_stage.write0 = '{1'b1, field_a, value_b << value_c[4:0]};
        OP_SRL:  exec_stage.write0 = '{1'b1, field_a, value_b >> value_c[4:0]};
        OP_SLT:  exec_stage.write0 = '{1'b1, field_a, {31'd0, $signed(value_b) < $signed(value_c)}};
        OP_MUL:  exec_stage.write0 = '{1'b1, field_a, value_b * value_c};
        OP_MAC: begin
          exec_stage.write0 = '{1'b1, WORD_ACC_LO, accumulator[31:0]};
          exec_stage.write1 = '{1'b1, WORD_ACC_HI, accumulator[63:32]};
        end
        OP_MACZ: begin
          exec_stage.write0 = '{1'b1, WORD_ACC_LO, '0};
          exec_stage.write1 = '{1'b1, WORD_ACC_HI, '0};
        end
        OP_ADDI: exec_stage.write0 = '{1'b1, field_a, value_b + imm14_sx};
        OP_ANDI: exec_stage.write0 = '{1'b1, field_a, value_b & imm14_zx};
        OP_ORI:  exec_stage.write0 = '{1'b1, field_a, value_b | imm14_zx};
        OP_XORI: exec_stage.write0 = '{1'b1, field_a, value_b ^ imm14_zx};
        OP_LUI:  exec_stage.write0 = '{1'b1, field_a, {imm20, 12'd0}};
        OP_LW, OP_LBU: begin
          exec_stage.access = 1'b1;
          exec_stage.kind = KIND_LOAD;
          exec_stage.device = effective[31];
          exec_stage.addr = {effective[31:2], 2'b00};
          exec_stage.be = op == OP_LW ? 4'hF : 4'b0001 << effective[1:0];
          exec_stage.byte_load = op == OP_LBU;
          exec_stage.lane = effective[1:0];
          exec_stage.flags = '{store: 1'b0, load: 1'b1, device: effective[31]};
          exec_stage.write0 = '{1'b1, field_a, '0};
        end
        OP_SW, OP_SB: begin
          exec_stage.access = 1'b1;
          exec_stage.kind = KIND_STORE;
          exec_stage.device = effective[31];
          exec_stage.addr = {effective[31:2], 2'b00};
          exec_stage.be = op == OP_SW ? 4'hF : 4'b0001 << effective[1:0];
          exec_stage.wdata = op == OP_SW ? value_a : {4{value_a[7:0]}};
          exec_stage.flags = '{store: 1'b1, load: 1'b0, device: effective[31]};
        end
        OP_BEQ, OP_BNE, OP_BLT, OP_BGE: begin
          case (op)
            OP_BEQ:  taken = value_a == value_b;
            OP_BNE:  taken = value_a != value_b;
            OP_BLT:  taken = $signed(value_a) < $signed(value_b);
            default: taken = $signed(value_a) >= $signed(value_b);
          endcase
          if (taken) begin
            exec_stage.next_pc = exec_entry.pc + (imm14_sx << 2);
            exec_redirect = 1'b1;
          end
        end
        OP_JAL: begin
          exec_stage.write0 = '{1'b1, field_a, exec_entry.pc + 32'd4};
          exec_stage.next_pc = exec_entry.pc + (imm20_sx << 2);
          exec_redirect = 1'b1;
        end
        OP_JALR: begin
          exec_stage.write0 = '{1'b1, field_a, exec_entry.pc + 32'd4};
          exec_stage.next_pc = effective & ~32'd3;
          exec_redirect = 1'b1;
        end
        OP_FENCE: begin
          exec_stage.access = 1'b1;
          exec_stage.kind   = KIND_FENCE;
        end
        OP_IBAR: begin
          exec_stage.access = 1'b1;
          exec_stage.kind = KIND_FENCE;
          exec_stage.barrier = 1'b1;
          exec_stop = 1'b1;
        end
        OP_ERET: begin
          exec_stage.next_pc = src_epc[DATA_W-1:0];
          exec_stage.write0 = '{1'b1, WORD_STATUS, status | 32'd1};
          exec_redirect = 1'b1;
        end
        OP_HALT: begin
          exec_stage.next_pc = exec_entry.pc;
          exec_stage.halt = 1'b1;
          exec_stop = 1'b1;
        end
        default: ;
      endcase
    end
    exec_target = exec_stage.next_pc;
    exec_move   = exec_valid && !exec_stall && (!mem_q.valid || mem_move) && !wb_flush;
  end

  // Retire record, stage moves and the data request
  always_comb begin
    record = '0;
    break_store_fire = 1'b0;
    if (wb_move) begin
      record.valid = 1'b1;
      if (wb_flush) begin
        record.flags = wb_error ? wb_q.flags : '0;
        record.next_pc = TRAP_VECTOR;
        record.write0 = '{1'b1, WORD_EPC, wb_q.pc};
        record.write1 = '{
            1'b1,
            WORD_STATUS,
            trap_status(state_q[WORD_STATUS], wb_error ? TRAP_LOAD_ERROR : TRAP_IRQ)
        };
      end else begin
        record.flags   = wb_q.flags;
        record.next_pc = wb_q.next_pc;
        record.write0  = wb_load ? '{1'b1, wb_q.write0.index, wb_value} : wb_q.write0;
        record.write1  = wb_q.write1;
      end
      if (rst_ni && break_store_q && !record.flags.store) begin
        record.flags.store = 1'b1;
        break_store_fire   = 1'b1;
      end
    end
    sleep_d   = sleep_q || (wb_move && !wb_flush && wb_q.halt);

    // Stages
    mem_stays = mem_q.valid && !mem_move && !wb_flush;
    if (wb_flush) begin
      mem_d = '0;
      mem_tag_d = mem_tag_q;
    end else if (exec_move) begin
      mem_d = exec_stage;
      mem_tag_d = '{uid: uid_q, seq: seq_q};
    end else if (mem_move) begin
      mem_d = '0;
      mem_tag_d = mem_tag_q;
    end else begin
      mem_d = mem_q;
      mem_d.issued = mem_q.issued || mem_accept;
      mem_tag_d = mem_tag_q;
    end

    // Writeback queue: answers kept, the head leaves, the memory stage joins at the tail
    wbq_d = wbq_q;
    wbq_tag_d = wbq_tag_q;
    wbq_done_d = wbq_done_q | wbq_answer_now;
    wbq_rsp_d = wbq_rsp_q;
    for (int i = 0; i < WB_DEPTH; i++) if (wbq_answer_now[i]) wbq_rsp_d[i] = data_rsp_i;
    wbq_count_d = wbq_count;
    if (wb_flush) begin
      wbq_d = '0;
      wbq_done_d = '0;
      wbq_count_d = '0;
    end else begin
      if (wb_move) begin
        for (int i = 0; i < WB_DEPTH - 1; i++) begin
          wbq_d[i] = wbq_d[i+1];
          wbq_tag_d[i] = wbq_tag_d[i+1];
          wbq_done_d[i] = wbq_done_d[i+1];
          wbq_rsp_d[i] = wbq_rsp_d[i+1];
        end
        wbq_d[WB_DEPTH-1] = '0;
        wbq_done_d[WB_DEPTH-1] = 1'b0;
        wbq_count_d = wbq_count_d - 3'd1;
      end
      if (mem_move) begin
        for (int i = 0; i < WB_DEPTH; i++) begin
          if (count_t'(i) == wbq_count_d) begin
            wbq_d[i] = mem_q;
            wbq_d[i].issued = mem_q.issued || mem_accept;
            wbq_tag_d[i] = mem_tag_q;
            wbq_done_d[i] = 1'b0;
          end
        end
        wbq_count_d = wbq_count_d + 3'd1;
      end
    end

    // A store waits for every older load and fence, a memory load for every older fence. A load
    // answered with an error ahead of the head will still trap, so it holds stores too.
    store_blocked = 1'b0;
    fence_open = 1'b0;
    for (int i = 0; i < WB_DEPTH; i++) begin
      if (wbq_d[i].valid && wbq_d[i].access && wbq_d[i].kind != KIND_STORE &&
          (!wbq_done_d[i] || wbq_rsp_d[i].err)) begin
        store_blocked = 1'b1;
        if (wbq_d[i].kind == KIND_FENCE && !wbq_done_d[i]) fence_open = 1'b1;
      end
    end

    // A request held by a flushed instruction stays until accepted, and its response is dropped
    ordered = 1'b0;
    issue = 1'b0;
    break_early_fire = 1'b0;
    break_replay_fire = 1'b0;
    data_tag_d = data_tag_q;
    data_pc_d = data_pc_q;
    data_barrier_d = data_barrier_q;
    if (data_req_q.valid && !data_ready_i) begin
      data_req_d  = data_req_q;
      data_dead_d = data_dead_q || wb_flush;
    end else begin
      data_req_d  = '0;
      data_dead_d = 1'b0;
      if (mem_d.valid && mem_d.access && !mem_d.issued) begin
        ordered = mem_d.device || mem_d.kind == KIND_FENCE;
        if (ordered) begin
          issue = mem_stays && wbq_count == '0;
        end else if (mem_d.kind == KIND_STORE) begin
          issue = !store_blocked;
          if (!issue && rst_ni && break_early_q) begin
            issue = 1'b1;
            break_early_fire = 1'b1;
          end
        end else begin
          issue = !fence_open;
        end
      end
      if (issue) begin
        data_req_d = '{
            valid: 1'b1,
            kind: mem_d.kind,
            device: mem_d.device,
            addr: mem_d.addr,
            be: mem_d.be,
            wdata: mem_d.wdata
        };
        data_tag_d = mem_tag_d;
        data_pc_d = mem_d.pc;
        data_barrier_d = mem_d.barrier;
        if (rst_ni && break_replay_live_q) begin
          data_req_d.addr   = data_req_d.addr ^ 32'h4;
          break_replay_fire = 1'b1;
        end
      end
    end

    data_drop_d = data_drop_q - 3'(data_rsp_dead);
    if (data_accept && data_dead_q && data_req_q.kind != KIND_STORE)
      data_drop_d = data_drop_d + 3'd1;
    if (wb_flush && mem_q.valid && mem_q.access && mem_q.kind != KIND_STORE &&
        (mem_q.issued || mem_accept))
      data_drop_d = data_drop_d + 3'd1;
    for (int i = 1; i < WB_DEPTH; i++)
      if (wb_flush && wbq_waits[i] && !wbq_done_q[i] && !wbq_answer_now[i])
        data_drop_d = data_drop_d + 3'd1;
  end

  // Fetch control
  always_comb begin
    redirect = 1'b0;
    redirect_target = fetch_pc_q;
    fetch_run_d = fetch_run_q;
    start = !started_q && fetch_en_i;
    if (wb_flush) begin
      redirect = 1'b1;
      redirect_target = TRAP_VECTOR;
      fetch_run_d = 1'b1;
    end else if (wb_barrier_done) begin
      redirect = 1'b1;
      redirect_target = wb_q.pc + 32'd4;
      fetch_run_d = 1'b1;
    end else if (exec_move && (exec_redirect || exec_stop)) begin
      redirect = 1'b1;
      redirect_target = exec_target;
      if (exec_stop) fetch_run_d = 1'b0;
    end
    if (start) fetch_run_d = 1'b1;
    next_fetch_pc = start ? arch_pc_q : redirect ? redirect_target : fetch_pc_q;

    // Responses in flight, oldest first
    fetch_addr_d  = fetch_addr_q;
    fetch_owed_d  = fetch_owed_q;
    if (fetch_rsp_take) begin
      for (int i = 0; i < FETCH_DEPTH - 1; i++) fetch_addr_d[i] = fetch_addr_q[i+1];
      fetch_owed_d = fetch_owed_q - 3'd1;
    end
    if (fetch_accept && fetch_owed_d < count_t'(FETCH_DEPTH)) begin
      for (int i = 0; i < FETCH_DEPTH; i++)
        if (count_t'(i) == fetch_owed_d) fetch_addr_d[i] = fetch_req_q.addr;
      fetch_owed_d = fetch_owed_d + 3'd1;
    end
    fetch_drop_d  = fetch_drop_q - 3'(fetch_rsp_dead) + 3'(fetch_accept && fetch_dead_q);
    fetch_dead_d  = fetch_dead_q && !fetch_accept;

    // Instruction buffer
    fetch_buf_d   = fetch_buf_q;
    fetch_count_d = fetch_count_q;
    if (exec_move && fetch_count_q != '0) begin
      for (int i = 0; i < FETCH_DEPTH - 1; i++) fetch_buf_d[i] = fetch_buf_q[i+1];
      fetch_count_d = fetch_count_q - 3'd1;
    end
    if (fetch_rsp_live && !(exec_move && fetch_count_q == '0) &&
        fetch_count_d < count_t'(FETCH_DEPTH)) begin
      for (int i = 0; i < FETCH_DEPTH; i++)
        if (count_t'(i) == fetch_count_d) fetch_buf_d[i] = fetch_rsp_entry;
      fetch_count_d = fetch_count_d + 3'd1;
    end

    // A redirect drops every fetch in flight, and a held request once it is accepted
    if (redirect) begin
      fetch_count_d = '0;
      fetch_drop_d  = fetch_owed_d;
      fetch_dead_d  = fetch_req_q.valid && !fetch_accept;
    end

    // Next request, while the buffer has room for every response
    fetch_pc_d = next_fetch_pc;
    if (fetch_req_q.valid && !fetch_ready_i) begin
      fetch_req_d = fetch_req_q;
    end else if ((started_q || start) && fetch_run_d && fetch_en_i &&
                 4'(fetch_owed_d) + 4'(fetch_count_d) < 4'(FETCH_DEPTH)) begin
      fetch_req_d  = '{valid: 1'b1, addr: next_fetch_pc};
      fetch_pc_d   = next_fetch_pc + 32'd4;
      fetch_dead_d = 1'b0;
    end else begin
      fetch_req_d = '0;
    end
  end

  // Injected flips of pipeline registers and of the fetch PC
  logic [FAULT_W-1:0] pipe_mask;
  fetch_entry_t [FETCH_DEPTH-1:0] fetch_buf_n;
  stage_t mem_n;
  queue_t wbq_n;
  data_req_t data_req_n;
  fetch_req_t fetch_req_n;
  addr_t [FETCH_DEPTH-1:0] fetch_addr_n;
  addr_t fetch_pc_n;
  word_t state_flip_value;

  always_comb begin
    pipe_mask = bit_mask(pipe_flip_now, pipe_flip_bit);
    fetch_buf_n = fetch_buf_d ^
        (pipe_flip_stage == STAGE_FETCH_BUFFER ? pipe_mask[FETCH_BUFFER_BITS-1:0] : '0);
    mem_n = mem_d ^ (pipe_flip_stage == STAGE_MEMORY ? pipe_mask[STAGE_BITS-1:0] : '0);
    wbq_n = wbq_d;
    wbq_n[0] = wbq_d[0] ^ (pipe_flip_stage == STAGE_WRITEBACK ? pipe_mask[STAGE_BITS-1:0] : '0);
    data_req_n = data_req_d ^
        (pipe_flip_stage == STAGE_DATA_REQUEST ? pipe_mask[DATA_BITS-1:0] : '0);
    fetch_req_n = fetch_req_d ^
        (pipe_flip_stage == STAGE_FETCH_REQUEST ? pipe_mask[FETCH_BITS-1:0] : '0);
    fetch_addr_n = fetch_addr_d ^
        (pipe_flip_stage == STAGE_FETCH_ADDRESS ? pipe_mask[FETCH_ADDRESS_BITS-1:0] : '0);
    fetch_pc_n = fetch_pc_d ^ (state_flip_index == STATE_PC_INDEX ?
                               ADDR_W'(bit_mask(state_flip_now, state_flip_bit)) : '0);

    // The flipped word takes this edge's write first
    state_flip_value = '0;
    if (state_flip_index < STATE_WORDS) begin
      state_flip_value = state_q[state_flip_index];
      if (!started_q && restore_i.valid && !restore_i.pc &&
          32'(restore_i.index) == state_flip_index)
        state_flip_value = restore_i.data;
      if (record.write0.valid && 32'(record.write0.index) == state_flip_index)
        state_flip_value = record.write0.data;
      if (record.write1.valid && 32'(record.write1.index) == state_flip_index)
        state_flip_value = record.write1.data;
      state_flip_value = state_flip_value ^ (32'd1 << state_flip_bit[4:0]);
    end
  end

  // Registers, every one reset synchronously
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int unsigned i = 0; i < STATE_WORDS; i++) state_q[i] <= '0;
      arch_pc_q <= '0;
      started_q <= 1'b0;
      sleep_q <= 1'b0;
      retired_q <= '0;
      retire_q <= '0;
      retire_tag_q <= '0;
      retire_pc_q <= '0;
      fetch_req_q <= '0;
      fetch_dead_q <= 1'b0;
      fetch_pc_q <= '0;
      fetch_run_q <= 1'b0;
      fetch_owed_q <= '0;
      fetch_drop_q <= '0;
      fetch_addr_q <= '0;
      fetch_buf_q <= '0;
      fetch_count_q <= '0;
      mem_q <= '0;
      mem_tag_q <= '0;
      wbq_q <= '0;
      wbq_tag_q <= '0;
      wbq_done_q <= '0;
      wbq_rsp_q <= '0;
      data_req_q <= '0;
      data_dead_q <= 1'b0;
      data_tag_q <= '0;
      data_pc_q <= '0;
      data_barrier_q <= 1'b0;
      data_drop_q <= '0;
      uid_q <= '0;
      seq_q <= '0;
    end else begin
      // Restore window
      if (!started_q && restore_i.valid) begin
        if (restore_i.pc) arch_pc_q <= restore_i.data;
        else if (32'(restore_i.index) < STATE_WORDS) state_q[restore_i.index] <= restore_i.data;
      end
      started_q <= started_q || start;

      // Retire
      retire_q <= record;
      retire_tag_q <= wb_tag_q;
      retire_pc_q <= wb_q.pc;
      if (record.valid) begin
        if (record.write0.valid && 32'(record.write0.index) < STATE_WORDS)
          state_q[record.write0.index] <= record.write0.data;
        if (record.write1.valid && 32'(record.write1.index) < STATE_WORDS)
          state_q[record.write1.index] <= record.write1.data;
        arch_pc_q <= record.next_pc;
        retired_q <= retired_q + 32'd1;
      end
      sleep_q <= sleep_d;
      if (state_flip_now && state_flip_index < STATE_WORDS)
        state_q[state_flip_index] <= state_flip_value;

      // Pipeline
      fetch_req_q <= fetch_req_n;
      fetch_dead_q <= fetch_dead_d;
      fetch_pc_q <= fetch_pc_n;
      fetch_run_q <= fetch_run_d;
      fetch_owed_q <= fetch_owed_d;
      fetch_drop_q <= fetch_drop_d;
      fetch_addr_q <= fetch_addr_n;
      fetch_buf_q <= fetch_buf_n;
      fetch_count_q <= fetch_count_d;
      mem_q <= mem_n;
      mem_tag_q <= mem_tag_d;
      wbq_q <= wbq_n;
      wbq_tag_q <= wbq_tag_d;
      wbq_done_q <= wbq_done_d;
      wbq_rsp_q <= wbq_rsp_d;
      data_req_q <= data_req_n;
      data_dead_q <= data_dead_d;
      data_tag_q <= data_tag_d;
      data_pc_q <= data_pc_d;
      data_barrier_q <= data_barrier_d;
      data_drop_q <= data_drop_d;
      uid_q <= uid_q + 32'(exec_move);
      seq_q <= wb_flush ? wb_tag_q.seq + 32'd1 : seq_q + 32'(exec_move);
    end
  end

  // Outputs, with injected output faults on top
  function automatic logic [FAULT_W-1:0] disturb(input logic [FAULT_W-1:0] value,
                                                 input int unsigned group);
    logic [FAULT_W-1:0] stuck_mask;
    value = value ^ bit_mask(out_flip_on_q && out_flip_group_q == group, out_flip_bit_q);
    stuck_mask = bit_mask(stuck_on_q && stuck_group_q == group, stuck_bit_q);
    return (value & ~stuck_mask) | (stuck_value_q ? stuck_mask : '0);
  endfunction

  core_status_t status_q;
  assign status_q = '{sleep: sleep_q, error: 1'b0};

  always_comb begin
    fetch_req_o = fetch_req_t'(disturb(FAULT_W'(fetch_req_q), GROUP_FETCH));
    data_req_o = data_req_t'(disturb(FAULT_W'(data_req_q), GROUP_DATA));
    retire_o = retire_t'(disturb(FAULT_W'(retire_q), GROUP_RETIRE));
    status_o = core_status_t'(disturb(FAULT_W'(status_q), GROUP_STATUS));
  end

  // Injector: every request takes effect at the clock edge after the task call
  always @(posedge clk_i) begin
    cycle_count <= cycle_count + 1;
    if (rst_ni && retire_q.valid) retired_total <= retired_total + 1;

    state_flip_ack <= state_flip_req;
    pipe_flip_ack <= pipe_flip_req;
    out_flip_ack <= out_flip_req;
    stick_ack <= stick_req;
    break_ack <= break_req;
    mute_ack <= mute_req;

    out_flip_on_q <= out_flip_req != out_flip_ack;
    if (out_flip_req != out_flip_ack) begin
      out_flip_group_q <= out_flip_group;
      out_flip_bit_q   <= out_flip_bit;
    end
    if (stick_req != stick_ack) begin
      stuck_on_q <= stick_on;
      stuck_group_q <= stick_group;
      stuck_bit_q <= stick_bit;
      stuck_value_q <= stick_value;
    end

    if (break_store_fire) break_store_q <= 1'b0;
    if (break_irq_fire) break_irq_q <= 1'b0;
    if (break_early_fire) break_early_q <= 1'b0;
    if (break_replay_fire) break_replay_live_q <= 1'b0;
    if (!rst_ni && break_replay_q) begin
      break_replay_q <= 1'b0;
      break_replay_live_q <= 1'b1;
    end
    if (break_req != break_ack) begin
      case (break_item)
        BREAK_STORE_RECORD: break_store_q <= 1'b1;
        BREAK_DEVICE_IRQ: break_irq_q <= 1'b1;
        BREAK_EARLY_STORE: break_early_q <= 1'b1;
        BREAK_REPLAY: break_replay_q <= 1'b1;
        default: begin
          break_store_q <= 1'b0;
          break_irq_q <= 1'b0;
          break_early_q <= 1'b0;
          break_replay_q <= 1'b0;
          break_replay_live_q <= 1'b0;
        end
      endcase
    end

    // An injected core leaves the contract until its next reset, and so may its partner
    if (state_flip_now || pipe_flip_now || out_flip_req != out_flip_ack ||
        (stick_req != stick_ack && stick_on) ||
        (break_req != break_ack && break_item != BREAK_NONE) || mute_req != mute_ack)
      mute_q <= 1'b1;
    else if (!rst_ni && !stuck_on_q && !break_store_q && !break_irq_q && !break_early_q &&
             !break_replay_q && !break_replay_live_q)
      mute_q <= 1'b0;
  end

  // Fault injector tasks, for hierarchical calls from the testbench
  task automatic flip_state(input int unsigned index, input int unsigned bit_index);
    if (!((index < STATE_WORDS && bit_index < DATA_W) ||
          (index == STATE_PC_INDEX && bit_index < ADDR_W)))
      $error("%m: flip_state(%0d, %0d) is out of range", index, bit_index);
    state_flip_index <= index;
    state_flip_bit   <= bit_index;
    state_flip_req   <= !state_flip_req;
  endtask

  task automatic flip_pipeline(input int unsigned stage, input int unsigned bit_index);
    if (stage >= STAGES || bit_index >= pipeline_bits(stage))
      $error("%m: flip_pipeline(%0d, %0d) is out of range", stage, bit_index);
    pipe_flip_stage <= stage;
    pipe_flip_bit   <= bit_index;
    pipe_flip_req   <= !pipe_flip_req;
  endtask

  task automatic flip_output(input int unsigned group, input int unsigned bit_index);
    if (group >= GROUPS || bit_index >= group_bits(2'(group)))
      $error("%m: flip_output(%0d, %0d) is out of range", group, bit_index);
    out_flip_group <= group;
    out_flip_bit   <= bit_index;
    out_flip_req   <= !out_flip_req;
  endtask

  task automatic stick_output(input int unsigned group, input int unsigned bit_index,
                              input bit value);
    if (group >= GROUPS || bit_index >= group_bits(2'(group)))
      $error("%m: stick_output(%0d, %0d) is out of range", group, bit_index);
    stick_on <= 1'b1;
    stick_group <= group;
    stick_bit <= bit_index;
    stick_value <= value;
    stick_req <= !stick_req;
  endtask

  task automatic unstick();
    stick_on  <= 1'b0;
    stick_req <= !stick_req;
  endtask

  task automatic break_contract(input int unsigned item);
    if (item > BREAK_REPLAY) $error("%m: break_contract(%0d) is not a contract break", item);
    break_item <= item;
    break_req  <= !break_req;
  endtask

  // Checks off until this core's next reset, for the partner of an injected core
  task automatic mute_checks();
    mute_req <= !mute_req;
  endtask

  // 0 off, 1 on except after an injection, 2 on even after an injection
  task automatic enable_checks(input int unsigned mode);
    check_mode = mode;
  endtask

  // Hooks
  function automatic int unsigned pipeline_bits(input int unsigned stage);
    case (stage)
      STAGE_FETCH_BUFFER: return FETCH_BUFFER_BITS;
      STAGE_MEMORY, STAGE_WRITEBACK: return STAGE_BITS;
      STAGE_DATA_REQUEST: return DATA_BITS;
      STAGE_FETCH_REQUEST: return FETCH_BITS;
      STAGE_FETCH_ADDRESS: return FETCH_ADDRESS_BITS;
      default: return 0;
    endcase
  endfunction

  function automatic word_t state_word(input int unsigned index);
    if (index == STATE_PC_INDEX) return arch_pc_q;
    if (index < STATE_WORDS) return state_q[index];
    return '0;
  endfunction

  function automatic addr_t arch_pc();
    return arch_pc_q;
  endfunction

  function automatic int unsigned retired();
    return retired_q;
  endfunction

  function automatic bit halted();
    return sleep_q;
  endfunction

  // Nothing in flight on either port and no instruction in the pipeline
  function automatic bit quiet();
    return !fetch_req_q.valid && fetch_owed_q == '0 && fetch_count_q == '0 && !mem_q.valid &&
        wbq_count == '0 && !data_req_q.valid && data_drop_q == '0;
  endfunction

  // --------------------------------------------------------------------------------------------
  // Contract checks on this core's own pins

  bit check_on;
  assign check_on = check_mode == 2 || (check_mode == 1 && !mute_q);

  typedef struct {
    int unsigned uid;
    kind_e       kind;
    bit          device;
    bit          barrier;
    addr_t       pc;
    bit          answered;
    bit          passed;
  } access_t;

  access_t         owed              [$];
  access_t         held              [$];
  int unsigned     suspects          [$];
  bit              seen_reset = 1'b0;
  bit              was_reset = 1'b0;
  bit              enabled = 1'b0;
  addr_t           restored_pc;
  bit              first_fetch;
  int unsigned     fetches_owed;
  bit              fetch_waiting;
  fetch_req_t      last_fetch;
  bit              data_waiting;
  data_req_t       last_data;
  bit              any_accepted;
  int unsigned     last_uid;
  longint unsigned records;
  addr_t           expected_pc;
  bit              barrier_owed;
  bit              refetch;
  addr_t           refetch_pc;
  bit              sleeping;

  function automatic void fail(input string message);
    if (check_on) $error("%m: %s (cycle %0d)", message, cycle_count);
  endfunction

  function automatic bit trap_entry(input retire_t r);
    return r.write0.valid && r.write0.index == WORD_EPC && r.write1.valid &&
        r.write1.index == WORD_STATUS;
  endfunction

  function automatic bit write_bad(input state_write_t w);
    return w.valid ? 32'(w.index) >= STATE_WORDS : (w.index != '0 || w.data != '0);
  endfunction

  always @(posedge clk_i) begin
    bit raised;
    bit is_trap;
    logic [3:0] cause;
    access_t entry;

    if (!rst_ni) begin
      seen_reset = 1'b1;
      was_reset = 1'b1;
      enabled = 1'b0;
      restored_pc = '0;
      first_fetch = 1'b1;
      fetches_owed = 0;
      fetch_waiting = 1'b0;
      data_waiting = 1'b0;
      any_accepted = 1'b0;
      records = 0;
      barrier_owed = 1'b0;
      refetch = 1'b0;
      sleeping = 1'b0;
      owed.delete();
      held.delete();
      suspects.delete();
    end else if (seen_reset) begin
      // Item 1: known after reset, all zero in the cycle after a reset edge
      if ($isunknown({fetch_req_o, data_req_o, retire_o, status_o}))
        fail("an output is unknown after reset");
      if ($isunknown(
              {fetch_en_i, restore_i.valid, fetch_ready_i, data_ready_i, fetch_rsp_i.valid,
                      data_rsp_i.valid, irq_i}
          ) || (fetch_rsp_i.valid && $isunknown(
              fetch_rsp_i
          )) || (data_rsp_i.valid && $isunknown(
              data_rsp_i
          )) || (restore_i.valid && $isunknown(
              restore_i
          )))
        fail("an input is unknown after reset");
      if (was_reset && {fetch_req_o, data_req_o, retire_o, status_o} != '0)
        fail("an output is not zero in the first cycle after reset");
      was_reset = 1'b0;

      // Item 6: restore writes only before fetch is enabled
      if (restore_i.valid) begin
        if (enabled || fetch_en_i) fail("restore write with fetch enabled");
        if (!restore_i.pc && 32'(restore_i.index) >= STATE_WORDS)
          fail($sformatf("restore write to word %0d of %0d", restore_i.index, STATE_WORDS));
        if (restore_i.pc) restored_pc = restore_i.data;
      end
      if (!enabled && (fetch_req_o.valid || data_req_o.valid || retire_o.valid))
        fail("a request or record before fetch was enabled");
      if (!enabled && fetch_en_i) expected_pc = restored_pc;

      // Item 2: requests held until accepted
      if (fetch_waiting && fetch_req_o != last_fetch)
        fail("fetch request changed before it was accepted");
      if (data_waiting && data_req_o != last_data)
        fail("data request changed before it was accepted");

      // Item 2: one fetch response per fetch
      if (fetch_rsp_i.valid) begin
        if (fetches_owed == 0) fail("fetch response with no fetch owed");
        else fetches_owed--;
      end
      if (fetch_req_o.valid && fetch_ready_i) fetches_owed++;

      // Item 6 and 8: first fetch at the restored PC, refetch after a barrier, none when asleep
      raised = fetch_req_o.valid && !fetch_waiting;
      if (raised) begin
        if (first_fetch && fetch_req_o.addr != restored_pc)
          fail($sformatf("first fetch at 0x%08h, restored PC 0x%08h", fetch_req_o.addr, restored_pc
               ));
        first_fetch = 1'b0;
        if (barrier_owed) fail("fetch raised while a barrier's fence is unanswered");
        if (refetch && fetch_req_o.addr != refetch_pc)
          fail($sformatf(
               "refetch after a barrier at 0x%08h, expected 0x%08h", fetch_req_o.addr, refetch_pc));
        refetch = 1'b0;
        if (sleeping) fail("fetch raised after HALT");
      end

      // Item 2: one data response per load and fence
      if (data_rsp_i.valid) begin
        if (owed.size() == 0) begin
          fail("data response with no load or fence owed");
        end else begin
          entry = owed.pop_front();
          if (entry.passed) suspects.push_back(entry.uid);
          foreach (held[i]) if (held[i].uid == entry.uid) held[i].answered = 1'b1;
          if (entry.barrier) begin
            barrier_owed = 1'b0;
            refetch = 1'b1;
            refetch_pc = entry.pc + 32'd4;
          end
        end
      end

      // Item 3: order, attribute, and who may issue when
      if (data_req_o.valid) begin
        if (data_req_o.kind != KIND_FENCE && data_req_o.device != data_req_o.addr[31])
          fail($sformatf(
               "device attribute %0d for address 0x%08h", data_req_o.device, data_req_o.addr));
        if ((data_req_o.device || data_req_o.kind == KIND_FENCE) &&
            records + 64'(retire_o.valid) != 64'(data_tag_q.seq))
          fail($sformatf(
               "device access or fence of instruction %0d with %0d retired",
               data_tag_q.seq,
               records + 64'(retire_o.valid)
               ));
      end
      if (data_req_o.valid && data_ready_i) begin
        if (any_accepted && data_tag_q.uid <= last_uid) fail("data requests out of program order");
        any_accepted = 1'b1;
        last_uid = data_tag_q.uid;
        entry = '{
            uid: data_tag_q.uid,
            kind: data_req_o.kind,
            device: data_req_o.device,
            barrier: data_barrier_q,
            pc: data_pc_q,
            answered: 1'b0,
            passed: 1'b0
        };
        if (data_req_o.kind == KIND_STORE)
          foreach (owed[i]) if (owed[i].uid < entry.uid) owed[i].passed = 1'b1;
        if (data_req_o.kind != KIND_STORE) owed.push_back(entry);
        if (data_req_o.kind != KIND_LOAD || data_req_o.device) held.push_back(entry);
        if (data_barrier_q) barrier_owed = 1'b1;
      end

      // Item 4: records in program order with legal fields
      if (retire_o.valid) begin
        is_trap = trap_entry(retire_o);
        cause   = retire_o.write1.data[7:4];
        if (64'(retire_tag_q.seq) != records)
          fail($sformatf("record of instruction %0d after %0d records", retire_tag_q.seq, records));
        if (retire_pc_q != expected_pc)
          fail($sformatf(
               "record of the instruction at 0x%08h, expected 0x%08h", retire_pc_q, expected_pc));
        expected_pc = retire_o.next_pc;
        records++;
        if (write_bad(retire_o.write0) || write_bad(retire_o.write1))
          fail("record write with a bad index or a used idle port");
        if ((retire_o.flags.store && retire_o.flags.load) ||
            (retire_o.flags.device && !retire_o.flags.store && !retire_o.flags.load))
          fail($sformatf("record flags %b", retire_o.flags));
        if (is_trap && retire_o.flags != '0 && cause != TRAP_LOAD_ERROR)
          fail($sformatf("trap entry of cause %0d with flags %b", cause, retire_o.flags));

        // Item 3: a store was not accepted ahead of an older load that then retired
        while (suspects.size() > 0 && suspects[0] < retire_tag_q.uid) void'(suspects.pop_front());
        if (suspects.size() > 0 && suspects[0] == retire_tag_q.uid)
          fail("a younger store was accepted before this load's response");

        // Items 3, 5 and 8: every accepted store, device access and fence retires as itself
        while (held.size() > 0 && held[0].uid < retire_tag_q.uid) begin
          fail($sformatf(
               "accepted %s of the instruction at 0x%08h never retired",
               held[0].kind.name(),
               held[0].pc
               ));
          void'(held.pop_front());
        end
        if (held.size() > 0 && held[0].uid == retire_tag_q.uid) begin
          entry = held.pop_front();
          case (entry.kind)
            KIND_STORE: begin
              if (retire_o.flags != retire_flags_t
'{store: 1'b1, load: 1'b0, device: entry.device}
                  )
                fail($sformatf("store retired with flags %b", retire_o.flags));
            end
            KIND_LOAD: begin
              if (retire_o.flags != retire_flags_t'{store: 1'b0, load: 1'b1, device: 1'b1})
                fail($sformatf("device load retired with flags %b", retire_o.flags));
              if (is_trap && cause != TRAP_LOAD_ERROR)
                fail($sformatf("trap of cause %0d taken at an issued device load", cause));
              if (!entry.answered) fail("device load retired before its response");
            end
            default: begin
              if (retire_o.flags != '0 || is_trap) fail("fence retired as a trap or with flags");
              if (!entry.answered) fail("fence or barrier retired before its response");
            end
          endcase
        end else if (retire_o.flags.store) begin
          fail("store record with no store accepted for it");
        end else if (retire_o.flags.device) begin
          fail("device record with no device access accepted for it");
        end
        if (status_o.sleep) sleeping = 1'b1;
      end
      if (sleeping && !status_o.sleep) fail("sleep fell outside reset");

      fetch_waiting = fetch_req_o.valid && !fetch_ready_i;
      last_fetch = fetch_req_o;
      data_waiting = data_req_o.valid && !data_ready_i;
      last_data = data_req_o;
      if (fetch_en_i) enabled = 1'b1;
    end
  end

  // Internal bookkeeping of a core that no injection has touched
  `OL_ASSERT(a_fetch_buffer_room,
             !(fetch_rsp_live && fetch_count_q == count_t'(FETCH_DEPTH) && !exec_move), clk_i,
             rst_ni && check_on)
  `OL_ASSERT(a_drop_bounded, fetch_drop_q <= fetch_owed_q, clk_i, rst_ni && check_on)
  `OL_ASSERT(a_response_owner, !(data_rsp_live && !rsp_owned), clk_i, rst_ni && check_on)

endmodule
