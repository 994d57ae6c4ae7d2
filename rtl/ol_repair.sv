// Repair controller: reads the fuse box at boot, and writes the collars' repair registers over
// the serial chain for boot loads, BIRA loads, row repairs of memories in service and software
// repairs. Every operation captures the chain, rotates it exactly once, feeding the new bits into
// the target collars' slots and the captured bits back everywhere else, and then updates only the
// targets. We mirror every collar's register in image_o from the bits that pass, so a free spare
// row can be chosen before the rotation, in which the row bits of a segment go by before its
// enable bits. After a controller reset a scan rotation refills the mirror before anything else.
// The chain strobes reach every collar three cycles after the sequencer issues them, so the data
// side that feeds and reads the loop runs on a delayed copy of the sequencer.

`include "ol_assert.svh"

module ol_repair
  import ol_pkg::*;
#(
    parameter int unsigned NUM_MEMS = MAX_MEMS,
    parameter geom_t [MAX_MEMS-1:0] GEOM = GEOM_MIXED
) (
    input logic clk_i,
    input logic rst_ni,
    input logic por_rst_ni,
    input logic mem_iso_i,

    // Fuse box
    output logic                   fuse_req_o,
    output logic [FUSE_ADDR_W-1:0] fuse_addr_o,
    input  logic                   fuse_ack_i,
    input  logic [FUSE_DATA_W-1:0] fuse_data_i,

    // Boot
    input  logic                boot_req_i,
    input  logic [MAX_MEMS-1:0] loaded_i,
    output logic                boot_busy_o,
    output logic                boot_done_o,

    // Redundancy analysis results, requested until the done pulse
    input  logic                   bira_load_i,
    input  logic    [MAX_MEMS-1:0] bira_mask_i,
    input  repair_t [MAX_MEMS-1:0] bira_result_i,
    output logic                   bira_done_o,

    // Row repairs of memories in service, requested until the done pulse
    input  row_req_t    row_req_i,
    input  logic        row_svc_i,
    output logic        row_done_o,
    output row_result_e row_result_o,

    // Software repairs of memories in service, run by the walk as repair windows
    output row_req_t svc_req_o,
    input  logic     svc_done_i,

    // Repair chain
    output chain_ctrl_t                chain_o,
    input  logic                       chain_data_i,
    output logic        [MAX_MEMS-1:0] chain_update_o,

    // Status and software requests
    output logic        [MAX_MEMS-1:0] fuse_error_o,
    output repair_t     [MAX_MEMS-1:0] image_o,
    output logic                       image_valid_o,
    input  sw_repair_t                 sw_repair_i,
    output rep_status_e                sw_status_o,
    input  logic                       view_valid_i,
    input  logic        [MAX_MEMS-1:0] mem_busy_i,
    input  logic        [MAX_MEMS-1:0] mem_offline_i,
    input  logic        [MAX_MEMS-1:0] over_budget_i,
    input  logic                       svc_active_i,
    output logic                       repair_event_o
);

  localparam logic [MAX_MEMS-1:0] MEMS_USED = {MAX_MEMS{1'b1}} >> (MAX_MEMS - NUM_MEMS);
  localparam int unsigned BIT_W = $clog2(REPAIR_SEG_W + 2);
  localparam int unsigned SPAN = 2 ** BIT_W;
  localparam int unsigned ROTATION = NUM_MEMS * (REPAIR_SEG_W + 1) + 1;
  localparam int unsigned COUNT_W = $clog2(ROTATION + 1);

  // Collar time: our chain register and the chain stages
  localparam int unsigned CHAIN_DELAY = CHAIN_STAGES + 1;

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_FUSE_REQ,
    ST_FUSE_GAP,
    ST_CAPTURE,
    ST_SHIFT,
    ST_UPDATE,
    ST_SETTLE,
    ST_FINISH
  } state_e;

  // A scan rotates without any target, only to refresh the image after a controller reset.
  typedef enum logic [2:0] {
    OP_BOOT,
    OP_SOFT,
    OP_SCAN,
    OP_BIRA,
    OP_ROW
  } op_e;

  function automatic logic [MEM_IDX_W-1:0] lowest(input logic [MAX_MEMS-1:0] mask);
    logic [MEM_IDX_W-1:0] index;
    index = '0;
    for (int mem = MAX_MEMS - 1; mem >= 0; mem--) begin
      if (mask[mem]) begin
        index = MEM_IDX_W'(mem);
      end
    end
    return index;
  endfunction

  // Row bits of a memory, the only ones its collar compares
  function automatic logic [MAX_ROW_W-1:0] row_mask(input logic [MEM_IDX_W-1:0] mem);
    return ol_row_mask(ol_geom(GEOM, NUM_MEMS, mem));
  endfunction

  // A spare-row entry and the bits it covers in the register
  typedef struct packed {
    repair_t bits;
    repair_t field;
  } entry_t;

  function automatic entry_t row_entry(input logic row1, input logic enable,
                                       input logic [MAX_ROW_W-1:0] row);
    entry_t entry;
    entry = '0;
    if (row1) begin
      entry.bits.row1_en = enable;
      entry.bits.row1 = row;
      entry.field.row1_en = 1'b1;
      entry.field.row1 = '1;
    end else begin
      entry.bits.row0_en = enable;
      entry.bits.row0 = row;
      entry.field.row0_en = 1'b1;
      entry.field.row0 = '1;
    end
    return entry;
  endfunction

  // Lowest free spare-row entry, taking the row, or no entry when both are in use
  function automatic entry_t free_row_entry(input logic row0_en, input logic row1_en,
                                            input logic [MAX_ROW_W-1:0] row);
    entry_t entry;
    entry = '0;
    if (!row0_en) begin
      entry = row_entry(1'b0, 1'b1, row);
    end else if (!row1_en) begin
      entry = row_entry(1'b1, 1'b1, row);
    end
    return entry;
  endfunction

  // Free-row request: no entry when both are enabled, none for a row that an enabled entry
  // already names, and otherwise the lowest free entry. The collar compares only the row bits.
  typedef struct packed {
    row_result_e result;
    entry_t      entry;
  } row_choice_t;

  function automatic row_choice_t choose_row(input logic row0_en, input logic [MAX_ROW_W-1:0] row0,
                                             input logic row1_en, input logic [MAX_ROW_W-1:0] row1,
                                             input logic [MAX_ROW_W-1:0] row,
                                             input logic [MEM_IDX_W-1:0] mem);
    row_choice_t                 choice;
    logic        [MAX_ROW_W-1:0] row_bits;
    row_bits = row_mask(mem);
    choice.result = ROW_TAKEN;
    choice.entry = '0;
    if (row0_en && row1_en) begin
      choice.result = ROW_NO_FREE;
    end else if ((row0_en && (row0 & row_bits) == row) || (row1_en && (row1 & row_bits) == row)) begin
      choice.result = ROW_IN_SPARE;
    end else begin
      choice.entry = free_row_entry(row0_en, row1_en, row);
    end
    return choice;
  endfunction

  // Fuse record check and decode
  function automatic logic record_ok(input logic [FUSE_DATA_W-1:0] word0,
                                     input logic [FUSE_DATA_W-1:0] word1);
    return word1[31:24] == ol_fuse_parity(word0, word1) && word1[23:1] == '0;
  endfunction

  function automatic repair_t record_repair(input logic [FUSE_DATA_W-1:0] word0, input logic io_en);
    repair_t repair;
    repair.row0 = word0[11:0];
    repair.row0_en = word0[12];
    repair.row1 = word0[24:13];
    repair.row1_en = word0[25];
    repair.io_idx = word0[31:26];
    repair.io_en = io_en;
    return repair;
  endfunction

  // Registers
  state_e                        state_d;
  state_e                        state_q;
  op_e                           op_d;
  op_e                           op_q;
  logic        [   MAX_MEMS-1:0] target_d;
  logic        [   MAX_MEMS-1:0] target_q;
  logic        [   MAX_MEMS-1:0] fuse_left_d;
  logic        [   MAX_MEMS-1:0] fuse_left_q;
  logic        [  MEM_IDX_W-1:0] fuse_mem_d;
  logic        [  MEM_IDX_W-1:0] fuse_mem_q;
  logic                          fuse_word_d;
  logic                          fuse_word_q;
  logic        [FUSE_DATA_W-1:0] word0_d;
  logic        [FUSE_DATA_W-1:0] word0_q;
  logic        [  MEM_IDX_W-1:0] slot_d;
  logic        [  MEM_IDX_W-1:0] slot_q;
  logic        [      BIT_W-1:0] bit_d;
  logic        [      BIT_W-1:0] bit_q;
  logic                          cancel_d;
  logic                          cancel_q;
  logic                          image_valid_d;
  logic                          image_valid_q;
  logic        [   MAX_MEMS-1:0] fuse_error_d;
  logic        [   MAX_MEMS-1:0] fuse_error_q;
  logic                          sw_pend_d;
  logic                          sw_pend_q;
  sw_repair_t                    sw_req_d;
  sw_repair_t                    sw_req_q;
  rep_status_e                   sw_result_d;
  rep_status_e                   sw_result_q;
  repair_t                       sw_bits_d;
  repair_t                       sw_bits_q;
  repair_t                       sw_field_d;
  repair_t                       sw_field_q;
  logic                          repair_event_d;
  logic                          repair_event_q;
  logic        [  MEM_IDX_W-1:0] soft_mem_d;
  logic        [  MEM_IDX_W-1:0] soft_mem_q;
  row_result_e                   row_result_d;
  row_result_e                   row_result_q;
  logic                          row_svc_d;
  logic                          row_svc_q;
  logic                          sw_svc_d;
  logic                          sw_svc_q;
  logic                          svc_taken_d;
  logic                          svc_taken_q;
  logic                          svc_event_d;
  logic                          svc_event_q;
  repair_t     [   MAX_MEMS-1:0] image_q;
  sw_repair_t                    sw_hold_d;
  sw_repair_t                    sw_hold_q;

  // Sequencer steps in collar time
  typedef struct packed {
    logic                 shift;
    logic                 update;
    logic [MEM_IDX_W-1:0] slot;
    logic [BIT_W-1:0]     bit_idx;
  } chain_step_t;

  chain_step_t [CHAIN_DELAY-1:0] step_q;
  chain_step_t                   step;
  logic                          pad;

  assign step = step_q[CHAIN_DELAY-1];
  assign pad  = step.bit_idx >= BIT_W'(REPAIR_SEG_W);

  // Chain bit of the current shift
  // Segments are read through a power-of-two span, so no bit index can fall outside them.
  logic    [SPAN-1:0] field_span;
  logic    [SPAN-1:0] bits_span;
  logic    [SPAN-1:0] image_span;
  logic    [SPAN-1:0] result_span;
  logic               slot_target;
  logic               slot_field;
  logic               new_bit;
  logic               chain_bit;
  logic               image_hold;
  repair_t            sw_image;

  assign field_span  = SPAN'(sw_field_q);
  assign bits_span   = SPAN'(sw_bits_q);
  assign image_span  = SPAN'(image_q[step.slot]);
  assign result_span = SPAN'(bira_result_i[step.slot]);
  assign slot_target = target_q[step.slot];
  assign slot_field  = op_q inside {OP_SOFT, OP_ROW} ? field_span[step.bit_idx] : 1'b1;

  always_comb begin
    unique case (op_q)
      OP_SOFT, OP_ROW: new_bit = bits_span[step.bit_idx];
      OP_BIRA: new_bit = result_span[step.bit_idx];
      default: new_bit = image_span[step.bit_idx];
    endcase
  end

  // Pad positions are the collars' chain input flops and our own output flop
  always_comb begin
    if (pad) begin
      chain_bit = 1'b0;
    end else if (slot_target && slot_field) begin
      chain_bit = new_bit;
    end else begin
      chain_bit = chain_data_i;
    end
  end

  // A software write or a BIRA load reaches the image only at the update, so a cancelled one
  // leaves no trace. A soft or row repair holds every slot, because the image of a collar with
  // its repair loaded already equals what the chain brings back, and the image of any other
  // collar is rewritten by its boot load before it is used.
  assign image_hold = pad || op_q inside {OP_SOFT, OP_ROW} || (op_q == OP_BIRA && slot_target);
  assign sw_image   = (image_q[soft_mem_q] & ~sw_field_q) | (sw_bits_q & sw_field_q);

  // Free-row choices of a row repair and of a software request for a claimed or dirty memory,
  // both from the image
  repair_t     row_image;
  repair_t     sw_row_image;
  logic        unused_image_io;
  row_choice_t row_choice;
  row_choice_t sw_choice;

  assign row_image = image_q[row_req_i.mem];
  assign sw_row_image = image_q[sw_req_q.mem];
  assign unused_image_io = ^{row_image.io_en, row_image.io_idx, sw_row_image.io_en,
                             sw_row_image.io_idx};
  assign row_choice = choose_row(
      row_image.row0_en,
      row_image.row0,
      row_image.row1_en,
      row_image.row1,
      row_req_i.row,
      row_req_i.mem
  );
  assign sw_choice = choose_row(
      sw_row_image.row0_en,
      sw_row_image.row0,
      sw_row_image.row1_en,
      sw_row_image.row1,
      sw_req_q.value,
      sw_req_q.mem
  );

  // New entry of a software request
  entry_t sw_entry;

  always_comb begin
    sw_entry = '0;
    unique case (sw_req_q.target)
      REP_IO: begin
        sw_entry.bits.io_en   = sw_req_q.enable;
        sw_entry.bits.io_idx  = sw_req_q.value[IO_IDX_W-1:0];
        sw_entry.field.io_en  = 1'b1;
        sw_entry.field.io_idx = '1;
      end
      REP_ROW_ANY: sw_entry = sw_choice.entry;
      default: sw_entry = row_entry(sw_req_q.target == REP_ROW1, sw_req_q.enable, sw_req_q.value);
    endcase
  end

  // Fuse request
  // The fuse box has no reset from us and answers every request it has taken, so a request stays
  // up until its acknowledge through any reset of either side, and only the power-up reset, both
  // inputs low together, clears it. Two copies, one per internal reset, would lose it when the
  // two internal resets overlap. The sequencer takes an acknowledge only in ST_FUSE_REQ, which it
  // enters from a free port, so the answer to a request from before our reset only ends the
  // request, and nothing starts until it has come.
  logic                   fuse_raise;
  logic                   fuse_owed_q;
  logic [FUSE_ADDR_W-1:0] fuse_addr_q;
  logic                   fuse_take;

  assign fuse_take = state_q == ST_FUSE_REQ && fuse_ack_i;

  // Sequencer
  logic [MAX_MEMS-1:0] boot_targets;
  logic                sw_ready;

  assign boot_targets = ~loaded_i & MEMS_USED;
  assign sw_ready = mem_offline_i[sw_req_q.mem] && loaded_i[sw_req_q.mem] &&
      MEMS_USED[sw_req_q.mem];

  // A request that arrives before the scheduler's view of the collars is valid waits for it, so
  // it is never decided from the view's reset value.
  sw_repair_t sw_in;

  always_comb begin
    sw_in = sw_hold_q.valid ? sw_hold_q : sw_repair_i;
    sw_in.valid = sw_in.valid && view_valid_i;
    sw_hold_d = sw_hold_q;
    if (view_valid_i) begin
      sw_hold_d.valid = 1'b0;
    end else if (sw_repair_i.valid) begin
      sw_hold_d = sw_repair_i;
    end
  end

  // A memory in service takes only a new row repair in a free entry, through a repair window.
  logic                 sw_in_service;
  logic [MAX_ROW_W-1:0] sw_in_row_mask;
  logic                 sw_row_range;

  // A row beyond the memory's rows would remap the row its low bits name
  assign sw_in_row_mask = row_mask(sw_in.mem);
  assign sw_row_range = sw_in.target == REP_IO ||
      (!sw_in.enable && sw_in.target != REP_ROW_ANY) ||
      (sw_in.value & ~sw_in_row_mask) == '0;

  assign sw_in_service = !mem_offline_i[sw_in.mem] && sw_in.target == REP_ROW_ANY &&
      loaded_i[sw_in.mem] && MEMS_USED[sw_in.mem] && !over_budget_i[sw_in.mem];

  always_comb begin
    state_d = state_q;
    op_d = op_q;
    target_d = target_q;
    fuse_left_d = fuse_left_q;
    fuse_mem_d = fuse_mem_q;
    fuse_word_d = fuse_word_q;
    word0_d = word0_q;
    slot_d = slot_q;
    bit_d = bit_q;
    cancel_d = cancel_q;
    image_valid_d = image_valid_q;
    fuse_error_d = fuse_error_q;
    sw_pend_d = sw_pend_q;
    sw_req_d = sw_req_q;
    sw_result_d = sw_result_q;
    sw_bits_d = sw_bits_q;
    sw_field_d = sw_field_q;
    repair_event_d = 1'b0;
    soft_mem_d = soft_mem_q;
    row_result_d = row_result_q;
    row_svc_d = row_svc_q;
    sw_svc_d = sw_svc_q;
    svc_taken_d = svc_taken_q;
    svc_event_d = svc_event_q;

    // Software requests. One is taken at a time and the register file refuses the rest.
    if (sw_in.valid && !sw_pend_q) begin
      if (!sw_row_range) begin
        sw_result_d = REP_ST_REFUSED;
      end else if (mem_offline_i[sw_in.mem] && MEMS_USED[sw_in.mem]) begin
        sw_pend_d = 1'b1;
        sw_svc_d  = 1'b0;
        sw_req_d  = sw_in;
      end else if (sw_in_service) begin
        sw_pend_d = 1'b1;
        sw_svc_d = 1'b1;
        svc_taken_d = 1'b0;
        svc_event_d = 1'b0;
        sw_req_d = sw_in;
      end else begin
        sw_result_d = REP_ST_REFUSED;
      end
    end

    // A repair window ends with its close, and a collar reset refuses what is still waiting. A
    // claim in the cycle the request was taken, or a power commit that leaves the memory over
    // the budget while the request waits, also refuses it before any window can start.
    if (sw_pend_q && sw_svc_q) begin
      if (svc_done_i) begin
        sw_pend_d = 1'b0;
        sw_result_d = svc_taken_q ? REP_ST_DONE : REP_ST_REFUSED;
        repair_event_d = svc_event_q;
      end else if (!loaded_i[sw_req_q.mem] || mem_offline_i[sw_req_q.mem] ||
                   (over_budget_i[sw_req_q.mem] && !svc_active_i)) begin
        sw_pend_d   = 1'b0;
        sw_result_d = REP_ST_REFUSED;
      end
    end

    // Cancel the update when the collars are reset or the memory joins a batch under way
    if (state_q != ST_IDLE) begin
      if (op_q == OP_BOOT && !boot_req_i) begin
        cancel_d = 1'b1;
      end
      if (op_q == OP_SOFT && (!sw_ready || mem_busy_i[sw_req_q.mem])) begin
        cancel_d = 1'b1;
      end
      if (op_q == OP_BIRA && (!bira_load_i || (target_q & ~loaded_i) != '0)) begin
        cancel_d = 1'b1;
      end
      if (op_q == OP_ROW && (!row_req_i.valid || !loaded_i[soft_mem_q])) begin
        cancel_d = 1'b1;
      end
    end

    unique case (state_q)
      ST_IDLE: begin
        cancel_d = 1'b0;
        if (fuse_owed_q) begin
          state_d = ST_IDLE;
        end else if (boot_req_i && boot_targets != '0) begin
          op_d = OP_BOOT;
          target_d = boot_targets;
          fuse_left_d = boot_targets;
          fuse_mem_d = lowest(boot_targets);
          fuse_word_d = 1'b0;
          state_d = ST_FUSE_REQ;
        end else if (!image_valid_q && boot_targets == '0) begin
          op_d = OP_SCAN;
          target_d = '0;
          state_d = ST_CAPTURE;
        end else if (bira_load_i && (bira_mask_i & ~loaded_i) == '0) begin
          op_d = OP_BIRA;
          target_d = bira_mask_i;
          state_d = ST_CAPTURE;
        end else if (row_req_i.valid && !row_done_o) begin
          op_d = OP_ROW;
          target_d = '0;
          target_d[row_req_i.mem] = row_choice.result == ROW_TAKEN;
          soft_mem_d = row_req_i.mem;
          row_result_d = row_choice.result;
          row_svc_d = row_svc_i;
          sw_bits_d = row_choice.entry.bits;
          sw_field_d = row_choice.entry.field;
          // A row that takes no spare is answered without a chain operation, so a walk over a
          // memory whose fails cannot be repaired keeps its time.
          state_d = row_choice.result == ROW_TAKEN ? ST_CAPTURE : ST_FINISH;
        end else if (sw_pend_q && !sw_svc_q && !mem_busy_i[sw_req_q.mem]) begin
          if (!sw_ready) begin
            sw_pend_d   = 1'b0;
            sw_result_d = REP_ST_REFUSED;
          end else if (sw_req_q.target == REP_ROW_ANY && !image_valid_q) begin
            op_d = OP_SCAN;
            target_d = '0;
            state_d = ST_CAPTURE;
          end else if (sw_req_q.target == REP_ROW_ANY && sw_choice.result != ROW_TAKEN) begin
            sw_pend_d = 1'b0;
            sw_result_d = REP_ST_REFUSED;
            repair_event_d = sw_choice.result == ROW_NO_FREE;
          end else begin
            op_d = OP_SOFT;
            target_d = '0;
            target_d[sw_req_q.mem] = 1'b1;
            soft_mem_d = sw_req_q.mem;
            sw_bits_d = sw_entry.bits;
            sw_field_d = sw_entry.field;
            state_d = ST_CAPTURE;
          end
        end
      end

      ST_FUSE_REQ: begin
        if (fuse_take) begin
          if (!fuse_word_q) begin
            word0_d = fuse_data_i;
            fuse_word_d = 1'b1;
            state_d = ST_FUSE_GAP;
          end else begin
            fuse_error_d[fuse_mem_q] = !record_ok(word0_q, fuse_data_i);
            fuse_left_d[fuse_mem_q] = 1'b0;
            fuse_word_d = 1'b0;
            fuse_mem_d = lowest(fuse_left_d);
            state_d = fuse_left_d == '0 ? ST_CAPTURE : ST_FUSE_GAP;
          end
        end
      end

      ST_FUSE_GAP: begin
        state_d = ST_FUSE_REQ;
      end

      ST_CAPTURE: begin
        slot_d  = MEM_IDX_W'(NUM_MEMS - 1);
        bit_d   = '0;
        state_d = ST_SHIFT;
      end

      // Each slot ends with the pad of its collar's chain input flop, and slot 0 with one more
      // for our own output flop.
      ST_SHIFT: begin
        if (bit_q == BIT_W'(REPAIR_SEG_W + 1) ||
            (bit_q == BIT_W'(REPAIR_SEG_W) && slot_q != '0)) begin
          bit_d  = '0;
          slot_d = slot_q - 1'b1;
          if (slot_q == '0) begin
            state_d = ST_UPDATE;
          end
        end else begin
          bit_d = bit_q + 1'b1;
        end
      end

      ST_UPDATE: begin
        image_valid_d = 1'b1;
        bit_d = '0;
        state_d = ST_SETTLE;
      end

      // The update acts in the collars three cycles later, and the view shows its repair-loaded
      // flag up to five cycles after that.
      ST_SETTLE: begin
        bit_d = bit_q + 1'b1;
        if (bit_q == BIT_W'(REPAIR_SETTLE - 1)) begin
          state_d = ST_FINISH;
        end
      end

      ST_FINISH: begin
        if (op_q == OP_SOFT && !cancel_q) begin
          sw_pend_d   = 1'b0;
          sw_result_d = REP_ST_DONE;
        end
        if (op_q == OP_ROW) begin
          if (cancel_q) begin
            row_result_d = ROW_CANCELLED;
          end
          if (row_svc_q) begin
            svc_taken_d = !cancel_q && row_result_q == ROW_TAKEN;
            svc_event_d = !cancel_q && row_result_q == ROW_NO_FREE;
          end
        end
        state_d = ST_IDLE;
      end

      default: begin
        state_d = ST_IDLE;
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= ST_IDLE;
      op_q <= OP_BOOT;
      target_q <= '0;
      fuse_left_q <= '0;
      fuse_mem_q <= '0;
      fuse_word_q <= 1'b0;
      word0_q <= '0;
      slot_q <= '0;
      bit_q <= '0;
      cancel_q <= 1'b0;
      image_valid_q <= 1'b0;
      fuse_error_q <= '0;
      sw_pend_q <= 1'b0;
      sw_req_q <= '0;
      sw_result_q <= REP_ST_IDLE;
      sw_bits_q <= '0;
      sw_field_q <= '0;
      repair_event_q <= 1'b0;
      soft_mem_q <= '0;
      row_result_q <= ROW_TAKEN;
      row_svc_q <= 1'b0;
      sw_svc_q <= 1'b0;
      svc_taken_q <= 1'b0;
      svc_event_q <= 1'b0;
      sw_hold_q <= '0;
    end else begin
      state_q <= state_d;
      op_q <= op_d;
      target_q <= target_d;
      fuse_left_q <= fuse_left_d;
      fuse_mem_q <= fuse_mem_d;
      fuse_word_q <= fuse_word_d;
      word0_q <= word0_d;
      slot_q <= slot_d;
      bit_q <= bit_d;
      cancel_q <= cancel_d;
      image_valid_q <= image_valid_d;
      fuse_error_q <= fuse_error_d;
      sw_pend_q <= sw_pend_d;
      sw_req_q <= sw_req_d;
      sw_result_q <= sw_result_d;
      sw_bits_q <= sw_bits_d;
      sw_field_q <= sw_field_d;
      repair_event_q <= repair_event_d;
      soft_mem_q <= soft_mem_d;
      row_result_q <= row_result_d;
      row_svc_q <= row_svc_d;
      sw_svc_q <= sw_svc_d;
      svc_taken_q <= svc_taken_d;
      svc_event_q <= svc_event_d;
      sw_hold_q <= sw_hold_d;
    end
  end

  // Fuse request register, on the power-up reset
  assign fuse_raise = state_d == ST_FUSE_REQ && state_q != ST_FUSE_REQ;

  always_ff @(posedge clk_i or negedge por_rst_ni) begin
    if (!por_rst_ni) begin
      fuse_owed_q <= 1'b0;
      fuse_addr_q <= '0;
    end else begin
      fuse_owed_q <= fuse_raise || (fuse_owed_q && !fuse_ack_i);
      if (fuse_raise) begin
        fuse_addr_q <= {fuse_mem_d, fuse_word_d};
      end
    end
  end

  // Chain strobes and the delayed sequencer
  // The strobes leave registers cleared while the collars are isolated, so no strobe in flight
  // reaches a collar after its reset.
  logic                capture_q;
  logic                shift_q;
  logic [MAX_MEMS-1:0] update_q;
  logic                chain_out_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      capture_q <= 1'b0;
      shift_q <= 1'b0;
      update_q <= '0;
      step_q <= '0;
      chain_out_q <= 1'b0;
    end else begin
      capture_q <= !mem_iso_i && state_q == ST_CAPTURE;
      shift_q   <= !mem_iso_i && state_q == ST_SHIFT;
      update_q  <= '0;
      if (!mem_iso_i) begin
        update_q <= state_q == ST_UPDATE && !cancel_q ? target_q : '0;
      end
      step_q[0].shift <= state_q == ST_SHIFT;
      step_q[0].update <= state_q == ST_UPDATE && !cancel_q;
      step_q[0].slot <= slot_q;
      step_q[0].bit_idx <= bit_q;
      for (int unsigned stage = 1; stage < CHAIN_DELAY; stage++) begin
        step_q[stage] <= step_q[stage-1];
      end
      if (step.shift) begin
        chain_out_q <= chain_bit;
      end
    end
  end

  // Image of every collar's repair register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      image_q <= '0;
    end else if (fuse_take && fuse_word_q) begin
      image_q[fuse_mem_q] <= record_ok(word0_q, fuse_data_i) ?
          record_repair(word0_q, fuse_data_i[0]) : '0;
    end else if (step.shift && !image_hold) begin
      image_q[step.slot][step.bit_idx] <= chain_bit;
    end else if (step.update && op_q inside {OP_SOFT, OP_ROW} && target_q != '0) begin
      image_q[soft_mem_q] <= sw_image;
    end else if (step.update && op_q == OP_BIRA) begin
      for (int unsigned mem = 0; mem < MAX_MEMS; mem++) begin
        if (target_q[mem]) begin
          image_q[mem] <= bira_result_i[mem];
        end
      end
    end
  end

  // Outputs
  assign fuse_req_o = fuse_owed_q;
  assign fuse_addr_o = fuse_addr_q;
  assign boot_busy_o = op_q == OP_BOOT && state_q != ST_IDLE;
  assign boot_done_o = op_q == OP_BOOT && state_q == ST_FINISH && !cancel_q;
  assign bira_done_o = op_q == OP_BIRA && state_q == ST_FINISH && !cancel_q;
  assign chain_o.capture = capture_q;
  assign chain_o.shift = shift_q;
  assign chain_o.data = chain_out_q;
  assign chain_update_o = update_q;
  assign fuse_error_o = fuse_error_q;

  // A collar without its repair loaded holds none, whatever the image kept from before its reset
  always_comb begin
    for (int unsigned mem = 0; mem < MAX_MEMS; mem++) begin
      image_o[mem] = loaded_i[mem] ? image_q[mem] : '0;
    end
  end

  assign image_valid_o = image_valid_q;
  assign row_done_o = op_q == OP_ROW && state_q == ST_FINISH;
  assign row_result_o = cancel_q ? ROW_CANCELLED : row_result_q;
  assign svc_req_o.valid = sw_pend_q && sw_svc_q;
  assign svc_req_o.mem = sw_req_q.mem;
  assign svc_req_o.row = sw_req_q.value & row_mask(sw_req_q.mem);
  assign sw_status_o = sw_pend_q || sw_hold_q.valid ? REP_ST_BUSY : sw_result_q;
  assign repair_event_o = repair_event_q;

  // Assertions
`ifndef SYNTHESIS
  logic [COUNT_W-1:0] shift_count_q;
  logic               op_open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shift_count_q <= '0;
      op_open_q <= 1'b0;
    end else begin
      if (state_q == ST_CAPTURE) begin
        shift_count_q <= '0;
        op_open_q <= 1'b1;
      end else if (state_q == ST_SHIFT) begin
        shift_count_q <= shift_count_q + 1'b1;
      end
      if (state_q == ST_FINISH) begin
        op_open_q <= 1'b0;
      end
    end
  end

  logic steps_busy;

  always_comb begin
    steps_busy = 1'b0;
    for (int unsigned stage = 0; stage < CHAIN_DELAY; stage++) begin
      steps_busy |= step_q[stage].shift | step_q[stage].update;
    end
  end

  // The fuse handshake holds through every reset but the power-up one.
  logic fuse_free_seen_q;

  // The port has been low since our reset, so the request it carries now is our own
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fuse_free_seen_q <= 1'b0;
    end else if (!fuse_req_o) begin
      fuse_free_seen_q <= 1'b1;
    end
  end

  `OL_ASSERT(a_fuse_hold, fuse_req_o && !fuse_ack_i |=> fuse_req_o && $stable(fuse_addr_o), clk_i,
             por_rst_ni)
  `OL_ASSERT(a_fuse_ack_req, fuse_ack_i |-> fuse_req_o, clk_i, por_rst_ni)
  `OL_ASSERT(a_fuse_gap, fuse_ack_i |=> !fuse_req_o, clk_i, por_rst_ni)
  `OL_ASSERT(a_fuse_take_own, fuse_take |-> fuse_free_seen_q, clk_i, rst_ni)
  `OL_ASSERT(a_fuse_own_held, state_q == ST_FUSE_REQ |-> fuse_owed_q, clk_i, rst_ni)
  `OL_ASSERT(a_fuse_idle_chain, !(fuse_req_o && (chain_o.shift || chain_o.capture)), clk_i, rst_ni)
  `OL_ASSERT(a_capture_once, state_q == ST_CAPTURE |-> !op_open_q, clk_i, rst_ni)
  `OL_ASSERT(a_chain_one_op, !(chain_o.shift && chain_o.capture), clk_i, rst_ni)
  `OL_ASSERT(a_shift_in_op, state_q == ST_SHIFT |-> op_open_q && shift_count_q < COUNT_W'(ROTATION),
             clk_i, rst_ni)
  `OL_ASSERT(a_rotation, state_q == ST_UPDATE |-> op_open_q && shift_count_q == COUNT_W'(ROTATION),
             clk_i, rst_ni)
  `OL_ASSERT(a_update_after_rotation, chain_update_o != '0 |-> $past(state_q)
                                      == ST_UPDATE && state_q == ST_SETTLE, clk_i, rst_ni)
  `OL_ASSERT(a_strobe_follows_state, !$past(mem_iso_i) |-> chain_o.shift == ($past(state_q)
                                     == ST_SHIFT) && chain_o.capture == ($past(state_q)
                                     == ST_CAPTURE), clk_i, rst_ni)
  `OL_ASSERT(a_data_side_in_op, step.shift || step.update |-> op_open_q, clk_i, rst_ni)
  `OL_ASSERT(a_settle_covers_delay, state_q == ST_FINISH |-> !steps_busy, clk_i, rst_ni)
  `OL_ASSERT(a_update_targets, (chain_update_o & ~MEMS_USED) == '0, clk_i, rst_ni)
  `OL_ASSERT(a_soft_update_one, op_q inside {OP_SOFT, OP_ROW} |-> $onehot0(chain_update_o), clk_i,
             rst_ni)
  `OL_ASSERT(
      a_row_update_target,
      op_q == OP_ROW && chain_update_o != '0 |-> chain_update_o == MAX_MEMS'(1) << soft_mem_q && ($past
      (loaded_i) & chain_update_o) != '0, clk_i, rst_ni)
  `OL_ASSERT(
      a_row_held,
      row_req_i.valid && !row_done_o && loaded_i[row_req_i.mem] |=> row_req_i.valid && $stable
      (row_req_i), clk_i, rst_ni)
  `OL_ASSERT(a_row_loaded, row_req_i.valid |-> image_valid_q, clk_i, rst_ni)
  `OL_ASSERT(a_boot_after_row, $rose(boot_busy_o) |-> $past(state_q) == ST_IDLE, clk_i, rst_ni)
  `OL_ASSERT(a_boot_done_pulse, boot_done_o |=> !boot_done_o, clk_i, rst_ni)
  `OL_ASSERT(a_request_when_free, sw_repair_i.valid |-> !sw_pend_q && !sw_hold_q.valid, clk_i,
             rst_ni)
  `OL_ASSERT(a_hold_until_valid, sw_hold_q.valid |-> $past(!view_valid_i), clk_i, rst_ni)

  // A free row is chosen from the image, so the image must match what the chain brings back.
  logic sw_any_q;
  logic image_compared;

  // Free-row software request of the operation
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sw_any_q <= 1'b0;
    end else if (state_q == ST_IDLE && state_d == ST_CAPTURE && op_d == OP_SOFT) begin
      sw_any_q <= sw_req_q.target == REP_ROW_ANY;
    end
  end

  assign image_compared = step.shift && !pad && !cancel_q && step.slot == soft_mem_q &&
      ((op_q == OP_SOFT && sw_any_q && sw_ready) || (op_q == OP_ROW && loaded_i[soft_mem_q]));

  `OL_ASSERT(a_image_tracks_chain, image_compared |-> chain_data_i == image_span[step.bit_idx],
             clk_i, rst_ni)

  // BIRA loads: one at a time, held until done, with results that stay put while they rotate.
  // Only a collar reset, seen here first as a falling repair-loaded flag, withdraws a request.
  logic bira_busy;
  logic bira_held;

  assign bira_busy = op_q == OP_BIRA && state_q != ST_IDLE;
  assign bira_held = bira_load_i && !bira_done_o && (bira_mask_i & ~loaded_i) == '0;

  `OL_ASSERT(a_bira_hold, bira_held |=> bira_load_i && $stable(bira_mask_i), clk_i, rst_ni)
  `OL_ASSERT(a_bira_one, $rose(bira_load_i) |-> !bira_busy, clk_i, rst_ni)
  `OL_ASSERT(a_bira_mask, bira_load_i |-> bira_mask_i != '0 && (bira_mask_i & ~MEMS_USED) == '0,
             clk_i, rst_ni)
  `OL_ASSERT(a_bira_targets, bira_busy && bira_load_i |-> target_q == bira_mask_i, clk_i, rst_ni)
  `OL_ASSERT(a_bira_result_stable, bira_busy && bira_load_i |-> $stable(bira_result_i), clk_i,
             rst_ni)

  `OL_ASSERT_KNOWN(a_known_fuse, {fuse_req_o, fuse_addr_o}, clk_i, rst_ni)
  `OL_ASSERT_KNOWN(a_known_chain, {chain_o, chain_update_o}, clk_i, rst_ni)
  `OL_COVER(c_soft_done, state_q == ST_FINISH && op_q == OP_SOFT && !cancel_q, clk_i, rst_ni)
  `OL_COVER(c_exhausted, repair_event_o, clk_i, rst_ni)
  `OL_COVER(c_bira_done, bira_done_o, clk_i, rst_ni)
`endif

endmodule
