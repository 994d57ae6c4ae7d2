// Unit testbench of the lockstep recovery controller

module ol_ls_ctrl_tb
  import ol_ls_pkg::*;
#(
    parameter int unsigned STATE_WORDS = 16
);

  localparam realtime CLK_HALF = 7.812ns;
  localparam realtime DRIVE_DELAY = 1ns;
  localparam int unsigned RANDOM_CYCLES = 200_000;
  localparam int unsigned RESET_TRAFFIC_CYCLES = 60_000;
  localparam int unsigned SEGMENT_CYCLES = 2_000;
  localparam int unsigned ROLLBACK_LIMIT = STATE_WORDS + 24;
  localparam int PC_STEP = STATE_WORDS;
  localparam int LAST_STEP = STATE_WORDS + 1;

  // Stimulus
  logic                  clk;
  logic                  rst_n;
  cfg_t                  cfg;
  cmd_t                  cmd;
  logic                  flag;
  fatal_t                fatal_stim;
  fatal_t                fatal;
  logic                  record;
  logic                  fetch_busy;
  logic                  data_busy;
  logic                  replay_valid;
  logic     [DATA_W-1:0] restore_data;

  // Responses
  mode_e                 mode;
  cause_e                cause;
  logic                  u_run;
  logic                  core_rst_n;
  logic                  core_live;
  logic                  fetch_en;
  restore_t              restore;
  logic                  restore_read;
  logic     [ INDEX_W:0] restore_index;
  logic                  ckpt_clear;
  logic                  flush;
  logic                  clear;
  logic                  irq_mask;
  logic                  first_capture;
  count_t                count;
  logic                  alarm_rollback;
  logic     [       1:0] alarm_fatal;

  ol_ls_ctrl #(
      .STATE_WORDS(STATE_WORDS)
  ) u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .cfg_i           (cfg),
      .cmd_i           (cmd),
      .flag_i          (flag),
      .fatal_i         (fatal),
      .record_i        (record),
      .fetch_busy_i    (fetch_busy),
      .data_busy_i     (data_busy),
      .replay_valid_i  (replay_valid),
      .mode_o          (mode),
      .cause_o         (cause),
      .u_run_o         (u_run),
      .core_rst_no     (core_rst_n),
      .core_live_o     (core_live),
      .fetch_en_o      (fetch_en),
      .restore_o       (restore),
      .restore_read_o  (restore_read),
      .restore_index_o (restore_index),
      .restore_data_i  (restore_data),
      .ckpt_clear_o    (ckpt_clear),
      .flush_o         (flush),
      .clear_o         (clear),
      .irq_mask_o      (irq_mask),
      .first_capture_o (first_capture),
      .count_o         (count),
      .alarm_rollback_o(alarm_rollback),
      .alarm_fatal_o   (alarm_fatal)
  );

  initial begin
    clk = 1'b0;
    forever #(CLK_HALF) clk = ~clk;
  end

  // Result
  string       test_name;
  int unsigned seed;
  longint      cycle;

  function automatic void fail(input string reason);
    $error("TEST FAILED: %s (edge %0d, %t)", reason, cycle, $realtime);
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

  function automatic int unsigned below(input int unsigned limit);
    return int'(rand64() % 64'(limit));
  endfunction

  function automatic bit per_mille(input int unsigned rate);
    return below(1000) < rate;
  endfunction

  // Checkpoint as the restore reads it, with one entry that may read with bad parity
  logic [DATA_W-1:0] ckpt_words[STATE_WORDS];
  logic [DATA_W-1:0] ckpt_pc;
  int                bad_entry;

  function automatic logic [DATA_W-1:0] ckpt_entry(input int entry);
    return (entry == PC_STEP) ? ckpt_pc : ckpt_words[entry];
  endfunction

  function automatic int entry_of(input logic [INDEX_W:0] index);
    if (index == CKPT_PC_INDEX) return PC_STEP;
    if (index < (INDEX_W + 1)'(STATE_WORDS)) return int'(index);
    return -1;
  endfunction

  always_comb begin
    restore_data = '0;
    fatal = fatal_stim;
    if (restore_read === 1'b1 && entry_of(restore_index) >= 0) begin
      restore_data = ckpt_entry(entry_of(restore_index));
      if (entry_of(restore_index) == bad_entry) fatal.ckpt_parity = 1'b1;
    end
  end

  task automatic fill_checkpoint();
    /*verilator no_inline_task*/
    for (int word = 0; word < STATE_WORDS; word++) ckpt_words[word] = DATA_W'(rand64());
    ckpt_pc = DATA_W'(rand64());
  endtask

  // Reference model, written from the rules of the modes and the rollback sequence
  typedef struct {
    mode_e      mode;
    bit         restoring;
    bit         pending;
    int         step;
    int         drain;
    int         held;
    int         retry;
    int         records;
    cause_e     cause;
    bit         armed;
    bit         rst_n;
    bit         fetch_en;
    restore_t   restore;
    logic [1:0] alarm_fatal;
    bit         alarm_rollback;
    count_t     count;
    bit         clear;
  } model_t;

  // What one cycle does, from the model state and the inputs of the cycle
  typedef struct {
    bit     acted;
    bit     capture;
    bit     to_fatal;
    cause_e cause;
    bit     rollback;
    bit     stop_drain;
    bit     start;
    bit     resume;
    bit     drain_wait;
    bit     to_stopped;
    bit     to_restore;
    bit     write;
    bit     release_run;
    bit     progress_clear;
  } plan_t;

  model_t m;

  function automatic model_t model_reset_state();
    model_t s;
    s.mode = MODE_STOPPED;
    s.restoring = 0;
    s.pending = 0;
    s.step = 0;
    s.drain = 0;
    s.held = 0;
    s.retry = 0;
    s.records = 0;
    s.cause = CAUSE_NONE;
    s.armed = 0;
    s.rst_n = 0;
    s.fetch_en = 0;
    s.restore = '0;
    s.alarm_fatal = 2'b01;
    s.alarm_rollback = 0;
    s.count = '0;
    s.clear = 0;
    return s;
  endfunction

  function automatic cause_e first_cause(input fatal_t condition);
    if (condition.ckpt_parity) return CAUSE_CKPT_PARITY;
    if (condition.queue_parity) return CAUSE_QUEUE_PARITY;
    if (condition.replay_parity) return CAUSE_REPLAY_PARITY;
    if (condition.replay_mismatch) return CAUSE_REPLAY_MISMATCH;
    if (condition.config_error) return CAUSE_CONFIG;
    if (condition.store_unpaired) return CAUSE_STORE_UNPAIRED;
    return CAUSE_DEVICE_RECORD;
  endfunction

  function automatic bit model_reads(input model_t s);
    return s.mode == MODE_RECOVER && s.restoring && s.step <= PC_STEP;
  endfunction

  function automatic bit model_draining(input model_t s);
    return s.mode == MODE_RECOVER && !s.restoring;
  endfunction

  // The parity error comes from the model's own read, not from the design's index
  function automatic fatal_t model_fatal(input model_t s);
    fatal_t condition;
    condition = fatal_stim;
    if (model_reads(s) && s.step == bad_entry) condition.ckpt_parity = 1'b1;
    return condition;
  endfunction

  function automatic plan_t decide(input model_t s);
    plan_t  p;
    fatal_t condition;
    bit     busy;
    bit     can_end;
    p = '{cause: CAUSE_NONE, default: 0};
    condition = model_fatal(s);
    busy = fetch_busy || data_busy;
    can_end = model_draining(s) && (s.held + 1 >= RESET_CYCLES) && !busy;

    if (s.mode == MODE_FATAL) begin
      p.start = cmd.start;
    end else if (flag && s.mode != MODE_STOPPED && s.retry >= int'(cfg.retry_limit)) begin
      p.acted = 1;
      p.capture = s.armed;
      p.to_fatal = 1;
      p.cause = CAUSE_RETRY;
    end else if (condition != '0) begin
      p.to_fatal = 1;
      p.cause = first_cause(condition);
    end else if (s.mode == MODE_STOPPED) begin
      p.start  = cmd.start;
      p.resume = cmd.resume;
    end else if (model_draining(s) && !can_end && s.drain + 1 >= int'(cfg.drain_timeout)) begin
      p.to_fatal = 1;
      p.cause = CAUSE_DRAIN_TIMEOUT;
    end else if (flag) begin
      p.acted = 1;
      p.capture = s.armed;
      p.rollback = 1;
    end else if (cmd.stop && (s.mode == MODE_RUN || s.restoring)) begin
      p.stop_drain = 1;
    end else if (model_draining(s)) begin
      if (!can_end) p.drain_wait = 1;
      else if (s.pending || cmd.stop) p.to_stopped = 1;
      else p.to_restore = 1;
    end else if (s.restoring) begin
      if (s.step == LAST_STEP) p.release_run = 1;
      else p.write = 1;
    end else if (record) begin
      p.progress_clear = (s.records + 1 >= int'(cfg.progress));
    end
    return p;
  endfunction

  function automatic model_t advance(input model_t s, input plan_t p);
    model_t n;
    n = s;
    n.held = s.rst_n ? 0 : s.held + 1;
    n.restore = '0;
    n.alarm_rollback = p.rollback;
    n.count = '{mismatch: p.acted, rollback: p.rollback, record: record};
    n.clear = p.start;
    if (p.acted) n.armed = 0;

    if (p.to_fatal) begin
      n.mode = MODE_FATAL;
      n.restoring = 0;
      n.pending = 0;
      n.step = 0;
      n.drain = 0;
      n.cause = p.cause;
    end else if (p.rollback || p.stop_drain) begin
      n.mode = MODE_RECOVER;
      n.restoring = 0;
      n.pending = s.pending || cmd.stop;
      n.step = 0;
      n.drain = 0;
      if (p.rollback) begin
        n.retry   = s.retry + 1;
        n.records = 0;
      end
    end else if (p.start || p.resume) begin
      n.mode = MODE_RECOVER;
      n.restoring = 0;
      n.pending = 0;
      n.drain = 0;
      if (p.start) begin
        n.retry   = 0;
        n.records = 0;
        n.cause   = CAUSE_NONE;
      end
    end else if (p.drain_wait) begin
      n.drain   = s.drain + 1;
      n.pending = s.pending || cmd.stop;
    end else if (p.to_stopped) begin
      n.mode = MODE_STOPPED;
      n.pending = 0;
      n.drain = 0;
    end else if (p.to_restore) begin
      n.restoring = 1;
      n.step = 0;
      n.drain = 0;
    end else if (p.write) begin
      n.restore = '{
          valid: 1'b1,
          pc: (s.step == PC_STEP),
          index: (s.step == PC_STEP) ? '0 : INDEX_W'(s.step),
          data: ckpt_entry(s.step)
      };
      n.step = s.step + 1;
    end else if (p.release_run) begin
      n.mode = MODE_RUN;
      n.restoring = 0;
      n.step = 0;
      n.armed = 1;
    end else if (s.mode == MODE_RUN && record) begin
      n.records = s.records + 1;
      if (p.progress_clear) n.retry = 0;
    end

    n.rst_n = (n.mode == MODE_RUN) || (n.mode == MODE_RECOVER && n.restoring);
    n.fetch_en = (n.mode == MODE_RUN);
    n.alarm_fatal = (n.mode == MODE_FATAL) ? 2'b10 : 2'b01;
    return n;
  endfunction

  // Checks of the combinational outputs before the edge and of the flops after it
  task automatic check_comb(input plan_t p);
    /*verilator no_inline_task*/
    bit expect_run;
    expect_run = (m.mode == MODE_RUN) && !flag && !cmd.stop;
    if (u_run !== expect_run) fail($sformatf("u_run %b, expected %b", u_run, expect_run));
    if (first_capture !== p.capture) begin
      fail($sformatf("first capture %b, expected %b", first_capture, p.capture));
    end
    if (irq_mask !== replay_valid) fail("irq mask differs from the replay valid bit");
    if (restore_read !== model_reads(m)) begin
      fail($sformatf("restore read %b, expected %b", restore_read, model_reads(m)));
    end
    if (model_reads(m) && entry_of(restore_index) != m.step) begin
      fail($sformatf("restore index %0d at restore step %0d", restore_index, m.step));
    end
    if (ckpt_clear === 1'b1 && restore_read === 1'b1) fail("restore read while the clear lands");
  endtask

  task automatic check_regs();
    /*verilator no_inline_task*/
    if (mode !== m.mode) fail($sformatf("mode %s, expected %s", mode.name(), m.mode.name()));
    if (cause !== m.cause) fail($sformatf("cause %s, expected %s", cause.name(), m.cause.name()));
    if (core_rst_n !== m.rst_n)
      fail($sformatf("core reset_n %b, expected %b", core_rst_n, m.rst_n));
    if (core_live !== m.rst_n) fail("core live differs from the core reset");
    if (flush !== !m.rst_n) fail("flush differs from the core reset");
    if (fetch_en !== m.fetch_en)
      fail($sformatf("fetch enable %b, expected %b", fetch_en, m.fetch_en));
    if (restore !== m.restore) begin
      fail($sformatf("restore %h, expected %h", restore, m.restore));
    end
    if (ckpt_clear !== m.clear || clear !== m.clear) begin
      fail($sformatf("clears %b %b, expected %b", ckpt_clear, clear, m.clear));
    end
    if (count !== m.count) fail($sformatf("count %b, expected %b", count, m.count));
    if (alarm_rollback !== m.alarm_rollback) begin
      fail($sformatf("rollback alarm %b, expected %b", alarm_rollback, m.alarm_rollback));
    end
    if (alarm_fatal !== m.alarm_fatal) begin
      fail($sformatf("fatal alarm %b, expected %b", alarm_fatal, m.alarm_fatal));
    end
    if ((mode == MODE_STOPPED || mode == MODE_FATAL) && core_rst_n !== 1'b0) begin
      fail("cores not held in reset");
    end
  endtask

  // Events seen, for the end-of-test tally
  int unsigned seen[string];

  function automatic void note(input string name);
    if (seen.exists(name)) seen[name]++;
    else seen[name] = 1;
  endfunction

  function automatic void tally(input plan_t p);
    bit draining;
    draining = model_draining(m);
    if (p.start) note(m.mode == MODE_FATAL ? "start from FATAL" : "start from STOPPED");
    if (p.resume) note("resume");
    if (p.to_fatal) begin
      note($sformatf("FATAL from %s", m.mode.name()));
      note($sformatf("cause %s", p.cause.name()));
    end
    if (p.rollback) begin
      note(
          m.mode == MODE_RUN ? "rollback in RUN" :
           draining ? "rollback in DRAIN" : "rollback in RESTORE");
      if (cmd.stop) note("flag with STOP");
    end
    if (p.stop_drain) note(m.mode == MODE_RUN ? "STOP in RUN" : "STOP in RESTORE");
    if (p.drain_wait && cmd.stop) note("STOP in DRAIN");
    if (p.drain_wait && m.held + 1 >= RESET_CYCLES) note("drain waits for the ports");
    if (p.to_stopped) note("drain ends in STOPPED");
    if (p.release_run) note("release");
    if (p.progress_clear && m.retry != 0) note("progress clears the retries");
    if (p.capture) note("first capture");
  endfunction

  // Rollback time, measured on the design's own fetch enable when nothing was in flight
  bit          timing;
  bit          timing_busy;
  longint      timing_start;
  int unsigned timed_rollbacks;
  longint      longest_rollback;

  task automatic watch_rollback(input plan_t p);
    /*verilator no_inline_task*/
    if (p.rollback) begin
      timing = 1;
      timing_busy = fetch_busy || data_busy;
      timing_start = cycle;
    end else if (timing) begin
      if (fetch_busy || data_busy) timing_busy = 1;
      if (fetch_en === 1'b1) begin
        if (!timing_busy) begin
          timed_rollbacks++;
          if (cycle - timing_start + 1 > longest_rollback)
            longest_rollback = cycle - timing_start + 1;
          if (cycle - timing_start + 1 > ROLLBACK_LIMIT) begin
            fail($sformatf("rollback took %0d cycles", cycle - timing_start + 1));
          end
        end
        timing = 0;
      end else if (mode != MODE_RECOVER) begin
        timing = 0;
      end
    end
  endtask

  // One cycle with the inputs as driven
  task automatic step();
    /*verilator no_inline_task*/
    plan_t p;
    @(negedge clk);
    p = decide(m);
    if (rst_n) check_comb(p);
    @(posedge clk);
    if (rst_n) begin
      tally(p);
      m = advance(m, p);
    end
    cycle++;
    #(DRIVE_DELAY);
    check_regs();
    if (rst_n) watch_rollback(p);
    if (ckpt_clear) begin
      for (int word = 0; word < STATE_WORDS; word++) ckpt_words[word] = '0;
      ckpt_pc   = cfg.boot_addr;
      bad_entry = -1;
    end
  endtask

  task automatic idle();
    /*verilator no_inline_task*/
    cmd = '0;
    flag = 1'b0;
    fatal_stim = '0;
    record = 1'b0;
    fetch_busy = 1'b0;
    data_busy = 1'b0;
  endtask

  task automatic apply_reset(input int unsigned cycles);
    /*verilator no_inline_task*/
    rst_n = 1'b0;
    m = model_reset_state();
    timing = 0;
    repeat (cycles) step();
    rst_n = 1'b1;
  endtask

  function automatic cfg_t random_cfg();
    cfg_t value;
    value = $bits(cfg_t)'({rand64(), rand64(), rand64(), rand64()});
    case (below(
        4
    ))
      0: value.retry_limit = '0;
      1, 2: value.retry_limit = RETRY_W'(1 + below(4));
      default: value.retry_limit = RETRY_W'(below(16));
    endcase
    case (below(
        6
    ))
      0: value.progress = '0;
      1: value.progress = 16'd1;
      2: value.progress = PROGRESS_W'(2 + below(6));
      3: value.progress = PROGRESS_W'(10 + below(40));
      4: value.progress = PROGRESS_RESET;
      default: value.progress = PROGRESS_W'(below(200));
    endcase
    case (below(
        6
    ))
      0: value.drain_timeout = TIMEOUT_W'(below(3));
      1: value.drain_timeout = TIMEOUT_W'(3 + below(8));
      2: value.drain_timeout = TIMEOUT_W'(10 + below(60));
      3: value.drain_timeout = TIMEOUT_RESET;
      4: value.drain_timeout = '1;
      default: value.drain_timeout = TIMEOUT_W'(below(300));
    endcase
    return value;
  endfunction

  task automatic wait_mode(input mode_e target, input int unsigned limit, input string what);
    /*verilator no_inline_task*/
    for (int unsigned waited = 0; mode != target; waited++) begin
      if (waited == limit)
        fail($sformatf("%s: no %s after %0d cycles", what, target.name(), limit));
      step();
    end
  endtask

  // Random traffic in segments, each with its own rates of flags, STOP, fatal conditions and
  // port activity
  typedef struct {
    int unsigned flag_rate;
    int unsigned stop_rate;
    int unsigned fatal_rate;
    int unsigned busy_rate;
    int unsigned busy_max;
    int unsigned record_percent;
    int unsigned idle_max;
    int unsigned reset_rate;
  } profile_t;

  function automatic profile_t random_profile(input bit resets);
    profile_t profile;
    int unsigned flag_rates[5] = '{0, 2, 10, 40, 200};
    int unsigned stop_rates[3] = '{0, 3, 15};
    int unsigned fatal_rates[4] = '{0, 0, 1, 5};
    int unsigned busy_rates[3] = '{0, 20, 120};
    int unsigned busy_lengths[3] = '{3, 20, 90};
    int unsigned record_percents[3] = '{10, 50, 95};
    profile.flag_rate = flag_rates[below(5)];
    profile.stop_rate = stop_rates[below(3)];
    profile.fatal_rate = fatal_rates[below(4)];
    profile.busy_rate = busy_rates[below(3)];
    profile.busy_max = busy_lengths[below(3)];
    profile.record_percent = record_percents[below(3)];
    profile.idle_max = 1 + below(12);
    profile.reset_rate = resets ? 1 + below(3) : 0;
    return profile;
  endfunction

  int unsigned busy_left;
  int unsigned busy_which;
  int unsigned idle_left;

  task automatic random_cycle(input profile_t profile);
    /*verilator no_inline_task*/
    idle();
    if (busy_left != 0) begin
      busy_left--;
    end else if (per_mille(profile.busy_rate)) begin
      busy_left  = 1 + below(profile.busy_max);
      busy_which = 1 + below(3);
    end
    fetch_busy = (busy_left != 0) && busy_which[0];
    data_busy  = (busy_left != 0) && busy_which[1];
    if (per_mille(20)) replay_valid = !replay_valid;

    if (m.mode == MODE_STOPPED || m.mode == MODE_FATAL) begin
      if (idle_left != 0) begin
        idle_left--;
        if (per_mille(50)) cfg = random_cfg();
        if (per_mille(20)) cmd.stop = 1'b1;
      end else if (!fetch_busy && !data_busy) begin
        if (m.mode == MODE_FATAL || below(2) == 0) cmd.start = 1'b1;
        else cmd.resume = 1'b1;
        idle_left = below(profile.idle_max);
        if (per_mille(30)) bad_entry = below(STATE_WORDS + 1);
      end
      flag = per_mille(profile.flag_rate);
    end else begin
      flag = per_mille((m.mode == MODE_RUN) ? profile.flag_rate : profile.flag_rate / 4);
      if (per_mille(profile.stop_rate)) cmd.stop = 1'b1;
      else if (per_mille(2)) cmd.start = 1'b1;
      else if (per_mille(2)) cmd.resume = 1'b1;
      if (per_mille(2) && bad_entry < 0) bad_entry = below(STATE_WORDS + 1);
    end

    // STOPPED lasts a few cycles only, so conditions come more often there
    if (per_mille((m.mode == MODE_STOPPED) ? 10 * profile.fatal_rate : profile.fatal_rate)) begin
      if (below(2) == 0) fatal_stim = fatal_t'(1 << below($bits(fatal_t)));
      else fatal_stim = fatal_t'(below(1 << $bits(fatal_t)));
    end
    if (m.mode == MODE_RUN && !flag && !cmd.stop && fatal_stim == '0 && below(
            100
        ) < profile.record_percent) begin
      record = 1'b1;
      ckpt_words[below(STATE_WORDS)] = DATA_W'(rand64());
      if (below(4) == 0) ckpt_pc = DATA_W'(rand64());
    end
  endtask

  task automatic run_random(input int unsigned cycles, input bit resets);
    /*verilator no_inline_task*/
    profile_t profile;
    for (int unsigned index = 0; index < cycles; index++) begin
      if (index % SEGMENT_CYCLES == 0) profile = random_profile(resets);
      random_cycle(profile);
      if (per_mille(profile.reset_rate) && below(4) == 0) begin
        note("reset under traffic");
        apply_reset(1 + below(3));
        idle();
      end
      step();
    end
  endtask

  task automatic check_tally(input string names[$]);
    /*verilator no_inline_task*/
    foreach (names[index]) begin
      if (!seen.exists(names[index])) fail($sformatf("never seen: %s", names[index]));
    end
    foreach (seen[name]) $display("%6d  %s", seen[name], name);
    $display("%0d timed rollbacks, longest %0d cycles (limit %0d)", timed_rollbacks,
             longest_rollback, ROLLBACK_LIMIT);
    if (timed_rollbacks == 0) fail("no rollback timed");
  endtask

  task automatic test_random();
    /*verilator no_inline_task*/
    run_random(RANDOM_CYCLES, 1'b0);
    check_tally('{"start from STOPPED", "start from FATAL", "resume", "FATAL from MODE_STOPPED",
                "FATAL from MODE_RUN", "FATAL from MODE_RECOVER", "cause CAUSE_RETRY",
                "cause CAUSE_CKPT_PARITY", "cause CAUSE_DRAIN_TIMEOUT", "cause CAUSE_DEVICE_RECORD",
                "rollback in RUN", "rollback in DRAIN", "rollback in RESTORE", "flag with STOP",
                "STOP in RUN", "STOP in DRAIN", "STOP in RESTORE", "drain waits for the ports",
                "drain ends in STOPPED", "release", "progress clears the retries", "first capture"
                });
  endtask

  task automatic test_reset_traffic();
    /*verilator no_inline_task*/
    run_random(RESET_TRAFFIC_CYCLES, 1'b1);
    check_tally('{"reset under traffic", "release", "rollback in RUN", "FATAL from MODE_RUN"});
  endtask

  // Directed cases, each checked by the model and by the rule it shows
  task automatic boot();
    /*verilator no_inline_task*/
    idle();
    cmd.start = 1'b1;
    step();
    idle();
    wait_mode(MODE_RUN, ROLLBACK_LIMIT, "boot");
  endtask

  task automatic directed_rollback();
    /*verilator no_inline_task*/
    restore_t writes [$];
    int       cycles;
    repeat (5) step();
    flag = 1'b1;
    step();
    flag   = 1'b0;
    cycles = 1;
    if (alarm_rollback !== 1'b1 || count.rollback !== 1'b1 || count.mismatch !== 1'b1) begin
      fail("rollback not counted in the cycle after the flag");
    end
    if (core_rst_n !== 1'b0) fail("core reset not asserted in the cycle after the flag");
    while (fetch_en !== 1'b1) begin
      if (restore.valid) writes.push_back(restore);
      if (cycles > ROLLBACK_LIMIT) fail("no release");
      step();
      cycles++;
      if (alarm_rollback !== 1'b0 && fetch_en !== 1'b1) fail("rollback alarm longer than a cycle");
    end
    if (writes.size() != STATE_WORDS + 1) fail($sformatf("%0d restore writes", writes.size()));
    foreach (writes[index]) begin
      if (index < STATE_WORDS) begin
        if (writes[index].pc || writes[index].index != INDEX_W'(index) ||
            writes[index].data != ckpt_words[index]) begin
          fail($sformatf("restore write %0d is %h", index, writes[index]));
        end
      end else if (!writes[index].pc || writes[index].data != ckpt_pc) begin
        fail($sformatf("restore of the PC is %h", writes[index]));
      end
    end
    $display("flag to fetch enable: %0d cycles", cycles);
    if (cycles > ROLLBACK_LIMIT) fail("rollback too long");
  endtask

  // A second flag and a STOP in the drain, then a STOP alone in RUN
  task automatic directed_drain_events();
    /*verilator no_inline_task*/
    flag = 1'b1;
    #(DRIVE_DELAY);
    if (first_capture !== 1'b1) fail("first flag after the release not captured");
    step();
    if (first_capture !== 1'b0 || mode != MODE_RECOVER) fail("second flag captured");
    step();
    idle();
    cmd.stop = 1'b1;
    step();
    idle();
    wait_mode(MODE_STOPPED, 10, "STOP in DRAIN");
    cmd.resume = 1'b1;
    step();
    idle();
    wait_mode(MODE_RUN, ROLLBACK_LIMIT, "resume");
    cmd.stop = 1'b1;
    #(DRIVE_DELAY);
    if (u_run !== 1'b0) fail("stage U open beside STOP");
    step();
    idle();
    if (alarm_rollback || count != '0 || core_rst_n) fail("STOP in RUN counted or did not reset");
    wait_mode(MODE_STOPPED, 10, "STOP in RUN");
    cmd.resume = 1'b1;
    step();
    idle();
    wait_mode(MODE_RUN, ROLLBACK_LIMIT, "resume");
  endtask

  task automatic directed_flag_stop();
    /*verilator no_inline_task*/
    bit restored;
    restored = 0;
    flag = 1'b1;
    cmd.stop = 1'b1;
    step();
    idle();
    if (alarm_rollback !== 1'b1 || count.rollback !== 1'b1) fail("flag with STOP not counted");
    for (int unsigned waited = 0; mode != MODE_STOPPED; waited++) begin
      if (restore.valid || core_rst_n) restored = 1;
      if (waited > ROLLBACK_LIMIT) fail("flag with STOP does not stop");
      step();
    end
    if (restored) fail("flag with STOP restored the cores");
  endtask

  task automatic directed_stop_in_restore();
    /*verilator no_inline_task*/
    for (
        int offset = 0;
        offset <= LAST_STEP;
        offset += (offset < 3 || offset > LAST_STEP - 3) ? 1 : 7
    ) begin
      idle();
      cmd.resume = 1'b1;
      step();
      idle();
      wait_mode(MODE_RECOVER, 1, "resume");
      while (core_rst_n !== 1'b1) step();
      repeat (offset) step();
      if (mode != MODE_RECOVER) fail("restore ended early");
      cmd.stop = 1'b1;
      step();
      idle();
      if (core_rst_n !== 1'b0 || mode != MODE_RECOVER || fetch_en) begin
        fail($sformatf("STOP at restore cycle %0d did not reset the cores at once", offset));
      end
      wait_mode(MODE_STOPPED, 10, "STOP in RESTORE");
    end
  endtask

  task automatic directed_retry();
    /*verilator no_inline_task*/
    cfg.retry_limit = 4'd2;
    cfg.progress = 16'd4;
    cmd.start = 1'b1;
    step();
    idle();
    wait_mode(MODE_RUN, ROLLBACK_LIMIT, "boot");
    for (int round = 0; round < 2; round++) begin
      flag = 1'b1;
      step();
      idle();
      if (mode != MODE_RECOVER) fail($sformatf("rollback %0d of 2 not taken", round + 1));
      wait_mode(MODE_RUN, ROLLBACK_LIMIT, "rollback");
    end

    // Four verified records clear the retries, so two more rollbacks are allowed
    repeat (4) begin
      record = 1'b1;
      step();
    end
    idle();
    for (int round = 0; round < 2; round++) begin
      flag = 1'b1;
      step();
      idle();
      if (mode != MODE_RECOVER) fail("retries not cleared by progress");
      wait_mode(MODE_RUN, ROLLBACK_LIMIT, "rollback");
    end

    flag = 1'b1;
    step();
    idle();
    if (mode != MODE_FATAL || cause != CAUSE_RETRY || alarm_fatal != 2'b10) begin
      fail("retry limit did not end FATAL");
    end
    if (alarm_rollback || count.rollback || !count.mismatch)
      fail("retry flag counted as a rollback");
  endtask

  task automatic directed_fatal_causes();
    /*verilator no_inline_task*/
    cause_e causes[7] = '{
        CAUSE_DEVICE_RECORD,
        CAUSE_STORE_UNPAIRED,
        CAUSE_CONFIG,
        CAUSE_REPLAY_MISMATCH,
        CAUSE_REPLAY_PARITY,
        CAUSE_QUEUE_PARITY,
        CAUSE_CKPT_PARITY
    };
    for (int bit_index = 0; bit_index < 7; bit_index++) begin
      idle();
      cfg.retry_limit = 4'd5;
      cmd.start = 1'b1;
      step();
      idle();
      if (cause != CAUSE_NONE || !ckpt_clear || !clear) fail("START did not clear the cause");
      wait_mode(MODE_RUN, ROLLBACK_LIMIT, "boot");
      flag = 1'b1;
      fatal_stim = fatal_t'((1 << bit_index) | (below(1 << 7) & ((1 << bit_index) - 1)));
      step();
      idle();
      if (mode != MODE_FATAL || cause != causes[bit_index] || core_rst_n) begin
        fail($sformatf("fatal bit %0d: mode %s cause %s", bit_index, mode.name(), cause.name()));
      end
      if (count.mismatch || alarm_rollback) fail("flag acted on beside a fatal condition");

      // Further conditions, flags and commands other than START change nothing
      fatal_stim = fatal_t'(below(1 << 7));
      flag = 1'b1;
      cmd.stop = 1'b1;
      step();
      idle();
      cmd.resume = 1'b1;
      step();
      idle();
      if (mode != MODE_FATAL || cause != causes[bit_index]) fail("FATAL left without START");
    end
  endtask

  // A drain that lasts DRAIN_TIMEOUT cycles ends FATAL, so a setting below 2 ends every drain
  task automatic rollback_with_timeout(input int timeout, input bit busy, output int drained);
    /*verilator no_inline_task*/
    idle();
    cfg.drain_timeout = TIMEOUT_W'(timeout);
    cfg.retry_limit = 4'd5;
    cmd.start = 1'b1;
    step();
    idle();
    wait_mode(MODE_RUN, ROLLBACK_LIMIT, "boot");
    flag = 1'b1;
    step();
    flag = 1'b0;
    data_busy = busy;
    drained = 0;
    while (mode == MODE_RECOVER && !core_rst_n) begin
      if (drained > timeout + 2) fail("drain does not end");
      step();
      drained++;
    end
    idle();
  endtask

  task automatic directed_drain_timeout();
    /*verilator no_inline_task*/
    int drained;
    rollback_with_timeout(6, 1'b1, drained);
    if (mode != MODE_FATAL || cause != CAUSE_DRAIN_TIMEOUT || drained != 6) begin
      fail($sformatf("time-out 6: %s %s after %0d cycles", mode.name(), cause.name(), drained));
    end
    rollback_with_timeout(1, 1'b0, drained);
    if (mode != MODE_FATAL || cause != CAUSE_DRAIN_TIMEOUT || drained != 1) begin
      fail("time-out 1 did not end the drain FATAL");
    end
    rollback_with_timeout(2, 1'b0, drained);
    if (mode != MODE_RECOVER || drained != 2) fail("time-out 2 did not let the drain end");
    wait_mode(MODE_RUN, ROLLBACK_LIMIT, "rollback");

    // A mismatch at the retry limit beside other fatal conditions gives RETRY, the lowest code
    cfg.retry_limit = 4'd0;
    flag = 1'b1;
    fatal_stim = fatal_t'(1 + below(127));
    step();
    idle();
    if (mode != MODE_FATAL || cause != CAUSE_RETRY || !count.mismatch) begin
      fail("mismatch at the retry limit beside a fatal condition");
    end
  endtask

  task automatic test_directed();
    /*verilator no_inline_task*/
    cfg = random_cfg();
    cfg.retry_limit = 4'd8;
    cfg.drain_timeout = TIMEOUT_RESET;
    idle();

    // Flags and STOP in STOPPED are ignored
    flag = 1'b1;
    cmd.stop = 1'b1;
    step();
    idle();
    if (mode != MODE_STOPPED || count != '0) fail("flag in STOPPED acted on");

    boot();
    directed_rollback();
    directed_drain_events();
    directed_flag_stop();
    directed_stop_in_restore();

    // A fatal condition in STOPPED
    fatal_stim.replay_parity = 1'b1;
    step();
    idle();
    if (mode != MODE_FATAL || cause != CAUSE_REPLAY_PARITY) fail("fatal condition in STOPPED");

    directed_retry();
    directed_fatal_causes();
    directed_drain_timeout();
  endtask

  initial begin
    cycle = 0;
    timing = 0;
    timed_rollbacks = 0;
    longest_rollback = 0;
    busy_left = 0;
    busy_which = 0;
    idle_left = 0;
    bad_entry = -1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng_state = 64'h9E37_79B9_7F4A_7C15 ^ (64'(seed) << 1);
    void'(rand64());
    $display("test %s, seed %0d, STATE_WORDS %0d", test_name, seed, STATE_WORDS);

    fill_checkpoint();
    cfg = random_cfg();
    replay_valid = 1'b0;
    idle();
    apply_reset(3);

    case (test_name)
      "random": test_random();
      "reset_traffic": test_reset_traffic();
      "directed": test_directed();
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    $display("TEST PASSED");
    $finish;
  end

endmodule
