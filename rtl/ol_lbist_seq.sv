// Sequencer of the logic BIST. It owns the isolation and CUT reset handshakes and runs, in that
// order of priority, the reset sequence after rst_ni, the self-test runs and the entry and exit
// of external mode. A run keeps one command ready for the clock controller behind the one it
// has queued, so loads and captures follow each other with no idle cycle. The table is read one
// interval ahead, and each signature from the MISR is written back and compared with an expected
// value that is read while its interval is still shifting.

`include "ol_assert.svh"

module ol_lbist_seq
  import ol_lbist_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Configuration and requests
    input lbist_cfg_t cfg_i,
    input logic       start_i,
    input logic       abort_i,
    input logic       ext_enable_i,
    input logic       test_mode_i,

    // Interval table
    output logic       [INTERVAL_W-1:0] table_index_o,
    input  interval_t                   table_entry_i,
    output sig_write_t                  sig_write_o,

    // Status
    output run_result_t result_o,
    output logic        busy_o,
    output logic        pending_o,

    // CUT handshakes, acknowledges already synchronized
    output logic iso_req_o,
    input  logic iso_ack_i,
    output logic cut_rst_req_o,
    input  logic cut_rst_ack_i,

    // Clock controller
    output occ_cmd_t              occ_cmd_o,
    input  logic                  occ_ready_i,
    input  logic                  occ_idle_i,
    output logic                  occ_abort_o,
    input  logic                  ext_active_i,
    output logic     [RING_W-1:0] seed_o,

    // MISR
    input logic              sig_valid_i,
    input logic [MISR_W-1:0] signature_i
);

  localparam int unsigned WAIT_W = TIMEOUT_W + 1;

  typedef enum logic [3:0] {
    ST_IDLE    = 4'd0,
    ST_ISO     = 4'd1,
    ST_SCAN    = 4'd2,
    ST_DRAIN   = 4'd3,
    ST_RESUME  = 4'd4,
    ST_CUT_RST = 4'd5,
    ST_FINISH  = 4'd6,
    ST_ENTER   = 4'd7,
    ST_EXT     = 4'd8,
    ST_RELEASE = 4'd9
  } state_e;

  typedef enum logic [1:0] {
    MODE_RESET = 2'd0,
    MODE_RUN   = 2'd1,
    MODE_EXT   = 2'd2
  } mode_e;

  typedef enum logic [1:0] {
    READ_NONE     = 2'd0,
    READ_NEXT     = 2'd1,
    READ_EXPECTED = 2'd2
  } read_e;

  function automatic occ_cmd_t command(input occ_op_e op);
    occ_cmd_t cmd;
    cmd       = '0;
    cmd.valid = 1'b1;
    cmd.op    = op;
    return cmd;
  endfunction

  function automatic occ_cmd_t load(input logic seed, input logic compact, input logic last);
    occ_cmd_t cmd;
    cmd         = command(OCC_LOAD);
    cmd.seed    = seed;
    cmd.compact = compact;
    cmd.last    = last;
    return cmd;
  endfunction

  function automatic run_result_t timed_out(input logic iso, input run_result_t base);
    run_result_t result;
    result             = base;
    result.done        = 1'b1;
    result.verdict     = VERDICT_TIMEOUT;
    result.iso_timeout = iso;
    result.rst_timeout = !iso;
    return result;
  endfunction

  // Sequence state
  state_e                                   state_q;
  state_e                                   state_d;
  mode_e                                    mode_q;
  mode_e                                    mode_d;
  logic                                     busy_q;
  logic                                     busy_d;
  logic                                     background_q;
  logic                                     background_d;
  logic                                     aborted_q;
  logic                                     aborted_d;
  logic                                     iso_req_q;
  logic                                     iso_req_d;
  logic                                     cut_rst_req_q;
  logic                                     cut_rst_req_d;
  logic        [    WAIT_W-1:0]             wait_q;
  logic        [    WAIT_W-1:0]             wait_d;
  run_result_t                              result_q;
  run_result_t                              result_d;

  // Command issue
  occ_cmd_t                                 cmd_q;
  occ_cmd_t                                 cmd_d;
  logic                                     final_q;
  logic                                     final_d;
  logic        [INTERVAL_W-1:0]             interval_q;
  logic        [INTERVAL_W-1:0]             interval_d;
  logic        [   COUNT_W-1:0]             left_q;
  logic        [   COUNT_W-1:0]             left_d;
  logic        [    RING_W-1:0]             seed_q;
  logic        [    RING_W-1:0]             seed_d;

  // Table reads and signatures
  read_e                                    read_q;
  read_e                                    read_d;
  logic        [INTERVAL_W-1:0]             index_q;
  logic        [INTERVAL_W-1:0]             index_d;
  logic        [    RING_W-1:0]             next_seed_q;
  logic        [    RING_W-1:0]             next_seed_d;
  logic        [   COUNT_W-1:0]             next_count_q;
  logic        [   COUNT_W-1:0]             next_count_d;
  logic                                     next_valid_q;
  logic                                     next_valid_d;
  logic        [           1:0][MISR_W-1:0] expected_q;
  logic        [           1:0][MISR_W-1:0] expected_d;
  logic        [           1:0]             expected_count_q;
  logic        [           1:0]             expected_count_d;
  logic        [INTERVAL_W-1:0]             fill_interval_q;
  logic        [INTERVAL_W-1:0]             fill_interval_d;
  logic                                     fill_done_q;
  logic                                     fill_done_d;
  logic        [INTERVAL_W-1:0]             sig_interval_q;
  logic        [INTERVAL_W-1:0]             sig_interval_d;
  logic                                     sigs_done_q;
  logic                                     sigs_done_d;
  logic                                     fail_valid_q;
  logic                                     fail_valid_d;
  logic        [INTERVAL_W-1:0]             fail_interval_q;
  logic        [INTERVAL_W-1:0]             fail_interval_d;
  sig_write_t                               sig_write_q;
  sig_write_t                               sig_write_d;

  // Handshake waits
  // The acknowledges reach us two edges after the pin sampled them. Edge k of a wait (edge 0
  // being the rise of the request) therefore shows the pin at edge k-2, so the ack counts from
  // edge 3 on and the wait expires at edge TIMEOUT+2 with the pin low up to edge TIMEOUT.
  logic                                     waiting;
  logic                                     ack;
  logic                                     ack_seen;
  logic        [ TIMEOUT_W-1:0]             timeout;
  logic        [    WAIT_W-1:0]             wait_limit;
  logic                                     expired;

  always_comb begin
    if (state_q == ST_ISO) begin
      waiting = iso_req_q;
      ack     = iso_ack_i;
      timeout = (mode_q == MODE_RESET) ? TIMEOUT_RESET : cfg_i.iso_timeout;
    end else begin
      waiting = (state_q == ST_CUT_RST) && cut_rst_req_q;
      ack     = cut_rst_ack_i;
      timeout = (mode_q == MODE_RESET) ? TIMEOUT_RESET : cfg_i.rst_timeout;
    end
  end

  assign wait_limit = WAIT_W'(timeout) + WAIT_W'(1);
  assign ack_seen   = waiting && ack && (wait_q >= WAIT_W'(2));
  assign expired    = waiting && !ack_seen && !background_q && (wait_q == wait_limit);

  // Requests and commands
  logic run_fg;
  logic exit_request;
  logic abort_scan;
  logic accept;
  logic start_run;
  logic prefetch;

  assign run_fg = (mode_q == MODE_RUN) && busy_q && !background_q;
  assign exit_request = !(ext_enable_i && test_mode_i);
  assign abort_scan = abort_i && (state_q == ST_SCAN) && !aborted_q;

  always_comb begin
    occ_cmd_o       = cmd_q;
    occ_cmd_o.valid = cmd_q.valid && !abort_scan;
  end

  assign accept = occ_cmd_o.valid && occ_ready_i;
  // The controller abort is not registered. ABORT reaches us a cycle after its access, and the
  // controller needs it in the next cycle so that no shift pulse comes at the second edge after
  // the access. Before STOP is taken the CUT clock still runs, so no controller abort is needed.
  assign occ_abort_o = abort_scan && (cmd_q.op != OCC_STOP);

  // End of a run that completed its handshakes
  run_result_t run_end;

  always_comb begin
    run_end               = '0;
    run_end.done          = 1'b1;
    run_end.fail_valid    = fail_valid_q;
    run_end.fail_interval = fail_interval_q;
    if (aborted_q || abort_i) begin
      run_end.verdict = VERDICT_ABORTED;
    end else if (fail_valid_q) begin
      run_end.verdict = VERDICT_FAIL;
    end else begin
      run_end.verdict = VERDICT_PASS;
    end
  end

  // Time-outs of a run carry the fail record, the others carry none
  run_result_t timeout_base;

  always_comb begin
    timeout_base = '0;
    if (mode_q == MODE_RUN) begin
      timeout_base.fail_valid    = fail_valid_q;
      timeout_base.fail_interval = fail_interval_q;
    end
  end

  // Sequence
  always_comb begin
    state_d       = state_q;
    mode_d        = mode_q;
    busy_d        = busy_q;
    background_d  = background_q;
    aborted_d     = aborted_q;
    iso_req_d     = iso_req_q;
    cut_rst_req_d = cut_rst_req_q;
    wait_d        = wait_q;
    result_d      = result_q;
    result_d.done = 1'b0;
    cmd_d         = cmd_q;
    final_d       = final_q;
    interval_d    = interval_q;
    left_d        = left_q;
    seed_d        = seed_q;
    start_run     = 1'b0;
    prefetch      = 1'b0;

    if (waiting && wait_q != '1) begin
      wait_d = wait_q + WAIT_W'(1);
    end

    // A run ends at the edge after its done pulse
    if (result_q.done && mode_q == MODE_RUN) begin
      busy_d = 1'b0;
    end

    // Outside the scan an abort only changes the verdict
    if (abort_i && run_fg && state_q inside {ST_ISO, ST_RESUME, ST_CUT_RST}) begin
      aborted_d = 1'b1;
    end

    unique case (state_q)
      ST_IDLE: begin
        if (start_i) begin
          state_d      = ST_ISO;
          mode_d       = MODE_RUN;
          busy_d       = 1'b1;
          background_d = 1'b0;
          aborted_d    = 1'b0;
          iso_req_d    = !iso_ack_i;
          wait_d       = '0;
          interval_d   = cfg_i.first;
          final_d      = 1'b0;
          start_run    = 1'b1;
        end else if (ext_enable_i && test_mode_i) begin
          state_d      = ST_ISO;
          mode_d       = MODE_EXT;
          background_d = 1'b0;
          aborted_d    = 1'b0;
          iso_req_d    = !iso_ack_i;
          wait_d       = '0;
        end
      end

      ST_ISO: begin
        if (!iso_req_q) begin
          iso_req_d = !iso_ack_i;
          wait_d    = '0;
        end else if (ack_seen) begin
          if (background_q && mode_q != MODE_RESET) begin
            iso_req_d = 1'b0;
            state_d   = ST_RELEASE;
          end else begin
            unique case (mode_q)
              MODE_RUN: begin
                if (aborted_q || abort_i) begin
                  result_d = run_end;
                  state_d  = ST_FINISH;
                end else begin
                  cmd_d   = command(OCC_STOP);
                  state_d = ST_SCAN;
                end
              end
              MODE_EXT: begin
                // Enable gone before the clock stopped: release at once
                if (exit_request) begin
                  state_d = ST_FINISH;
                end else begin
                  cmd_d   = command(OCC_EXT_ENTER);
                  state_d = ST_ENTER;
                end
              end
              default: begin
                cut_rst_req_d = !cut_rst_ack_i;
                wait_d        = '0;
                state_d       = ST_CUT_RST;
              end
            endcase
          end
        end else if (expired) begin
          result_d     = timed_out(1'b1, timeout_base);
          background_d = 1'b1;
        end
      end

      ST_SCAN: begin
        if (abort_scan && cmd_q.op == OCC_STOP) begin
          aborted_d   = 1'b1;
          cmd_d.valid = 1'b0;
          result_d    = run_end;
          state_d     = ST_FINISH;
        end else if (abort_scan) begin
          aborted_d   = 1'b1;
          cmd_d.valid = 1'b0;
          state_d     = ST_DRAIN;
        end else if (accept) begin
          unique case (cmd_q.op)
            OCC_STOP: begin
              cmd_d = load(1'b1, 1'b0, 1'b0);
            end
            OCC_LOAD: begin
              cmd_d = final_q ? command(OCC_FLUSH) : command(OCC_CAPTURE);
              if (cmd_q.seed) begin
                seed_d   = next_seed_q;
                left_d   = next_count_q - COUNT_W'(1);
                prefetch = interval_q != cfg_i.last;
              end
            end
            OCC_CAPTURE: begin
              if (left_q != '0) begin
                left_d = left_q - COUNT_W'(1);
                cmd_d  = load(1'b0, 1'b1, 1'b0);
              end else if (interval_q != cfg_i.last) begin
                interval_d = interval_q + INTERVAL_W'(1);
                cmd_d      = load(1'b1, 1'b1, 1'b1);
              end else begin
                final_d = 1'b1;
                cmd_d   = load(1'b0, 1'b1, 1'b1);
              end
            end
            OCC_FLUSH: begin
              cmd_d = command(OCC_RESUME);
            end
            default: begin
              cmd_d.valid = 1'b0;
              state_d     = ST_RESUME;
            end
          endcase
        end
      end

      ST_DRAIN: begin
        if (occ_idle_i) begin
          cmd_d   = command(OCC_RESUME);
          state_d = ST_SCAN;
        end
      end

      ST_RESUME: begin
        if (occ_idle_i) begin
          cut_rst_req_d = !cut_rst_ack_i;
          wait_d        = '0;
          state_d       = ST_CUT_RST;
        end
      end

      ST_CUT_RST: begin
        if (!cut_rst_req_q) begin
          cut_rst_req_d = !cut_rst_ack_i;
          wait_d        = '0;
        end else if (ack_seen) begin
          if (background_q) begin
            iso_req_d     = 1'b0;
            cut_rst_req_d = 1'b0;
            state_d       = ST_RELEASE;
          end else begin
            if (mode_q == MODE_RUN) begin
              result_d = run_end;
            end
            state_d = ST_FINISH;
          end
        end else if (expired) begin
          result_d     = timed_out(1'b0, timeout_base);
          background_d = 1'b1;
        end
      end

      ST_FINISH: begin
        iso_req_d     = 1'b0;
        cut_rst_req_d = 1'b0;
        state_d       = ST_RELEASE;
      end

      ST_ENTER: begin
        if (accept) begin
          cmd_d.valid = 1'b0;
          state_d     = ST_EXT;
        end
      end

      ST_EXT: begin
        if (cmd_q.valid) begin
          if (accept) begin
            cmd_d.valid = 1'b0;
            state_d     = ST_RESUME;
          end
        end else if (exit_request && ext_active_i) begin
          cmd_d = command(OCC_EXT_EXIT);
        end
      end

      ST_RELEASE: begin
        if (!iso_ack_i && !cut_rst_ack_i) begin
          background_d = 1'b0;
          aborted_d    = 1'b0;
          state_d      = ST_IDLE;
        end
      end

      default: begin
        state_d = ST_IDLE;
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= ST_ISO;
      mode_q        <= MODE_RESET;
      busy_q        <= 1'b0;
      background_q  <= 1'b0;
      aborted_q     <= 1'b0;
      iso_req_q     <= 1'b1;
      cut_rst_req_q <= 1'b0;
      wait_q        <= '0;
      result_q      <= '0;
      cmd_q         <= '0;
      final_q       <= 1'b0;
      interval_q    <= '0;
      left_q        <= '0;
      seed_q        <= '0;
    end else begin
      state_q       <= state_d;
      mode_q        <= mode_d;
      busy_q        <= busy_d;
      background_q  <= background_d;
      aborted_q     <= aborted_d;
      iso_req_q     <= iso_req_d;
      cut_rst_req_q <= cut_rst_req_d;
      wait_q        <= wait_d;
      result_q      <= result_d;
      cmd_q         <= cmd_d;
      final_q       <= final_d;
      interval_q    <= interval_d;
      left_q        <= left_d;
      seed_q        <= seed_d;
    end
  end

  // Table reads
  // One index serves both readers. The prefetch of the next interval goes first, and the read
  // of an expected signature takes the following cycle if they meet. Two expected values are
  // held because at L = 1 the last two signatures of a run can arrive in consecutive cycles.
  logic run_active;
  logic sig_taken;
  logic expected_wanted;

  assign run_active = (mode_q == MODE_RUN) && busy_q;
  assign sig_taken = sig_valid_i && run_active;
  assign expected_wanted = run_active && !fill_done_q && (expected_count_q != 2'd2) &&
      (read_q != READ_EXPECTED);

  always_comb begin
    logic [1:0] count;

    read_d           = READ_NONE;
    index_d          = index_q;
    next_seed_d      = next_seed_q;
    next_count_d     = next_count_q;
    next_valid_d     = next_valid_q;
    expected_d       = expected_q;
    expected_count_d = expected_count_q;
    fill_interval_d  = fill_interval_q;
    fill_done_d      = fill_done_q;

    if (accept && cmd_q.op == OCC_LOAD && cmd_q.seed) begin
      next_valid_d = 1'b0;
    end

    // Expected values leave in interval order
    count = expected_count_q;
    if (sig_taken && count != 2'd0) begin
      expected_d[0] = expected_q[1];
      count         = count - 2'd1;
    end

    unique case (read_q)
      READ_NEXT: begin
        next_seed_d  = table_entry_i.seed;
        next_count_d = table_entry_i.count;
        next_valid_d = 1'b1;
      end
      READ_EXPECTED: begin
        expected_d[count[0]] = table_entry_i.expected;
        count                = count + 2'd1;
      end
      default: ;
    endcase
    expected_count_d = count;

    if (start_run) begin
      read_d           = READ_NEXT;
      index_d          = cfg_i.first;
      next_valid_d     = 1'b0;
      expected_count_d = '0;
      fill_interval_d  = cfg_i.first;
      fill_done_d      = 1'b0;
    end else if (prefetch) begin
      read_d  = READ_NEXT;
      index_d = interval_q + INTERVAL_W'(1);
    end else if (expected_wanted) begin
      read_d  = READ_EXPECTED;
      index_d = fill_interval_q;
      if (fill_interval_q == cfg_i.last) begin
        fill_done_d = 1'b1;
      end else begin
        fill_interval_d = fill_interval_q + INTERVAL_W'(1);
      end
    end
  end

  // Signatures
  always_comb begin
    sig_interval_d    = sig_interval_q;
    sigs_done_d       = sigs_done_q;
    fail_valid_d      = fail_valid_q;
    fail_interval_d   = fail_interval_q;
    sig_write_d       = sig_write_q;
    sig_write_d.write = 1'b0;

    if (start_run) begin
      sig_interval_d  = cfg_i.first;
      sigs_done_d     = 1'b0;
      fail_valid_d    = 1'b0;
      fail_interval_d = '0;
    end else if (sig_taken) begin
      sig_write_d.write     = 1'b1;
      sig_write_d.interval  = sig_interval_q;
      sig_write_d.signature = signature_i;
      if (signature_i != expected_q[0] && !fail_valid_q) begin
        fail_valid_d    = 1'b1;
        fail_interval_d = sig_interval_q;
      end
      if (sig_interval_q == cfg_i.last) begin
        sigs_done_d = 1'b1;
      end else begin
        sig_interval_d = sig_interval_q + INTERVAL_W'(1);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q           <= READ_NONE;
      index_q          <= '0;
      next_seed_q      <= '0;
      next_count_q     <= '0;
      next_valid_q     <= 1'b0;
      expected_q       <= '0;
      expected_count_q <= '0;
      fill_interval_q  <= '0;
      fill_done_q      <= 1'b0;
      sig_interval_q   <= '0;
      sigs_done_q      <= 1'b0;
      fail_valid_q     <= 1'b0;
      fail_interval_q  <= '0;
      sig_write_q      <= '0;
    end else begin
      read_q           <= read_d;
      index_q          <= index_d;
      next_seed_q      <= next_seed_d;
      next_count_q     <= next_count_d;
      next_valid_q     <= next_valid_d;
      expected_q       <= expected_d;
      expected_count_q <= expected_count_d;
      fill_interval_q  <= fill_interval_d;
      fill_done_q      <= fill_done_d;
      sig_interval_q   <= sig_interval_d;
      sigs_done_q      <= sigs_done_d;
      fail_valid_q     <= fail_valid_d;
      fail_interval_q  <= fail_interval_d;
      sig_write_q      <= sig_write_d;
    end
  end

  // Outputs
  assign table_index_o = index_q;
  assign sig_write_o   = sig_write_q;
  assign result_o      = result_q;
  assign busy_o        = busy_q;
  assign pending_o     = (state_q != ST_IDLE) && !busy_q;
  assign iso_req_o     = iso_req_q;
  assign cut_rst_req_o = cut_rst_req_q;
  assign seed_o        = seed_q;

  // Fields this unit does not use
  logic unused_inputs;
  assign unused_inputs = ^{cfg_i.length, cfg_i.pulses, cfg_i.settle, cfg_i.divide};

  // Assertions
`ifndef SYNTHESIS
  // Edges since each request rose, saturating
  logic [WAIT_W-1:0] iso_age_q;
  logic [WAIT_W-1:0] rst_age_q;
  logic              iso_granted_q;
  logic              rst_granted_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      iso_age_q     <= '0;
      rst_age_q     <= '0;
      iso_granted_q <= 1'b0;
      rst_granted_q <= 1'b0;
    end else begin
      if (iso_req_d && !iso_req_q) begin
        iso_age_q <= '0;
      end else if (iso_age_q != '1) begin
        iso_age_q <= iso_age_q + WAIT_W'(1);
      end
      if (cut_rst_req_d && !cut_rst_req_q) begin
        rst_age_q <= '0;
      end else if (rst_age_q != '1) begin
        rst_age_q <= rst_age_q + WAIT_W'(1);
      end
      iso_granted_q <= iso_req_d && (iso_granted_q ||
          (iso_req_q && iso_ack_i && iso_age_q >= WAIT_W'(2)));
      rst_granted_q <= cut_rst_req_d && (rst_granted_q ||
          (cut_rst_req_q && cut_rst_ack_i && rst_age_q >= WAIT_W'(2)));
    end
  end

  // The CUT clock is held from an accepted STOP or EXT_ENTER until the sequencer sees the
  // controller idle after RESUME or EXT_EXIT. Out of reset the CUT owes a reset.
  logic clock_held_q;
  logic owes_reset_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clock_held_q <= 1'b0;
      owes_reset_q <= 1'b1;
    end else begin
      if (accept && cmd_q.op inside {OCC_STOP, OCC_EXT_ENTER}) begin
        clock_held_q <= 1'b1;
        owes_reset_q <= 1'b1;
      end else if (state_q == ST_RESUME && occ_idle_i) begin
        clock_held_q <= 1'b0;
      end
      if (cut_rst_req_q && !cut_rst_req_d) begin
        owes_reset_q <= 1'b0;
      end
    end
  end

  logic [TIMEOUT_W-1:0] iso_timeout;
  logic [TIMEOUT_W-1:0] rst_timeout;

  assign iso_timeout = (mode_q == MODE_RESET) ? TIMEOUT_RESET : cfg_i.iso_timeout;
  assign rst_timeout = (mode_q == MODE_RESET) ? TIMEOUT_RESET : cfg_i.rst_timeout;

  // Loads of a run, counted against the pattern counts read from the table
  localparam int unsigned LOADS_W = COUNT_W + INTERVAL_W + 1;

  logic [ LOADS_W-1:0] loads_q;
  logic [ LOADS_W-1:0] compacted_q;
  logic [ LOADS_W-1:0] patterns_q;
  logic [INTERVAL_W:0] seeded_q;
  logic [INTERVAL_W:0] lasts_q;
  logic [INTERVAL_W:0] intervals;

  assign intervals = (INTERVAL_W + 1)'(cfg_i.last) - (INTERVAL_W + 1)'(cfg_i.first) +
      (INTERVAL_W + 1)'(1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loads_q     <= '0;
      compacted_q <= '0;
      patterns_q  <= '0;
      seeded_q    <= '0;
      lasts_q     <= '0;
    end else if (start_run) begin
      loads_q     <= '0;
      compacted_q <= '0;
      patterns_q  <= '0;
      seeded_q    <= '0;
      lasts_q     <= '0;
    end else if (accept && cmd_q.op == OCC_LOAD) begin
      loads_q     <= loads_q + LOADS_W'(1);
      compacted_q <= compacted_q + LOADS_W'(cmd_q.compact);
      lasts_q     <= lasts_q + (INTERVAL_W + 1)'(cmd_q.last);
      if (cmd_q.seed) begin
        seeded_q   <= seeded_q + (INTERVAL_W + 1)'(1);
        patterns_q <= patterns_q + LOADS_W'(next_count_q);
      end
    end
  end

  logic accept_q;
  logic seeded_accept_q;
  logic abort_pulse_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accept_q        <= 1'b0;
      seeded_accept_q <= 1'b0;
      abort_pulse_q   <= 1'b0;
    end else begin
      accept_q        <= accept;
      seeded_accept_q <= accept && cmd_q.op == OCC_LOAD && cmd_q.seed;
      abort_pulse_q   <= occ_abort_o;
    end
  end

  // Handshakes
  `OL_ASSERT(a_iso_rises_ack_low, iso_req_d && !iso_req_q |-> !iso_ack_i, clk_i, rst_ni)
  `OL_ASSERT(a_rst_rises_ack_low, cut_rst_req_d && !cut_rst_req_q |-> !cut_rst_ack_i, clk_i, rst_ni)
  `OL_ASSERT(a_iso_falls_granted, iso_req_q && !iso_req_d |-> iso_granted_q || ack_seen, clk_i,
             rst_ni)
  `OL_ASSERT(a_rst_falls_granted, cut_rst_req_q && !cut_rst_req_d |-> rst_granted_q || ack_seen,
             clk_i, rst_ni)
  `OL_ASSERT(a_rst_within_iso, cut_rst_req_o |-> iso_req_o, clk_i, rst_ni)
  `OL_ASSERT(a_rst_falls_with_iso, cut_rst_req_q && !cut_rst_req_d |-> !iso_req_d, clk_i, rst_ni)
  `OL_ASSERT(
      a_iso_wait_bound,
      iso_req_q && !iso_granted_q && !background_q |-> iso_age_q <= WAIT_W'(iso_timeout) + WAIT_W'(1),
      clk_i, rst_ni)
  `OL_ASSERT(
      a_rst_wait_bound,
      cut_rst_req_q && !rst_granted_q && !background_q |-> rst_age_q <= WAIT_W'(rst_timeout) + WAIT_W'(1),
      clk_i, rst_ni)
  // The done pulse follows the last edge of the wait, and the run ends at edge TIMEOUT+3
  `OL_ASSERT(
      a_iso_timeout_edge,
      result_o.done && result_o.iso_timeout |-> iso_age_q == WAIT_W'(iso_timeout) + WAIT_W'(2),
      clk_i, rst_ni)
  `OL_ASSERT(
      a_rst_timeout_edge,
      result_o.done && result_o.rst_timeout |-> rst_age_q == WAIT_W'(rst_timeout) + WAIT_W'(2),
      clk_i, rst_ni)

  // CUT clock against isolation and reset
  `OL_ASSERT(a_stop_isolated, clock_held_q |-> iso_req_o && iso_granted_q, clk_i, rst_ni)
  `OL_ASSERT(
      a_stop_from_isolated,
      accept && cmd_q.op inside {OCC_STOP, OCC_EXT_ENTER} |-> iso_granted_q && !cut_rst_req_o,
      clk_i, rst_ni)
  `OL_ASSERT(a_release_after_reset,
             iso_req_q && !iso_req_d |-> !owes_reset_q || cut_rst_req_q && !cut_rst_req_d, clk_i,
             rst_ni)
  `OL_ASSERT(a_reset_clock_runs, cut_rst_req_o |-> !clock_held_q, clk_i, rst_ni)

  // Controller interface
  `OL_ASSERT(
      a_cmd_held, occ_cmd_o.valid && !occ_ready_i |=> abort_scan || occ_cmd_o.valid && $stable
                  (occ_cmd_o), clk_i, rst_ni)
  `OL_ASSERT(a_cmd_taken, accept_q |-> !occ_idle_i, clk_i, rst_ni)
  `OL_ASSERT(a_abort_alone, occ_abort_o |-> !occ_cmd_o.valid, clk_i, rst_ni)
  `OL_ASSERT(a_drain_quiet, state_q == ST_DRAIN |-> !occ_cmd_o.valid, clk_i, rst_ni)
  `OL_ASSERT(a_abort_stops, abort_pulse_q |-> state_q == ST_DRAIN, clk_i, rst_ni)
  `OL_ASSERT(a_seed_held, seed_o != $past(seed_o) |-> seeded_accept_q, clk_i, rst_ni)
  `OL_ASSERT(a_ext_exit_done,
             state_q == ST_RESUME && occ_idle_i && mode_q == MODE_EXT |-> !ext_active_i, clk_i,
             rst_ni)

  // Runs
  `OL_ASSERT(a_start_idle, start_i |-> state_q == ST_IDLE, clk_i, rst_ni)
  `OL_ASSERT(a_busy_pending, !(busy_o && pending_o), clk_i, rst_ni)
  `OL_ASSERT(a_done_pulse, result_o.done |=> !result_o.done, clk_i, rst_ni)
  `OL_ASSERT(a_run_ends_done, busy_q && !busy_d |-> result_o.done, clk_i, rst_ni)
  `OL_ASSERT(a_done_ends_run, result_o.done && busy_o |=> !busy_o, clk_i, rst_ni)
  `OL_ASSERT(a_run_iso_falls, result_o.done && busy_o && !background_q |-> iso_req_o && !iso_req_d,
             clk_i, rst_ni)
  `OL_ASSERT(a_sig_in_run, sig_valid_i |-> run_active && expected_count_q != 2'd0 && !sigs_done_q,
             clk_i, rst_ni)
  `OL_ASSERT(
      a_run_complete,
      result_o.done && busy_o && result_o.verdict inside {VERDICT_PASS, VERDICT_FAIL} |-> sigs_done_q && loads_q == patterns_q + LOADS_W'(1) && compacted_q == patterns_q && seeded_q == intervals && lasts_q == intervals,
      clk_i, rst_ni)
  `OL_ASSERT(
      a_fail_verdict,
      result_o.done && busy_o && fail_valid_q && !result_o.iso_timeout && !result_o.rst_timeout |-> result_o.verdict inside {VERDICT_FAIL, VERDICT_ABORTED},
      clk_i, rst_ni)
  // The next interval is read in the cycle after the seeded load before it, long before its turn
  `OL_ASSERT(a_seed_ready, cmd_q.valid && cmd_q.op == OCC_LOAD && cmd_q.seed |-> next_valid_q,
             clk_i, rst_ni)
  `OL_ASSERT(a_expected_fill, read_q == READ_EXPECTED |-> expected_count_q != 2'd2 || sig_taken,
             clk_i, rst_ni)
  `OL_ASSERT_KNOWN(a_known_state, {state_q, mode_q, busy_q, cmd_q}, clk_i, rst_ni)
  `OL_ASSERT_KNOWN(a_known_outputs, {iso_req_o, cut_rst_req_o, busy_o, pending_o, result_o.done,
                                     occ_cmd_o.valid, occ_abort_o, sig_write_o.write}, clk_i,
                   rst_ni)

  // Abort in every state of a run, and every time-out
  `OL_COVER(c_abort_iso, abort_i && run_fg && state_q == ST_ISO, clk_i, rst_ni)
  `OL_COVER(c_abort_before_stop, abort_scan && cmd_q.op == OCC_STOP, clk_i, rst_ni)
  `OL_COVER(c_abort_scan, occ_abort_o, clk_i, rst_ni)
  `OL_COVER(c_abort_final, occ_abort_o && final_q, clk_i, rst_ni)
  `OL_COVER(c_abort_resume, abort_i && run_fg && state_q == ST_RESUME, clk_i, rst_ni)
  `OL_COVER(c_abort_cut_rst, abort_i && run_fg && state_q == ST_CUT_RST, clk_i, rst_ni)
  `OL_COVER(c_abort_at_end, abort_i && result_o.done && busy_o, clk_i, rst_ni)
  `OL_COVER(c_iso_timeout_reset, expired && state_q == ST_ISO && mode_q == MODE_RESET, clk_i,
            rst_ni)
  `OL_COVER(c_rst_timeout_reset, expired && state_q == ST_CUT_RST && mode_q == MODE_RESET, clk_i,
            rst_ni)
  `OL_COVER(c_iso_timeout_run, expired && state_q == ST_ISO && mode_q == MODE_RUN, clk_i, rst_ni)
  `OL_COVER(c_rst_timeout_run, expired && state_q == ST_CUT_RST && mode_q == MODE_RUN, clk_i,
            rst_ni)
  `OL_COVER(c_iso_timeout_entry, expired && state_q == ST_ISO && mode_q == MODE_EXT, clk_i, rst_ni)
  `OL_COVER(c_rst_timeout_exit, expired && state_q == ST_CUT_RST && mode_q == MODE_EXT, clk_i,
            rst_ni)
  `OL_COVER(c_timeout_aborted, expired && aborted_q, clk_i, rst_ni)
  `OL_COVER(c_ack_at_limit, ack_seen && wait_q == wait_limit, clk_i, rst_ni)
  `OL_COVER(c_entry_cancelled, state_q == ST_ISO && mode_q == MODE_EXT && ack_seen && exit_request,
            clk_i, rst_ni)
  `OL_COVER(c_run_fail, result_o.done && result_o.verdict == VERDICT_FAIL, clk_i, rst_ni)
`endif

endmodule
