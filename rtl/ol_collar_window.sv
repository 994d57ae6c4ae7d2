// In-field window of the memory collar: word states, shadow buffer and save and restore accesses.
// A window command at the queue head is expanded into one macro access per step, which the collar
// issues when the port is free. Each of the eight words keeps its state and physical address, and
// the shadow entry of a redirected word is its master copy. A row open saves only the words of one
// row, for a repair of that row. When the queue is flushed with a window open we restore the
// redirected words on our own, in ascending order.

`include "ol_assert.svh"

module ol_collar_window
  import ol_pkg::*;
#(
    parameter int unsigned ADDR_W = 12,
    parameter int unsigned DATA_W = 32,
    parameter int unsigned COL_W  = 2
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    // Queue head
    input  logic              head_valid_i,
    input  logic              head_open_i,
    input  logic              head_row_i,
    input  logic              head_slide_i,
    input  logic              head_close_i,
    input  logic [ADDR_W-1:0] head_addr_i,
    output logic              head_hit_o,

    // Window access offered to the port
    output logic              op_ready_o,
    output logic              op_macro_o,
    output logic              op_last_o,
    output logic              op_write_o,
    output logic [ADDR_W-1:0] op_addr_o,
    output logic [DATA_W-1:0] op_wdata_o,
    input  logic              op_issue_i,

    // Functional side
    input  logic              func_xfer_i,
    input  logic              func_we_i,
    input  logic [ADDR_W-1:0] func_addr_i,
    input  logic [DATA_W-1:0] func_wdata_i,
    input  logic [DATA_W-1:0] func_bmask_i,
    output logic              func_wait_o,
    output logic              func_shadow_o,
    output logic [DATA_W-1:0] shadow_rdata_o,

    input logic [DATA_W-1:0] mem_dout_i,

    output logic open_o,
    output logic restoring_o
);

  localparam int unsigned WORDS = 1 << ADDR_W;
  localparam int unsigned HIGH_W = ADDR_W - WIN_IDX_W;
  localparam int unsigned BASE_LSB = $clog2(WIN_SLIDE);
  localparam int unsigned BASE_W = ADDR_W - BASE_LSB;
  localparam logic [WIN_IDX_W-1:0] STEP_LAST = WIN_IDX_W'(WIN_WORDS - 1);
  localparam logic [WIN_IDX_W-1:0] SLIDE_LAST_RESTORE = WIN_IDX_W'(WIN_SLIDE - 1);
  localparam logic [WIN_IDX_W-1:0] ROW_LAST = WIN_IDX_W'((1 << COL_W) - 1);

  typedef enum logic [1:0] {
    WS_SERVICE = 2'd0,
    WS_SAVING = 2'd1,
    WS_REDIRECTED = 2'd2
  } word_state_e;

  // Word state and shadow buffer
  word_state_e [WIN_WORDS-1:0]             state_q;
  word_state_e [WIN_WORDS-1:0]             state_d;
  logic        [WIN_WORDS-1:0][HIGH_W-1:0] high_q;
  logic        [WIN_WORDS-1:0][HIGH_W-1:0] high_d;
  logic        [WIN_WORDS-1:0][DATA_W-1:0] shadow_q;
  logic        [WIN_WORDS-1:0][DATA_W-1:0] shadow_d;
  logic        [WIN_WORDS-1:0]             live;
  logic        [WIN_WORDS-1:0]             saving;

  // Expansion of the head command
  logic        [   BASE_W-1:0]             base_q;
  logic        [   BASE_W-1:0]             base_d;
  logic        [WIN_IDX_W-1:0]             step_q;
  logic        [WIN_IDX_W-1:0]             step_d;
  logic                                    restoring_q;
  logic                                    restoring_d;
  logic                                    restoring;
  logic                                    head_cmd;
  logic        [   ADDR_W-1:0]             window_base;
  logic        [   ADDR_W-1:0]             step_addr;
  logic        [WIN_IDX_W-1:0]             next_live;
  logic                                    last_live;
  logic                                    cmd_save;
  logic                                    cmd_last;
  logic                                    cmd_macro;
  logic        [WIN_IDX_W-1:0]             cmd_entry;
  logic                                    cmd_ready;
  logic                                    op_valid;
  logic                                    op_save;
  logic        [WIN_IDX_W-1:0]             op_entry;
  logic        [   ADDR_W-1:0]             op_addr;

  // Functional lookup
  logic        [WIN_IDX_W-1:0]             func_entry;
  logic        [WIN_WORDS-1:0]             func_match;
  logic                                    shadow_we;
  logic        [WIN_IDX_W-1:0]             read_entry_q;
  logic        [WIN_IDX_W-1:0]             head_entry;

  always_comb begin
    for (int unsigned entry = 0; entry < WIN_WORDS; entry++) begin
      live[entry]       = (state_q[entry] != WS_SERVICE);
      saving[entry]     = (state_q[entry] == WS_SAVING);
      func_match[entry] = (high_q[entry] == func_addr_i[ADDR_W-1:WIN_IDX_W]);
    end
  end

  assign open_o = |live;

  // The own restore starts in the flush cycle, so it can meet a save whose data is in flight.
  assign restoring = restoring_q | (flush_i & open_o);
  assign restoring_o = restoring;

  // Each entry compares its saved high bits, and the low address bits pick one at the end.
  assign func_entry = func_addr_i[WIN_IDX_W-1:0];
  assign func_wait_o = func_match[func_entry] & saving[func_entry];
  assign func_shadow_o = func_match[func_entry] & (state_q[func_entry] == WS_REDIRECTED);
  assign shadow_we = func_xfer_i & func_we_i & func_shadow_o;

  assign head_entry = head_addr_i[WIN_IDX_W-1:0];
  assign head_hit_o = live[head_entry] & (high_q[head_entry] == head_addr_i[ADDR_W-1:WIN_IDX_W]);

  // Lowest live word, counted up from the window base
  always_comb begin
    logic [WIN_IDX_W-1:0] entry;
    next_live = '0;
    for (int unsigned offset = WIN_WORDS; offset > 0; offset--) begin
      entry = WIN_IDX_W'({base_q, BASE_LSB'(0)}) + WIN_IDX_W'(offset - 1);
      if (live[entry]) begin
        next_live = entry;
      end
    end
  end

  assign last_live = (live & ~(WIN_WORDS'(1) << next_live)) == '0;

  // A slide moves the base after its last restore, so the words of the window always lie in the
  // eight addresses from the base and every step addresses base + step.
  assign head_cmd = head_valid_i & ~flush_i & (head_open_i | head_slide_i | head_close_i);
  assign window_base = head_open_i ? head_addr_i : {base_q, BASE_LSB'(0)};
  assign step_addr = window_base + ADDR_W'(step_q);

  // Step of the head command
  always_comb begin
    cmd_save  = 1'b0;
    cmd_last  = last_live | ~open_o;
    cmd_macro = 1'b1;
    cmd_entry = next_live;
    if (head_open_i) begin
      cmd_save  = 1'b1;
      cmd_entry = step_addr[WIN_IDX_W-1:0];
      cmd_last  = (step_q == (head_row_i ? ROW_LAST : STEP_LAST));
    end else if (head_slide_i) begin
      cmd_save  = (step_q > SLIDE_LAST_RESTORE);
      cmd_entry = step_addr[WIN_IDX_W-1:0];
      cmd_last  = (step_q == STEP_LAST);
    end else begin
      // A close with nothing left to restore leaves without an access.
      cmd_macro = open_o;
    end
  end

  // A save needs a free entry, and a restore needs the save data in the shadow buffer.
  always_comb begin
    if (!cmd_macro) begin
      cmd_ready = 1'b1;
    end else if (cmd_save) begin
      cmd_ready = (state_q[cmd_entry] == WS_SERVICE);
    end else begin
      cmd_ready = (state_q[cmd_entry] == WS_REDIRECTED);
    end
  end

  // Offer to the port
  // The own restore and the head command are each offered from registers alone, and the restore
  // flag picks between them at the end.
  assign op_valid = restoring ? open_o : head_cmd;
  assign op_ready_o = restoring ? (state_q[next_live] == WS_REDIRECTED) : (head_cmd & cmd_ready);
  assign op_macro_o = restoring | ~head_cmd | cmd_macro;
  assign op_last_o = ~restoring & head_cmd & cmd_last;
  assign op_save = ~restoring & head_cmd & cmd_save;
  assign op_entry = (restoring || !head_cmd) ? next_live : cmd_entry;

  assign op_addr = op_save ? step_addr : {high_q[op_entry], op_entry};
  assign op_write_o = ~op_save;
  assign op_addr_o = op_addr;
  assign op_wdata_o = shadow_q[op_entry];

  // Word state
  always_comb begin
    state_d = state_q;
    high_d  = high_q;
    for (int unsigned entry = 0; entry < WIN_WORDS; entry++) begin
      if (saving[entry]) begin
        state_d[entry] = WS_REDIRECTED;
      end
    end
    if (op_issue_i && op_macro_o) begin
      if (op_save) begin
        state_d[op_entry] = WS_SAVING;
        high_d[op_entry]  = step_addr[ADDR_W-1:WIN_IDX_W];
      end else begin
        state_d[op_entry] = WS_SERVICE;
      end
    end
  end

  // Save data lands one cycle after the read, and functional writes merge under their mask.
  always_comb begin
    shadow_d = shadow_q;
    for (int unsigned entry = 0; entry < WIN_WORDS; entry++) begin
      if (saving[entry]) begin
        shadow_d[entry] = mem_dout_i;
      end
    end
    if (shadow_we) begin
      shadow_d[func_entry] = (shadow_q[func_entry] & ~func_bmask_i) | (func_wdata_i & func_bmask_i);
    end
  end

  // Command progress
  always_comb begin
    base_d = base_q;
    step_d = step_q;
    if (flush_i) begin
      step_d = '0;
    end else if (op_issue_i && head_cmd && !restoring) begin
      step_d = op_last_o ? '0 : step_q + 1'b1;
      if (head_open_i) begin
        base_d = head_addr_i[ADDR_W-1:BASE_LSB];
      end else if (head_slide_i && step_q == SLIDE_LAST_RESTORE) begin
        base_d = base_q + 1'b1;
      end
    end
  end

  assign restoring_d = open_o & restoring;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= {WIN_WORDS{WS_SERVICE}};
      high_q      <= '0;
      base_q      <= '0;
      step_q      <= '0;
      restoring_q <= 1'b0;
    end else begin
      state_q     <= state_d;
      high_q      <= high_d;
      base_q      <= base_d;
      step_q      <= step_d;
      restoring_q <= restoring_d;
    end
  end

  // Data only, read once its entry is redirected
  always_ff @(posedge clk_i) begin
    shadow_q <= shadow_d;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_entry_q <= '0;
    end else if (func_xfer_i && !func_we_i && func_shadow_o) begin
      read_entry_q <= func_entry;
    end
  end

  assign shadow_rdata_o = shadow_q[read_entry_q];

  // Assertion helpers
  logic issue_save;
  logic issue_restore;
  logic [ADDR_W-1:0] live_offset[WIN_WORDS];
  assign issue_save = op_issue_i & op_macro_o & op_save;
  assign issue_restore = op_issue_i & op_macro_o & ~op_save;

  always_comb begin
    for (int unsigned entry = 0; entry < WIN_WORDS; entry++) begin
      live_offset[entry] = {high_q[entry], WIN_IDX_W'(entry)} - {base_q, BASE_LSB'(0)};
    end
  end

  // Save and restore
  `OL_ASSERT(a_issue_ready, op_issue_i |-> op_ready_o, clk_i, rst_ni)
  `OL_ASSERT(a_save_free, issue_save |-> state_q[op_entry] == WS_SERVICE, clk_i, rst_ni)
  `OL_ASSERT(a_restore_landed, issue_restore |-> state_q[op_entry] == WS_REDIRECTED, clk_i, rst_ni)
  `OL_ASSERT(a_one_saving, $onehot0(saving), clk_i, rst_ni)
  `OL_ASSERT(a_shadow_redirected, shadow_we |-> state_q[func_entry] == WS_REDIRECTED, clk_i, rst_ni)
  `OL_ASSERT(a_shadow_no_landing, shadow_we |-> !saving[func_entry], clk_i, rst_ni)

  // Window commands
  `OL_ASSERT(a_open_closed, head_cmd && head_open_i && step_q == '0 |-> !open_o, clk_i, rst_ni)
  `OL_ASSERT(
      a_open_aligned,
      head_cmd && head_open_i && !head_row_i |-> head_addr_i[BASE_LSB-1:0] == '0 && int'(head_addr_i) + WIN_WORDS <= WORDS,
      clk_i, rst_ni)
  `OL_ASSERT(a_row_open_aligned,
             head_cmd && head_open_i && head_row_i |-> (head_addr_i & ADDR_W'(ROW_LAST)) == '0,
             clk_i, rst_ni)
  `OL_ASSERT(a_slide_open, head_cmd && head_slide_i |-> open_o, clk_i, rst_ni)
  `OL_ASSERT(
      a_slide_in_range,
      head_cmd && head_slide_i && step_q == '0 |-> int'({base_q, BASE_LSB'(0)}) + WIN_WORDS + WIN_SLIDE <= WORDS,
      clk_i, rst_ni)
  `OL_ASSERT(a_slide_restore_addr,
             issue_restore && !restoring && head_slide_i |-> op_addr == step_addr, clk_i, rst_ni)
  `OL_ASSERT(a_close_open, head_cmd && head_close_i && step_q == '0 |-> open_o, clk_i, rst_ni)

  // Every live word lies in the eight addresses from the base.
  for (genvar entry = 0; entry < WIN_WORDS; entry++) begin : g_span
    `OL_ASSERT(a_live_span, live[entry] |-> live_offset[entry] < ADDR_W'(WIN_WORDS), clk_i, rst_ni)
  end

  `OL_COVER(c_restore_waits, op_valid && !op_save && saving[op_entry], clk_i, rst_ni)
  `OL_COVER(c_own_restore, restoring && op_issue_i, clk_i, rst_ni)
  `OL_COVER(c_own_restore_waits, restoring && op_valid && !op_ready_o, clk_i, rst_ni)
  `OL_COVER(c_shadow_write, shadow_we, clk_i, rst_ni)
  `OL_COVER(c_write_beside_landing, shadow_we && |saving, clk_i, rst_ni)

endmodule
