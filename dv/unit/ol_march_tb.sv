// Unit testbench of the March engine

module ol_march_tb;
  import ol_pkg::*;

  localparam int unsigned NUM_MEMS = 4;
  localparam logic [MAX_MEMS-1:0] MEMS_USED = MAX_MEMS'((1 << NUM_MEMS) - 1);
  localparam int unsigned CLK_HALF = 5;
  localparam int unsigned WATCHDOG_CYCLES = 100_000;
  localparam int unsigned DONE_LATENCY = 3;
  localparam int unsigned FIFO_STALL = 30;
  localparam int unsigned ROM_FINAL = 5;
  localparam int unsigned RETENTION_FINAL = 3;
  localparam int unsigned RAM_FINAL = 15;
  localparam int unsigned RUN_W = $bits(march_run_t);
  localparam int unsigned OP_W = $bits(test_op_t);

  typedef ucode_t [NUM_ELEMS-1:0] program_t;
  typedef logic [NUM_ELEMS-1:0][MAX_MEMS-1:0] mask_plan_t;

  // Reference programs, written from their notation, and the expected op stream
  class march_ref;
    test_op_t ops[$];
    int unsigned boundaries[$];

    static function uop_t uop(input logic read, input logic polarity);
      uop_t slot;
      slot.kind = read ? UOP_READ : UOP_WRITE;
      slot.polarity = polarity;
      return slot;
    endfunction

    static function ucode_t elem(input order_e order, input logic last, input int unsigned count,
                                 input uop_t slot0, input uop_t slot1, input uop_t slot2,
                                 input uop_t slot3);
      ucode_t word;
      word = '0;
      word.order = order;
      word.last = last;
      word.count_m1 = STEP_W'(count - 1);
      word.ops[0] = slot0;
      word.ops[1] = slot1;
      word.ops[2] = slot2;
      word.ops[3] = slot3;
      return word;
    endfunction

    static function ucode_t random_word(input logic last);
      ucode_t word;
      word = ucode_t'(UCODE_W'($urandom));
      word.last = last;
      return word;
    endfunction

    // {⇕(w0); ⇑(r0,w1); ⇑(r1,w0); ⇓(r0,w1); ⇓(r1,w0); ⇕(r0)}
    static function program_t march_cm();
      program_t prog;
      uop_t w0, w1, r0, r1;
      w0 = uop(1'b0, 1'b0);
      w1 = uop(1'b0, 1'b1);
      r0 = uop(1'b1, 1'b0);
      r1 = uop(1'b1, 1'b1);
      prog = '0;
      prog[0] = elem(ORD_EITHER, 1'b0, 1, w0, w0, w0, w0);
      prog[1] = elem(ORD_UP, 1'b0, 2, r0, w1, w0, w0);
      prog[2] = elem(ORD_UP, 1'b0, 2, r1, w0, w0, w0);
      prog[3] = elem(ORD_DOWN, 1'b0, 2, r0, w1, w0, w0);
      prog[4] = elem(ORD_DOWN, 1'b0, 2, r1, w0, w0, w0);
      prog[5] = elem(ORD_EITHER, 1'b1, 1, r0, w0, w0, w0);
      return prog;
    endfunction

    // {⇕(w0); ⇕(r0); ⇕(w1); ⇕(r1)}
    static function program_t retention_pass();
      program_t prog;
      uop_t w0, w1, r0, r1;
      w0 = uop(1'b0, 1'b0);
      w1 = uop(1'b0, 1'b1);
      r0 = uop(1'b1, 1'b0);
      r1 = uop(1'b1, 1'b1);
      prog = '0;
      prog[0] = elem(ORD_EITHER, 1'b0, 1, w0, w0, w0, w0);
      prog[1] = elem(ORD_EITHER, 1'b0, 1, r0, w0, w0, w0);
      prog[2] = elem(ORD_EITHER, 1'b0, 1, w1, w0, w0, w0);
      prog[3] = elem(ORD_EITHER, 1'b1, 1, r1, w0, w0, w0);
      return prog;
    endfunction

    // {⇕(w0); ⇑(r0,w1,r1); ⇓(r1,w0,r0,w1); ⇕(r1)}, the words after it random
    static function program_t long_elements();
      program_t prog;
      uop_t w0, w1, r0, r1;
      w0 = uop(1'b0, 1'b0);
      w1 = uop(1'b0, 1'b1);
      r0 = uop(1'b1, 1'b0);
      r1 = uop(1'b1, 1'b1);
      for (int unsigned e = 0; e < NUM_ELEMS; e++) prog[e] = random_word(1'($urandom_range(0, 1)));
      prog[0] = elem(ORD_EITHER, 1'b0, 1, w0, r1, r1, r1);
      prog[1] = elem(ORD_UP, 1'b0, 3, r0, w1, r1, w0);
      prog[2] = elem(ORD_DOWN, 1'b0, 4, r1, w0, r0, w1);
      prog[3] = elem(ORD_EITHER, 1'b1, 1, r1, w0, w0, w0);
      return prog;
    endfunction

    // Random words with the last bit only on element last_elem (none past 15)
    static function program_t random_program(input int unsigned last_elem);
      program_t prog;
      for (int unsigned e = 0; e < NUM_ELEMS; e++) prog[e] = random_word(e == last_elem);
      return prog;
    endfunction

    static function march_run_t make_run(
        input alg_sel_e alg, input logic [MAX_MEMS-1:0] run_mask, input int unsigned base,
        input int unsigned count, input bg_e background, input logic either_down,
        input addr_mode_e addr_mode, input logic misr, input logic log);
      march_run_t params;
      params.mask = run_mask;
      params.base_index = MAX_ADDR_W'(base);
      params.last_index = MAX_ADDR_W'(base + count - 1);
      params.alg = alg;
      params.background = background;
      params.either_down = either_down;
      params.addr_mode = addr_mode;
      params.misr = misr;
      params.log = log;
      return params;
    endfunction

    static function march_run_t random_run(input alg_sel_e alg, input int unsigned count,
                                           input logic log);
      return make_run(
          alg,
          random_mask(),
          $urandom_range(
              0, 100
          ),
          count,
          bg_e'($urandom_range(
              0, 3
          )),
          1'($urandom_range(
              0, 1
          )),
          addr_mode_e'($urandom_range(
              0, 1
          )),
          1'b0,
          log
      );
    endfunction

    static function logic [MAX_MEMS-1:0] random_mask();
      return MAX_MEMS'($urandom_range(1, (1 << NUM_MEMS) - 1));
    endfunction

    static function mask_plan_t flat_plan(input logic [MAX_MEMS-1:0] run_mask);
      mask_plan_t plan;
      for (int unsigned e = 0; e < NUM_ELEMS; e++) plan[e] = run_mask;
      return plan;
    endfunction

    // Every element, every index in its order, every slot
    function void build(input program_t prog, input int unsigned final_elem,
                        input march_run_t params, input mask_plan_t plan);
      int unsigned count;
      ops.delete();
      boundaries.delete();
      boundaries.push_back(0);
      count = int'(params.last_index) - int'(params.base_index) + 1;
      for (int unsigned e = 0; e < NUM_ELEMS; e++) begin
        ucode_t word;
        logic   down;
        word = prog[e];
        if (plan[e] == '0) break;
        down = (word.order == ORD_DOWN) || ((word.order == ORD_EITHER) && params.either_down);
        for (int unsigned step = 0; step < count; step++) begin
          int unsigned index;
          index = down ? int'(params.last_index) - step : int'(params.base_index) + step;
          for (int unsigned slot = 0; slot <= int'(word.count_m1); slot++) begin
            test_op_t exp;
            exp = '0;
            exp.valid = 1'b1;
            if (word.ops[slot].kind == UOP_WRITE) exp.kind = OP_WRITE;
            else exp.kind = params.misr ? OP_READ_RAW : OP_READ;
            exp.index = MAX_ADDR_W'(index);
            exp.addr_mode = params.addr_mode;
            exp.background = params.background;
            exp.polarity = word.ops[slot].polarity;
            exp.element = ELEM_W'(e);
            exp.step = STEP_W'(slot);
            exp.retention = params.alg == ALG_RETENTION;
            exp.mask = plan[e];
            ops.push_back(exp);
          end
        end
        boundaries.push_back(ops.size());
        if (word.last || (e == final_elem)) break;
      end
    endfunction

    function bit is_boundary(input int unsigned count);
      foreach (boundaries[i]) if (boundaries[i] == count) return 1'b1;
      return 1'b0;
    endfunction

    function int unsigned next_boundary(input int unsigned count);
      foreach (boundaries[i]) if (boundaries[i] >= count) return boundaries[i];
      return ops.size();
    endfunction
  endclass

  // Clock and DUT ports
  logic                        clk;
  logic                        rst_n;
  logic                        start;
  march_run_t                  run;
  logic                        abort;
  logic                        hold;
  logic                        pause;
  logic                        resync;
  logic                        mask_we;
  logic       [  MAX_MEMS-1:0] mask;
  logic       [  MAX_MEMS-1:0] credit;
  logic       [FIFO_CNT_W-1:0] fifo_free;
  logic                        read_retire;
  logic                        inj_valid;
  test_op_t                    inj_op;
  logic                        inj_ready;
  logic                        ucode_we;
  logic                        ucode_bank;
  logic       [    ELEM_W-1:0] ucode_addr;
  ucode_t                      ucode_wdata;
  ucode_t                      ucode_rdata;
  test_op_t                    op;
  logic                        busy;
  logic                        done;
  logic                        at_boundary;
  logic                        credits_home;
  logic       [  MAX_MEMS-1:0] inflight;
  logic       [    ELEM_W-1:0] element;

  initial begin
    clk = 1'b0;
    forever #(CLK_HALF) clk = ~clk;
  end

  ol_march #(
      .NUM_MEMS(NUM_MEMS)
  ) u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .start_i       (start),
      .run_i         (run),
      .abort_i       (abort),
      .hold_i        (hold),
      .pause_i       (pause),
      .resync_i      (resync),
      .mask_we_i     (mask_we),
      .mask_i        (mask),
      .credit_i      (credit),
      .fifo_free_i   (fifo_free),
      .read_retire_i (read_retire),
      .inj_valid_i   (inj_valid),
      .inj_op_i      (inj_op),
      .inj_ready_o   (inj_ready),
      .ucode_we_i    (ucode_we),
      .ucode_bank_i  (ucode_bank),
      .ucode_addr_i  (ucode_addr),
      .ucode_wdata_i (ucode_wdata),
      .ucode_rdata_o (ucode_rdata),
      .op_o          (op),
      .busy_o        (busy),
      .done_o        (done),
      .at_boundary_o (at_boundary),
      .credits_home_o(credits_home),
      .inflight_o    (inflight),
      .element_o     (element)
  );

  // Result
  string test_name;
  bit failed;

  function automatic void fail(input string reason);
    if (!failed) begin
      failed = 1'b1;
      $error("TEST FAILED: %s", reason);
    end
    $finish;
  endfunction

  march_ref stream;
  int unsigned exp_pos;

  function automatic bit is_window_kind(input op_kind_e kind);
    return kind inside {OP_WIN_OPEN, OP_WIN_SLIDE, OP_WIN_CLOSE, OP_FENCE};
  endfunction

  // Ops issued so far, counting the one on the bus in this cycle
  function automatic int unsigned issued();
    return exp_pos + ((op.valid && !is_window_kind(op.kind)) ? 1 : 0);
  endfunction

  // Collar credit model: a delay queue per memory, counted from the issue cycle, which is the
  // cycle before the op shows on op_o. A delay of 1 returns the credit while the op is on the bus.
  int unsigned cyc;
  int unsigned delay_min;
  int unsigned delay_max;
  bit credit_freeze;
  bit credit_stalls;
  int unsigned due_q[NUM_MEMS][$];
  int unsigned last_due[NUM_MEMS];
  int unsigned next_delay[NUM_MEMS];
  logic [NUM_MEMS-1:0] credit_from_bus;

  function automatic int unsigned bus_due(input int unsigned mem);
    int unsigned due;
    due = cyc + next_delay[mem] - 1;
    if (due <= last_due[mem]) due = last_due[mem] + 1;
    return due;
  endfunction

  function automatic int unsigned credits_out(input int unsigned mem);
    return due_q[mem].size() + ((op.valid && op.mask[mem]) ? 1 : 0);
  endfunction

  function automatic bit all_home();
    for (int unsigned mem = 0; mem < NUM_MEMS; mem++) if (credits_out(mem) != 0) return 1'b0;
    return 1'b1;
  endfunction

  // Comparator and fail FIFO model: compared reads retire in order 2 to 8 cycles after issue
  int unsigned fifo_entries;
  int unsigned retire_q[$];
  bit retire_fail_q[$];
  int unsigned last_retire;
  bit pop_random;
  bit pop_enable;
  bit retire_freeze;
  bit fifo_pop;
  int unsigned fail_mode;
  int unsigned fail_elem;
  int unsigned fail_lo;
  int unsigned fail_hi;
  int unsigned bus_reads;
  int unsigned retired_reads;
  int unsigned prev_free;
  int unsigned prev_reads;

  function automatic bit read_fails(input test_op_t read);
    case (fail_mode)
      1: return ($urandom_range(0, 3) == 0);
      2:
      return (int'(read.element) == fail_elem) && (int'(read.index) >= fail_lo) &&
          (int'(read.index) <= fail_hi);
      default: return 1'b0;
    endcase
  endfunction

  // Run bookkeeping
  bit run_started;
  bit run_aborted;
  bit run_log;
  int unsigned done_count;
  int unsigned march_ops;
  int unsigned first_op_cycle;
  int unsigned last_op_cycle;
  int unsigned gap;
  int unsigned longest_gap;
  test_op_t after_longest_gap;
  int unsigned late_cycles;
  int unsigned watchdog;
  bit prev_stop;
  bit prev_hold;
  bit prev_home;
  bit prev_boundary;
  bit inj_due;
  test_op_t inj_expect;
  int unsigned inj_seen;
  bit seen_bg[4];
  bit seen_mode[2];
  program_t bank_model[2];

  // End of a cycle: check what the DUT showed and advance the models
  task automatic observe();
    int unsigned reads_now;

    if (watchdog == 0) fail($sformatf("watchdog expired in test %s", test_name));
    watchdog--;

    // Credit counters
    for (int unsigned mem = 0; mem < NUM_MEMS; mem++) begin
      if (credits_out(mem) > QUEUE_DEPTH) begin
        fail($sformatf("memory %0d got an op without a credit", mem));
      end
      if (inflight[mem] != (credits_out(mem) != 0)) begin
        fail($sformatf(
             "inflight_o[%0d] is %0b with %0d credits out", mem, inflight[mem], credits_out(mem)));
      end
    end
    if ((inflight & ~MEMS_USED) != '0) fail("inflight_o set for an absent memory");
    if (credits_home != all_home()) fail("credits_home_o disagrees with the collar model");

    // Test bus
    if (op.valid) begin
      if (op.mask == '0) fail("op with an empty mask");
      if (is_window_kind(op.kind)) begin
        if (!inj_due) fail("window command on the bus that was never injected");
        if (op != inj_expect) fail("injected op changed on its way to the bus");
        inj_seen++;
      end else begin
        if (run_aborted) fail("op issued after abort");
        if (exp_pos >= stream.ops.size()) begin
          fail($sformatf(
               "unexpected op element %0d index %0d step %0d", op.element, op.index, op.step));
        end
        if (prev_stop && stream.is_boundary(march_ops)) begin
          fail($sformatf("element %0d started while held or paused", op.element));
        end
        if (op != stream.ops[exp_pos]) begin
          fail($sformatf(
               {
                 "op %0d is kind %0d index %0d element %0d step %0d polarity %0b ",
                 "background %0d mode %0d mask %h, expected %h"
               },
               exp_pos,
               op.kind,
               op.index,
               op.element,
               op.step,
               op.polarity,
               op.background,
               op.addr_mode,
               op.mask,
               stream.ops[exp_pos]
               ));
        end
        exp_pos++;
        if (march_ops == 0) first_op_cycle = cyc;
        last_op_cycle = cyc;
        if (gap > longest_gap) begin
          longest_gap = gap;
          after_longest_gap = op;
        end
        gap = 0;
        march_ops++;
        seen_bg[op.background]  = 1'b1;
        seen_mode[op.addr_mode] = 1'b1;
      end
    end else if (run_started && (march_ops != 0)) begin
      gap++;
    end
    if (inj_due && !(op.valid && is_window_kind(op.kind))) fail("acknowledged inject not issued");
    inj_due = 1'b0;

    // Inject acknowledge
    if (inj_ready) begin
      if (!inj_valid) fail("inj_ready_o without inj_valid_i");
      if (busy && !((hold || pause) && stream.is_boundary(march_ops))) begin
        fail("inject accepted in the middle of an element");
      end
      inj_due = 1'b1;
      inj_expect = inj_op;
      inj_expect.valid = 1'b1;
      inj_expect.mask = inj_op.mask & MEMS_USED;
    end

    // Boundary stop
    if (at_boundary && !prev_boundary) begin
      if (!prev_home) fail("at_boundary_o rose with credits out");
      if (!stream.is_boundary(march_ops)) fail("at_boundary_o rose in the middle of an element");
    end
    if (at_boundary && !prev_hold) fail("at_boundary_o high without hold_i");
    if (mask_we && !at_boundary) fail("testbench wrote the mask outside a boundary");

    // A compared read needs more free FIFO entries than compared reads in flight
    if (op.valid && (op.kind == OP_READ) && run_log && run_started && !(prev_free > prev_reads))
    begin
      fail($sformatf(
           "compared read issued with %0d free entries and %0d reads in flight",
           prev_free,
           prev_reads
           ));
    end
    reads_now  = bus_reads + ((op.valid && (op.kind == OP_READ)) ? 1 : 0) - retired_reads;
    prev_free  = int'(fifo_free);
    prev_reads = reads_now;

    // Run state
    if (done) begin
      if (!run_started) fail("done_o without a run");
      if (busy) fail("busy_o still high with done_o");
      if (!all_home()) fail("done_o with credits out");
      if (!run_aborted && (exp_pos != stream.ops.size())) begin
        fail($sformatf("run ended after %0d of %0d ops", exp_pos, stream.ops.size()));
      end
      run_started = 1'b0;
      done_count++;
    end else if (run_started && !busy) begin
      fail("busy_o fell before done_o");
    end else if (!run_started && busy) begin
      fail("busy_o high without a run");
    end
    if (run_started && (run_aborted || (exp_pos == stream.ops.size())) && all_home() &&
        !op.valid && !hold && !pause) begin
      late_cycles++;
      if (late_cycles > DONE_LATENCY) fail("done_o late after the last credit came home");
    end else begin
      late_cycles = 0;
    end
    if (start) begin
      if (busy) fail("testbench started a busy engine");
      run_started = 1'b1;
      run_aborted = abort;
      exp_pos = 0;
      march_ops = 0;
      gap = 0;
      longest_gap = 0;
      late_cycles = 0;
    end
    if (abort && run_started) run_aborted = 1'b1;

    // Credit returns
    for (int unsigned mem = 0; mem < NUM_MEMS; mem++) begin
      if (resync) begin
        due_q[mem].delete();
      end else begin
        if (credit[mem] && !credit_from_bus[mem]) begin
          if (due_q[mem].size() == 0) fail($sformatf("stray credit for memory %0d", mem));
          void'(due_q[mem].pop_front());
        end
        if (op.valid && op.mask[mem]) begin
          if (!credit_from_bus[mem]) due_q[mem].push_back(bus_due(mem));
          last_due[mem]   = bus_due(mem);
          next_delay[mem] = $urandom_range(delay_min, delay_max);
        end
      end
    end

    // Compares and fail FIFO
    if (resync) begin
      retired_reads += retire_q.size();
      retire_q.delete();
      retire_fail_q.delete();
    end
    if (fifo_pop) fifo_entries--;
    if (read_retire) begin
      if (retire_q.size() == 0) fail("stray retire");
      void'(retire_q.pop_front());
      if (retire_fail_q.pop_front() && run_log) begin
        if (fifo_entries == FIFO_DEPTH) fail("fail FIFO overflow");
        fifo_entries++;
      end
      retired_reads++;
    end
    if (op.valid && (op.kind == OP_READ)) begin
      int unsigned due;
      due = cyc + $urandom_range(2, 8);
      if (due <= last_retire) due = last_retire + 1;
      last_retire = due;
      retire_q.push_back(due);
      retire_fail_q.push_back(read_fails(op));
      bus_reads++;
    end

    prev_stop = hold || pause;
    prev_hold = hold;
    prev_home = credits_home;
    prev_boundary = at_boundary;
    cyc++;
  endtask

  // Start of a cycle: drive the model outputs
  task automatic drive();
    for (int unsigned mem = 0; mem < NUM_MEMS; mem++) begin
      credit_from_bus[mem] = 1'b0;
      credit[mem] = 1'b0;
      // Random stalls stand for functional traffic that takes the macro first
      if (!credit_freeze && !resync && !(credit_stalls && ($urandom_range(0, 3) == 0))) begin
        if (due_q[mem].size() != 0) begin
          credit[mem] = (due_q[mem][0] <= cyc);
        end else if (op.valid && op.mask[mem] && (bus_due(mem) == cyc)) begin
          credit[mem] = 1'b1;
          credit_from_bus[mem] = 1'b1;
        end
      end
    end
    read_retire = !retire_freeze && !resync && (retire_q.size() != 0) && (retire_q[0] <= cyc);
    fifo_pop = (fifo_entries != 0) && (pop_enable || (pop_random && ($urandom_range(0, 2) == 0)));
    fifo_free = FIFO_CNT_W'(FIFO_DEPTH - fifo_entries);
  endtask

  // Checks and models act at the clock edge and one unit after it, test steps one unit later
  always begin
    @(posedge clk);
    if (rst_n === 1'b1) observe();
    #1;
    drive();
  end

  task automatic tick();
    @(posedge clk);
    #2;
  endtask

  task automatic ticks(input int unsigned count);
    repeat (count) tick();
  endtask

  // Test steps
  task automatic reset_dut();
    rst_n = 1'b0;
    start = 1'b0;
    run = '0;
    abort = 1'b0;
    hold = 1'b0;
    pause = 1'b0;
    resync = 1'b0;
    mask_we = 1'b0;
    mask = '0;
    credit = '0;
    fifo_free = FIFO_CNT_W'(FIFO_DEPTH);
    read_retire = 1'b0;
    inj_valid = 1'b0;
    inj_op = '0;
    ucode_we = 1'b0;
    ucode_bank = 1'b0;
    ucode_addr = '0;
    ucode_wdata = '0;
    for (int unsigned mem = 0; mem < NUM_MEMS; mem++) begin
      due_q[mem].delete();
      last_due[mem]   = 0;
      next_delay[mem] = $urandom_range(delay_min, delay_max);
    end
    credit_from_bus = '0;
    fifo_entries = 0;
    retire_q.delete();
    retire_fail_q.delete();
    last_retire = 0;
    bus_reads = 0;
    retired_reads = 0;
    fifo_pop = 1'b0;
    stream.ops.delete();
    stream.boundaries.delete();
    exp_pos = 0;
    run_started = 1'b0;
    run_aborted = 1'b0;
    inj_due = 1'b0;
    prev_stop = 1'b0;
    prev_hold = 1'b0;
    prev_home = 1'b1;
    prev_boundary = 1'b0;
    prev_free = FIFO_DEPTH;
    prev_reads = 0;
    bank_model[0] = '0;
    bank_model[1] = '0;
    foreach (seen_bg[i]) seen_bg[i] = 1'b0;
    foreach (seen_mode[i]) seen_mode[i] = 1'b0;
    repeat (3) @(posedge clk);
    #2;
    rst_n = 1'b1;
    watchdog = WATCHDOG_CYCLES;
    ticks(2);
  endtask

  task automatic defaults();
    delay_min = 1;
    delay_max = 7;
    credit_freeze = 1'b0;
    credit_stalls = 1'b0;
    retire_freeze = 1'b0;
    pop_random = 1'b0;
    pop_enable = 1'b0;
    fail_mode = 0;
  endtask

  task automatic start_run(input march_run_t params);
    run_log = params.log;
    run = params;
    start = 1'b1;
    tick();
    start = 1'b0;
    run   = march_run_t'(RUN_W'({$urandom, $urandom}));
  endtask

  task automatic wait_done();
    int unsigned count_before;
    count_before = done_count;
    while (done_count == count_before) tick();
  endtask

  // Wait until the models are empty, so the next run starts clean
  task automatic settle();
    while (!all_home() || (retire_q.size() != 0) || (fifo_entries != 0) || busy) begin
      pop_enable = 1'b1;
      tick();
    end
    pop_enable = 1'b0;
    ticks(2);
  endtask

  task automatic write_ucode(input logic bank, input int unsigned addr, input ucode_t word);
    ucode_we = 1'b1;
    ucode_bank = bank;
    ucode_addr = ELEM_W'(addr);
    ucode_wdata = word;
    bank_model[bank][addr] = word;
    tick();
    ucode_we = 1'b0;
    ucode_wdata = ucode_t'(UCODE_W'($urandom));
  endtask

  task automatic load_bank(input logic bank, input program_t prog);
    for (int unsigned e = 0; e < NUM_ELEMS; e++) write_ucode(bank, e, prog[e]);
  endtask

  task automatic check_ucode_readback();
    for (int unsigned word = 0; word < 2 * NUM_ELEMS; word++) begin
      ucode_bank = word[ELEM_W];
      ucode_addr = word[ELEM_W-1:0];
      tick();
      if (ucode_rdata != bank_model[word[ELEM_W]][word[ELEM_W-1:0]]) begin
        fail($sformatf(
             "microcode bank %0d word %0d reads %h, written %h",
             word[ELEM_W],
             word[ELEM_W-1:0],
             ucode_rdata,
             bank_model[word[ELEM_W]][word[ELEM_W-1:0]]
             ));
      end
    end
  endtask

  task automatic run_program(input program_t prog, input int unsigned final_elem,
                             input march_run_t params);
    stream.build(prog, final_elem, params, march_ref::flat_plan(params.mask));
    start_run(params);
    wait_done();
    settle();
  endtask

  // Tests
  task automatic test_march_cm(input logic either_down);
    march_run_t params;
    fail_mode  = 1;
    pop_random = 1'b1;
    for (int unsigned pass = 0; pass < 4; pass++) begin
      credit_stalls = (pass >= 2);
      params = march_ref::random_run(ALG_ROM, $urandom_range(1, 300), pass != 0);
      params.either_down = either_down;
      params.misr = (pass == 3);
      run_program(march_ref::march_cm(), ROM_FINAL, params);
    end
  endtask

  task automatic test_fields();
    march_run_t params;
    for (int unsigned pass = 0; pass < 8; pass++) begin
      params = march_ref::random_run(ALG_ROM, 8, 1'b0);
      params.base_index = MAX_ADDR_W'($urandom_range(0, 8000));
      params.last_index = params.base_index + 7;
      params.background = bg_e'(pass[2:1]);
      params.addr_mode = addr_mode_e'(pass[0]);
      params.misr = (pass == 5);
      run_program(march_ref::march_cm(), ROM_FINAL, params);
    end
    for (int unsigned background = 0; background < 4; background++) begin
      if (!seen_bg[background]) fail($sformatf("background %0d never on the bus", background));
    end
    if (!seen_mode[0] || !seen_mode[1]) fail("an address mode never on the bus");
  endtask

  task automatic test_ram_program();
    march_run_t params;
    credit_stalls = 1'b1;
    load_bank(1'b0, march_ref::long_elements());
    load_bank(1'b1, march_ref::random_program(NUM_ELEMS));
    check_ucode_readback();

    // Read-write-read and four-op elements
    params = march_ref::random_run(ALG_RAM0, $urandom_range(5, 40), 1'b1);
    run_program(bank_model[0], RAM_FINAL, params);

    // No last bit: the program ends after element 15
    params = march_ref::random_run(ALG_RAM1, $urandom_range(1, 12), 1'b0);
    run_program(bank_model[1], RAM_FINAL, params);
    if (stream.ops[stream.ops.size()-1].element != ELEM_W'(15)) begin
      fail("bank 1 program did not reach element 15");
    end
  endtask

  task automatic test_ucode_reload();
    march_run_t  params;
    int unsigned writes;
    int unsigned done_before;
    credit_stalls = 1'b1;
    load_bank(1'b1, march_ref::random_program(5));
    params = march_ref::random_run(ALG_RAM1, $urandom_range(20, 40), 1'b0);
    stream.build(bank_model[1], RAM_FINAL, params, march_ref::flat_plan(params.mask));
    done_before = done_count;
    start_run(params);

    // Rewrite bank 0 from the middle of element 1 to the end of the run
    while (exp_pos < stream.boundaries[1] + 3) tick();
    writes = 0;
    while (done_count == done_before) begin
      write_ucode(1'b0, writes % NUM_ELEMS, march_ref::random_word(1'($urandom_range(0, 1))));
      writes++;
    end
    if (writes < NUM_ELEMS) fail("run ended before bank 0 was rewritten");
    settle();
    check_ucode_readback();

    // The new bank 0 program runs as written
    params.alg  = ALG_RAM0;
    params.mask = march_ref::random_mask();
    run_program(bank_model[0], RAM_FINAL, params);
  endtask

  task automatic test_abort();
    march_run_t  params;
    int unsigned stop_at;
    delay_min = 4;
    for (int unsigned pass = 0; pass < 3; pass++) begin
      credit_stalls = (pass != 0);
      params = march_ref::random_run(ALG_ROM, 64, 1'b0);
      stream.build(march_ref::march_cm(), ROM_FINAL, params, march_ref::flat_plan(params.mask));
      stop_at = stream.boundaries[2] + $urandom_range(1, 100);
      start_run(params);
      while (exp_pos < stop_at) tick();
      abort = 1'b1;
      tick();
      abort = 1'b0;
      if (all_home()) fail("no credit out at the abort");
      wait_done();
      if (exp_pos > stop_at + 1) fail("ops after abort");
      settle();
    end

    // Abort together with start
    abort = 1'b1;
    start_run(params);
    abort = 1'b0;
    wait_done();
    if (exp_pos != 0) fail("op issued after abort with start");

    // Abort after the last op: with credits out, as the last one comes home, and with done
    for (int unsigned late = 0; late < 3; late++) begin
      int unsigned done_before;
      stream.build(march_ref::march_cm(), ROM_FINAL, params, march_ref::flat_plan(params.mask));
      done_before = done_count;
      start_run(params);
      while (exp_pos != stream.ops.size()) tick();
      if (late != 0) begin
        while (!credits_home) tick();
        ticks(late - 1);
      end
      abort = 1'b1;
      tick();
      abort = 1'b0;
      while (done_count == done_before) tick();
      ticks(5);
      if (busy || (done_count != done_before + 1)) fail("late abort gave a second done");
      settle();
    end

    // A full run after the aborts
    run_program(march_ref::march_cm(), ROM_FINAL, params);
  endtask

  task automatic test_hold_mask();
    march_run_t  params;
    mask_plan_t  plan;
    int unsigned stop_at;
    credit_stalls = 1'b1;
    params = march_ref::random_run(ALG_ROM, 32, 1'b0);
    params.mask = 16'h000F;
    for (int unsigned e = 0; e < NUM_ELEMS; e++) plan[e] = (e < 3) ? 16'h000F : 16'h0005;
    stream.build(march_ref::march_cm(), ROM_FINAL, params, plan);
    start_run(params);

    // Hold in the middle of element 2, drop two memories at the boundary
    while (exp_pos < stream.boundaries[2] + 5) tick();
    hold = 1'b1;
    stop_at = stream.next_boundary(issued());
    while (!at_boundary) tick();
    if (exp_pos != stop_at) fail($sformatf("held at op %0d, expected %0d", exp_pos, stop_at));
    if (element != 3) fail($sformatf("element_o %0d at the boundary", element));
    ticks($urandom_range(1, 10));
    if (!at_boundary) fail("at_boundary_o fell while held");
    mask = 16'h0005;
    mask_we = 1'b1;
    tick();
    mask_we = 1'b0;
    mask = '0;
    ticks($urandom_range(0, 10));
    if (exp_pos != stop_at) fail("op issued while held");
    hold = 1'b0;
    ticks(2);
    if (at_boundary) fail("at_boundary_o stayed high after hold_i fell");
    wait_done();
    settle();

    // An empty mask at a boundary ends the run
    params.mask = 16'h000E;
    for (int unsigned e = 0; e < NUM_ELEMS; e++) plan[e] = (e < 4) ? 16'h000E : 16'h0000;
    stream.build(march_ref::march_cm(), ROM_FINAL, params, plan);
    start_run(params);
    while (exp_pos < stream.boundaries[3] + 2) tick();
    hold = 1'b1;
    while (!at_boundary) tick();
    mask_we = 1'b1;
    tick();
    mask_we = 1'b0;
    wait_done();
    hold = 1'b0;
    if (exp_pos != stream.boundaries[4]) fail("run with an empty mask did not end at the boundary");
    settle();
  endtask

  // The FIFO fills with the fail of the read at index last_failing of element 1
  task automatic fifo_fill_run(input int unsigned last_failing, input int unsigned resume_index,
                               input int unsigned resume_elem);
    march_run_t params;
    params = march_ref::make_run(
        ALG_ROM,
        16'h0001 << $urandom_range(
            0, NUM_MEMS - 1
        ),
        0,
        32,
        bg_e'($urandom_range(
            0, 3
        )),
        1'($urandom_range(
            0, 1
        )),
        ADDR_COL_FAST,
        1'b0,
        1'b1
    );
    fail_mode = 2;
    fail_elem = 1;
    fail_hi = last_failing;
    fail_lo = last_failing - (FIFO_DEPTH - 1);
    stream.build(march_ref::march_cm(), ROM_FINAL, params, march_ref::flat_plan(params.mask));
    start_run(params);

    // Pop once the engine has stood still for a while
    while (gap < FIFO_STALL) begin
      tick();
      if (!busy) fail("run ended without a FIFO stall");
    end
    if (fifo_entries != FIFO_DEPTH) fail($sformatf("FIFO holds %0d at the stall", fifo_entries));
    while (fifo_entries != 0) begin
      pop_enable = 1'b1;
      tick();
    end
    pop_enable = 1'b0;
    wait_done();
    if ((int'(after_longest_gap.element) != resume_elem) ||
        (int'(after_longest_gap.index) != resume_index) ||
        (after_longest_gap.step != 0)) begin
      fail($sformatf(
           "resumed at element %0d index %0d step %0d",
           after_longest_gap.element,
           after_longest_gap.index,
           after_longest_gap.step
           ));
    end
    fail_mode = 0;
    settle();
  endtask

  task automatic test_fifo_stall();
    // Full after the read at the last address: the stall is the first op of element 2
    fifo_fill_run(31, 0, 2);
    // Full one read earlier: the stall is the read at the last address of element 1
    fifo_fill_run(30, 31, 1);
  endtask

  task automatic test_throughput();
    march_run_t params;
    delay_min = 7;
    delay_max = 7;
    params = march_ref::make_run(ALG_ROM, 16'h000F, 0, 4096, BG_CHECKER, 1'b0, ADDR_COL_FAST, 1'b0,
                                 1'b0);
    run_program(march_ref::march_cm(), ROM_FINAL, params);
    if (march_ops != 40960) fail($sformatf("%0d ops instead of 40960", march_ops));
    if (last_op_cycle - first_op_cycle + 1 != 40960) begin
      fail($sformatf("40960 ops took %0d cycles", last_op_cycle - first_op_cycle + 1));
    end
  endtask

  task automatic test_retention_pause();
    march_run_t  params;
    int unsigned stop_at;
    credit_stalls = 1'b1;
    params = march_ref::random_run(ALG_RETENTION, 24, 1'b1);
    stream.build(march_ref::retention_pass(), RETENTION_FINAL, params, march_ref::flat_plan(
                 params.mask));
    start_run(params);

    // Pause before each read element
    for (int unsigned elem_idx = 0; elem_idx < 3; elem_idx += 2) begin
      while (exp_pos < stream.boundaries[elem_idx] + 3) tick();
      pause   = 1'b1;
      stop_at = stream.next_boundary(issued());
      repeat (40) begin
        tick();
        if (at_boundary) fail("at_boundary_o high for a pause");
      end
      if (exp_pos != stop_at) fail($sformatf("paused at op %0d, expected %0d", exp_pos, stop_at));
      pause = 1'b0;
    end
    wait_done();
    settle();
  endtask

  task automatic inject_one(input op_kind_e kind, input logic [MAX_MEMS-1:0] inj_mask);
    int unsigned count_before;
    count_before = inj_seen;
    inj_op = test_op_t'(OP_W'({$urandom, $urandom}));
    inj_op.kind = kind;
    inj_op.mask = inj_mask;
    inj_valid = 1'b1;
    do tick(); while (!inj_due);
    inj_valid = 1'b0;
    tick();
    if (inj_seen != count_before + 1) fail("injected op missing");
  endtask

  task automatic test_inject();
    march_run_t  params;
    int unsigned count_before;

    // No run active
    inject_one(OP_WIN_OPEN, 16'h0001);
    inject_one(OP_FENCE, 16'h0003);
    inject_one(OP_WIN_CLOSE, 16'h000F);

    // Credits run out
    settle();
    credit_freeze = 1'b1;
    count_before = inj_seen;
    inj_op = '0;
    inj_op.kind = OP_FENCE;
    inj_op.mask = 16'h0002;
    inj_valid = 1'b1;
    ticks(30);
    if (inj_seen != count_before + QUEUE_DEPTH) fail("injects issued past the credits");
    credit_freeze = 1'b0;
    while (inj_seen < count_before + QUEUE_DEPTH + 2) tick();
    inj_valid = 1'b0;
    settle();

    // During a run, only at a held boundary
    params = march_ref::random_run(ALG_ROM, 16, 1'b0);
    params.mask = 16'h000F;
    stream.build(march_ref::march_cm(), ROM_FINAL, params, march_ref::flat_plan(params.mask));
    start_run(params);
    count_before = inj_seen;
    inj_op = '0;
    inj_op.kind = OP_WIN_SLIDE;
    inj_op.mask = 16'h0004;
    inj_valid = 1'b1;
    while (exp_pos < stream.boundaries[1] + 4) tick();
    if (inj_seen != count_before) fail("inject accepted while the run was issuing");
    hold = 1'b1;
    do tick(); while (!inj_due);
    inj_valid = 1'b0;
    if (exp_pos != stream.boundaries[2]) fail("inject outside the boundary");
    ticks(5);
    inject_one(OP_FENCE, 16'h0008);
    hold = 1'b0;
    wait_done();
    settle();
  endtask

  task automatic test_resync();
    march_run_t  params;
    int unsigned done_before;
    done_before = done_count;

    // Stuck collar: eight ops out, two of them compared reads
    params =
        march_ref::make_run(ALG_ROM, 16'h0001, 0, 4, BG_SOLID, 1'b0, ADDR_COL_FAST, 1'b0, 1'b1);
    stream.build(march_ref::march_cm(), ROM_FINAL, params, march_ref::flat_plan(params.mask));
    credit_freeze = 1'b1;
    retire_freeze = 1'b1;
    start_run(params);
    ticks(30);
    if (exp_pos != QUEUE_DEPTH) fail($sformatf("%0d ops issued with no credit back", exp_pos));
    abort = 1'b1;
    tick();
    abort = 1'b0;
    ticks(10);
    if (done_count != done_before) fail("done_o with credits out");

    // The collars empty their queues, the compares are dropped and the credits refill
    resync = 1'b1;
    ticks(RESYNC_CYCLES);
    resync = 1'b0;
    credit_freeze = 1'b0;
    retire_freeze = 1'b0;
    while (done_count == done_before) tick();
    if (!credits_home) fail("credits not home after resync");
    settle();

    // Reads dropped by the resync hold no FIFO reservation
    fifo_fill_run(31, 0, 2);
    params =
        march_ref::make_run(ALG_ROM, 16'h0003, 0, 32, BG_SOLID, 1'b0, ADDR_COL_FAST, 1'b0, 1'b0);
    run_program(march_ref::march_cm(), ROM_FINAL, params);
  endtask

  task automatic run_test(input string name);
    int unsigned first_cycle;
    int unsigned first_done;
    test_name = name;
    defaults();
    reset_dut();
    first_cycle = cyc;
    first_done  = done_count;
    case (name)
      "march_cm_up": test_march_cm(1'b0);
      "march_cm_down": test_march_cm(1'b1);
      "fields": test_fields();
      "ram_program": test_ram_program();
      "ucode_reload": test_ucode_reload();
      "abort": test_abort();
      "hold_mask": test_hold_mask();
      "fifo_stall": test_fifo_stall();
      "throughput": test_throughput();
      "retention_pause": test_retention_pause();
      "inject": test_inject();
      "resync": test_resync();
      default: fail($sformatf("unknown test %s", name));
    endcase
    $display("%s: %0d runs in %0d cycles", name, done_count - first_done, cyc - first_cycle);
  endtask

  initial begin
    string name;
    string names[$];
    int unsigned seed;
    // Without +seed the simulator's own seed stands
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    if (!$value$plusargs("test=%s", name)) name = "all";
    failed = 1'b0;
    stream = new;
    cyc = 0;
    done_count = 0;
    inj_seen = 0;
    defaults();
    if (name == "all") begin
      names = '{
          "march_cm_up",
          "march_cm_down",
          "fields",
          "ram_program",
          "ucode_reload",
          "abort",
          "hold_mask",
          "fifo_stall",
          "throughput",
          "retention_pause",
          "inject",
          "resync"
      };
    end else begin
      names.push_back(name);
    end
    foreach (names[i]) run_test(names[i]);
    $display("TEST PASSED");
    $finish;
  end

endmodule
