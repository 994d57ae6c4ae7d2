// Formal checker of the March engine, with a proof harness for two memories

// Program word of an element
function automatic ol_pkg::ucode_t ol_march_word(
    input ol_pkg::alg_sel_e alg, input logic [ol_pkg::ELEM_W-1:0] elem,
    input ol_pkg::ucode_t [ol_pkg::NUM_ELEMS-1:0] bank0,
    input ol_pkg::ucode_t [ol_pkg::NUM_ELEMS-1:0] bank1);
  ol_pkg::ucode_t word;
  word = '0;
  unique case (alg)
    ol_pkg::ALG_ROM: begin
      if (elem < ol_pkg::ELEM_W'(ol_pkg::MARCH_CM_ELEMS)) begin
        word = ol_pkg::MARCH_CM[elem];
      end
    end
    ol_pkg::ALG_RAM0: word = bank0[elem];
    ol_pkg::ALG_RAM1: word = bank1[elem];
    default: begin
      if (elem < ol_pkg::ELEM_W'(ol_pkg::RETENTION_ELEMS)) begin
        word = ol_pkg::RETENTION_PASS[elem];
      end
    end
  endcase
  return word;
endfunction

function automatic logic ol_march_down(input ol_pkg::ucode_t word, input logic either_down);
  return (word.order == ol_pkg::ORD_DOWN) || (word.order == ol_pkg::ORD_EITHER && either_down);
endfunction

// Position of the next op
typedef struct packed {
  logic [ol_pkg::MAX_ADDR_W-1:0] index;
  logic [ol_pkg::STEP_W-1:0] step;
  logic elem_end;
} ol_march_position_t;

function automatic ol_march_position_t ol_march_next(
    input logic first, input logic [ol_pkg::MAX_ADDR_W-1:0] index,
    input logic [ol_pkg::STEP_W-1:0] step, input ol_pkg::ucode_t word,
    input ol_pkg::march_run_t run);
  ol_march_position_t position;
  logic down;
  down = ol_march_down(word, run.either_down);
  if (first) begin
    position.index = down ? run.last_index : run.base_index;
    position.step  = '0;
  end else if (step != word.count_m1) begin
    position.index = index;
    position.step  = step + 1'b1;
  end else begin
    position.index = down ? index - 1'b1 : index + 1'b1;
    position.step  = '0;
  end
  position.elem_end = (position.step == word.count_m1) &&
      (position.index == (down ? run.base_index : run.last_index));
  return position;
endfunction

module ol_march_check
  import ol_pkg::*;
#(
    parameter int unsigned NUM_MEMS = 2,
    // Runs are limited to indices below this to keep the proof small
    parameter int unsigned INDEX_LIMIT = 4
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                      start_i,
    input march_run_t                run_i,
    input logic                      abort_i,
    input logic                      resync_i,
    input logic                      mask_we_i,
    input logic       [MAX_MEMS-1:0] mask_i,

    input logic [  MAX_MEMS-1:0] credit_i,
    input logic [FIFO_CNT_W-1:0] fifo_free_i,

    input logic     inj_valid_i,
    input test_op_t inj_op_i,
    input logic     inj_ready_o,

    input logic                ucode_we_i,
    input logic                ucode_bank_i,
    input logic   [ELEM_W-1:0] ucode_addr_i,
    input ucode_t              ucode_wdata_i,

    input test_op_t                op_o,
    input logic                    busy_o,
    input logic                    done_o,
    input logic                    at_boundary_o,
    input logic                    credits_home_o,
    input logic     [MAX_MEMS-1:0] inflight_o,

    // Credit counters of the engine
    input logic [NUM_MEMS-1:0][CREDIT_W-1:0] credit_count_i
);

  localparam logic [MAX_MEMS-1:0] MEMS_USED = {MAX_MEMS{1'b1}} >> (MAX_MEMS - NUM_MEMS);
  localparam int unsigned OUT_W = CREDIT_W + 1;
  localparam logic [OUT_W-1:0] DEPTH = OUT_W'(QUEUE_DEPTH);

  // Microcode RAM as written
  ucode_t [1:0][NUM_ELEMS-1:0] ram_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ram_q <= '0;
    end else if (ucode_we_i) begin
      ram_q[ucode_bank_i][ucode_addr_i] <= ucode_wdata_i;
    end
  end

  // Reference sequence of the run
  logic                  start_accept;
  march_run_t            run_q;
  logic [  MAX_MEMS-1:0] mask_q;
  logic [    ELEM_W-1:0] elem_q;
  logic [MAX_ADDR_W-1:0] index_q;
  logic [    STEP_W-1:0] step_q;
  logic                  first_q;
  logic                  ended_q;
  logic                  aborted_q;
  logic                  injected_q;
  test_op_t              inj_op_q;
  logic                  done_seen_q;

  ucode_t                word;
  ol_march_position_t    next;
  uop_t                  uop;
  op_kind_e              next_kind;
  logic                  elem_final;
  logic                  march_op;

  // The position after the expected op, which the engine holds while that op is on the bus
  logic [ELEM_W-1:0]  after_elem;
  ucode_t             after_word;
  ol_march_position_t after;

  assign start_accept = start_i && !busy_o;

  always_comb begin
    word = ol_march_word(run_q.alg, elem_q, ram_q[0], ram_q[1]);
    next = ol_march_next(first_q, index_q, step_q, word, run_q);
    uop = word.ops[next.step];
    elem_final = word.last || (elem_q == ELEM_W'(NUM_ELEMS - 1));
    if (uop.kind == UOP_WRITE) begin
      next_kind = OP_WRITE;
    end else begin
      next_kind = run_q.misr ? OP_READ_RAW : OP_READ;
    end
    after_elem = elem_q + ELEM_W'(next.elem_end);
    after_word = ol_march_word(run_q.alg, after_elem, ram_q[0], ram_q[1]);
    after = ol_march_next(next.elem_end, next.index, next.step, after_word, run_q);
  end

  assign march_op = op_o.valid && !injected_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q       <= '0;
      mask_q      <= '0;
      elem_q      <= '0;
      index_q     <= '0;
      step_q      <= '0;
      first_q     <= 1'b0;
      ended_q     <= 1'b1;
      aborted_q   <= 1'b0;
      injected_q  <= 1'b0;
      inj_op_q    <= '0;
      done_seen_q <= 1'b1;
    end else begin
      injected_q <= inj_ready_o;
      inj_op_q   <= inj_op_i;
      if (done_o) begin
        done_seen_q <= 1'b1;
      end
      if (start_accept) begin
        run_q       <= run_i;
        mask_q      <= run_i.mask & MEMS_USED;
        elem_q      <= '0;
        first_q     <= 1'b1;
        ended_q     <= 1'b0;
        aborted_q   <= abort_i;
        done_seen_q <= 1'b0;
      end else begin
        if (abort_i && busy_o) begin
          aborted_q <= 1'b1;
        end
        if (mask_we_i) begin
          mask_q <= mask_i & MEMS_USED;
        end
        if (march_op) begin
          index_q <= next.index;
          step_q  <= next.step;
          first_q <= next.elem_end;
          if (next.elem_end) begin
            elem_q  <= elem_q + 1'b1;
            ended_q <= elem_final;
          end
        end
      end
    end
  end

  // Ops in flight per memory, counted from the bus and the returned credits
  logic [NUM_MEMS-1:0][OUT_W-1:0] outstanding_q;
  logic [NUM_MEMS-1:0][OUT_W-1:0] held;
  logic [NUM_MEMS-1:0]            held_zero;

  always_comb begin
    for (int unsigned mem = 0; mem < NUM_MEMS; mem++) begin
      held[mem] = outstanding_q[mem] + OUT_W'(op_o.valid && op_o.mask[mem]);
      held_zero[mem] = (held[mem] == '0);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
    end else begin
      for (int unsigned mem = 0; mem < NUM_MEMS; mem++) begin
        if (resync_i) begin
          outstanding_q[mem] <= '0;
        end else begin
          outstanding_q[mem] <= held[mem] - OUT_W'(credit_i[mem]);
        end
      end
    end
  end

  // Environment
  logic active_bank_write;

  assign active_bank_write = ucode_we_i && busy_o &&
      ((run_q.alg == ALG_RAM0 && !ucode_bank_i) || (run_q.alg == ALG_RAM1 && ucode_bank_i));

  m_start_idle: assume property (@(posedge clk_i) disable iff (!rst_ni) !start_i || !busy_o);
  m_start_range: assume property (@(posedge clk_i) disable iff (!rst_ni)
      !start_i || (run_i.base_index <= run_i.last_index &&
                   int'(run_i.last_index) < INDEX_LIMIT));
  m_resync_quiet: assume property (@(posedge clk_i) disable iff (!rst_ni)
      !resync_i || ((!busy_o || aborted_q) && !start_i));
  m_mask_boundary: assume property (@(posedge clk_i) disable iff (!rst_ni)
      !mask_we_i || (at_boundary_o && (mask_i & ~mask_q & MEMS_USED) == '0));
  m_credit_return: assume property (@(posedge clk_i) disable iff (!rst_ni)
      resync_i || (credit_i[NUM_MEMS-1:0] & held_zero) == '0);
  m_fifo_free: assume property (@(posedge clk_i) disable iff (!rst_ni)
      fifo_free_i <= FIFO_CNT_W'(FIFO_DEPTH));
  m_inj_mask: assume property (@(posedge clk_i) disable iff (!rst_ni)
      !inj_valid_i || (inj_op_i.mask & MEMS_USED) != '0);
  m_ucode_write: assume property (@(posedge clk_i) disable iff (!rst_ni) !active_bank_write);

  // Credits
  for (genvar mem = 0; mem < NUM_MEMS; mem++) begin : g_credit
    a_credit_bound: assert property (@(posedge clk_i) disable iff (!rst_ni)
        held[mem] <= DEPTH);
    a_credit_count: assert property (@(posedge clk_i) disable iff (!rst_ni)
        OUT_W'(credit_count_i[mem]) + held[mem] == DEPTH);
  end

  a_inflight: assert property (@(posedge clk_i) disable iff (!rst_ni)
      inflight_o == {{(MAX_MEMS - NUM_MEMS){1'b0}}, ~held_zero});
  a_credits_home: assert property (@(posedge clk_i) disable iff (!rst_ni)
      credits_home_o == (&held_zero));

  // Order
  a_order_run: assert property (@(posedge clk_i) disable iff (!rst_ni)
      !march_op || (busy_o && !ended_q && !aborted_q));
  a_order_elem: assert property (@(posedge clk_i) disable iff (!rst_ni)
      !march_op || op_o.element == elem_q);
  a_order_index: assert property (@(posedge clk_i) disable iff (!rst_ni)
      !march_op || op_o.index == next.index);
  a_order_step: assert property (@(posedge clk_i) disable iff (!rst_ni)
      !march_op || op_o.step == next.step);
  a_order_op: assert property (@(posedge clk_i) disable iff (!rst_ni)
      !march_op || (op_o.kind == next_kind && op_o.polarity == uop.polarity &&
                    op_o.addr_mode == run_q.addr_mode && op_o.background == run_q.background));
  a_order_mask: assert property (@(posedge clk_i) disable iff (!rst_ni)
      !march_op || op_o.mask == mask_q);
  a_inject: assert property (@(posedge clk_i) disable iff (!rst_ni)
      !injected_q || (op_o.valid && op_o.mask == (inj_op_q.mask & MEMS_USED) &&
                      {op_o.kind, op_o.index, op_o.addr_mode, op_o.background, op_o.polarity,
                       op_o.element, op_o.step} ==
                      {inj_op_q.kind, inj_op_q.index, inj_op_q.addr_mode,
                       inj_op_q.background, inj_op_q.polarity, inj_op_q.element,
                       inj_op_q.step}));

  // Abort
  a_abort_quiet: assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(aborted_q && busy_o && op_o.valid));

  // End of run
  a_done: assert property (@(posedge clk_i) disable iff (!rst_ni)
      !done_o || (!busy_o && &held_zero && (aborted_q || mask_q == '0 || (ended_q && first_q))));
  a_done_once: assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(done_o && done_seen_q));

  c_second_element: cover property (@(posedge clk_i) disable iff (!rst_ni)
      march_op && op_o.element == 4'd1 && run_q.alg == ALG_RAM0);
  c_credit_empty: cover property (@(posedge clk_i) disable iff (!rst_ni) held[0] == DEPTH);
  c_down: cover property (@(posedge clk_i) disable iff (!rst_ni)
      march_op && ol_march_down(word, run_q.either_down) && op_o.index == run_q.base_index &&
      run_q.last_index != run_q.base_index);
  c_done_normal: cover property (@(posedge clk_i) disable iff (!rst_ni)
      done_o && !aborted_q && mask_q != '0);
  c_four_slots: cover property (@(posedge clk_i) disable iff (!rst_ni)
      march_op && next.step == 2'd3 && (mask_q & (mask_q - 1'b1)) != '0);
  c_mask_shrunk: cover property (@(posedge clk_i) disable iff (!rst_ni)
      march_op && (run_q.mask & MEMS_USED & ~mask_q) != '0);
  c_injected_idle: cover property (@(posedge clk_i) disable iff (!rst_ni)
      injected_q && !busy_o && !held_zero[NUM_MEMS-1]);
  c_abort_run: cover property (@(posedge clk_i) disable iff (!rst_ni)
      done_o && aborted_q && elem_q != '0);

endmodule

module ol_march_formal
  import ol_pkg::*;
(
    input logic                      clk_i,
    input logic                      rst_ni,
    input logic                      start_i,
    input march_run_t                run_free_i,
    input logic                      abort_i,
    input logic                      hold_i,
    input logic                      pause_i,
    input logic                      resync_i,
    input logic                      mask_we_i,
    input logic       [MAX_MEMS-1:0] mask_i,
    input logic       [MAX_MEMS-1:0] credit_i,
    input logic     [FIFO_CNT_W-1:0] fifo_free_i,
    input logic                      read_retire_i,
    input logic                      inj_valid_i,
    input test_op_t                  inj_op_i,
    input logic                      ucode_we_i,
    input logic                      ucode_bank_i,
    input logic                [1:0] ucode_word_i,
    input ucode_t                    ucode_wdata_i
);

  localparam int unsigned NUM_MEMS = 2;

  // Indices below 4 and microcode words 0 to 3 of each bank keep the state small. The other
  // words stay at their reset value of zero, so RAM programs still run up to element 15.
  march_run_t          run_i;
  logic   [ELEM_W-1:0] ucode_addr_i;

  always_comb begin
    run_i = run_free_i;
    run_i.base_index = MAX_ADDR_W'(run_free_i.base_index[1:0]);
    run_i.last_index = MAX_ADDR_W'(run_free_i.last_index[1:0]);
  end

  assign ucode_addr_i = ELEM_W'(ucode_word_i);

  logic                   inj_ready_o;
  ucode_t                 ucode_rdata_o;
  test_op_t               op_o;
  logic                   busy_o;
  logic                   done_o;
  logic                   at_boundary_o;
  logic                   credits_home_o;
  logic    [MAX_MEMS-1:0] inflight_o;
  logic    [  ELEM_W-1:0] element_o;

  // Reset in the first cycle
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  m_reset_first: assume property (@(posedge clk_i) !init_q || !rst_ni);

  ol_march #(
      .NUM_MEMS(NUM_MEMS)
  ) u_march (
      .*
  );

  ol_march_check #(
      .NUM_MEMS(NUM_MEMS)
  ) u_check (
      .credit_count_i(u_march.credit_q[NUM_MEMS-1:0]),
      .*
  );

  // Induction invariants that tie the reference sequence to the engine's position. Phase
  // codes are those of ol_march: 0 idle, 1 fetch, 2 run, 3 drain.
  logic [1:0] phase;
  logic       running;
  logic       in_element;
  ucode_t     engine_word;
  ucode_t     engine_next_word;

  assign phase = u_march.phase_q;
  assign running = u_check.busy_o && !u_check.ended_q && !u_check.aborted_q;
  assign in_element = running && !u_check.first_q;
  assign engine_word = ol_march_word(u_check.run_q.alg, u_march.elem_q, u_check.ram_q[0],
                                     u_check.ram_q[1]);
  assign engine_next_word = ol_march_word(u_check.run_q.alg, u_march.elem_q + 1'b1,
                                          u_check.ram_q[0], u_check.ram_q[1]);

  l_ram: assert property (@(posedge clk_i) disable iff (!rst_ni) u_march.ram_q == u_check.ram_q);
  l_run: assert property (@(posedge clk_i) disable iff (!rst_ni)
      phase == 2'd0 ||
      (u_march.run_q.last_index == u_check.run_q.last_index &&
       u_march.run_q.base_index == u_check.run_q.base_index &&
       u_march.run_q.alg == u_check.run_q.alg &&
       u_march.run_q.either_down == u_check.run_q.either_down &&
       u_march.run_q.addr_mode == u_check.run_q.addr_mode &&
       u_march.run_q.background == u_check.run_q.background &&
       u_march.run_q.misr == u_check.run_q.misr &&
       u_march.run_q.mask == u_check.mask_q &&
       u_check.run_q.base_index <= u_check.run_q.last_index &&
       u_check.run_q.last_index < 13'd4));
  l_rom_range: assert property (@(posedge clk_i) disable iff (!rst_ni)
      !running ||
      (u_check.run_q.alg != ALG_ROM || u_check.elem_q < ELEM_W'(MARCH_CM_ELEMS)) &&
      (u_check.run_q.alg != ALG_RETENTION || u_check.elem_q < ELEM_W'(RETENTION_ELEMS)));
  l_phase: assert property (@(posedge clk_i) disable iff (!rst_ni)
      (phase != 2'd1 && phase != 2'd2) || (!u_check.ended_q && !u_check.aborted_q));
  l_idle: assert property (@(posedge clk_i) disable iff (!rst_ni)
      phase != 2'd0 || !u_check.march_op);
  l_fetch: assert property (@(posedge clk_i) disable iff (!rst_ni)
      phase != 2'd1 || (u_march.elem_q == '0 && u_march.fetch_addr_q == '0 &&
                        u_check.elem_q == '0 && u_check.first_q && !u_check.march_op));
  l_boundary: assert property (@(posedge clk_i) disable iff (!rst_ni)
      !u_march.at_boundary_q || (phase == 2'd2 && u_march.first_q));
  l_words: assert property (@(posedge clk_i) disable iff (!rst_ni)
      phase != 2'd2 || (u_march.word_q == engine_word &&
                        u_march.next_word_q == engine_next_word &&
                        u_march.fetch_addr_q == u_march.elem_q + 1'b1 &&
                        u_march.down_q == ol_march_down(engine_word, u_check.run_q.either_down)));
  l_sequence: assert property (@(posedge clk_i) disable iff (!rst_ni)
      !in_element ||
      (u_check.step_q <= u_check.word.count_m1 &&
       u_check.index_q >= u_check.run_q.base_index &&
       u_check.index_q <= u_check.run_q.last_index &&
       !(u_check.step_q == u_check.word.count_m1 &&
         u_check.index_q == (ol_march_down(u_check.word, u_check.run_q.either_down) ?
                             u_check.run_q.base_index : u_check.run_q.last_index))));
  l_position: assert property (@(posedge clk_i) disable iff (!rst_ni)
      phase != 2'd2 || u_check.march_op ||
      (u_march.elem_q == u_check.elem_q && u_march.first_q == u_check.first_q &&
       u_march.index_q == u_check.next.index && u_march.slot_q == u_check.next.step));
  l_position_ahead: assert property (@(posedge clk_i) disable iff (!rst_ni)
      phase != 2'd2 || !u_check.march_op ||
      (!(u_check.next.elem_end && u_check.elem_final) &&
       u_march.elem_q == u_check.after_elem && u_march.first_q == u_check.next.elem_end &&
       u_march.index_q == u_check.after.index && u_march.slot_q == u_check.after.step));
  l_done: assert property (@(posedge clk_i) disable iff (!rst_ni)
      (phase == 2'd0 || !u_check.done_seen_q) &&
      (!u_march.done_q || (phase == 2'd0 && !u_check.done_seen_q)));
  l_drain_end: assert property (@(posedge clk_i) disable iff (!rst_ni)
      phase != 2'd3 || u_check.aborted_q || u_check.mask_q == '0 ||
      (u_check.ended_q && u_check.first_q) ||
      (u_check.march_op && u_check.next.elem_end && u_check.elem_final));
  l_drain: assert property (@(posedge clk_i) disable iff (!rst_ni)
      phase != 2'd3 || !u_check.march_op || u_check.aborted_q ||
      (u_check.next.elem_end && u_check.elem_final));

endmodule
