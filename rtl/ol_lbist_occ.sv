// Clock controller of the logic BIST. It builds the CUT clock and the datapath clock from clk_i
// and scan_clk_i through latch-based gates and a clock multiplexer, and runs the sequencer's
// commands (stop, load, capture, flush, resume, external entry and exit) one clk_i edge at a
// time. Each cycle we plan the edge after next and register the plan, so every gate enable,
// dp_ctrl_o and the scan-enable level come straight from flops. In external mode the tester
// shifts on scan_clk_i, and each fall of scan_en_i opens a capture window with a clk_i burst.

`include "ol_assert.svh"

module ol_lbist_occ
  import ol_lbist_pkg::*;
(
    input  logic       clk_i,
    input  logic       rst_ni,
    input  logic       scan_clk_i,
    input  logic       scan_en_i,
    input  lbist_cfg_t cfg_i,
    input  occ_cmd_t   cmd_i,
    output logic       cmd_ready_o,
    output logic       idle_o,
    input  logic       abort_i,
    output dp_ctrl_t   dp_ctrl_o,
    output logic       ext_active_o,
    output logic       load_toggle_o,
    input  logic       shift_phase_i,
    output logic       proto_err_o,
    output logic       cut_clk_o,
    output logic       cut_scan_en_o,
    output logic       dp_clk_o
);

  // What happens at one clk_i edge
  typedef struct packed {
    logic     fast;     // fast gate open
    logic     pulse;    // CUT gate open on the clk_i side
    logic     burst;    // the pulse is a capture pulse
    logic     sel;      // test clock from scan_clk_i
    logic     scan_en;  // controller's scan-enable level after the edge
    dp_ctrl_t dp;
  } edge_t;

  localparam edge_t EDGE_FUNCTIONAL = '{fast: 1'b1, pulse: 1'b1, default: '0};

  typedef enum logic [1:0] {
    MODE_FUNC,
    MODE_STOPPED,
    MODE_EXT
  } mode_e;

  // Capture window of external mode, and the exit that may end it
  typedef enum logic [1:0] {
    WIN_NONE,
    WIN_BURST,
    WIN_POST,
    WIN_EXIT
  } window_e;

  // The scan-enable fall that opens a window is counted from edge s-1, where s is the edge at
  // which the synchronizer shows it. Planning starts at edge s+2, three edges on.
  localparam logic [SETTLE_W-1:0] WINDOW_SETTLE = SETTLE_W'(3);

  localparam logic [PULSES_W-1:0] FLUSH_COUNT = PULSES_W'(FLUSH_EDGES);

  // Registers
  edge_t                   edge_q;
  edge_t                   edge_d;
  logic                    scan_en_q;
  logic                    sel_prev_q;
  mode_e                   mode_q;
  mode_e                   mode_d;
  occ_cmd_t                cur_q;
  occ_cmd_t                cur_d;
  occ_cmd_t                next_q;
  occ_cmd_t                next_d;
  logic                    started_q;
  logic                    started_d;
  logic                    seed_due_q;
  logic                    seed_due_d;
  logic     [LENGTH_W-1:0] shifts_q;
  logic     [LENGTH_W-1:0] shifts_d;
  logic     [DIVIDE_W-1:0] gap_q;
  logic     [DIVIDE_W-1:0] gap_d;
  logic     [PULSES_W-1:0] pulses_q;
  logic     [PULSES_W-1:0] pulses_d;
  logic     [SETTLE_W-1:0] settle_q;
  logic     [SETTLE_W-1:0] settle_d;
  logic                    rise_q;
  logic                    rise_d;
  window_e                 window_q;
  window_e                 window_d;
  logic     [PULSES_W-1:0] win_pulses_q;
  logic     [PULSES_W-1:0] win_pulses_d;
  logic                    ext_active_q;
  logic                    ext_active_d;
  logic                    tester_q;
  logic                    tester_d;
  logic                    toggle_q;
  logic                    toggle_d;
  logic                    settle_force;
  logic     [SETTLE_W-1:0] settle_forced;

  // Tester scan enable and the scan_clk_i edge toggle, synchronized
  logic                    scan_toggle_q;
  logic                    scan_en_sync;
  logic                    toggle_sync;
  logic                    scan_en_prev_q;
  logic                    armed_q;
  logic                    toggle_prev_q;

  always_ff @(posedge scan_clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scan_toggle_q <= 1'b0;
    end else begin
      scan_toggle_q <= ~scan_toggle_q;
    end
  end

  ol_sync #(
      .WIDTH      (2),
      .RESET_VALUE(2'b00)
  ) u_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i({scan_en_i, scan_toggle_q}),
      .data_o({scan_en_sync, toggle_sync})
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scan_en_prev_q <= 1'b0;
      armed_q        <= 1'b0;
      toggle_prev_q  <= 1'b0;
    end else begin
      scan_en_prev_q <= scan_en_sync;
      armed_q        <= window_q == WIN_NONE && scan_en_sync;
      toggle_prev_q  <= toggle_sync;
    end
  end

  // Configuration
  logic [DIVIDE_W-1:0] gap_reload;
  logic                settle_ok;
  logic                settle_full;

  assign gap_reload  = (cfg_i.divide == '0) ? '0 : cfg_i.divide - DIVIDE_W'(1);
  assign settle_ok   = ({1'b0, settle_q} + 1'b1) >= {1'b0, cfg_i.settle};
  assign settle_full = settle_q >= cfg_i.settle;

  logic unused_cfg;
  assign unused_cfg = ^{cfg_i.first, cfg_i.last, cfg_i.iso_timeout, cfg_i.rst_timeout};

  // Command queue
  logic accept;
  logic keep_next;
  logic keep_in;
  logic done;
  logic exit_due;

  assign cmd_ready_o = !next_q.valid;
  assign accept = cmd_i.valid && cmd_ready_o;

  // An abort drops every waiting command but the resume that follows it
  assign keep_next = next_q.valid && (!abort_i || next_q.op == OCC_RESUME);
  assign keep_in = accept && (!abort_i || cmd_i.op == OCC_RESUME);

  assign exit_due = cur_q.valid && cur_q.op == OCC_EXT_EXIT;

  // Edge planner
  logic fall_seen;
  logic own_clear;

  // Once the tester's scan enable is seen high, our own level drops a cycle ahead of the plan,
  // so that a short load still ends with cut_scan_en_o falling with scan_en_i.
  assign own_clear = mode_q == MODE_EXT && window_q == WIN_NONE && scan_en_sync;

  // A window opens on a fall whose high level was seen outside a window, so a scan-enable pulse
  // inside a window never opens the next one.
  assign fall_seen = armed_q && !scan_en_sync;

  always_comb begin
    edge_d        = edge_q;
    edge_d.fast   = 1'b0;
    edge_d.pulse  = 1'b0;
    edge_d.burst  = 1'b0;
    edge_d.dp     = '0;
    mode_d        = mode_q;
    started_d     = started_q;
    seed_due_d    = seed_due_q;
    shifts_d      = shifts_q;
    gap_d         = gap_q;
    pulses_d      = pulses_q;
    rise_d        = rise_q;
    window_d      = window_q;
    win_pulses_d  = win_pulses_q;
    ext_active_d  = ext_active_q;
    tester_d      = tester_q;
    toggle_d      = toggle_q;
    settle_force  = 1'b0;
    settle_forced = '0;
    done          = 1'b0;

    if (mode_q == MODE_FUNC) begin
      edge_d = EDGE_FUNCTIONAL;
    end

    // Scan-enable rise after a self-test burst
    if (rise_q) begin
      edge_d.scan_en = 1'b1;
      rise_d = 1'b0;
    end

    // Commands
    if (cur_q.valid) begin
      unique case (cur_q.op)
        OCC_STOP: begin
          if (mode_q == MODE_FUNC) begin
            edge_d           = '0;
            edge_d.fast      = 1'b1;
            edge_d.scan_en   = 1'b1;
            edge_d.dp.active = 1'b1;
            edge_d.dp.clear  = 1'b1;
            mode_d           = MODE_STOPPED;
          end
          done = 1'b1;
        end

        OCC_EXT_ENTER: begin
          if (mode_q == MODE_FUNC && !started_q) begin
            edge_d           = '0;
            edge_d.fast      = 1'b1;
            edge_d.dp.active = 1'b1;
            edge_d.dp.clear  = 1'b1;
            mode_d           = MODE_STOPPED;
            started_d        = 1'b1;
          end else if (mode_q == MODE_STOPPED && started_q) begin
            // Switch only after an edge with the fast gate closed, with the tester quiet. The
            // mode is active from the edge at which the gates follow the tester.
            if (edge_q.sel) begin
              ext_active_d = 1'b1;
              tester_d     = 1'b1;
              mode_d       = MODE_EXT;
              done         = 1'b1;
            end else if (!scan_en_sync && !edge_q.fast) begin
              edge_d.sel = 1'b1;
            end
          end else begin
            done = 1'b1;
          end
        end

        OCC_LOAD: begin
          if (mode_q != MODE_STOPPED || abort_i) begin
            done = 1'b1;
          end else begin
            if (!rise_q && !edge_q.scan_en) begin
              edge_d.scan_en = 1'b1;
            end
            if (seed_due_q) begin
              edge_d.fast      = 1'b1;
              edge_d.dp.active = 1'b1;
              edge_d.dp.seed   = 1'b1;
              seed_due_d       = 1'b0;
              done             = cfg_i.length == '0;
            end else if (shifts_q == cfg_i.length) begin
              done = 1'b1;
            end else if (edge_d.scan_en == edge_q.scan_en && settle_ok && gap_q == '0) begin
              edge_d.fast      = 1'b1;
              edge_d.pulse     = 1'b1;
              edge_d.dp.active = 1'b1;
              edge_d.dp.shift  = 1'b1;
              edge_d.dp.valid  = cur_q.compact;
              edge_d.dp.last   = cur_q.last && shifts_q + LENGTH_W'(1) == cfg_i.length;
              shifts_d         = shifts_q + LENGTH_W'(1);
              gap_d            = gap_reload;
              done             = shifts_q + LENGTH_W'(1) == cfg_i.length;
            end else if (gap_q != '0) begin
              gap_d = gap_q - DIVIDE_W'(1);
            end
          end
        end

        OCC_CAPTURE: begin
          if (mode_q != MODE_STOPPED) begin
            done = 1'b1;
          end else if (rise_q) begin
            // the rise takes this edge
          end else if (edge_q.scan_en) begin
            edge_d.scan_en = 1'b0;
          end else if (pulses_q == cfg_i.pulses) begin
            rise_d = 1'b1;
            done   = 1'b1;
          end else if (settle_ok) begin
            edge_d.fast  = 1'b1;
            edge_d.pulse = 1'b1;
            edge_d.burst = 1'b1;
            pulses_d     = pulses_q + PULSES_W'(1);
            if (pulses_d == cfg_i.pulses) begin
              rise_d = 1'b1;
              done   = 1'b1;
            end
          end
        end

        OCC_FLUSH: begin
          if (mode_q != MODE_STOPPED || abort_i) begin
            done = 1'b1;
          end else begin
            // Scan enable falls at the first flush edge, since only a resume can follow
            if (!rise_q) begin
              edge_d.scan_en = 1'b0;
            end
            edge_d.fast      = 1'b1;
            edge_d.dp.active = 1'b1;
            pulses_d         = pulses_q + PULSES_W'(1);
            done             = pulses_d == FLUSH_COUNT;
          end
        end

        OCC_RESUME: begin
          if (mode_q != MODE_STOPPED) begin
            done = 1'b1;
          end else if (rise_q) begin
            // the rise takes this edge
          end else if (edge_q.scan_en) begin
            edge_d.scan_en = 1'b0;
          end else if (settle_ok) begin
            edge_d = EDGE_FUNCTIONAL;
            mode_d = MODE_FUNC;
            done   = 1'b1;
          end
        end

        OCC_EXT_EXIT: begin
          // Taken by the external-mode planner below
          done = mode_q != MODE_EXT;
        end

        default: begin
          done = 1'b1;
        end
      endcase
    end

    // External mode
    if (mode_q == MODE_EXT) begin
      unique case (window_q)
        WIN_NONE: begin
          if (fall_seen) begin
            edge_d.sel     = 1'b0;
            edge_d.scan_en = 1'b0;
            toggle_d       = ~toggle_q;
            window_d       = WIN_BURST;
            win_pulses_d   = '0;
            settle_force   = 1'b1;
            if (edge_q.scan_en) begin
              settle_forced = '0;
            end else if (settle_q < WINDOW_SETTLE - SETTLE_W'(1)) begin
              settle_forced = settle_q + SETTLE_W'(1);
            end else begin
              settle_forced = WINDOW_SETTLE;
            end
            // The multiplexer switches at the edge before, so a short settle allows a pulse here
            if (!edge_q.scan_en && cfg_i.pulses != '0 && settle_forced >= cfg_i.settle) begin
              edge_d.fast  = 1'b1;
              edge_d.pulse = 1'b1;
              edge_d.burst = 1'b1;
              win_pulses_d = PULSES_W'(1);
            end
          end else if (exit_due && !scan_en_sync) begin
            edge_d.sel     = 1'b0;
            edge_d.scan_en = 1'b0;
            tester_d       = 1'b0;
            window_d       = WIN_EXIT;
            settle_force   = 1'b1;
          end else if (scan_en_sync) begin
            edge_d.scan_en = 1'b0;
          end
        end

        WIN_BURST: begin
          if (win_pulses_q != cfg_i.pulses) begin
            if (settle_ok) begin
              edge_d.fast  = 1'b1;
              edge_d.pulse = 1'b1;
              edge_d.burst = 1'b1;
              win_pulses_d = win_pulses_q + PULSES_W'(1);
            end
          end else if (exit_due) begin
            // An exit skips the rise and the switch back
            tester_d     = 1'b0;
            window_d     = WIN_EXIT;
            settle_force = 1'b1;
          end else begin
            edge_d.scan_en = 1'b1;
            window_d       = WIN_POST;
          end
        end

        WIN_POST: begin
          if (exit_due) begin
            edge_d.scan_en = 1'b0;
            tester_d       = 1'b0;
            window_d       = WIN_EXIT;
            settle_force   = 1'b1;
          end else if (settle_full) begin
            edge_d.sel = 1'b1;
            window_d   = WIN_NONE;
          end
        end

        WIN_EXIT: begin
          if (settle_ok) begin
            edge_d       = EDGE_FUNCTIONAL;
            ext_active_d = 1'b0;
            mode_d       = MODE_FUNC;
            window_d     = WIN_NONE;
            done         = 1'b1;
          end
        end

        default: begin
          window_d = WIN_NONE;
        end
      endcase
    end

    // Edges since the last scan-enable change
    if (settle_force) begin
      settle_d = settle_forced;
    end else if (edge_d.scan_en != edge_q.scan_en) begin
      settle_d = '0;
    end else if (settle_q != '1) begin
      settle_d = settle_q + SETTLE_W'(1);
    end else begin
      settle_d = settle_q;
    end

    // Queue, with a new command starting on its own counters
    cur_d  = cur_q;
    next_d = next_q;
    if (!cur_q.valid || done) begin
      if (keep_next) begin
        cur_d  = next_q;
        next_d = keep_in ? cmd_i : '0;
      end else begin
        cur_d  = keep_in ? cmd_i : '0;
        next_d = '0;
      end
    end else if (!keep_next) begin
      next_d = keep_in ? cmd_i : '0;
    end
    if (cur_d.valid && (!cur_q.valid || done)) begin
      started_d  = 1'b0;
      seed_due_d = cur_d.op == OCC_LOAD && cur_d.seed;
      shifts_d   = '0;
      gap_d      = '0;
      pulses_d   = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      edge_q       <= EDGE_FUNCTIONAL;
      scan_en_q    <= 1'b0;
      sel_prev_q   <= 1'b0;
      mode_q       <= MODE_FUNC;
      cur_q        <= '0;
      next_q       <= '0;
      started_q    <= 1'b0;
      seed_due_q   <= 1'b0;
      shifts_q     <= '0;
      gap_q        <= '0;
      pulses_q     <= '0;
      settle_q     <= '1;
      rise_q       <= 1'b0;
      window_q     <= WIN_NONE;
      win_pulses_q <= '0;
      ext_active_q <= 1'b0;
      tester_q     <= 1'b0;
      toggle_q     <= 1'b0;
    end else begin
      edge_q       <= edge_d;
      scan_en_q    <= edge_q.scan_en && !own_clear;
      sel_prev_q   <= edge_q.sel;
      mode_q       <= mode_d;
      cur_q        <= cur_d;
      next_q       <= next_d;
      started_q    <= started_d;
      seed_due_q   <= seed_due_d;
      shifts_q     <= shifts_d;
      gap_q        <= gap_d;
      pulses_q     <= pulses_d;
      settle_q     <= settle_d;
      rise_q       <= rise_d;
      window_q     <= window_d;
      win_pulses_q <= win_pulses_d;
      ext_active_q <= ext_active_d;
      tester_q     <= tester_d;
      toggle_q     <= toggle_d;
    end
  end

  // Protocol check inside a capture window
  logic in_window;
  logic proto_event;
  logic proto_err_q;
  logic window_err_q;

  logic [1:0] window_tail_q;

  // The check runs on for two cycles after the switch back, to catch a tester edge late in the
  // window through the synchronizer. A legal edge comes later than that even at S = 1.
  assign in_window = window_q == WIN_BURST || window_q == WIN_POST || window_tail_q != '0;
  assign proto_event = in_window &&
      (toggle_sync != toggle_prev_q || (scan_en_sync && !scan_en_prev_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      proto_err_q   <= 1'b0;
      window_err_q  <= 1'b0;
      window_tail_q <= '0;
    end else begin
      proto_err_q <= proto_event;
      if (window_q == WIN_POST && window_d == WIN_NONE) begin
        window_tail_q <= 2'd2;
      end else if (window_tail_q != '0) begin
        window_tail_q <= window_tail_q - 2'd1;
      end
      if (window_q == WIN_NONE && window_d == WIN_BURST) begin
        window_err_q <= 1'b0;
      end else if (proto_event) begin
        window_err_q <= 1'b1;
      end
    end
  end

  // Clock tree
  localparam logic FAST_RESET_EN = 1'b1;
  localparam logic CUT_RESET_EN = 1'b1;
  localparam logic DP_RESET_EN = 1'b0;

  logic fast_clk;
  logic test_clk;
  logic gate_sel;
  logic cut_en;
  logic dp_en;

  // The gate enables return to the tester side one cycle after the multiplexer, so a
  // scan_clk_i pulse cut by the switch reaches no gate.
  assign gate_sel = edge_q.sel && sel_prev_q;
  assign cut_en = gate_sel ? shift_phase_i && scan_en_i : edge_q.pulse;
  assign dp_en = gate_sel ? scan_en_i : edge_q.dp.active;

  ol_clk_gate #(
      .RESET_EN(FAST_RESET_EN)
  ) u_fast_gate (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (edge_q.fast),
      .clk_o (fast_clk)
  );

  ol_clk_mux u_test_mux (
      .clk0_i(fast_clk),
      .clk1_i(scan_clk_i),
      .sel_i (edge_q.sel),
      .clk_o (test_clk)
  );

  ol_clk_gate #(
      .RESET_EN(CUT_RESET_EN)
  ) u_cut_gate (
      .clk_i (test_clk),
      .rst_ni(rst_ni),
      .en_i  (cut_en),
      .clk_o (cut_clk_o)
  );

  ol_clk_gate #(
      .RESET_EN(DP_RESET_EN)
  ) u_dp_gate (
      .clk_i (test_clk),
      .rst_ni(rst_ni),
      .en_i  (dp_en),
      .clk_o (dp_clk_o)
  );

  // Outputs
  assign cut_scan_en_o = scan_en_q || (tester_q && scan_en_i);
  assign dp_ctrl_o = edge_q.dp;
  assign ext_active_o = ext_active_q;
  assign load_toggle_o = toggle_q;
  assign proto_err_o = proto_err_q;
  assign idle_o = !cur_q.valid && !next_q.valid && !rise_q && window_q == WIN_NONE &&
      (mode_q != MODE_STOPPED || settle_ok);

`ifndef SYNTHESIS
  // Pulses and scan-enable changes at the coming edge
  logic fast_pulse;
  logic burst_pulse;
  logic shift_pulse;
  logic scan_en_change;

  assign fast_pulse = edge_q.fast && edge_q.pulse && !edge_q.sel;
  assign burst_pulse = fast_pulse && edge_q.burst;
  assign shift_pulse = fast_pulse && edge_q.dp.shift;
  assign scan_en_change = edge_q.scan_en != scan_en_q;

  // Consecutive burst pulses, edges since a scan-enable change and since a shift pulse
  logic [PULSES_W:0] burst_run_q;
  logic [SETTLE_W-1:0] change_age_q;
  logic [DIVIDE_W-1:0] shift_age_q;
  logic shift_follows_q;
  logic aborted_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      burst_run_q     <= '0;
      change_age_q    <= '1;
      shift_age_q     <= '1;
      shift_follows_q <= 1'b0;
      aborted_q       <= 1'b0;
    end else begin
      burst_run_q <= burst_pulse ? burst_run_q + 1'b1 : '0;
      if (scan_en_change) begin
        change_age_q <= '0;
      end else if (change_age_q != '1) begin
        change_age_q <= change_age_q + 1'b1;
      end
      if (shift_pulse) begin
        shift_age_q <= '0;
      end else if (shift_age_q != '1) begin
        shift_age_q <= shift_age_q + 1'b1;
      end
      shift_follows_q <= cur_q.valid && cur_q.op == OCC_LOAD && edge_d.dp.shift && shifts_q != '0;
      if (abort_i) begin
        aborted_q <= 1'b1;
      end else if (mode_q == MODE_FUNC) begin
        aborted_q <= 1'b0;
      end
    end
  end

  // A burst is exactly P pulses at consecutive edges
  `OL_ASSERT(a_burst_length,
             !burst_pulse && burst_run_q != '0 |-> burst_run_q == {1'b0, cfg_i.pulses}, clk_i,
             rst_ni)
  `OL_ASSERT(a_burst_no_datapath, edge_q.burst |-> fast_pulse && !edge_q.dp.active, clk_i, rst_ni)

  // Scan enable changes only at an edge without a pulse, and rises right after a burst
  `OL_ASSERT(a_scan_en_not_at_pulse, scan_en_change |-> !fast_pulse, clk_i, rst_ni)
  `OL_ASSERT(a_rise_after_burst,
             $past(burst_pulse)
             && !burst_pulse |-> scan_en_change && edge_q.scan_en || window_q == WIN_EXIT, clk_i,
             rst_ni)

  // S full periods from a change to the next clk_i pulse
  `OL_ASSERT(a_settle,
             fast_pulse && !ext_active_q |-> {1'b0, change_age_q} + 1'b1 >= {1'b0, cfg_i.settle},
             clk_i, rst_ni)

  // Shift pulses of a load are D edges apart, with scan enable high
  `OL_ASSERT(a_divide, shift_pulse && shift_follows_q |-> shift_age_q == gap_reload, clk_i, rst_ni)
  `OL_ASSERT(a_shift_scan_en, edge_q.dp.shift |-> fast_pulse && scan_en_q && !scan_en_change,
             clk_i, rst_ni)

  // The multiplexer switches only while both inputs are quiet
  `OL_ASSERT(a_sel_fast_closed, edge_q.sel |-> !edge_q.fast, clk_i, rst_ni)
  `OL_ASSERT(a_sel_quiet, $changed(edge_q.sel) |-> !$past(edge_q.fast) && (!$past(scan_en_sync)
                          || window_err_q), clk_i, rst_ni)

  // No register puts an edge on a gated clock at the clk_i edge where it changes. The
  // multiplexer leaves the fast side with the fast gate shut, and turns to the tester with both
  // gates shut at the edge and for the period after it. The enables follow the tester only from
  // the next edge on. The reset releases with each enable at the value it forces into its gate.
  logic gates_shut;

  assign gates_shut = !cut_en && !dp_en;

  `OL_ASSERT(a_switch_no_edge, $changed(edge_q.sel) |-> !$past(edge_q.fast)
                               && (!edge_q.sel || $past(gates_shut) && gates_shut), clk_i, rst_ni)
  `OL_ASSERT(a_handover_no_edge, $changed(gate_sel) |-> $past(edge_q.sel) && !$past(edge_q.fast),
             clk_i, rst_ni)
  `OL_ASSERT(a_release_no_edge,
             $rose(rst_ni)
             |-> edge_q.fast == FAST_RESET_EN && cut_en == CUT_RESET_EN && dp_en == DP_RESET_EN,
             clk_i, rst_ni)

  // Datapath controls
  `OL_ASSERT(a_dp_active, !gate_sel |-> dp_ctrl_o.active == (dp_en && edge_q.fast), clk_i, rst_ni)
  `OL_ASSERT(a_dp_one_kind, dp_ctrl_o.active |-> $onehot0({dp_ctrl_o.clear, dp_ctrl_o.seed,
                                                           dp_ctrl_o.shift}), clk_i, rst_ni)
  `OL_ASSERT(a_dp_tags, dp_ctrl_o.valid || dp_ctrl_o.last |-> dp_ctrl_o.shift, clk_i, rst_ni)
  `OL_ASSERT(a_dp_kinds_active,
             dp_ctrl_o.clear || dp_ctrl_o.seed || dp_ctrl_o.shift |-> dp_ctrl_o.active, clk_i,
             rst_ni)
  `OL_ASSERT(a_dp_idle_outside, mode_q == MODE_FUNC || ext_active_q |-> dp_ctrl_o == '0, clk_i,
             rst_ni)
  `OL_ASSERT(a_functional, mode_q == MODE_FUNC |-> fast_pulse && !scan_en_q, clk_i, rst_ni)

  // Commands run only in their own mode
  `OL_ASSERT(
      a_cmd_mode,
      cur_q.valid |-> (cur_q.op == OCC_STOP && mode_q == MODE_FUNC) || (cur_q.op == OCC_EXT_ENTER && (mode_q == MODE_FUNC || started_q)) || (cur_q.op == OCC_EXT_EXIT && mode_q == MODE_EXT) || (cur_q.op == OCC_RESUME && mode_q != MODE_EXT) || ((cur_q.op == OCC_LOAD || cur_q.op == OCC_CAPTURE || cur_q.op == OCC_FLUSH) && mode_q == MODE_STOPPED),
      clk_i, rst_ni)

  // No shift after an abort until the clock runs again
  `OL_ASSERT(a_abort_no_shift, aborted_q |-> !edge_q.dp.shift, clk_i, rst_ni)

  `OL_ASSERT_KNOWN(a_outputs_known, {cmd_ready_o, idle_o, dp_ctrl_o, ext_active_o, load_toggle_o,
                                     proto_err_o, cut_scan_en_o}, clk_i, rst_ni)

  // Interesting points
  `OL_COVER(c_burst_four, !burst_pulse && burst_run_q == (PULSES_W + 1)'(4), clk_i, rst_ni)
  `OL_COVER(c_divide_eight, shift_pulse && shift_follows_q && cfg_i.divide == 4'd8, clk_i, rst_ni)
  `OL_COVER(c_abort_in_burst, abort_i && burst_pulse, clk_i, rst_ni)
  `OL_COVER(c_seed_in_settle, edge_q.dp.seed && scan_en_change, clk_i, rst_ni)
  `OL_COVER(c_window, burst_pulse && ext_active_q, clk_i, rst_ni)
  `OL_COVER(c_exit_in_window, window_q == WIN_BURST && window_d == WIN_EXIT, clk_i, rst_ni)
  `OL_COVER(c_proto_err, proto_err_o, clk_i, rst_ni)
`endif

endmodule
