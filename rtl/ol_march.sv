// March engine. It steps the elements of a microcode program over an index range and puts one
// test op per cycle on the test bus, fetching the next element's word while the current element
// runs so that indices and elements follow each other without a bubble. An op issues only when
// every memory of the batch holds a credit and, for logged runs, when a compared read can still
// find room in the fail FIFO. A stall holds the whole position, so issue resumes at exactly the
// stalled op.

`include "ol_assert.svh"

module ol_march
  import ol_pkg::*;
#(
    parameter int unsigned NUM_MEMS = MAX_MEMS
) (
    input logic clk_i,
    input logic rst_ni,

    // Run control
    input logic                      start_i,
    input march_run_t                run_i,
    input logic                      abort_i,
    input logic                      hold_i,
    input logic                      pause_i,
    input logic                      resync_i,
    input logic                      mask_we_i,
    input logic       [MAX_MEMS-1:0] mask_i,

    // Flow control
    input logic [  MAX_MEMS-1:0] credit_i,
    input logic [FIFO_CNT_W-1:0] fifo_free_i,
    input logic                  read_retire_i,

    // Window commands
    input  logic     inj_valid_i,
    input  test_op_t inj_op_i,
    output logic     inj_ready_o,

    // Microcode RAM
    input  logic                ucode_we_i,
    input  logic                ucode_bank_i,
    input  logic   [ELEM_W-1:0] ucode_addr_i,
    input  ucode_t              ucode_wdata_i,
    output ucode_t              ucode_rdata_o,

    // Test bus and status
    output test_op_t                op_o,
    output logic                    busy_o,
    output logic                    done_o,
    output logic                    at_boundary_o,
    output logic                    credits_home_o,
    output logic     [MAX_MEMS-1:0] inflight_o,
    output logic     [  ELEM_W-1:0] element_o
);

  localparam logic [MAX_MEMS-1:0] MEMS_USED = {MAX_MEMS{1'b1}} >> (MAX_MEMS - NUM_MEMS);
  localparam logic [CREDIT_W-1:0] CREDITS_FULL = CREDIT_W'(QUEUE_DEPTH);

  typedef ucode_t [NUM_ELEMS-1:0] bank_t;

  typedef enum logic [1:0] {
    PH_IDLE  = 2'd0,
    PH_FETCH = 2'd1,
    PH_RUN   = 2'd2,
    PH_DRAIN = 2'd3
  } phase_e;

  // ROM programs padded to a full bank
  function automatic bank_t rom_bank(input logic retention);
    bank_t bank;
    bank = '0;
    if (retention) begin
      for (int unsigned elem = 0; elem < RETENTION_ELEMS; elem++) begin
        bank[elem] = RETENTION_PASS[elem];
      end
    end else begin
      for (int unsigned elem = 0; elem < MARCH_CM_ELEMS; elem++) begin
        bank[elem] = MARCH_CM[elem];
      end
    end
    return bank;
  endfunction

  localparam bank_t ROM_MARCH = rom_bank(1'b0);
  localparam bank_t ROM_RETENTION = rom_bank(1'b1);

  function automatic ucode_t read_word(input alg_sel_e alg, input logic [ELEM_W-1:0] addr,
                                       input bank_t bank0, input bank_t bank1);
    ucode_t word;
    unique case (alg)
      ALG_ROM:  word = ROM_MARCH[addr];
      ALG_RAM0: word = bank0[addr];
      ALG_RAM1: word = bank1[addr];
      default:  word = ROM_RETENTION[addr];
    endcase
    return word;
  endfunction

  function automatic logic [ELEM_W-1:0] final_element(input alg_sel_e alg);
    logic [ELEM_W-1:0] elem;
    unique case (alg)
      ALG_ROM: elem = ELEM_W'(MARCH_CM_ELEMS - 1);
      ALG_RETENTION: elem = ELEM_W'(RETENTION_ELEMS - 1);
      default: elem = ELEM_W'(NUM_ELEMS - 1);
    endcase
    return elem;
  endfunction

  function automatic logic runs_down(input order_e order, input logic either_down);
    return (order == ORD_DOWN) || ((order == ORD_EITHER) && either_down);
  endfunction

  // Microcode RAM
  bank_t [1:0] ram_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ram_q <= '0;
    end else if (ucode_we_i) begin
      ram_q[ucode_bank_i][ucode_addr_i] <= ucode_wdata_i;
    end
  end

  assign ucode_rdata_o = ram_q[ucode_bank_i][ucode_addr_i];

  // Engine state
  phase_e                                    phase_q;
  phase_e                                    phase_d;
  march_run_t                                run_q;
  march_run_t                                run_d;
  logic       [    ELEM_W-1:0]               elem_q;
  logic       [    ELEM_W-1:0]               elem_d;
  logic       [    ELEM_W-1:0]               fetch_addr_q;
  logic       [    ELEM_W-1:0]               fetch_addr_d;
  ucode_t                                    word_q;
  ucode_t                                    word_d;
  ucode_t                                    next_word_q;
  ucode_t                                    next_word_d;
  logic       [MAX_ADDR_W-1:0]               index_q;
  logic       [MAX_ADDR_W-1:0]               index_d;
  logic       [    STEP_W-1:0]               slot_q;
  logic       [    STEP_W-1:0]               slot_d;
  logic                                      down_q;
  logic                                      down_d;
  logic                                      first_q;
  logic                                      first_d;
  logic       [  MAX_MEMS-1:0][CREDIT_W-1:0] credit_q;
  logic       [  MAX_MEMS-1:0][CREDIT_W-1:0] credit_d;
  logic       [FIFO_CNT_W-1:0]               reads_q;
  logic       [FIFO_CNT_W-1:0]               reads_d;
  logic                                      at_boundary_q;
  logic                                      at_boundary_d;
  logic                                      done_q;
  logic                                      done_d;
  test_op_t                                  op_q;
  test_op_t                                  op_d;

  // Microcode read ports
  ucode_t                                    fetch_word;
  ucode_t                                    fetch_next_word;

  assign fetch_word = read_word(run_q.alg, fetch_addr_q, ram_q[0], ram_q[1]);
  assign fetch_next_word = read_word(run_q.alg, fetch_addr_q + 1'b1, ram_q[0], ram_q[1]);

  // Credits
  logic [MAX_MEMS-1:0] credit_avail;
  logic [MAX_MEMS-1:0] credit_full;

  always_comb begin
    for (int unsigned mem = 0; mem < MAX_MEMS; mem++) begin
      credit_avail[mem] = (credit_q[mem] != '0);
      credit_full[mem]  = (credit_q[mem] == CREDITS_FULL);
    end
  end

  assign credits_home_o = &(credit_full | ~MEMS_USED);
  assign inflight_o = ~credit_full & MEMS_USED;

  // Current operation
  uop_t                uop;
  logic                compared_read;
  logic                slot_last;
  logic                index_last;
  logic                elem_final;
  logic                mask_empty;
  logic                stop_boundary;
  logic                march_credit_ok;
  logic                fifo_ok;
  logic                march_issue;
  logic                inj_open;
  logic                inj_issue;
  logic [MAX_MEMS-1:0] inj_mask;
  logic [MAX_MEMS-1:0] issue_mask;
  logic                start_accept;
  logic                abort_accept;

  always_comb begin
    uop = word_q.ops[slot_q];
    compared_read = (uop.kind == UOP_READ) && !run_q.misr;
    slot_last = (slot_q == word_q.count_m1);
    index_last = (index_q == (down_q ? run_q.base_index : run_q.last_index));
    elem_final = word_q.last || (elem_q == final_element(run_q.alg));
    mask_empty = (run_q.mask == '0);
    stop_boundary = first_q && (hold_i || pause_i);
    march_credit_ok = &(credit_avail | ~run_q.mask);
    fifo_ok = !(run_q.log && compared_read) || (fifo_free_i > reads_q);
    // A mask write stalls issue for its cycle, so the first op after the boundary already carries
    // the new mask. Nothing issues during resync, while the return stages and the collar queues
    // are cleared.
    march_issue = (phase_q == PH_RUN) && !mask_empty && !stop_boundary && march_credit_ok &&
        fifo_ok && !abort_i && !resync_i && !mask_we_i;

    inj_mask = inj_op_i.mask & MEMS_USED;
    inj_open = (phase_q == PH_IDLE) || ((phase_q == PH_RUN) && stop_boundary);
    inj_issue = inj_valid_i && inj_open && (&(credit_avail | ~inj_mask)) && !abort_i && !resync_i;
    issue_mask = inj_issue ? inj_mask : run_q.mask;

    start_accept = start_i && (phase_q == PH_IDLE);
    // An abort in the drain phase changes nothing, and taking it there could raise done twice
    abort_accept = abort_i && ((phase_q == PH_FETCH) || (phase_q == PH_RUN));
  end

  assign inj_ready_o = inj_issue;

  // Sequencer
  always_comb begin
    phase_d = phase_q;
    run_d = run_q;
    elem_d = elem_q;
    fetch_addr_d = fetch_addr_q;
    word_d = word_q;
    next_word_d = next_word_q;
    index_d = index_q;
    slot_d = slot_q;
    down_d = down_q;
    first_d = first_q;
    done_d = 1'b0;

    unique case (phase_q)
      PH_IDLE: begin
        if (start_i) begin
          run_d = run_i;
          run_d.mask = run_i.mask & MEMS_USED;
          elem_d = '0;
          fetch_addr_d = '0;
          slot_d = '0;
          phase_d = abort_i ? PH_DRAIN : PH_FETCH;
        end
      end

      PH_FETCH: begin
        word_d = fetch_word;
        next_word_d = fetch_next_word;
        fetch_addr_d = fetch_addr_q + 1'b1;
        down_d = runs_down(fetch_word.order, run_q.either_down);
        index_d = down_d ? run_q.last_index : run_q.base_index;
        first_d = 1'b1;
        phase_d = PH_RUN;
      end

      PH_RUN: begin
        if (march_issue) begin
          first_d = 1'b0;
          slot_d  = slot_q + 1'b1;
          if (slot_last) begin
            slot_d = '0;
            if (!index_last) begin
              index_d = down_q ? index_q - 1'b1 : index_q + 1'b1;
            end else if (elem_final) begin
              phase_d = PH_DRAIN;
            end else begin
              elem_d = fetch_addr_q;
              fetch_addr_d = fetch_addr_q + 1'b1;
              word_d = next_word_q;
              next_word_d = fetch_next_word;
              down_d = runs_down(next_word_q.order, run_q.either_down);
              index_d = down_d ? run_q.last_index : run_q.base_index;
              first_d = 1'b1;
            end
          end
        end
        if (mask_we_i && at_boundary_q) begin
          run_d.mask = mask_i & MEMS_USED;
        end
      end

      PH_DRAIN: begin
        if (credits_home_o) begin
          done_d  = 1'b1;
          phase_d = PH_IDLE;
        end
      end

      default: phase_d = PH_IDLE;
    endcase

    // Abort and empty batch
    if (abort_accept || (((phase_q == PH_FETCH) || (phase_q == PH_RUN)) && mask_empty)) begin
      phase_d = PH_DRAIN;
    end
  end

  // Boundary stop, reported once every credit is home
  assign at_boundary_d = hold_i && (phase_q == PH_RUN) && first_q && !mask_empty && !abort_i &&
      (at_boundary_q || credits_home_o);

  // Credit counters
  always_comb begin
    for (int unsigned mem = 0; mem < MAX_MEMS; mem++) begin
      credit_d[mem] = credit_q[mem];
      if (mem < NUM_MEMS) begin
        if (resync_i) begin
          credit_d[mem] = CREDITS_FULL;
        end else begin
          credit_d[mem] = credit_q[mem] + CREDIT_W'(credit_i[mem]) -
              CREDIT_W'((march_issue || inj_issue) && issue_mask[mem]);
        end
      end
    end
  end

  // Compared reads waiting for their compare
  always_comb begin
    reads_d = reads_q;
    if (resync_i || start_accept) begin
      reads_d = '0;
    end else begin
      if (march_issue && run_q.log && compared_read) begin
        reads_d = reads_d + 1'b1;
      end
      // Compares of runs without logging retire too but were never counted
      if (read_retire_i && (reads_q != '0)) begin
        reads_d = reads_d - 1'b1;
      end
    end
  end

  // Test op
  always_comb begin
    op_d = op_q;
    op_d.valid = 1'b0;
    if (march_issue) begin
      op_d.valid = 1'b1;
      op_d.kind = (uop.kind == UOP_WRITE) ? OP_WRITE : (run_q.misr ? OP_READ_RAW : OP_READ);
      op_d.index = index_q;
      op_d.addr_mode = run_q.addr_mode;
      op_d.background = run_q.background;
      op_d.polarity = uop.polarity;
      op_d.element = elem_q;
      op_d.step = slot_q;
      op_d.retention = run_q.alg == ALG_RETENTION;
      op_d.mask = run_q.mask;
    end else if (inj_issue) begin
      op_d = inj_op_i;
      op_d.valid = 1'b1;
      op_d.mask = inj_mask;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= PH_IDLE;
      run_q <= '0;
      elem_q <= '0;
      fetch_addr_q <= '0;
      word_q <= '0;
      next_word_q <= '0;
      index_q <= '0;
      slot_q <= '0;
      down_q <= 1'b0;
      first_q <= 1'b0;
      credit_q <= {MAX_MEMS{CREDITS_FULL}};
      reads_q <= '0;
      at_boundary_q <= 1'b0;
      done_q <= 1'b0;
      op_q <= '0;
    end else begin
      phase_q <= phase_d;
      run_q <= run_d;
      elem_q <= elem_d;
      fetch_addr_q <= fetch_addr_d;
      word_q <= word_d;
      next_word_q <= next_word_d;
      index_q <= index_d;
      slot_q <= slot_d;
      down_q <= down_d;
      first_q <= first_d;
      credit_q <= credit_d;
      reads_q <= reads_d;
      at_boundary_q <= at_boundary_d;
      done_q <= done_d;
      op_q <= op_d;
    end
  end

  assign op_o = op_q;
  assign busy_o = (phase_q != PH_IDLE);
  assign done_o = done_q;
  assign at_boundary_o = at_boundary_q;
  assign element_o = elem_q;

`ifndef SYNTHESIS
  // Element order tracker, built from the program and the run alone
  logic                    track_march_q;
  logic                    track_first_q;
  logic                    track_ended_q;
  logic                    track_aborted_q;
  logic   [    ELEM_W-1:0] track_elem_q;
  logic   [MAX_ADDR_W-1:0] track_index_q;
  logic   [    STEP_W-1:0] track_step_q;
  ucode_t                  track_word;
  uop_t                    track_uop;
  logic                    track_down;
  logic   [MAX_ADDR_W-1:0] track_exp_index;
  logic   [    STEP_W-1:0] track_exp_step;
  logic                    track_elem_end;
  logic                    track_march_op;

  always_comb begin
    track_word = read_word(run_q.alg, track_elem_q, ram_q[0], ram_q[1]);
    track_down = runs_down(track_word.order, run_q.either_down);
    if (track_first_q) begin
      track_exp_index = track_down ? run_q.last_index : run_q.base_index;
      track_exp_step  = '0;
    end else if (track_step_q != track_word.count_m1) begin
      track_exp_index = track_index_q;
      track_exp_step  = track_step_q + 1'b1;
    end else begin
      track_exp_index = track_down ? track_index_q - 1'b1 : track_index_q + 1'b1;
      track_exp_step  = '0;
    end
    track_uop = track_word.ops[track_exp_step];
    track_elem_end = (track_exp_step == track_word.count_m1) &&
        (track_exp_index == (track_down ? run_q.base_index : run_q.last_index));
    track_march_op = op_o.valid && track_march_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      track_march_q <= 1'b0;
      track_first_q <= 1'b1;
      track_ended_q <= 1'b0;
      track_aborted_q <= 1'b0;
      track_elem_q <= '0;
      track_index_q <= '0;
      track_step_q <= '0;
    end else begin
      track_march_q <= march_issue;
      if (start_accept) begin
        track_first_q <= 1'b1;
        track_ended_q <= 1'b0;
        track_aborted_q <= abort_i;
        track_elem_q <= '0;
      end else begin
        if (abort_accept) begin
          track_aborted_q <= 1'b1;
        end
        if (track_march_op) begin
          track_index_q <= track_exp_index;
          track_step_q  <= track_exp_step;
          track_first_q <= track_elem_end;
          if (track_elem_end) begin
            track_elem_q  <= track_elem_q + 1'b1;
            track_ended_q <= track_word.last || (track_elem_q == final_element(run_q.alg));
          end
        end
      end
    end
  end

  // Element order: every index once, slots in order, in the element's own direction
  `OL_ASSERT(a_order_elem, track_march_op |-> !track_ended_q && op_o.element == track_elem_q,
             clk_i, rst_ni)
  `OL_ASSERT(a_order_index, track_march_op |-> op_o.index == track_exp_index, clk_i, rst_ni)
  `OL_ASSERT(a_order_step, track_march_op |-> op_o.step == track_exp_step, clk_i, rst_ni)
  `OL_ASSERT(
      a_order_op,
      track_march_op |-> op_o.polarity == track_uop.polarity && (op_o.kind == OP_WRITE) == (track_uop.kind == UOP_WRITE),
      clk_i, rst_ni)
  `OL_ASSERT(a_order_complete,
             done_o && !track_aborted_q |-> track_first_q && (track_ended_q || run_q.mask == '0),
             clk_i, rst_ni)

  // Abort
  `OL_ASSERT(a_abort_stops, abort_i |=> !op_o.valid, clk_i, rst_ni)
  `OL_ASSERT(a_abort_quiet, track_aborted_q && busy_o |-> !op_o.valid, clk_i, rst_ni)
`endif

  // Credits
  for (genvar mem = 0; mem < MAX_MEMS; mem++) begin : g_credit_check
    if (mem < NUM_MEMS) begin : g_used
      `OL_ASSERT(a_credit_max, credit_q[mem] <= CREDITS_FULL, clk_i, rst_ni)
      `OL_ASSERT(a_credit_overflow,
                 !resync_i && credit_i[mem] |-> !credit_full[mem] ||
                 ((march_issue || inj_issue) && issue_mask[mem]),
                 clk_i, rst_ni)
      `OL_ASSERT(a_credit_needed,
                 (march_issue || inj_issue) && issue_mask[mem] |-> credit_avail[mem], clk_i, rst_ni)
    end
  end

  // Issue
  `OL_ASSERT(a_op_mask, op_o.valid |-> op_o.mask != '0, clk_i, rst_ni)
  `OL_ASSERT(a_op_mems, (op_o.mask & ~MEMS_USED) == '0, clk_i, rst_ni)
  `OL_ASSERT(a_issue_single, !(march_issue && inj_issue), clk_i, rst_ni)
  `OL_ASSERT(a_issue_boundary, march_issue |-> !(first_q && (hold_i || pause_i)), clk_i, rst_ni)
  `OL_ASSERT_KNOWN(a_op_known, op_o.valid, clk_i, rst_ni)

  // Fail FIFO reservation
  `OL_ASSERT(a_fifo_reserve, march_issue && run_q.log && compared_read |-> fifo_free_i > reads_q,
             clk_i, rst_ni)
  `OL_ASSERT(a_fifo_free_range, fifo_free_i <= FIFO_CNT_W'(FIFO_DEPTH), clk_i, rst_ni)
  `OL_ASSERT(a_reads_range, reads_q <= FIFO_CNT_W'(FIFO_DEPTH), clk_i, rst_ni)
  `OL_ASSERT(a_retire_counted, read_retire_i && run_q.log && busy_o |-> reads_q != '0, clk_i,
             rst_ni)

  // Run control handshakes
  `OL_ASSERT(a_start_idle, start_i |-> !busy_o, clk_i, rst_ni)
  `OL_ASSERT(a_start_range, start_i |-> run_i.base_index <= run_i.last_index, clk_i, rst_ni)
  `OL_ASSERT(a_mask_we_boundary, mask_we_i |-> at_boundary_o, clk_i, rst_ni)
  `OL_ASSERT(a_mask_we_shrinks, mask_we_i |-> (mask_i & ~run_q.mask & MEMS_USED) == '0, clk_i,
             rst_ni)
  `OL_ASSERT(a_boundary_hold, at_boundary_o |-> busy_o && $past(hold_i), clk_i, rst_ni)
  `OL_ASSERT(a_done_pulse, done_o |=> !done_o, clk_i, rst_ni)
  `OL_ASSERT(a_done_home, done_o |-> !busy_o && $past(credits_home_o), clk_i, rst_ni)
  `OL_ASSERT(a_inj_ack, inj_ready_o |-> inj_valid_i, clk_i, rst_ni)
  `OL_ASSERT(a_inj_mask, inj_valid_i |-> inj_mask != '0, clk_i, rst_ni)
  `OL_ASSERT_KNOWN(a_done_known, done_o, clk_i, rst_ni)

  `OL_COVER(c_credit_stall, (phase_q == PH_RUN) && !march_credit_ok && !stop_boundary, clk_i,
            rst_ni)
  `OL_COVER(c_fifo_stall, (phase_q == PH_RUN) && !fifo_ok && march_credit_ok, clk_i, rst_ni)
  `OL_COVER(c_boundary, at_boundary_o, clk_i, rst_ni)
  `OL_COVER(c_inject_held, inj_issue && (phase_q == PH_RUN), clk_i, rst_ni)

endmodule
