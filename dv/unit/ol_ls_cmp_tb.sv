// Unit testbench of the lockstep comparator and its delay line

module ol_ls_cmp_tb
  import ol_ls_pkg::*;
#(
    parameter int unsigned DELAY = 2
);

  localparam realtime CLK_HALF = 7.812ns;
  localparam realtime DRIVE_DELAY = 1ns;
  localparam int unsigned RANDOM_CYCLES = 20_000;

  // Stimulus
  logic                        clk;
  logic                        rst_n;
  sample_t                     primary;
  core_out_t                   shadow;
  inject_t                     inject;
  logic                        first_capture;
  logic                        first_clear;
  logic        [   ADDR_W-1:0] ckpt_pc;

  // Responses
  sample_t                     stage_u;
  logic                        flag;
  group_mask_t                 mask;
  logic                        inject_done;
  group_mask_t                 inject_mask;
  logic                        first_valid;
  group_mask_t                 first_mask;
  logic        [COUNTER_W-1:0] first_cycle;
  logic        [   ADDR_W-1:0] first_pc;

  ol_ls_cmp u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .primary_i      (primary),
      .shadow_i       (shadow),
      .inject_i       (inject),
      .stage_u_o      (stage_u),
      .flag_o         (flag),
      .mask_o         (mask),
      .inject_done_o  (inject_done),
      .inject_mask_o  (inject_mask),
      .first_capture_i(first_capture),
      .first_clear_i  (first_clear),
      .ckpt_pc_i      (ckpt_pc),
      .first_valid_o  (first_valid),
      .first_mask_o   (first_mask),
      .first_cycle_o  (first_cycle),
      .first_pc_o     (first_pc)
  );

  // Delay line on a stream of its own
  sample_t line_in;
  sample_t line_out;

  ol_ls_delay #(
      .STAGES(DELAY),
      .T     (sample_t)
  ) u_delay (
      .clk_i (clk),
      .rst_ni(rst_n),
      .d_i   (line_in),
      .q_o   (line_out)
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

  function automatic bit chance(input int unsigned percent);
    return (rand64() % 64'd100) < 64'(percent);
  endfunction

  // Group vectors, bit 0 at the least significant bit of each group's struct
  typedef logic [127:0] group_vec_t;

  function automatic group_vec_t group_vec(input core_out_t out, input int unsigned group);
    case (group)
      GROUP_FETCH:  return group_vec_t'(out.fetch);
      GROUP_DATA:   return group_vec_t'(out.data);
      GROUP_RETIRE: return group_vec_t'(out.retire);
      default:      return group_vec_t'(out.status);
    endcase
  endfunction

  function automatic core_out_t flip_bit(input core_out_t out, input int unsigned group,
                                         input int unsigned index);
    core_out_t flipped;
    flipped = out;
    case (group)
      GROUP_FETCH:  flipped.fetch[index] = !out.fetch[index];
      GROUP_DATA:   flipped.data[index] = !out.data[index];
      GROUP_RETIRE: flipped.retire[index] = !out.retire[index];
      default:      flipped.status[index] = !out.status[index];
    endcase
    return flipped;
  endfunction

  // Reference, evaluated on the values driven before each edge
  group_mask_t                  model_mask;
  bit                           model_flag;
  bit                           model_ignore;
  bit                           model_done;
  group_mask_t                  model_inject_mask;
  bit                           model_first_valid;
  group_mask_t                  model_first_mask;
  longint unsigned              model_first_cycle;
  logic            [ADDR_W-1:0] model_first_pc;
  longint unsigned              model_cycle;
  bit                           model_captured;
  sample_t                      model_stage_u;

  task automatic model_reset();
    /*verilator no_inline_task*/
    model_mask = '0;
    model_flag = 1'b0;
    model_ignore = 1'b0;
    model_done = 1'b0;
    model_inject_mask = '0;
    model_first_valid = 1'b0;
    model_first_mask = '0;
    model_first_cycle = 0;
    model_first_pc = '0;
    model_cycle = 0;
    model_captured = 1'b0;
    model_stage_u = '0;
  endtask

  function automatic group_mask_t compare(input sample_t p, input core_out_t s, input inject_t inj);
    group_mask_t result;
    core_out_t   shadow_side;
    shadow_side = s;
    if (inj.valid && inj.bit_index < group_bits(inj.group)) begin
      shadow_side = flip_bit(s, inj.group, inj.bit_index);
    end
    for (int unsigned group = 0; group < GROUPS; group++) begin
      result[group] = group_vec(p.out, group) != group_vec(shadow_side, group);
    end
    return result;
  endfunction

  task automatic model_step();
    /*verilator no_inline_task*/
    group_mask_t raw;
    bit          skip;
    raw = compare(primary, shadow, inject);

    // The clear pulse's CLEAR access was in the last cycle, and a capture in that cycle or in
    // this one is set after the clear
    if (first_capture) begin
      model_first_valid = 1'b1;
      model_first_mask = model_mask;
      model_first_cycle = model_cycle;
      model_first_pc = ckpt_pc;
    end else if (first_clear && !model_captured) begin
      model_first_valid = 1'b0;
      model_first_mask = '0;
      model_first_cycle = '0;
      model_first_pc = '0;
    end
    model_captured = first_capture;
    if (inject.valid) begin
      model_inject_mask = raw;
    end
    model_done = inject.valid;

    skip = model_ignore && !primary.under_reset;
    model_flag = (raw != 0) && !skip;
    model_ignore = model_flag || skip;
    model_mask = raw;
    model_stage_u = primary;
    model_cycle++;
  endtask

  task automatic check_outputs();
    /*verilator no_inline_task*/
    if (flag !== model_flag) fail($sformatf("flag %b, expected %b", flag, model_flag));
    if (mask !== model_mask) fail($sformatf("mask %b, expected %b", mask, model_mask));
    if (stage_u !== model_stage_u) fail("stage U sample differs");
    if (inject_done !== model_done) fail("inject done");
    if (inject_mask !== model_inject_mask) begin
      fail($sformatf("inject mask %b, expected %b", inject_mask, model_inject_mask));
    end
    if (first_valid !== model_first_valid || first_mask !== model_first_mask ||
        first_cycle !== COUNTER_W'(model_first_cycle) || first_pc !== model_first_pc) begin
      fail($sformatf(
           "first record %b %b %0d %h, expected %b %b %0d %h",
           first_valid,
           first_mask,
           first_cycle,
           first_pc,
           model_first_valid,
           model_first_mask,
           COUNTER_W'(model_first_cycle),
           model_first_pc
           ));
    end
  endtask

  // One cycle with the inputs as driven
  int unsigned flags_seen;
  int unsigned ignored_seen;

  sample_t line_model[$];

  task automatic step();
    /*verilator no_inline_task*/
    @(posedge clk);
    line_model.push_back(line_in);
    if (rst_n) begin
      if (compare(primary, shadow, inject) != 0 && model_ignore && !primary.under_reset) begin
        ignored_seen++;
      end
      model_step();
    end
    cycle++;
    #(DRIVE_DELAY);
    check_outputs();
    if (line_out !== line_model.pop_front()) fail("delay line output");
    line_in = random_sample();
    if (flag) flags_seen++;
  endtask

  function automatic sample_t random_sample();
    sample_t sample;
    sample = $bits(sample_t)'({rand64(), rand64(), rand64(), rand64()});
    return sample;
  endfunction

  task automatic drive_idle();
    /*verilator no_inline_task*/
    primary = random_sample();
    primary.under_reset = 1'b0;
    shadow = primary.out;
    inject = '0;
    first_capture = 1'b0;
    first_clear = 1'b0;
    ckpt_pc = ADDR_W'(rand64());
  endtask

  // Random traffic, mostly matching, with mismatches, core resets, injections and captures
  task automatic test_random();
    /*verilator no_inline_task*/
    int unsigned reset_left;
    reset_left = 0;
    for (int unsigned i = 0; i < RANDOM_CYCLES; i++) begin
      drive_idle();
      if (reset_left != 0) begin
        reset_left--;
      end else if (chance(2)) begin
        reset_left = int'(rand64() % 64'd6) + 1;
      end
      primary.under_reset = reset_left != 0;
      if (chance(8)) begin
        int unsigned group;
        group  = int'(rand64() % 64'(GROUPS));
        shadow = flip_bit(shadow, group, int'(rand64() % 64'(group_bits(2'(group)))));
        if (chance(30)) shadow = random_sample().out;
      end
      if (!inject_done && !inject.valid && chance(3)) begin
        inject.valid = 1'b1;
        inject.group = 2'(rand64());
        inject.bit_index = BIT_INDEX_W'(rand64() % 64'(group_bits(inject.group)));
      end
      first_capture = flag && chance(50);
      first_clear = chance(2);
      step();
      inject = '0;
    end
    if (flags_seen == 0 || ignored_seen == 0) fail("no flag or no ignored mismatch seen");
    $display("%0d flags, %0d ignored mismatches", flags_seen, ignored_seen);
  endtask

  task automatic cancel_named(input int unsigned group, input int unsigned index);
    /*verilator no_inline_task*/
    drive_idle();
    primary.under_reset = 1'b1;
    case (group)
      GROUP_FETCH:  shadow.fetch.valid = !primary.out.fetch.valid;
      GROUP_DATA:   shadow.data.valid = !primary.out.data.valid;
      GROUP_RETIRE: shadow.retire.valid = !primary.out.retire.valid;
      default:      shadow.status.sleep = !primary.out.status.sleep;
    endcase
    inject = '{valid: 1'b1, group: 2'(group), bit_index: BIT_INDEX_W'(index)};
    step();
    drive_idle();
    step();
    if (inject_mask !== '0)
      fail($sformatf("group %0d bit %0d by name not cancelled", group, index));
  endtask

  // Every bit of every group, alone on equal sides. A flip placed in the shadow by hand at the
  // same bit cancels the injection, which checks the bit numbering.
  task automatic test_inject_walk();
    /*verilator no_inline_task*/
    for (int unsigned group = 0; group < GROUPS; group++) begin
      for (int unsigned index = 0; index < group_bits(2'(group)); index++) begin
        for (int unsigned cancel = 0; cancel < 2; cancel++) begin
          drive_idle();
          primary.under_reset = 1'b1;
          if (cancel != 0) shadow = flip_bit(shadow, group, index);
          inject = '{valid: 1'b1, group: 2'(group), bit_index: BIT_INDEX_W'(index)};
          step();
          drive_idle();
          primary.under_reset = 1'b1;
          step();
          if (inject_mask !== ((cancel != 0) ? group_mask_t'(0) : group_mask_t'(1 << group))) begin
            fail($sformatf(
                 "group %0d bit %0d cancel %0d: inject mask %b", group, index, cancel, inject_mask
                 ));
          end
        end
      end
    end

    // The valid bits and a status field by name
    cancel_named(GROUP_FETCH, 32);
    cancel_named(GROUP_DATA, DATA_BITS - 1);
    cancel_named(GROUP_RETIRE, RETIRE_BITS - 1);
    cancel_named(GROUP_STATUS, 1);
    if (flags_seen != FETCH_BITS + DATA_BITS + RETIRE_BITS + STATUS_BITS) begin
      fail($sformatf("%0d flags from the walk", flags_seen));
    end
  endtask

  task automatic mismatch(input int unsigned group, input bit under_reset);
    /*verilator no_inline_task*/
    drive_idle();
    primary.under_reset = under_reset;
    shadow = flip_bit(shadow, group, int'(rand64() % 64'(group_bits(2'(group)))));
    step();
  endtask

  task automatic match(input bit under_reset);
    /*verilator no_inline_task*/
    drive_idle();
    primary.under_reset = under_reset;
    step();
  endtask

  // A flag opens a window of ignored mismatches that lasts until the first compare under the
  // new core reset. That compare flags again if it mismatches, so every round flags twice.
  task automatic test_ignore_window();
    /*verilator no_inline_task*/
    int unsigned rounds;
    rounds = 0;
    for (int unsigned group = 0; group < GROUPS; group++) begin
      for (int unsigned length = 1; length <= 4; length++) begin
        // a run of mismatches, then matches and mismatches inside the window
        repeat (length + 1) mismatch(group, 1'b0);
        match(1'b0);
        mismatch(group, 1'b0);

        // an injection inside the window is recorded but does not flag
        drive_idle();
        inject = '{
            valid: 1'b1,
            group: 2'(group),
            bit_index: BIT_INDEX_W'(rand64() % 64'(group_bits(2'(group))))
        };
        step();
        inject = '0;
        match(1'b0);
        if (inject_mask !== group_mask_t'(1 << group)) fail("injection inside the window");

        // the compare under reset closes the window, or flags and opens a new one
        if (length % 2 == 0) begin
          mismatch(group, 1'b1);
          mismatch(group, 1'b0);
        end else begin
          match(1'b1);
          mismatch(group, 1'b0);
        end
        match(1'b1);
        match(1'b0);
        rounds++;
      end
    end
    if (flags_seen != 2 * rounds) fail($sformatf("%0d flags in %0d rounds", flags_seen, rounds));
    if (ignored_seen == 0) fail("no ignored mismatch");
  endtask

  task automatic expect_record(input string name, input bit valid, input group_mask_t mask_want,
                               input longint unsigned cycle_want, input logic [ADDR_W-1:0] pc_want);
    /*verilator no_inline_task*/
    if (first_valid !== valid || first_mask !== mask_want ||
        first_cycle !== COUNTER_W'(cycle_want) || first_pc !== pc_want) begin
      fail($sformatf(
           "%s: first record %b %b %0d %h, expected %b %b %0d %h",
           name,
           first_valid,
           first_mask,
           first_cycle,
           first_pc,
           valid,
           mask_want,
           COUNTER_W'(cycle_want),
           pc_want
           ));
    end
  endtask

  // CLEAR with its access at an offset from the capture cycle f, on a record already set, and
  // its pulse one cycle after the access. A CLEAR of access f or earlier comes before the
  // capture of f, which is kept, as the counters keep the mismatch of f. A CLEAR of access
  // f + 1 clears it.
  task automatic test_first_clear();
    /*verilator no_inline_task*/
    logic            [ADDR_W-1:0] pc;
    longint unsigned              capture_cycle;
    int unsigned                  group;
    string                        name;

    for (int offset = -2; offset <= 1; offset++) begin
      // an older record to clear
      mismatch(GROUP_FETCH, 1'b1);
      drive_idle();
      first_capture = 1'b1;
      step();
      match(1'b1);
      if (!first_valid) fail("older record not set");

      // mismatch in f - 1, flagged and captured in f
      group = (offset + 2) % GROUPS;
      for (int cycle_index = -3; cycle_index <= 3; cycle_index++) begin
        drive_idle();
        primary.under_reset = 1'b1;
        if (cycle_index == -1) begin
          shadow = flip_bit(shadow, group, int'(rand64() % 64'(group_bits(2'(group)))));
        end
        if (cycle_index == 0) begin
          if (!flag) fail("no flag to capture");
          first_capture = 1'b1;
          pc = ckpt_pc;
          capture_cycle = longint'(cycle);
        end
        first_clear = cycle_index == offset + 1;
        step();
        if (offset == -2 && cycle_index == -1) begin
          expect_record("CLEAR at f - 2, before f", 1'b0, '0, 0, '0);
        end
      end

      if (offset < 0) name = $sformatf("CLEAR at f - %0d", -offset);
      else if (offset > 0) name = $sformatf("CLEAR at f + %0d", offset);
      else name = "CLEAR at f";
      if (offset <= 0) begin
        expect_record(name, 1'b1, group_mask_t'(1 << group), capture_cycle, pc);
      end else begin
        expect_record(name, 1'b0, '0, 0, '0);
      end
    end
  endtask

  initial begin
    cycle = 0;
    flags_seen = 0;
    ignored_seen = 0;
    rst_n = 1'b0;
    model_reset();
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng_state = 64'h9E37_79B9_7F4A_7C15 ^ (64'(seed) << 1);
    void'(rand64());
    $display("test %s, seed %0d", test_name, seed);

    drive_idle();
    line_in = random_sample();
    repeat (3) @(posedge clk);
    #(DRIVE_DELAY);
    check_outputs();
    if (line_out !== '0) fail("delay line not reset");
    repeat (DELAY - 1) line_model.push_back('0);
    rst_n = 1'b1;

    case (test_name)
      "random": test_random();
      "inject_walk": test_inject_walk();
      "ignore_window": test_ignore_window();
      "first_clear": test_first_clear();
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    $display("TEST PASSED");
    $finish;
  end

endmodule
