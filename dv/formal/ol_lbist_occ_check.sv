// Formal checker of the logic BIST clock controller, with a proof harness on both clocks

module ol_lbist_occ_check
  import ol_lbist_pkg::*;
(
    input logic       clk_i,
    input logic       rst_ni,
    input logic       scan_clk_i,
    input logic       scan_en_i,
    input lbist_cfg_t cfg_i,
    input occ_cmd_t   cmd_i,
    input logic       cmd_ready_o,
    input logic       abort_i,
    input dp_ctrl_t   dp_ctrl_o,
    input logic       ext_active_o,
    input logic       load_toggle_o,
    input logic       proto_err_o,
    input logic       cut_clk_o,
    input logic       cut_scan_en_o,
    input logic       dp_clk_o,

    // Plan of the coming clk_i edge and the controller's view of the tester
    input logic functional_i,
    input logic fast_i,
    input logic pulse_i,
    input logic select_i,
    input logic scan_en_sync_i,
    input logic window_i
);

  // Pulses of the CUT clock and the datapath clock, counted on the clocks themselves. A count
  // that changed between two clk_i edges shows a pulse at the first of them, or one from
  // scan_clk_i in between.
  logic [1:0] cut_count_q;
  logic [1:0] dp_count_q;

  always_ff @(posedge cut_clk_o or negedge rst_ni) begin
    if (!rst_ni) begin
      cut_count_q <= '0;
    end else begin
      cut_count_q <= cut_count_q + 2'd1;
    end
  end

  always_ff @(posedge dp_clk_o or negedge rst_ni) begin
    if (!rst_ni) begin
      dp_count_q <= '0;
    end else begin
      dp_count_q <= dp_count_q + 2'd1;
    end
  end

  // Levels at the previous clk_i edge
  logic [1:0] cut_count_prev_q;
  logic [1:0] dp_count_prev_q;
  logic       scan_en_prev_q;
  logic       tester_prev_q;
  logic       functional_prev_q;
  logic       ext_prev_q;
  logic       fast_prev_q;
  logic       pulse_prev_q;
  logic       select_prev_q;
  logic       sync_prev_q;
  logic       toggle_prev_q;
  logic       dp_active_prev_q;
  logic [1:0] edges_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cut_count_prev_q  <= '0;
      dp_count_prev_q   <= '0;
      scan_en_prev_q    <= 1'b0;
      tester_prev_q     <= 1'b0;
      functional_prev_q <= 1'b1;
      ext_prev_q        <= 1'b0;
      fast_prev_q       <= 1'b1;
      pulse_prev_q      <= 1'b1;
      select_prev_q     <= 1'b0;
      sync_prev_q       <= 1'b0;
      toggle_prev_q     <= 1'b0;
      dp_active_prev_q  <= 1'b0;
      edges_q           <= '0;
    end else begin
      cut_count_prev_q  <= cut_count_q;
      dp_count_prev_q   <= dp_count_q;
      scan_en_prev_q    <= cut_scan_en_o;
      tester_prev_q     <= scan_en_i;
      functional_prev_q <= functional_i;
      ext_prev_q        <= ext_active_o;
      fast_prev_q       <= fast_i;
      pulse_prev_q      <= pulse_i;
      select_prev_q     <= select_i;
      sync_prev_q       <= scan_en_sync_i;
      toggle_prev_q     <= load_toggle_o;
      dp_active_prev_q  <= dp_ctrl_o.active;
      if (edges_q != 2'd3) begin
        edges_q <= edges_q + 2'd1;
      end
    end
  end

  // What happened since the previous edge
  logic started;
  logic cut_pulse;
  logic dp_pulse;
  logic burst_pulse;
  logic shift_pulse;
  logic scan_en_change;
  logic tester_change;
  logic tester_rise;

  assign started = edges_q >= 2'd2;
  assign cut_pulse = cut_count_q != cut_count_prev_q;
  assign dp_pulse = dp_count_q != dp_count_prev_q;
  assign burst_pulse = started && cut_pulse && !dp_pulse && !functional_prev_q;
  assign shift_pulse = started && cut_pulse && dp_pulse && !ext_prev_q && !ext_active_o;
  assign scan_en_change = cut_scan_en_o != scan_en_prev_q;
  assign tester_change = scan_en_i != tester_prev_q && (ext_active_o || ext_prev_q);

  // The tester may raise scan enable and shift at once, which no settle rule covers
  assign tester_rise = cut_scan_en_o && tester_change && scan_en_i;

  // Burst pulses in a row, up to the previous edge
  logic [PULSES_W:0] burst_run_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      burst_run_q <= '0;
    end else if (burst_pulse) begin
      burst_run_q <= burst_run_q + 1'b1;
    end else begin
      burst_run_q <= '0;
    end
  end

  // Edges since the last change of cut_scan_en_o that a settle must follow. A change that the
  // tester made between two edges counts from the later one, so it needs one edge more.
  logic [SETTLE_W:0] change_age_q;
  logic [SETTLE_W:0] change_age;
  logic              change_async_q;
  logic              change_async;
  logic [SETTLE_W:0] settle_needed;

  // A tester that raises scan_en_i inside a capture window breaks the protocol, and the
  // changes of cut_scan_en_o it causes there follow no settle rule
  logic broken_q;
  logic broken;
  logic settle_change;

  assign broken = window_i && (broken_q || scan_en_i);
  assign settle_change = scan_en_change && !tester_rise && !broken && !broken_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      broken_q <= 1'b0;
    end else begin
      broken_q <= broken;
    end
  end

  assign change_age = settle_change ? '0 : change_age_q;
  assign change_async = settle_change ? tester_change : change_async_q;
  assign settle_needed = {1'b0, cfg_i.settle} + (SETTLE_W + 1)'(change_async);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      change_age_q   <= '1;
      change_async_q <= 1'b0;
    end else begin
      change_async_q <= change_async;
      if (change_age != '1) begin
        change_age_q <= change_age + 1'b1;
      end else begin
        change_age_q <= change_age;
      end
    end
  end

  // Aborts, one and two edges back. A load taken after the abort may shift again.
  logic load_taken;
  logic aborted_q;
  logic aborted_before_q;

  assign load_taken = cmd_i.valid && cmd_ready_o && cmd_i.op == OCC_LOAD && !abort_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aborted_q        <= 1'b0;
      aborted_before_q <= 1'b0;
    end else begin
      aborted_q        <= abort_i || (aborted_q && !load_taken);
      aborted_before_q <= aborted_q && !load_taken;
    end
  end

  // Protocol errors reported since the capture window opened
  logic window_open;
  logic proto_seen_q;

  assign window_open = load_toggle_o != toggle_prev_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      proto_seen_q <= 1'b0;
    end else if (window_open) begin
      proto_seen_q <= 1'b0;
    end else if (proto_err_o) begin
      proto_seen_q <= 1'b1;
    end
  end

  // Select changes and the clk_i-side gates
  logic select_change;
  logic clk_side;

  assign select_change = select_i != select_prev_q;
  assign clk_side = !select_prev_q && !select_i;

  // A burst is exactly P pulses at consecutive edges, with scan enable low unless the tester
  // breaks the protocol
  a_burst_length: assert property (@(posedge clk_i) disable iff (!rst_ni)
      burst_pulse ? burst_run_q < {1'b0, cfg_i.pulses} :
                    burst_run_q == '0 || burst_run_q == {1'b0, cfg_i.pulses});
  a_burst_scan_en: assert property (@(posedge clk_i) disable iff (!rst_ni)
      !burst_pulse || (!scan_en_prev_q && !cut_scan_en_o) ||
      ((ext_active_o || ext_prev_q) && (scan_en_i || tester_prev_q)));

  // S edges from a change of cut_scan_en_o to the next pulse
  a_settle: assert property (@(posedge clk_i) disable iff (!rst_ni)
      !started || !cut_pulse || change_age >= settle_needed || (change_async && dp_pulse));

  // No shift pulse after the edge that follows an abort
  a_abort_no_shift: assert property (@(posedge clk_i) disable iff (!rst_ni)
      !shift_pulse || !aborted_before_q);

  // The select changes only between bursts, with the fast gate closed and the tester's scan
  // enable low. The gates stay closed for the edge after a switch to scan_clk_i, and on the
  // clk_i side they pulse exactly as planned.
  a_select_quiet: assert property (@(posedge clk_i) disable iff (!rst_ni)
      !select_change || (!fast_prev_q && !cut_pulse && !dp_pulse &&
                         (!sync_prev_q || proto_seen_q || proto_err_o)));
  a_select_gates_closed: assert property (@(posedge clk_i) disable iff (!rst_ni)
      !select_change || !select_i || (!pulse_i && !dp_ctrl_o.active));
  a_cut_as_planned: assert property (@(posedge clk_i) disable iff (!rst_ni)
      !started || !clk_side || cut_pulse == (fast_prev_q && pulse_prev_q));
  a_dp_as_planned: assert property (@(posedge clk_i) disable iff (!rst_ni)
      !started || !clk_side || dp_pulse == (fast_prev_q && dp_active_prev_q));

  c_burst_four: cover property (@(posedge clk_i) disable iff (!rst_ni)
      !burst_pulse && burst_run_q == (PULSES_W + 1)'(4));
  c_window_burst: cover property (@(posedge clk_i) disable iff (!rst_ni)
      !burst_pulse && burst_run_q != '0 && ext_active_o);
  c_abort_shift: cover property (@(posedge clk_i) disable iff (!rst_ni)
      shift_pulse && aborted_q);

`ifndef OL_FORMAL
  // The same rules as sequences over the edges, for the simulator
  for (genvar pulses = 1; pulses <= MAX_PULSES; pulses++) begin : g_burst_sva
    a_burst_length_sva: assert property (@(posedge clk_i) disable iff (!rst_ni)
        cfg_i.pulses == PULSES_W'(pulses) && $rose(burst_pulse) |->
        burst_pulse[*pulses] ##1 !burst_pulse);
  end

  for (genvar settle = 1; settle < 2 ** SETTLE_W; settle++) begin : g_settle_sva
    a_settle_sva: assert property (@(posedge clk_i) disable iff (!rst_ni)
        started && cfg_i.settle == SETTLE_W'(settle) && settle_change && !tester_change |->
        (!cut_pulse)[*settle]);
    a_settle_tester_sva: assert property (@(posedge clk_i) disable iff (!rst_ni)
        started && cfg_i.settle == SETTLE_W'(settle) && settle_change && tester_change |->
        (!cut_pulse || dp_pulse)[*settle+1]);
  end

  a_abort_no_shift_sva: assert property (@(posedge clk_i) disable iff (!rst_ni)
      abort_i ##1 !load_taken |=> !shift_pulse until load_taken);
  a_select_quiet_sva: assert property (@(posedge clk_i) disable iff (!rst_ni)
      $changed(select_i) |-> !$past(fast_i) && !cut_pulse && !dp_pulse &&
      (!$past(scan_en_sync_i) || proto_seen_q || proto_err_o));
`endif

endmodule

module ol_lbist_occ_formal
  import ol_lbist_pkg::*;
(
    input logic       clk_i,
    input logic       rst_ni,
    input logic       scan_clk_i,
    input logic       scan_en_i,
    input occ_cmd_t   cmd_i,
    input logic       abort_i,
    input logic       shift_phase_i
);

  // One configuration for the whole trace, at small sizes. A register that only holds itself
  // starts at any value, which is how we get a free constant.
  lbist_cfg_t cfg_i;

  always_ff @(posedge clk_i) begin
    cfg_i <= cfg_i;
  end

  always_comb begin
    m_cfg_length: assume (cfg_i.length >= LENGTH_W'(1) && cfg_i.length <= LENGTH_W'(3));
    m_cfg_pulses: assume (cfg_i.pulses >= PULSES_W'(1) && cfg_i.pulses <= PULSES_W'(MAX_PULSES));
    m_cfg_settle: assume (cfg_i.settle >= SETTLE_W'(1));
    m_cfg_divide: assume (cfg_i.divide == DIVIDE_W'(1) || cfg_i.divide == DIVIDE_W'(2));
  end

  logic     cmd_ready_o;
  logic     idle_o;
  dp_ctrl_t dp_ctrl_o;
  logic     ext_active_o;
  logic     load_toggle_o;
  logic     proto_err_o;
  logic     cut_clk_o;
  logic     cut_scan_en_o;
  logic     dp_clk_o;

  // Levels one solver step back
  logic clk_last;
  logic scan_clk_last;
  logic scan_en_last;
  logic rst_last;

  ol_formal_step u_clk_last (
      .d(clk_i),
      .q(clk_last)
  );

  ol_formal_step u_scan_clk_last (
      .d(scan_clk_i),
      .q(scan_clk_last)
  );

  ol_formal_step u_scan_en_last (
      .d(scan_en_i),
      .q(scan_en_last)
  );

  ol_formal_step u_rst_last (
      .d(rst_ni),
      .q(rst_last)
  );

  // The two clocks never change in one step, scan_en_i changes only while scan_clk_i is low,
  // and the reset is released at a rising edge of clk_i and then stays released
  logic clk_rise;
  logic scan_clk_rise;

  assign clk_rise = clk_i && !clk_last;
  assign scan_clk_rise = scan_clk_i && !scan_clk_last;

  logic initial_q = 1'b1;

  always_ff @(posedge clk_i) begin
    initial_q <= 1'b0;
  end

  // At most one rising edge of scan_clk_i between two of clk_i, as at 32 and 64 MHz
  logic [1:0] scan_clk_count_q;
  logic [1:0] scan_clk_seen_q;

  always_ff @(posedge scan_clk_i) begin
    scan_clk_count_q <= scan_clk_count_q + 2'd1;
  end

  always_ff @(posedge clk_i) begin
    scan_clk_seen_q <= scan_clk_count_q;
  end

  always_comb begin
    m_clocks_apart: assume (clk_i == clk_last || scan_clk_i == scan_clk_last);
    m_scan_clk_slower: assume (scan_clk_count_q - scan_clk_seen_q <= 2'd1);
    m_scan_en_low_clock: assume (scan_en_i == scan_en_last || (!scan_clk_i && !scan_clk_last));
    m_reset_first: assume (!initial_q || !rst_ni);
    m_reset_release: assume (rst_ni == rst_last || (rst_ni && clk_rise));
  end

  // The sequencer gives an abort with no command beside it
  always_comb begin
    m_abort_alone: assume (!abort_i || !cmd_i.valid);
  end

  // A tester that asks for the exit starts no further load, and asks for it no sooner than three
  // edges after it raised scan_en_i. The exit decides on the synchronized scan_en_i, so a load
  // started as it is asked for would see its first edges cut short.
  logic       exit_asked;
  logic       exit_asked_q;
  logic [2:0] scan_en_past_q;

  always_ff @(posedge clk_i) begin
    scan_en_past_q <= {scan_en_past_q[1:0], scan_en_i};
  end

  always_comb begin
    m_exit_after_load_start: assume (!exit_asked || !scan_en_i || scan_en_past_q == '1);
  end

  assign exit_asked = cmd_i.valid && cmd_i.op == OCC_EXT_EXIT;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      exit_asked_q <= 1'b0;
    end else if (exit_asked && cmd_ready_o) begin
      exit_asked_q <= 1'b1;
    end else if (u_occ.mode_q == '0) begin
      exit_asked_q <= 1'b0;
    end
  end

  // The tester raises scan_en_i only once the mode is active, and not before four clk_i edges
  // have seen it low. A shorter low pulse can let a scan_clk_i edge through before the window
  // switches the clocks, and the switch then cuts that pulse short.
  logic [2:0] scan_en_low_q;

  always_ff @(posedge clk_i) begin
    if (scan_en_i) begin
      scan_en_low_q <= '0;
    end else if (scan_en_low_q != 3'd4) begin
      scan_en_low_q <= scan_en_low_q + 3'd1;
    end
  end

  always_comb begin
    m_load_when_active: assume (!scan_en_i || scan_en_last || ext_active_o);
    m_low_pulse_seen: assume (!scan_en_i || scan_en_last || scan_en_low_q == 3'd4);
    m_no_load_at_exit: assume (!scan_en_i || scan_en_last || !(exit_asked || exit_asked_q));
  end

  ol_lbist_occ u_occ (
      .*
  );

  ol_lbist_occ_check u_check (
      .functional_i  (u_occ.mode_q == '0),
      .fast_i        (u_occ.edge_q.fast),
      .pulse_i       (u_occ.edge_q.pulse),
      .select_i      (u_occ.edge_q.sel),
      .scan_en_sync_i(u_occ.scan_en_sync),
      .window_i      (u_occ.window_q != '0),
      .*
  );

  // Every high phase of the CUT and datapath clocks is a whole high phase of clk_i or
  // scan_clk_i: it rises and falls with the same source clock
  logic cut_last;
  logic dp_last;
  logic cut_from_scan;
  logic dp_from_scan;
  logic cut_from_scan_d;
  logic dp_from_scan_d;

  ol_formal_step u_cut_last (
      .d(cut_clk_o),
      .q(cut_last)
  );

  ol_formal_step u_dp_last (
      .d(dp_clk_o),
      .q(dp_last)
  );

  assign cut_from_scan_d = (cut_clk_o && !cut_last) ? scan_clk_rise : cut_from_scan;
  assign dp_from_scan_d = (dp_clk_o && !dp_last) ? scan_clk_rise : dp_from_scan;

  ol_formal_step u_cut_from_scan (
      .d(cut_from_scan_d),
      .q(cut_from_scan)
  );

  ol_formal_step u_dp_from_scan (
      .d(dp_from_scan_d),
      .q(dp_from_scan)
  );

  always_comb begin
    if (rst_ni && u_check.started) begin
      a_cut_rise: assert (!cut_clk_o || cut_last || clk_rise || scan_clk_rise);
      a_cut_high: assert (!cut_clk_o || !cut_last || (cut_from_scan ? scan_clk_i : clk_i));
      a_cut_fall: assert (cut_clk_o || !cut_last ||
                          (cut_from_scan ? scan_clk_last && !scan_clk_i : clk_last && !clk_i));
      a_dp_rise: assert (!dp_clk_o || dp_last || clk_rise || scan_clk_rise);
      a_dp_high: assert (!dp_clk_o || !dp_last || (dp_from_scan ? scan_clk_i : clk_i));
      a_dp_fall: assert (dp_clk_o || !dp_last ||
                         (dp_from_scan ? scan_clk_last && !scan_clk_i : clk_last && !clk_i));
    end
  end

endmodule
