// Unit testbench of the logic BIST clock controller

module ol_lbist_occ_tb;
  import ol_lbist_pkg::*;

  localparam realtime CLK_HALF = 7.812ns;
  localparam realtime CLK_PERIOD = 2 * CLK_HALF;
  localparam realtime SCAN_HALF = 15.625ns;
  localparam realtime DRIVE_DELAY = 1ns;
  localparam realtime SAMPLE_DELAY = 0.1ns;
  localparam realtime TIME_SLACK = 0.01ns;
  localparam longint WATCHDOG_CYCLES = 400_000;

  // Stimulus
  logic       clk;
  logic       rst_n;
  logic       scan_clk;
  logic       scan_en;
  logic       abort;
  logic       shift_phase;
  lbist_cfg_t cfg;
  occ_cmd_t   cmd;

  // Responses
  logic       cmd_ready;
  logic       idle;
  dp_ctrl_t   dp_ctrl;
  logic       ext_active;
  logic       load_toggle;
  logic       proto_err;
  logic       cut_clk;
  logic       cut_scan_en;
  logic       dp_clk;

  ol_lbist_occ u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .scan_clk_i   (scan_clk),
      .scan_en_i    (scan_en),
      .cfg_i        (cfg),
      .cmd_i        (cmd),
      .cmd_ready_o  (cmd_ready),
      .idle_o       (idle),
      .abort_i      (abort),
      .dp_ctrl_o    (dp_ctrl),
      .ext_active_o (ext_active),
      .load_toggle_o(load_toggle),
      .shift_phase_i(shift_phase),
      .proto_err_o  (proto_err),
      .cut_clk_o    (cut_clk),
      .cut_scan_en_o(cut_scan_en),
      .dp_clk_o     (dp_clk)
  );

  initial begin
    clk = 1'b0;
    forever #(CLK_HALF) clk = ~clk;
  end

  // Result
  string       test_name;
  int unsigned seed;
  longint      cycle;
  bit          failed;

  function automatic void fail(input string reason);
    if (!failed) begin
      failed = 1'b1;
      $error("TEST FAILED: %s (edge %0d, %t)", reason, cycle, $realtime);
    end
    $finish;
  endfunction

  // Random numbers from the seed alone, the same in every simulator
  logic [63:0] rng_state;

  function automatic logic [63:0] rand64();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state;
  endfunction

  function automatic int unsigned pick(input int unsigned low, input int unsigned high);
    return low + int'(rand64() % 64'(high - low + 1));
  endfunction

  // Settings of the test
  int unsigned length;
  int unsigned pulses;
  int unsigned settle;
  int unsigned divide;

  function automatic void set_cfg(input int unsigned l, input int unsigned p, input int unsigned s,
                                  input int unsigned d);
    length = l;
    pulses = p;
    settle = s;
    divide = d;
    cfg = '0;
    cfg.length = LENGTH_W'(l);
    cfg.pulses = PULSES_W'(p);
    cfg.settle = SETTLE_W'(s);
    cfg.divide = DIVIDE_W'(d);
    cfg.iso_timeout = TIMEOUT_RESET;
    cfg.rst_timeout = TIMEOUT_RESET;
    $display("L %0d, P %0d, S %0d, D %0d", l, p, s, d);
  endfunction

  // Source edges and gated pulses. Every gated pulse must start at an edge of its source and
  // last exactly the source's high phase.
  realtime clk_rise_t;
  realtime scan_rise_t;
  realtime cut_rise_t;
  realtime dp_rise_t;
  realtime reset_t;
  realtime se_change_t;
  realtime scan_en_change_t;
  bit      settle_check;
  int      pulse_count_clk;
  int      pulse_count_scan;
  int      dp_count_scan;
  int      toggles;
  int      proto_errors;

  always @(posedge clk) clk_rise_t = $realtime;
  always @(posedge scan_clk) scan_rise_t = $realtime;

  function automatic void check_width(input string name, input realtime rise);
    realtime width;
    if (rise < 0.0) begin
      return;
    end
    width = $realtime - rise;
    if (rise == clk_rise_t && width > CLK_HALF - TIME_SLACK && width < CLK_HALF + TIME_SLACK) begin
      return;
    end
    if (rise == scan_rise_t && width > SCAN_HALF - TIME_SLACK && width < SCAN_HALF + TIME_SLACK)
    begin
      return;
    end
    fail($sformatf("%s pulse from %t, %t wide, matches no source pulse", name, rise, width));
  endfunction

  // S full periods from the last change of the CUT scan enable to any pulse. In external mode
  // the tester's own scan-enable rise before its shift edges is its own to time.
  realtime change_before_rise;
  bit      tester_change;

  always @(posedge cut_clk) begin
    cut_rise_t = $realtime;
    change_before_rise = se_change_t;
    tester_change = se_change_t == scan_en_change_t && cut_scan_en;
  end

  always @(negedge cut_clk) begin
    check_width("cut_clk_o", cut_rise_t);
    if (cut_rise_t == scan_rise_t) begin
      pulse_count_scan++;
    end else begin
      pulse_count_clk++;
    end
    if (settle_check && rst_n && reset_t < change_before_rise &&
        !(tester_change && cut_rise_t == scan_rise_t) &&
        cut_rise_t - change_before_rise < settle * CLK_PERIOD - TIME_SLACK) begin
      fail($sformatf(
           "CUT pulse %t after a scan-enable change, S is %0d",
           cut_rise_t - change_before_rise,
           settle
           ));
    end
  end

  always @(posedge dp_clk) dp_rise_t = $realtime;

  always @(negedge dp_clk) begin
    check_width("dp_clk_o", dp_rise_t);
    if (dp_rise_t == scan_rise_t) begin
      dp_count_scan++;
    end
  end

  int se_changes;

  always @(cut_scan_en) begin
    se_change_t = $realtime;
    se_changes++;
  end
  always @(load_toggle) toggles++;
  always @(negedge rst_n) reset_t = $realtime;

  // One record per clk_i edge: the pulses at the edge, with the scan enable and datapath
  // controls of the cycles on either side
  typedef struct {
    longint   n;
    realtime  t;
    bit       pulse;
    bit       dp;
    bit       se_before;
    bit       se_after;
    dp_ctrl_t dpc;
    bit       abort;
    bit       ext;
  } edge_rec_t;

  edge_rec_t recs           [$];
  bit        ext_session;
  bit        strict_changes;
  longint    abort_edge;
  longint    last_change;

  function automatic void check_edge(input edge_rec_t r);
    edge_rec_t prev;
    bit        change;
    change = r.se_after != r.se_before;
    if (r.ext) begin
      return;
    end

    // Datapath clock and controls agree
    if (r.dp != r.dpc.active) begin
      fail($sformatf("datapath pulse %0d with dp_ctrl.active %0d", r.dp, r.dpc.active));
    end
    if (r.dpc.shift && !(r.pulse && r.se_before)) begin
      fail("shift edge without a CUT pulse with scan enable high");
    end
    if (r.dpc.active && !r.dpc.shift && r.pulse) begin
      fail("CUT pulse at a datapath-only edge");
    end
    if (r.pulse && r.se_before && !r.dpc.shift) begin
      fail("CUT pulse with scan enable high that is no shift edge");
    end
    if (r.dpc.active && !$onehot0({r.dpc.clear, r.dpc.seed, r.dpc.shift})) begin
      fail("datapath edge of two kinds");
    end
    if ((r.dpc.valid || r.dpc.last) && !r.dpc.shift) begin
      fail("response tag at an edge that does not shift");
    end

    // Scan-enable changes
    if (change && r.pulse) begin
      fail("scan enable changes at an edge with a pulse");
    end
    if (change && strict_changes && recs.size() != 0 && (abort_edge == 0 || r.n <= abort_edge))
    begin
      prev = recs[$];
      if (!prev.pulse || prev.n != r.n - 1) begin
        fail("scan enable changes at an edge that does not follow a pulse");
      end
    end
    if (r.pulse && r.n - last_change < longint'(settle)) begin
      fail($sformatf("pulse %0d edges after a scan-enable change", r.n - last_change));
    end
    if (change) begin
      last_change = r.n;
    end

    // No shift after an abort
    if (abort_edge != 0 && r.n > abort_edge && r.dpc.shift) begin
      fail("shift pulse after an abort");
    end
  endfunction

  initial begin : edge_monitor
    edge_rec_t rec;
    bit        have;
    dp_ctrl_t  dpc_sample;
    logic      se_sample;
    logic      abort_sample;
    logic      ext_sample;
    have = 1'b0;
    forever begin
      @(negedge clk);
      if (proto_err) begin
        proto_errors++;
      end
      if (!rst_n) begin
        last_change = -1000;
      end
      if (have) begin
        rec.se_after = cut_scan_en;
        if (rst_n) begin
          check_edge(rec);
        end
        recs.push_back(rec);
      end
      dpc_sample = dp_ctrl;
      se_sample = cut_scan_en;
      abort_sample = abort;
      ext_sample = ext_session;
      @(posedge clk);
      cycle++;
      if (cycle > WATCHDOG_CYCLES) begin
        fail("watchdog");
      end
      rec.n = cycle;
      rec.t = $realtime;
      #(SAMPLE_DELAY);
      rec.pulse = cut_rise_t == rec.t;
      rec.dp = dp_rise_t == rec.t;
      rec.se_before = se_sample;
      rec.dpc = dpc_sample;
      rec.abort = abort_sample;
      rec.ext = ext_sample || ext_session || !rst_n;
      have = 1'b1;
    end
  end

  // Tester scan enable, with the time of its last change
  function automatic void set_scan_en(input logic value);
    if (scan_en !== value) begin
      scan_en_change_t = $realtime;
    end
    scan_en = value;
  endfunction

  // Sequencer side
  bit aborted;
  bit resume_sent;

  task automatic next_cycle();
    @(posedge clk);
    #(DRIVE_DELAY);
  endtask

  // Present a command after an edge and hold it until it is taken. An abort withdraws any
  // command but a resume.
  task automatic issue(input occ_op_e op, input bit seed_flag = 1'b0, input bit compact = 1'b0,
                       input bit last = 1'b0);
    bit taken;
    if (!clk) begin
      next_cycle();
    end
    cmd = '{valid: 1'b1, op: op, seed: seed_flag, compact: compact, last: last};
    forever begin
      @(negedge clk);
      taken = cmd_ready;
      next_cycle();
      if (taken || (aborted && op != OCC_RESUME)) begin
        break;
      end
    end
    cmd = '0;
  endtask

  task automatic wait_idle(input int unsigned limit);
    int unsigned count;
    count = 0;
    while (!idle) begin
      next_cycle();
      count++;
      if (count > limit) begin
        fail("controller never idle");
      end
    end
  endtask

  // Functional clock for a number of edges
  task automatic expect_functional(input int unsigned edges);
    longint first_edge;
    first_edge = cycle + 1;
    repeat (edges + 2) @(negedge clk);
    foreach (recs[i]) begin
      if (recs[i].n >= first_edge && (!recs[i].pulse || recs[i].se_after || recs[i].dp)) begin
        fail($sformatf("edge %0d is not functional: %p", recs[i].n, recs[i]));
      end
    end
    if (cut_scan_en || ext_active) begin
      fail("scan enable or external mode left on");
    end
  endtask

  // Self-test runs
  typedef struct {
    bit seed;
    bit compact;
    bit last;
  } load_t;

  typedef struct {
    longint first;
    longint last;
    int     count;
  } span_t;

  load_t  loads     [$];
  longint stop_edge;
  int     run_first;

  // The sequencer's commands for intervals of the given pattern counts
  function automatic void plan_run(input int unsigned counts[$]);
    loads.delete();
    foreach (counts[i]) begin
      for (int unsigned j = 0; j < counts[i]; j++) begin
        loads.push_back('{seed: j == 0, compact: loads.size() != 0, last: j == 0 && i != 0});
      end
    end
    loads.push_back('{seed: 1'b0, compact: 1'b1, last: 1'b1});
  endfunction

  task automatic drive_run(input bit gaps);
    if (gaps) begin
      repeat (pick(0, 3)) next_cycle();
    end
    issue(OCC_STOP);
    foreach (loads[i]) begin
      if (aborted) begin
        return;
      end
      if (gaps) begin
        repeat (pick(0, 3)) next_cycle();
      end
      issue(OCC_LOAD, loads[i].seed, loads[i].compact, loads[i].last);
      if (aborted) begin
        return;
      end
      if (gaps) begin
        repeat (pick(0, 3)) next_cycle();
      end
      if (i + 1 < loads.size()) begin
        issue(OCC_CAPTURE);
      end else begin
        issue(OCC_FLUSH);
        if (aborted) begin
          return;
        end
        if (gaps) begin
          repeat (pick(0, 3)) next_cycle();
        end
        issue(OCC_RESUME);
        resume_sent = 1'b1;
      end
    end
  endtask

  // Check a finished self-test run against the timing rules, from its records
  task automatic check_run(input bit strict);
    span_t     shifts         [$];
    span_t     bursts         [$];
    longint    shift_edges    [$];
    longint    seed_edges     [$];
    longint    clear_edges    [$];
    longint    flush_edges    [$];
    longint    changes        [$];
    bit        change_values  [$];
    int        tail;
    int        first_dp;
    int        load_index;
    int        expected_loads;
    int        seeded;
    longint    period;
    longint    worst_period;
    edge_rec_t r;

    // Functional tail
    tail = recs.size();
    while (tail > run_first && recs[tail-1].pulse && !recs[tail-1].se_before &&
           !recs[tail-1].se_after && !recs[tail-1].dp) begin
      tail--;
    end
    if (tail == recs.size()) begin
      fail("no functional clock at the end of the run");
    end

    // Functional until the stop, then a clear edge with the scan-enable rise
    first_dp = run_first;
    while (first_dp < tail && recs[first_dp].pulse) begin
      if (recs[first_dp].se_after || recs[first_dp].dp) begin
        fail("functional edge before the stop is not plain");
      end
      first_dp++;
    end
    r = recs[first_dp];
    if (!(r.dp && r.dpc.clear && !r.se_before && r.se_after) || first_dp == run_first) begin
      fail("the stop is not a clear edge with the scan-enable rise after a functional pulse");
    end
    stop_edge  = r.n;

    // Collect the run
    load_index = 0;
    for (int i = first_dp; i < tail; i++) begin
      r = recs[i];
      if (r.se_after != r.se_before) begin
        changes.push_back(r.n);
        change_values.push_back(r.se_after);
      end
      if (r.pulse && r.se_before) begin
        if (load_index == shifts.size()) begin
          shifts.push_back('{first: r.n, last: r.n, count: 0});
        end else if (r.n - shifts[load_index].last != longint'(divide)) begin
          fail($sformatf("shifts %0d edges apart, D is %0d", r.n - shifts[load_index].last, divide
               ));
        end
        if (load_index >= loads.size()) begin
          fail("more loads than commanded");
        end
        if (r.dpc.valid != loads[load_index].compact) begin
          fail($sformatf("load %0d: valid tag %0d", load_index, r.dpc.valid));
        end
        if (r.dpc.last != (loads[load_index].last &&
                           shifts[load_index].count + 1 == int'(length))) begin
          fail($sformatf(
               "load %0d: last tag %0d at shift %0d",
               load_index,
               r.dpc.last,
               shifts[load_index].count
               ));
        end
        shifts[load_index].last  = r.n;
        shifts[load_index].count = shifts[load_index].count + 1;
        shift_edges.push_back(r.n);
      end else if (r.pulse) begin
        if (bursts.size() != 0 && bursts[$].last == r.n - 1) begin
          bursts[$].last  = r.n;
          bursts[$].count = bursts[$].count + 1;
        end else begin
          if (shifts.size() != load_index + 1) begin
            fail("capture burst without a load before it");
          end
          bursts.push_back('{first: r.n, last: r.n, count: 1});
          load_index++;
        end
      end else if (r.dp) begin
        if (r.dpc.clear) begin
          clear_edges.push_back(r.n);
        end else if (r.dpc.seed) begin
          seed_edges.push_back(r.n);
          if (load_index < shifts.size()) begin
            fail("seed edge inside a load");
          end
        end else begin
          flush_edges.push_back(r.n);
        end
      end
    end

    // Loads and their shift counts
    expected_loads = abort_edge == 0 ? loads.size() : shifts.size();
    if (shifts.size() != expected_loads) begin
      fail($sformatf("%0d loads seen, %0d commanded", shifts.size(), loads.size()));
    end
    foreach (shifts[k]) begin
      if (shifts[k].count != int'(length) && !(abort_edge != 0 && k == shifts.size() - 1)) begin
        fail($sformatf("load %0d has %0d shifts", k, shifts[k].count));
      end
      if (abort_edge != 0 && shifts[k].last > abort_edge) begin
        fail("shift after the abort");
      end
    end

    // Captures: P pulses after S settle edges, scan enable falling before and rising after
    if (abort_edge == 0 && bursts.size() != loads.size() - 1) begin
      fail($sformatf("%0d captures for %0d loads", bursts.size(), loads.size()));
    end
    foreach (bursts[k]) begin
      if (bursts[k].count != int'(pulses)) begin
        fail($sformatf("capture %0d has %0d pulses", k, bursts[k].count));
      end
      if (shifts[k].count != int'(length)) begin
        fail("capture after a short load");
      end
      if (strict && bursts[k].first != shifts[k].last + 1 + settle) begin
        fail(
            $sformatf(
            "capture %0d starts %0d edges after the last shift", k, bursts[k].first - shifts[k].last
            ));
      end
      if (strict && !(shifts[k].last + 1 inside {changes})) begin
        fail($sformatf("capture %0d: no scan-enable fall right after the last shift", k));
      end
      if (!(bursts[k].last + 1 inside {changes})) begin
        fail($sformatf("capture %0d: no scan-enable rise right after the burst", k));
      end
      // The next load shifts as early as the settle allows, its seed edge hidden in the settle
      if (k + 1 < shifts.size()) begin
        if (shifts[k+1].first < bursts[k].last + 1 + settle) begin
          fail("load starts inside the settle");
        end
        if (strict && shifts[k+1].first != bursts[k].last + 1 + settle) begin
          fail($sformatf(
               "load %0d starts %0d edges after the scan-enable rise",
               k + 1,
               shifts[k+1].first - bursts[k].last - 1
               ));
        end
      end
    end

    // Scan enable: one rise at the stop, a fall and a rise per capture, a fall at the end
    if (abort_edge == 0) begin
      if (changes.size() != 2 * bursts.size() + 2) begin
        fail($sformatf(
             "%0d scan-enable changes in a run of %0d captures", changes.size(), bursts.size()));
      end
    end
    foreach (change_values[k]) begin
      if (change_values[k] != (k % 2 == 0)) begin
        fail("scan enable changed twice the same way");
      end
    end
    if (change_values.size() % 2 != 0) begin
      fail("scan enable left high");
    end

    // Clear, seed and flush edges
    if (clear_edges.size() != 1) begin
      fail($sformatf("%0d clear edges", clear_edges.size()));
    end
    seeded = 0;
    foreach (shifts[k]) begin
      longint after;
      int     found;
      after = k == 0 ? stop_edge : shifts[k-1].last;
      found = 0;
      foreach (seed_edges[j]) begin
        if (seed_edges[j] > after && seed_edges[j] < shifts[k].first) begin
          found++;
        end
      end
      if (found != int'(loads[k].seed)) begin
        fail($sformatf("load %0d: %0d seed edges, seed %0d", k, found, loads[k].seed));
      end
      seeded += found;
    end
    if (abort_edge == 0 && seeded != seed_edges.size()) begin
      fail("seed edge outside a load's lead-in");
    end
    if (abort_edge == 0) begin
      if (flush_edges.size() != FLUSH_EDGES) begin
        fail($sformatf("%0d flush edges", flush_edges.size()));
      end
      foreach (flush_edges[j]) begin
        if (flush_edges[j] < shifts[$].last) begin
          fail("flush edge before the final unload ended");
        end
      end
      if (strict && changes[$] != shifts[$].last + 1) begin
        fail("scan enable does not fall right after the final unload");
      end
    end

    // Pattern period at shift divide 1, against the budget of L + P + 2S + 2
    worst_period = 0;
    for (int k = 0; k + 1 < shifts.size(); k++) begin
      period = shifts[k+1].first - shifts[k].first;
      if (period > worst_period) begin
        worst_period = period;
      end
    end
    if (strict && divide == 1 && worst_period > longint'(length + pulses + 2 * settle + 2)) begin
      fail($sformatf(
           "pattern takes %0d cycles, budget %0d", worst_period, length + pulses + 2 * settle + 2));
    end
    if (strict && abort_edge == 0) begin
      // The clear edge takes the stop edge, so the seed edge needs a second one
      if (shifts[0].first - stop_edge != longint'(settle < 2 ? 2 : settle)) begin
        fail($sformatf("first shift %0d edges after the stop", shifts[0].first - stop_edge));
      end
      // The clock restarts after the flush, once S periods have passed since the fall
      if (recs[tail].n - shifts[$].last != longint'(settle + 1 > FLUSH_EDGES + 1 ?
                                                    settle + 1 : FLUSH_EDGES + 1)) begin
        fail($sformatf(
             "clock restarts %0d edges after the final unload", recs[tail].n - shifts[$].last));
      end
    end
    $display("run: %0d loads, %0d captures, stop at %0d, first shift +%0d, pattern %0d cycles,",
             shifts.size(), bursts.size(), stop_edge,
             shifts.size() != 0 ? shifts[0].first - stop_edge : 0, worst_period);
    $display("     clock back %0d edges after the last shift, run of %0d edges",
             shifts.size() != 0 ? recs[tail].n - shifts[$].last : 0, recs[tail].n - stop_edge);
  endtask

  // One self-test run of random intervals
  task automatic test_selftest(input bit gaps, input int unsigned max_intervals);
    int unsigned counts[$];
    int unsigned intervals;
    intervals = pick(1, max_intervals);
    repeat (intervals) begin
      counts.push_back(pick(1, 3));
    end
    plan_run(counts);
    strict_changes = !gaps;
    run_first = recs.size();
    drive_run(gaps);
    wait_idle(200);
    expect_functional(8);
    check_run(!gaps);
  endtask

  // An abort at a random point of a run, or inside a burst
  task automatic test_abort(input bit in_burst);
    int unsigned counts[$];
    counts.push_back(pick(2, 4));
    plan_run(counts);
    strict_changes = 1'b1;
    run_first = recs.size();
    fork
      drive_run(1'b0);
      begin
        if (in_burst) begin
          // The capture after load k runs from edge e+S+1 to e+S+P, where e is the load's last
          // shift. The abort goes into a cycle that ends at one of its pulses but the last.
          int unsigned target;
          int unsigned shifts_seen;
          int          scanned;
          longint      last_shift;
          longint      abort_at;
          target = pick(1, counts[0]);
          shifts_seen = 0;
          scanned = run_first;
          last_shift = 0;
          while (shifts_seen < target * length) begin
            next_cycle();
            for (; scanned < recs.size(); scanned++) begin
              if (recs[scanned].pulse && recs[scanned].se_before) begin
                shifts_seen++;
                if (shifts_seen == target * length) begin
                  last_shift = recs[scanned].n;
                end
              end
            end
          end
          abort_at = last_shift + settle + pick(0, pulses - 2);
          while (cycle < abort_at) begin
            next_cycle();
          end
        end else begin
          repeat (pick(6, (length + settle * 2 + pulses) * counts[0] * divide)) next_cycle();
        end
        abort = 1'b1;
        aborted = 1'b1;
        abort_edge = cycle + 1;
        next_cycle();
        abort = 1'b0;
      end
    join
    if (!aborted) begin
      fail("run ended before the abort");
    end
    repeat (pick(1, 3)) next_cycle();
    if (pick(0, 1) == 1 && !resume_sent) begin
      longint idle_edge;
      wait_idle(100);
      idle_edge = cycle;
      // Idle after an abort means the clock is stopped, unless the resume was already queued
      repeat (4) @(negedge clk);
      foreach (recs[i]) begin
        if (recs[i].n > idle_edge && recs[i].pulse) begin
          fail("clock runs while the controller is idle after an abort");
        end
      end
    end
    issue(OCC_RESUME);
    wait_idle(200);
    expect_functional(8);
    $display("abort at edge %0d", abort_edge);
    check_run(1'b1);
  endtask

  // External mode
  int unsigned windows;

  // One scan_clk_i pulse. The datapath sees it when scan_en_i is high, and the CUT when the
  // decompressor's shift phase is also high. The phase changes just after the edge.
  task automatic scan_pulse(input bit reach);
    realtime t;
    bit      se_now;
    bit      phase_now;
    se_now = scan_en;
    phase_now = shift_phase;
    scan_clk = 1'b1;
    t = $realtime;
    #(SAMPLE_DELAY);
    if ((dp_rise_t == t) != (reach && se_now)) begin
      fail($sformatf(
           "scan_clk_i edge: datapath pulse %0d, scan enable %0d, window %0d",
           dp_rise_t == t,
           se_now,
           !reach
           ));
    end
    if ((cut_rise_t == t) != (reach && se_now && phase_now)) begin
      fail($sformatf(
           "scan_clk_i edge: CUT pulse %0d, scan enable %0d, shift phase %0d",
           cut_rise_t == t,
           se_now,
           phase_now
           ));
    end
    if (se_now && reach && !cut_scan_en) begin
      fail("CUT scan enable low while the tester shifts");
    end
    shift_phase = rand64() % 3 != 0;
    #(SCAN_HALF - SAMPLE_DELAY);
    scan_clk = 1'b0;
    #(SCAN_HALF);
  endtask

  task automatic ext_enter();
    int      first;
    realtime entered;
    first = recs.size();
    ext_session = 1'b1;
    issue(OCC_EXT_ENTER);
    // The tester's pins are ignored until the mode is active
    if (pick(0, 1) == 1) begin
      set_scan_en(1'b1);
      repeat (pick(1, 6)) next_cycle();
      repeat (3) begin
        scan_pulse(1'b0);
      end
      if (ext_active) begin
        fail("external mode active while scan_en_i is high");
      end
      set_scan_en(1'b0);
    end
    while (!ext_active) begin
      next_cycle();
      if (cut_scan_en) begin
        fail("CUT scan enable high during the entry");
      end
      if (recs.size() - first > 100) begin
        fail("external mode never active");
      end
    end
    entered = $realtime;
    // One clear edge and no CUT pulse after the last functional one
    begin
      int clears;
      int i;
      clears = 0;
      i = first;
      while (i < recs.size() && recs[i].pulse) begin
        i++;
      end
      for (; i < recs.size(); i++) begin
        if (recs[i].pulse) begin
          fail("CUT pulse during the entry");
        end
        if (recs[i].dp) begin
          if (!recs[i].dpc.clear) begin
            fail("datapath edge during the entry is no clear edge");
          end
          clears++;
        end
      end
      if (clears != 1) begin
        fail($sformatf("%0d clear edges at the entry", clears));
      end
    end
    #(pick(0, 40) * 1ns);
  endtask

  // A load of the tester, ending with the fall of scan_en_i and the capture window. With
  // violate set, the tester gives a scan_clk_i edge or raises scan_en_i inside the window.
  task automatic ext_load(input int unsigned edges, input int unsigned violate,
                          input bit exit_after);
    realtime t0;
    realtime window;
    int      first;
    int      toggles_before;
    int      errors_before;
    int      changes_before;
    int      count;
    longint  first_pulse;
    longint  last_pulse;

    // Edges with scan enable low are no datapath edges
    count = pick(0, 2);
    repeat (count) begin
      shift_phase = 1'b1;
      scan_pulse(1'b1);
    end
    #(pick(1, 10) * 1ns);
    set_scan_en(1'b1);
    #(CLK_PERIOD + pick(0, 10) * 1ns);
    repeat (edges) begin
      scan_pulse(1'b1);
    end
    #(pick(0, 14) * 1ns);
    first = recs.size();
    toggles_before = toggles;
    errors_before = proto_errors;
    set_scan_en(1'b0);
    t0 = $realtime;
    changes_before = se_changes;
    #(SAMPLE_DELAY);
    if (cut_scan_en) begin
      fail("CUT scan enable does not fall with scan_en_i");
    end
    window = (2 * settle + pulses + 5) * CLK_PERIOD;
    settle_check = violate != 2;

    // Violations inside the window
    // Violations inside the window, clear of the synchronizer's blur at both ends. The window
    // closes no earlier than P + S + 3 periods after the fall, and the synchronizer takes up
    // to three periods.
    if (violate == 1) begin
      #(3 * CLK_PERIOD + pick(0, int'((2 * settle + pulses - 5) * CLK_PERIOD / 1ns)) * 1ns);
      scan_pulse(1'b0);
    end else if (violate == 2) begin
      #(3 * CLK_PERIOD + pick(0, int'((pulses + settle - 6) * CLK_PERIOD / 1ns)) * 1ns);
      set_scan_en(1'b1);
      #(pick(20, 30) * 1ns);
      set_scan_en(1'b0);
    end

    if (exit_after) begin
      // Exit in the window: the burst, then the functional clock
      repeat (int'(window / CLK_PERIOD) + settle + 10) @(negedge clk);
    end else begin
      #(t0 + window + (violate != 0 ? 3 * CLK_PERIOD : 0.0) + pick(0, 3) * 1ns - $realtime);
    end
    @(negedge clk);
    settle_check = 1'b1;

    // Exactly P clk_i pulses at consecutive edges, S periods after the fall
    count = 0;
    first_pulse = 0;
    last_pulse = 0;
    for (int i = first; i < recs.size(); i++) begin
      if (recs[i].t > t0 && recs[i].pulse) begin
        if (count == 0) begin
          first_pulse = recs[i].n;
          if (recs[i].t - t0 < settle * CLK_PERIOD - TIME_SLACK && violate != 2) begin
            fail("first capture pulse inside the settle");
          end
        end else if (recs[i].n != last_pulse + 1) begin
          if (!exit_after || count != int'(pulses)) begin
            fail("capture pulses not at consecutive edges");
          end
          break;
        end
        count++;
        last_pulse = recs[i].n;
        if (recs[i].se_before && violate != 2) begin
          fail("capture pulse with the CUT scan enable high");
        end
      end
      if (recs[i].t > t0 && recs[i].dp) begin
        fail("datapath pulse inside the window");
      end
    end
    if (count != int'(pulses)) begin
      fail($sformatf("%0d capture pulses in the window", count));
    end
    if (toggles - toggles_before != 1) begin
      fail($sformatf("load toggle changed %0d times", toggles - toggles_before));
    end
    if ((proto_errors != errors_before) != (violate != 0)) begin
      fail($sformatf("%0d protocol errors, violation %0d", proto_errors - errors_before, violate));
    end
    windows++;

    // The fall with scan_en_i, then one rise after the burst, or none on the way out
    if (violate != 2 && se_changes - changes_before != (exit_after ? 1 : 2)) begin
      fail($sformatf("CUT scan enable changed %0d times in the window", se_changes - changes_before
           ));
    end
    if (exit_after) begin
      return;
    end

    // Scan enable rises right after the burst and stays high
    for (int i = first; i < recs.size(); i++) begin
      if (recs[i].n == last_pulse + 1 && !(recs[i].se_after && !recs[i].se_before)) begin
        if (violate != 2) begin
          fail("CUT scan enable does not rise at the edge after the burst");
        end
      end
      if (recs[i].n > last_pulse && !recs[i].se_after && violate != 2) begin
        fail("CUT scan enable low after the burst");
      end
    end
  endtask

  task automatic ext_exit_idle();
    int first;
    first = recs.size();
    issue(OCC_EXT_EXIT);
    while (ext_active) begin
      next_cycle();
      if (recs.size() - first > 40) begin
        fail("external mode never left");
      end
    end
    ext_session = 1'b0;
    expect_functional(6);
    // The tester clock no longer reaches the CUT
    repeat (2) begin
      scan_pulse(1'b0);
    end
  endtask

  task automatic test_external(input int unsigned violations, input bit exit_shifting);
    int unsigned loads_count;
    pulse_count_scan = 0;
    dp_count_scan = 0;
    ext_enter();
    loads_count = pick(2, 5);
    for (int unsigned k = 0; k < loads_count; k++) begin
      ext_load(pick(2, 20), (violations != 0 && k == 1) ? violations : 0, 1'b0);
    end
    if (exit_shifting) begin
      // An exit asked for while the tester shifts waits for the next window's burst
      fork
        begin
          wait (scan_en);
          repeat (pick(4, 8)) next_cycle();
          issue(OCC_EXT_EXIT);
        end
        ext_load(pick(8, 20), 0, 1'b1);
      join
      if (ext_active) begin
        fail("external mode still active after the window");
      end
      ext_session = 1'b0;
      expect_functional(6);
      repeat (2) begin
        scan_pulse(1'b0);
      end
    end else begin
      // The tester's flush, then the exit with the tester quiet
      set_scan_en(1'b1);
      #(pick(1, 10) * 1ns);
      repeat (2) begin
        scan_pulse(1'b1);
      end
      set_scan_en(1'b0);
      #(pick(40, 80) * 1ns);
      ext_exit_idle();
    end
    if (pulse_count_scan == 0 || dp_count_scan == 0) begin
      fail("no tester pulse reached the CUT");
    end
    $display("external: %0d windows, %0d CUT and %0d datapath pulses from scan_clk_i", windows,
             pulse_count_scan, dp_count_scan);
  endtask

  // Reset in the middle of a run or of a tester load, with scan_clk_i low
  task automatic test_reset(input bit external);
    int      first;
    int      edges;
    realtime t_reset;
    if (external) begin
      ext_enter();
      set_scan_en(1'b1);
      #(pick(1, 10) * 1ns);
      edges = pick(1, 6);
      repeat (edges) begin
        scan_pulse(1'b1);
      end
    end else begin
      int unsigned counts[$];
      counts.push_back(3);
      plan_run(counts);
      run_first = recs.size();
      fork
        drive_run(1'b0);
        begin
          repeat (pick(4, 3 * (length + 2 * settle + pulses) * divide)) next_cycle();
        end
      join_any
      disable fork;
    end
    #(pick(0, int'(CLK_PERIOD / 1ps)) * 1ps);
    rst_n = 1'b0;
    t_reset = $realtime;
    cmd = '0;
    #(SAMPLE_DELAY);
    if (cut_scan_en || ext_active || dp_ctrl != '0) begin
      fail("outputs not at their reset values");
    end
    set_scan_en(1'b0);
    first = recs.size();
    repeat (pick(2, 5)) @(posedge clk);
    #(DRIVE_DELAY);
    rst_n = 1'b1;
    ext_session = 1'b0;
    aborted = 1'b0;
    // The functional clock came back at the first low phase after the reset
    @(negedge clk);
    if (!cut_clk_high_after(t_reset)) begin
      fail("CUT clock not functional after the reset");
    end
    expect_functional(6);
    if (!idle) begin
      fail("controller busy after the reset");
    end
    $display("reset at %t", t_reset);

    // A full run afterwards
    test_selftest(1'b0, 2);
  endtask

  // Every clk_i edge that began a cycle after the reset's first low phase has a CUT pulse
  function automatic bit cut_clk_high_after(input realtime t_reset);
    foreach (recs[i]) begin
      if (recs[i].t > t_reset + CLK_PERIOD) begin
        if (!recs[i].pulse) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  // Test selection
  initial begin
    rst_n = 1'b0;
    scan_clk = 1'b0;
    set_scan_en(1'b0);
    abort = 1'b0;
    shift_phase = 1'b0;
    cmd = '0;
    cfg = '0;
    cycle = 0;
    failed = 1'b0;
    clk_rise_t = -1.0;
    scan_rise_t = -1.0;
    cut_rise_t = -1.0;
    dp_rise_t = -1.0;
    reset_t = 0.0;
    se_change_t = -1000.0;
    se_changes = 0;
    scan_en_change_t = -2000.0;
    settle_check = 1'b1;
    pulse_count_clk = 0;
    pulse_count_scan = 0;
    dp_count_scan = 0;
    toggles = 0;
    proto_errors = 0;
    ext_session = 1'b0;
    strict_changes = 1'b1;
    abort_edge = 0;
    last_change = -1000;
    aborted = 1'b0;
    resume_sent = 1'b0;
    windows = 0;
    run_first = 0;

    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "selftest";
    end
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    rng_state = 64'h9E37_79B9_7F4A_7C15 ^ (64'(seed) << 1);
    void'(rand64());
    $display("test %s, seed %0d", test_name, seed);

    // Settings, with the corners in the named tests. A window closes no earlier than 2S + P
    // periods after the fall when S is 3 or more.
    set_cfg(pick(1, 24), pick(1, 4), pick(1, 7), 1 << pick(0, 3));
    case (test_name)
      "selftest_d1": set_cfg(pick(1, 24), pick(1, 4), pick(1, 7), 1);
      "selftest_corners": set_cfg(1, 4, 1, 8);
      "abort_burst": set_cfg(pick(1, 16), pick(2, 4), pick(1, 7), 1 << pick(0, 3));
      "external_edge_in_window": set_cfg(length, pick(1, 4), pick(3, 7), divide);
      "external_enable_in_window": set_cfg(length, pick(2, 4), pick(4, 7), divide);
      default: ;
    endcase

    repeat (3) @(posedge clk);
    #(DRIVE_DELAY);
    rst_n = 1'b1;
    repeat (4) next_cycle();
    expect_functional(4);
    if (!idle || !cmd_ready) begin
      fail("controller not idle after reset");
    end

    case (test_name)
      "selftest", "selftest_d1", "selftest_corners": begin
        test_selftest(1'b0, 3);
        test_selftest(1'b0, 2);
      end
      "selftest_gaps": test_selftest(1'b1, 3);
      "abort_load": test_abort(1'b0);
      "abort_burst": test_abort(1'b1);
      "external": test_external(0, 1'b0);
      "external_exit_shifting": test_external(0, 1'b1);
      "external_edge_in_window": test_external(1, 1'b0);
      "external_enable_in_window": test_external(2, 1'b0);
      "reset_run": test_reset(1'b0);
      "reset_external": test_reset(1'b1);
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    repeat (4) next_cycle();
    $display("%0d edges, %0d CUT pulses from clk_i", cycle, pulse_count_clk);
    $display("TEST PASSED");
    $finish;
  end

endmodule
