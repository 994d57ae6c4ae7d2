// Memory collar: owns the single port of one SRAM macro and holds its repair register.
// In service the functional port passes straight through to the macro. Once claimed, functional
// requests are refused with an error and test ops from the in-order queue take the port, one per
// cycle, with reads returned on the next cycle straight from the macro output. With an in-field
// window open in service, the window part serves its words from the shadow buffer and the test
// side takes the port in cycles without a functional request, or steals one when it has waited.

`include "ol_assert.svh"

module ol_collar
  import ol_pkg::*;
#(
    parameter int unsigned MEM_INDEX = 0,
    parameter geom_t GEOM = GEOM_MIXED[0]
) (
    input logic clk_i,
    input logic rst_ni,
    input logic ctrl_reset_i,

    // Functional port
    input  logic                  func_req_i,
    input  logic                  func_we_i,
    input  logic [MAX_ADDR_W-1:0] func_addr_i,
    input  logic [MAX_DATA_W-1:0] func_wdata_i,
    input  logic [MAX_DATA_W-1:0] func_bmask_i,
    output logic                  func_ready_o,
    output logic                  func_rvalid_o,
    output logic                  func_err_o,
    output logic [MAX_DATA_W-1:0] func_rdata_o,

    // Macro port
    output logic                     mem_men_o,
    output logic                     mem_wen_o,
    output logic                     mem_ren_o,
    output logic    [MAX_ADDR_W-1:0] mem_addr_o,
    output logic    [MAX_DATA_W-1:0] mem_din_o,
    output logic    [MAX_DATA_W-1:0] mem_bm_o,
    input  logic    [MAX_DATA_W-1:0] mem_dout_i,
    output repair_t                  mem_repair_o,

    // Test side
    input  test_op_t     op_i,
    output collar_ret_t  ret_o,
    input  collar_ctrl_t ctrl_i,
    output collar_stat_t stat_o,

    // Repair chain
    input  chain_ctrl_t chain_i,
    input  logic        chain_data_i,
    output logic        chain_data_o,
    input  logic        chain_update_i
);

  // Geometry
  localparam int unsigned ADDR_W = int'(GEOM.addr_bits);
  localparam int unsigned DATA_W = int'(GEOM.data_width);
  localparam int unsigned COL_W = int'(GEOM.col_bits);
  localparam logic [MAX_ADDR_W-1:0] ADDR_MASK = {MAX_ADDR_W{1'b1}} >> (MAX_ADDR_W - ADDR_W);
  localparam logic [MAX_DATA_W-1:0] DATA_MASK = {MAX_DATA_W{1'b1}} >> (MAX_DATA_W - DATA_W);
  localparam int unsigned ROW_W = ADDR_W - COL_W;
  localparam logic [MAX_ROW_W-1:0] ROW_MASK = {MAX_ROW_W{1'b1}} >> (MAX_ROW_W - ROW_W);

  // Elaboration checks
  // The in-field walk counts the rows of a window in two bits, which holds for 1 or 2 column bits.
  if (COL_W < 1 || COL_W > 2) begin : g_bad_col_bits
    $error("ol_collar %0d: GEOM.col_bits must be 1 or 2", MEM_INDEX);
  end
  if (ADDR_W > MAX_ADDR_W) begin : g_bad_addr_bits
    $error("ol_collar %0d: GEOM.addr_bits must be at most %0d", MEM_INDEX, MAX_ADDR_W);
  end
  if (DATA_W > MAX_DATA_W) begin : g_bad_data_width
    $error("ol_collar %0d: GEOM.data_width must be at most %0d", MEM_INDEX, MAX_DATA_W);
  end
  if (ADDR_W < COL_W || (1 << ROW_W) < (WIN_WORDS >> COL_W)) begin : g_few_rows
    $error("ol_collar %0d: GEOM has fewer rows than a window spans", MEM_INDEX);
  end
  if (GEOM.req_stages > 2 || GEOM.rsp_stages > 2) begin : g_bad_stages
    $error("ol_collar %0d: GEOM allows at most two stages each way", MEM_INDEX);
  end

  localparam int unsigned PTR_W = $clog2(QUEUE_DEPTH);
  localparam int unsigned COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam logic [COUNT_W-1:0] QUEUE_FULL = COUNT_W'(QUEUE_DEPTH);

  // Port sharing with a window open
  localparam int unsigned STEAL_LIMIT = 2;
  localparam int unsigned BLOCKED_W = $clog2(STEAL_LIMIT);
  localparam int unsigned WAIT_LIMIT = 4;
  localparam int unsigned WAIT_W = $clog2(WAIT_LIMIT + 1);

  // The physical address is mapped on entry to keep the head-to-macro path short.
  typedef struct packed {
    op_kind_e              kind;
    logic                  in_range;
    logic [MAX_ADDR_W-1:0] addr;
    bg_e                   background;
    logic                  polarity;
  } queue_entry_t;

  // Kind of the queue head, decoded ahead of its register
  typedef struct packed {
    logic window;
    logic open;
    logic row;
    logic slide;
    logic close;
    logic indexed;
    logic access;
    logic write;
    logic fence;
  } head_flags_t;

  function automatic logic is_window_cmd(input op_kind_e kind);
    return kind inside {OP_WIN_OPEN, OP_ROW_OPEN, OP_WIN_SLIDE, OP_WIN_CLOSE};
  endfunction

  function automatic logic is_indexed(input op_kind_e kind);
    return kind inside {OP_WRITE, OP_READ, OP_READ_RAW};
  endfunction

  function automatic head_flags_t decode_head(input op_kind_e kind, input logic in_range);
    head_flags_t flags;
    flags.window = is_window_cmd(kind);
    flags.open = (kind == OP_WIN_OPEN) | (kind == OP_ROW_OPEN);
    flags.row = (kind == OP_ROW_OPEN);
    flags.slide = (kind == OP_WIN_SLIDE);
    flags.close = (kind == OP_WIN_CLOSE);
    flags.indexed = is_indexed(kind);
    flags.access = is_indexed(kind) & in_range;
    flags.write = (kind == OP_WRITE);
    flags.fence = (kind == OP_FENCE);
    return flags;
  endfunction

  // Registered controls
  collar_ctrl_t                    ctrl_q;
  logic                            ctrl_reset_q;

  // Mode and ownership
  collar_mode_e                    mode_d;
  collar_mode_e                    mode_q;
  logic                            owned_d;
  logic                            owned_q;
  logic                            window_open;

  // Functional side
  logic                            func_xfer;
  logic                            func_access;
  logic                            func_shadow_xfer;
  logic                            func_refuse;
  logic                            func_hold;
  logic                            rsp_data_q;
  logic                            rsp_shadow_q;
  logic                            rsp_err_q;
  logic                            rsp_err_read_q;

  // Window part
  logic                            service;
  logic                            restoring;
  logic                            head_hit;
  logic                            win_ready;
  logic                            win_macro;
  logic                            win_last;
  logic                            win_write;
  logic         [      ADDR_W-1:0] win_addr;
  logic         [      DATA_W-1:0] win_wdata;
  logic                            win_issue;
  logic                            win_access;
  logic                            func_wait;
  logic                            func_shadow;
  logic         [      DATA_W-1:0] shadow_rdata;

  // Test-side issue in service
  logic                            head_ready;
  logic                            head_macro;
  logic                            head_last;
  logic                            candidate_ready;
  logic                            candidate_macro;
  logic                            issue;
  logic                            blocked;
  logic         [   BLOCKED_W-1:0] blocked_q;
  logic         [   BLOCKED_W-1:0] blocked_d;
  logic                            steal_q;
  logic                            steal_d;

  // Macro port fields
  logic                            func_port;
  logic                            test_port;

  // Test queue
  queue_entry_t [ QUEUE_DEPTH-1:0] queue_q;
  queue_entry_t                    head_q;
  queue_entry_t                    head_d;
  head_flags_t                     head_flags_q;
  queue_entry_t                    entry_in;
  logic         [       PTR_W-1:0] wr_ptr_q;
  logic         [       PTR_W-1:0] rd_ptr_q;
  logic         [       PTR_W-1:0] rd_ptr_next;
  logic         [     COUNT_W-1:0] count_q;
  logic                            flush;
  logic                            enqueue;
  logic                            head_valid;
  logic                            test_slot;
  logic                            dequeue;
  logic                            test_access;
  logic                            test_write;
  logic         [  MAX_DATA_W-1:0] test_wdata;
  logic                            beat_read_q;
  logic                            beat_fence_q;

  // Repair
  repair_t                         repair_q;
  logic         [REPAIR_SEG_W-1:0] segment_q;
  logic                            repair_loaded_q;
  logic                            chain_in_q;

  // Status
  collar_stat_t                    stat_d;
  collar_stat_t                    stat_q;

  // Controls from the scheduler and the controller reset
  // Both arrive on wires from flops on the controller side. The raw isolation level closes the
  // register's input, so nothing sent while the controller is being reset is taken.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_q       <= '0;
      ctrl_reset_q <= 1'b0;
    end else begin
      ctrl_q       <= ctrl_reset_i ? '0 : ctrl_i;
      ctrl_reset_q <= ctrl_reset_i;
    end
  end

  // Mode
  always_comb begin
    mode_d = mode_q;
    unique case (mode_q)
      CM_SERVICE: begin
        if (ctrl_q.claim) begin
          mode_d = CM_CLAIMED;
        end
      end
      CM_CLAIMED: begin
        if (ctrl_q.finish) begin
          mode_d = CM_DIRTY;
        end
      end
      CM_DIRTY: begin
        if (ctrl_q.claim) begin
          mode_d = CM_CLAIMED;
        end else if (ctrl_q.release_svc) begin
          mode_d = CM_SERVICE;
        end
      end
      default: mode_d = CM_SERVICE;
    endcase
  end

  // A functional read accepted in the claim cycle still returns its data from the macro in the
  // next cycle, so ownership waits for the cycle after that data.
  assign owned_d = (mode_d == CM_CLAIMED) & ~(func_access & ~func_we_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mode_q  <= CM_SERVICE;
      owned_q <= 1'b0;
    end else begin
      mode_q  <= mode_d;
      owned_q <= owned_d;
    end
  end

  assign service = (mode_q == CM_SERVICE);

  // Window part
  ol_collar_window #(
      .ADDR_W(ADDR_W),
      .DATA_W(DATA_W),
      .COL_W (COL_W)
  ) u_window (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .flush_i       (flush),
      .head_valid_i  (head_valid),
      .head_open_i   (head_flags_q.open),
      .head_row_i    (head_flags_q.row),
      .head_slide_i  (head_flags_q.slide),
      .head_close_i  (head_flags_q.close),
      .head_addr_i   (head_q.addr[ADDR_W-1:0]),
      .head_hit_o    (head_hit),
      .op_ready_o    (win_ready),
      .op_macro_o    (win_macro),
      .op_last_o     (win_last),
      .op_write_o    (win_write),
      .op_addr_o     (win_addr),
      .op_wdata_o    (win_wdata),
      .op_issue_i    (win_issue),
      .func_xfer_i   (func_xfer & service),
      .func_we_i     (func_we_i),
      .func_addr_i   (func_addr_i[ADDR_W-1:0]),
      .func_wdata_i  (func_wdata_i[DATA_W-1:0]),
      .func_bmask_i  (func_bmask_i[DATA_W-1:0]),
      .func_wait_o   (func_wait),
      .func_shadow_o (func_shadow),
      .shadow_rdata_o(shadow_rdata),
      .mem_dout_i    (mem_dout_i[DATA_W-1:0]),
      .open_o        (window_open),
      .restoring_o   (restoring)
  );

  // Functional port
  // A request waits for a steal cycle, or while the save data of its word is in flight.
  assign func_hold = service & (steal_q | (func_req_i & func_wait));
  assign func_ready_o = repair_loaded_q & ~func_hold;
  assign func_xfer = func_req_i & func_ready_o;

  always_comb begin
    func_access = 1'b0;
    func_shadow_xfer = 1'b0;
    func_refuse = 1'b0;
    unique case (mode_q)
      CM_SERVICE: begin
        func_access = func_xfer & ~func_shadow;
        func_shadow_xfer = func_xfer & func_shadow;
      end
      CM_DIRTY: begin
        func_access = func_xfer & func_we_i;
        func_refuse = func_xfer & ~func_we_i;
      end
      default: func_refuse = func_xfer;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_data_q     <= 1'b0;
      rsp_shadow_q   <= 1'b0;
      rsp_err_q      <= 1'b0;
      rsp_err_read_q <= 1'b0;
    end else begin
      rsp_data_q     <= func_access & ~func_we_i;
      rsp_shadow_q   <= func_shadow_xfer & ~func_we_i;
      rsp_err_q      <= func_refuse;
      rsp_err_read_q <= func_refuse & ~func_we_i;
    end
  end

  assign func_rvalid_o = rsp_data_q | rsp_shadow_q | rsp_err_read_q;
  assign func_err_o = rsp_err_q;

  always_comb begin
    func_rdata_o = '0;
    if (rsp_data_q) begin
      func_rdata_o = mem_dout_i & DATA_MASK;
    end else if (rsp_shadow_q) begin
      func_rdata_o = MAX_DATA_W'(shadow_rdata);
    end
  end

  // Queue entry
  // Window bases are physical addresses whatever the address mode says.
  always_comb begin
    entry_in.kind = op_i.kind;
    entry_in.in_range = ~|(op_i.index & ~ADDR_MASK);
    entry_in.addr = ol_map_addr(op_i.index, op_i.addr_mode, ADDR_W, COL_W);
    if (is_window_cmd(op_i.kind)) begin
      entry_in.addr = op_i.index & ADDR_MASK;
    end
    entry_in.background = op_i.background;
    entry_in.polarity   = op_i.polarity;
  end

  // Queue control
  assign flush = ctrl_reset_q | ctrl_q.resync;
  assign enqueue = op_i.valid & op_i.mask[MEM_INDEX] & ~flush & ~ctrl_reset_i;
  assign head_valid = (count_q != '0);

  // In service the head issues only with a window open, and an indexed op only to a word of the
  // window. A window command leaves with its last macro access.
  always_comb begin
    head_ready = 1'b0;
    head_macro = 1'b0;
    head_last  = 1'b1;
    if (head_flags_q.window) begin
      head_ready = win_ready;
      head_macro = win_macro;
      head_last  = win_last;
    end else if (head_flags_q.access) begin
      head_ready = window_open & head_hit;
      head_macro = 1'b1;
    end else begin
      head_ready = window_open;
    end
  end

  // Our own restore replaces the queue head until every word is back in service.
  always_comb begin
    if (restoring) begin
      candidate_ready = win_ready;
      candidate_macro = win_macro;
    end else begin
      candidate_ready = head_valid & ~flush & head_ready;
      candidate_macro = head_macro;
    end
  end

  // Test-side accesses take the macro only in a cycle with no functional request, so the port
  // choice never waits on the test side, or in the steal cycle when func_ready_o is held low.
  assign issue = service & candidate_ready & (~candidate_macro | ~func_req_i | steal_q);
  assign win_issue = issue & (restoring | head_flags_q.window);
  assign win_access = win_issue & win_macro;

  // Steal after STEAL_LIMIT blocked cycles
  assign blocked = service & candidate_ready & candidate_macro & func_req_i & ~steal_q;

  always_comb begin
    blocked_d = '0;
    steal_d   = 1'b0;
    if (blocked) begin
      if (blocked_q == BLOCKED_W'(STEAL_LIMIT - 1)) begin
        steal_d = 1'b1;
      end else begin
        blocked_d = blocked_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      blocked_q <= '0;
      steal_q   <= 1'b0;
    end else begin
      blocked_q <= blocked_d;
      steal_q   <= steal_d;
    end
  end

  always_comb begin
    test_slot = 1'b0;
    if (!flush) begin
      if (owned_q) begin
        test_slot = 1'b1;
      end else if (service && !restoring) begin
        test_slot = issue & head_last;
      end
    end
  end

  assign dequeue = head_valid & test_slot;
  assign test_access = dequeue & head_flags_q.access;
  assign test_write = head_flags_q.write;
  assign test_wdata = ol_test_data(head_q.background, head_q.polarity, head_q.addr, COL_W, DATA_W);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_q  <= '0;
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else if (flush) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      if (enqueue) begin
        queue_q[wr_ptr_q] <= entry_in;
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (dequeue) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      count_q <= count_q + COUNT_W'(enqueue) - COUNT_W'(dequeue);
    end
  end

  // Queue head register
  // The entry at the read pointer is also kept in a register of its own, with its kind decoded,
  // so the macro enables do not wait on the read through the queue array.
  assign rd_ptr_next = rd_ptr_q + 1'b1;

  always_comb begin
    head_d = head_q;
    if (flush) begin
      head_d = queue_q[0];
    end else if (dequeue) begin
      head_d = queue_q[rd_ptr_next];
      if (enqueue && wr_ptr_q == rd_ptr_next) begin
        head_d = entry_in;
      end
    end else if (enqueue && wr_ptr_q == rd_ptr_q) begin
      head_d = entry_in;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q       <= '0;
      head_flags_q <= decode_head(OP_WRITE, 1'b0);
    end else begin
      head_q       <= head_d;
      head_flags_q <= decode_head(head_d.kind, head_d.in_range);
    end
  end

  // Return beats
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_read_q  <= 1'b0;
      beat_fence_q <= 1'b0;
    end else begin
      beat_read_q  <= test_access & ~test_write;
      beat_fence_q <= dequeue & head_flags_q.fence;
    end
  end

  always_comb begin
    ret_o = '0;
    if (!flush) begin
      ret_o.credit = dequeue;
      ret_o.valid  = beat_read_q | beat_fence_q;
      ret_o.fence  = beat_fence_q;
      if (beat_read_q) begin
        ret_o.data = mem_dout_i & DATA_MASK;
      end
    end
  end

  // Macro port
  always_comb begin
    mem_men_o = 1'b0;
    mem_wen_o = 1'b0;
    mem_ren_o = 1'b0;
    if (func_access) begin
      mem_men_o = 1'b1;
      mem_wen_o = func_we_i;
      mem_ren_o = ~func_we_i;
    end else if (test_access) begin
      mem_men_o = 1'b1;
      mem_wen_o = test_write;
      mem_ren_o = ~test_write;
    end else if (win_access) begin
      mem_men_o = 1'b1;
      mem_wen_o = win_write;
      mem_ren_o = ~win_write;
    end
  end

  // Address, data and mask follow the request whenever the test side cannot have the port, so
  // the shadow lookup reaches only the enables above. They may change while the macro is idle.
  assign func_port = func_req_i & ((mode_q == CM_DIRTY) | (service & ~steal_q));
  assign test_port = ~restoring & head_flags_q.indexed;

  always_comb begin
    mem_addr_o = '0;
    mem_din_o  = '0;
    mem_bm_o   = '0;
    if (func_port) begin
      mem_addr_o = func_addr_i & ADDR_MASK;
      if (func_we_i) begin
        mem_din_o = func_wdata_i & DATA_MASK;
        mem_bm_o  = func_bmask_i & DATA_MASK;
      end
    end else if (test_port) begin
      mem_addr_o = head_q.addr & ADDR_MASK;
      if (test_write) begin
        mem_din_o = test_wdata;
        mem_bm_o  = DATA_MASK;
      end
    end else begin
      mem_addr_o = MAX_ADDR_W'(win_addr);
      if (win_write) begin
        mem_din_o = MAX_DATA_W'(win_wdata);
        mem_bm_o  = DATA_MASK;
      end
    end
  end

  // Repair register and chain segment
  // The chain input flop sits in front of the segment, so every hop of the loop runs from one
  // flop to the next.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      segment_q  <= '0;
      chain_in_q <= 1'b0;
    end else if (!ctrl_reset_i) begin
      if (chain_i.capture) begin
        segment_q <= repair_q;
      end else if (chain_i.shift) begin
        segment_q  <= {chain_in_q, segment_q[REPAIR_SEG_W-1:1]};
        chain_in_q <= chain_data_i;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      repair_q        <= '0;
      repair_loaded_q <= 1'b0;
    end else if (chain_update_i && !ctrl_reset_i) begin
      repair_q        <= segment_q;
      repair_loaded_q <= 1'b1;
    end
  end

  assign chain_data_o = segment_q[0];

  // Row bits above this macro's row field are driven to zero
  // The bypass waits for ownership, because the last functional read before a claim reaches the
  // macro in the claim cycle and must still see the repair.
  logic repair_bypassed;

  assign repair_bypassed = ctrl_q.repair_bypass && owned_q;

  always_comb begin
    mem_repair_o = repair_q;
    mem_repair_o.row0 = repair_q.row0 & ROW_MASK;
    mem_repair_o.row1 = repair_q.row1 & ROW_MASK;
    if (repair_bypassed) begin
      mem_repair_o = '0;
    end
  end

  // Status
  always_comb begin
    stat_d = '0;
    stat_d.mode = mode_q;
    stat_d.owned = owned_q;
    stat_d.test_idle = ~head_valid & ~beat_read_q & ~beat_fence_q & ~window_open;
    stat_d.window_open = window_open;
    stat_d.repair_loaded = repair_loaded_q;
    stat_d.refused = rsp_err_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stat_q <= COLLAR_STAT_RESET;
    end else begin
      stat_q <= stat_d;
    end
  end

  assign stat_o = stat_q;

  // Assertion helpers
  logic [COUNT_W-1:0] count_by_credit;
  logic               issue_with_beat;
  assign count_by_credit = count_q + COUNT_W'(enqueue) - COUNT_W'(ret_o.credit);
  assign issue_with_beat = dequeue & (head_q.kind inside {OP_READ, OP_READ_RAW, OP_FENCE});

  // Cycles a request in service has been held with func_ready_o low
  logic              func_waiting;
  logic [WAIT_W-1:0] func_wait_q;
  assign func_waiting = service & repair_loaded_q & func_req_i & ~func_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      func_wait_q <= '0;
    end else if (!func_waiting) begin
      func_wait_q <= '0;
    end else if (func_wait_q != WAIT_W'(WAIT_LIMIT)) begin
      func_wait_q <= func_wait_q + 1'b1;
    end
  end

  logic unused_inputs;
  assign unused_inputs = ^{op_i.element, op_i.step, op_i.retention, chain_i.data};

  // Ownership
  `OL_ASSERT(a_port_exclusive, !(func_access && (test_access || win_access)), clk_i, rst_ni)
  `OL_ASSERT(a_port_window, win_access |-> !test_access && service, clk_i, rst_ni)
  `OL_ASSERT(a_fields_func, func_access |-> func_port, clk_i, rst_ni)
  `OL_ASSERT(a_fields_test, test_access |-> !func_port && test_port, clk_i, rst_ni)
  `OL_ASSERT(a_fields_window, win_access |-> !func_port && !test_port, clk_i, rst_ni)
  `OL_ASSERT(a_test_owned, test_access |-> (owned_q && mode_q == CM_CLAIMED) || service, clk_i,
             rst_ni)
  `OL_ASSERT(a_owned_claimed, owned_q |-> mode_q == CM_CLAIMED, clk_i, rst_ni)
  `OL_ASSERT(a_bypass_no_func, !(repair_bypassed && (func_access || win_access)), clk_i, rst_ni)

  // Window
  `OL_ASSERT(a_window_in_service, enqueue && is_window_cmd(op_i.kind) |-> service, clk_i, rst_ni)
  `OL_ASSERT(a_window_claim, ctrl_q.claim |-> !window_open, clk_i, rst_ni)
  `OL_ASSERT(a_window_only_service, window_open |-> service, clk_i, rst_ni)
  `OL_ASSERT(a_test_redirected, test_access && service |-> head_hit, clk_i, rst_ni)
  `OL_ASSERT(a_test_in_window,
             head_valid && !flush && !restoring && service && window_open && is_indexed(head_q.kind
             ) && head_q.in_range |-> head_hit, clk_i, rst_ni)
  `OL_ASSERT(a_macro_free_issue, issue && candidate_macro |-> !func_req_i || steal_q, clk_i, rst_ni)
  `OL_ASSERT(a_steal_holds, steal_q && service |-> !func_ready_o, clk_i, rst_ni)
  `OL_ASSERT(a_func_wait, func_waiting |-> func_wait_q < WAIT_W'(WAIT_LIMIT), clk_i, rst_ni)
  `OL_ASSERT(a_shadow_in_service, func_shadow_xfer |-> service && window_open, clk_i, rst_ni)

  // Registered controls
  `OL_ASSERT(a_op_after_flush, op_i.valid && op_i.mask[MEM_INDEX] && !ctrl_reset_i |-> !flush,
             clk_i, rst_ni)
  `OL_ASSERT(a_ctrl_one_mode, $onehot0({ctrl_q.claim, ctrl_q.finish, ctrl_q.release_svc}), clk_i,
             rst_ni)
  `OL_ASSERT(a_ctrl_iso_closed, $past(ctrl_reset_i) |-> ctrl_q == '0, clk_i, rst_ni)
  `OL_ASSERT(a_release_dirty, ctrl_q.release_svc |-> mode_q != CM_CLAIMED, clk_i, rst_ni)
  `OL_ASSERT(a_finish_claimed, ctrl_q.finish |-> mode_q == CM_CLAIMED, clk_i, rst_ni)

  // Queue and credits
  `OL_ASSERT(a_queue_overflow, enqueue |-> count_q < QUEUE_FULL || dequeue, clk_i, rst_ni)
  `OL_ASSERT(a_queue_count, count_q <= QUEUE_FULL, clk_i, rst_ni)
  `OL_ASSERT(a_head_copy, head_q == queue_q[rd_ptr_q], clk_i, rst_ni)
  `OL_ASSERT(a_head_flags, head_flags_q == decode_head(head_q.kind, head_q.in_range), clk_i, rst_ni)
  `OL_ASSERT(a_credit_per_dequeue, !flush |=> count_q == $past(count_by_credit), clk_i, rst_ni)
  `OL_ASSERT(a_credit_from_queue, ret_o.credit |-> head_valid && !flush, clk_i, rst_ni)
  `OL_ASSERT(a_flush_silent, flush |-> !ret_o.credit && !ret_o.valid, clk_i, rst_ni)
  `OL_ASSERT(a_beat_single, !(beat_read_q && beat_fence_q), clk_i, rst_ni)
  `OL_ASSERT(a_beat_after_issue, ret_o.valid |-> $past(issue_with_beat), clk_i, rst_ni)

  // Functional handshake
  `OL_ASSERT(a_ready_needs_repair, !repair_loaded_q |-> !func_ready_o, clk_i, rst_ni)
  `OL_ASSERT(a_read_answered, func_xfer && !func_we_i |=> func_rvalid_o, clk_i, rst_ni)
  `OL_ASSERT(a_rvalid_after_read, func_rvalid_o |-> $past(func_xfer && !func_we_i), clk_i, rst_ni)
  `OL_ASSERT(a_err_after_xfer, func_err_o |-> $past(func_xfer), clk_i, rst_ni)
  `OL_ASSERT(a_claimed_refuses, mode_q == CM_CLAIMED && func_xfer |=> func_err_o, clk_i, rst_ni)
  `OL_ASSERT(a_macro_one_op, !(mem_wen_o && mem_ren_o), clk_i, rst_ni)
  `OL_ASSERT(a_macro_enable, mem_men_o == (mem_wen_o || mem_ren_o), clk_i, rst_ni)

  // Repair chain
  `OL_ASSERT(a_chain_one_op, !(chain_i.capture && chain_i.shift), clk_i, rst_ni)

  `OL_ASSERT_KNOWN(a_ready_known, func_ready_o, clk_i, rst_ni)
  `OL_ASSERT_KNOWN(a_men_known, mem_men_o, clk_i, rst_ni)
  `OL_ASSERT_KNOWN(a_ret_ctrl_known, {ret_o.credit, ret_o.valid, ret_o.fence}, clk_i, rst_ni)
  `OL_ASSERT_KNOWN(a_stat_known, stat_o, clk_i, rst_ni)

  `OL_COVER(c_claim_under_read, ctrl_q.claim && func_access && !func_we_i, clk_i, rst_ni)
  `OL_COVER(c_steal_window, steal_q && win_access, clk_i, rst_ni)
  `OL_COVER(c_steal_test, steal_q && test_access, clk_i, rst_ni)
  `OL_COVER(c_wait_save_data, func_req_i && func_wait, clk_i, rst_ni)
  `OL_COVER(c_wait_two, func_waiting && func_wait_q == WAIT_W'(1), clk_i, rst_ni)
  `OL_COVER(c_fence_beside_func, dequeue && head_q.kind == OP_FENCE && func_xfer, clk_i, rst_ni)
  `OL_COVER(c_shadow_read, func_shadow_xfer && !func_we_i, clk_i, rst_ni)
  `OL_COVER(c_queue_full, count_q == QUEUE_FULL, clk_i, rst_ni)
  `OL_COVER(c_index_dropped, dequeue && is_indexed(head_q.kind) && !head_q.in_range, clk_i, rst_ni)

endmodule
