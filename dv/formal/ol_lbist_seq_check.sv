// Formal checker of the logic BIST sequencer, with a proof harness around an abstract clock
// controller

module ol_lbist_seq_check
  import ol_lbist_pkg::*;
(
    input logic        clk_i,
    input logic        rst_ni,
    input lbist_cfg_t  cfg_i,
    input logic        start_i,
    input logic        abort_i,
    input logic [INTERVAL_W-1:0] table_index_o,
    input interval_t   table_entry_i,
    input run_result_t result_o,
    input logic        busy_o,
    input logic        iso_req_o,
    input logic        iso_ack_i,
    input logic        cut_rst_req_o,
    input logic        cut_rst_ack_i,
    input occ_cmd_t    occ_cmd_o,
    input logic        occ_ready_i,
    input logic        occ_idle_i
);

  localparam int unsigned AGE_W = TIMEOUT_W + 2;
  localparam int unsigned LOADS_W = COUNT_W + INTERVAL_W + 1;

  // Commands taken by the clock controller
  logic accept;
  logic stop_taken;
  logic resume_taken;

  assign accept = occ_cmd_o.valid && occ_ready_i;
  assign stop_taken = accept && occ_cmd_o.op inside {OCC_STOP, OCC_EXT_ENTER};
  assign resume_taken = accept && occ_cmd_o.op inside {OCC_RESUME, OCC_EXT_EXIT};

  // The CUT clock may be stopped from a taken STOP or EXT_ENTER until the controller is idle
  // after the RESUME or EXT_EXIT that follows
  logic held_q;
  logic resume_due_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q       <= 1'b0;
      resume_due_q <= 1'b0;
    end else begin
      if (stop_taken) begin
        held_q <= 1'b1;
      end else if (resume_due_q && occ_idle_i) begin
        held_q <= 1'b0;
      end
      if (resume_taken) begin
        resume_due_q <= 1'b1;
      end else if (occ_idle_i) begin
        resume_due_q <= 1'b0;
      end
    end
  end

  // Edges since each request rose, with edge 1 the first that sees it high. The acknowledges
  // come through two flops, so an acknowledge at the pin at edge k shows here at edge k+2.
  logic [AGE_W-1:0] iso_age_q;
  logic [AGE_W-1:0] rst_age_q;
  logic [AGE_W-1:0] iso_age;
  logic [AGE_W-1:0] rst_age;

  assign iso_age = iso_age_q == '1 ? iso_age_q : iso_age_q + AGE_W'(1);
  assign rst_age = rst_age_q == '1 ? rst_age_q : rst_age_q + AGE_W'(1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      iso_age_q <= '0;
      rst_age_q <= '0;
    end else begin
      if (!iso_req_o) begin
        iso_age_q <= '0;
      end else begin
        iso_age_q <= iso_age;
      end
      if (!cut_rst_req_o) begin
        rst_age_q <= '0;
      end else begin
        rst_age_q <= rst_age;
      end
    end
  end

  // The reset sequence waits with the reset value of the time-outs
  logic reset_seq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reset_seq_q <= 1'b1;
    end else if (!iso_req_o) begin
      reset_seq_q <= 1'b0;
    end
  end

  logic [AGE_W-1:0] iso_limit;
  logic [AGE_W-1:0] rst_limit;

  assign iso_limit = AGE_W'(reset_seq_q ? TIMEOUT_RESET : cfg_i.iso_timeout);
  assign rst_limit = AGE_W'(reset_seq_q ? TIMEOUT_RESET : cfg_i.rst_timeout);

  // Acknowledges seen in time, that is at the pin at an edge from 1 to TIMEOUT
  logic iso_seen;
  logic rst_seen;
  logic iso_granted_q;
  logic rst_granted_q;
  logic iso_timeout_done;
  logic rst_timeout_done;

  assign iso_seen = iso_req_o && iso_ack_i && iso_age >= AGE_W'(3) &&
      iso_age <= iso_limit + AGE_W'(2);
  assign rst_seen = cut_rst_req_o && cut_rst_ack_i && rst_age >= AGE_W'(3) &&
      rst_age <= rst_limit + AGE_W'(2);
  assign iso_timeout_done = result_o.done && result_o.iso_timeout;
  assign rst_timeout_done = result_o.done && result_o.rst_timeout;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      iso_granted_q   <= 1'b0;
      rst_granted_q   <= 1'b0;
    end else begin
      iso_granted_q   <= iso_req_o && (iso_granted_q || iso_seen);
      rst_granted_q   <= cut_rst_req_o && (rst_granted_q || rst_seen);
    end
  end

  // After a time-out the sequence finishes in the background, with no time-out for the rest
  logic background_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      background_q <= 1'b0;
    end else begin
      background_q <= iso_req_o && (background_q || iso_timeout_done || rst_timeout_done);
    end
  end

  // Late acknowledges of a timed-out wait still end the handshake
  logic iso_ack_late_q;
  logic rst_ack_late_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      iso_ack_late_q <= 1'b0;
      rst_ack_late_q <= 1'b0;
    end else begin
      iso_ack_late_q <= iso_req_o && (iso_ack_late_q || (iso_ack_i && iso_age >= AGE_W'(3)));
      rst_ack_late_q <= cut_rst_req_o && (rst_ack_late_q || (cut_rst_ack_i && rst_age >= AGE_W'(3)));
    end
  end

  // A CUT reset is owed from reset and from every stop, and paid by a reset handshake that
  // started with the clock running and was acknowledged
  logic iso_prev_q;
  logic rst_prev_q;
  logic reset_after_clock_q;
  logic owes_reset_q;
  logic reset_paid;
  logic owes_reset;

  assign reset_paid = rst_prev_q && !cut_rst_req_o && reset_after_clock_q;
  assign owes_reset = owes_reset_q && !reset_paid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      iso_prev_q          <= 1'b1;
      rst_prev_q          <= 1'b0;
      reset_after_clock_q <= 1'b0;
      owes_reset_q        <= 1'b1;
    end else begin
      iso_prev_q <= iso_req_o;
      rst_prev_q <= cut_rst_req_o;
      if (!cut_rst_req_o) begin
        reset_after_clock_q <= 1'b0;
      end else if (!rst_prev_q) begin
        reset_after_clock_q <= !held_q;
      end else if (held_q) begin
        reset_after_clock_q <= 1'b0;
      end
      owes_reset_q <= stop_taken || owes_reset;
    end
  end

  // Loads of a run and the pattern counts of the table, as the sequencer reads them
  logic [INTERVALS-1:0][COUNT_W-1:0] counts_q;
  logic [LOADS_W-1:0] loads_q;
  logic [LOADS_W-1:0] compacted_q;
  logic [LOADS_W-1:0] patterns;
  logic               aborted_q;
  logic               run_end;
  logic               run_whole;

  always_comb begin
    patterns = '0;
    for (int unsigned i = 0; i < INTERVALS; i++) begin
      if (INTERVAL_W'(i) >= cfg_i.first && INTERVAL_W'(i) <= cfg_i.last) begin
        patterns = patterns + LOADS_W'(counts_q[i]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      counts_q    <= '0;
      loads_q     <= '0;
      compacted_q <= '0;
      aborted_q   <= 1'b0;
    end else begin
      counts_q[table_index_o] <= table_entry_i.count;
      if (start_i) begin
        loads_q     <= '0;
        compacted_q <= '0;
        aborted_q   <= 1'b0;
      end else begin
        if (accept && occ_cmd_o.op == OCC_LOAD) begin
          loads_q     <= loads_q + LOADS_W'(1);
          compacted_q <= compacted_q + LOADS_W'(occ_cmd_o.compact);
        end
        if (abort_i && busy_o) begin
          aborted_q <= 1'b1;
        end
      end
    end
  end

  assign run_end = result_o.done && busy_o;
  assign run_whole = run_end && !aborted_q && !abort_i && !result_o.iso_timeout &&
      !result_o.rst_timeout;

`ifndef OL_FORMAL_SKIP_HANDSHAKES
  // The CUT clock stops only while isolated
  a_stop_isolated: assert property (@(posedge clk_i) disable iff (!rst_ni)
      !held_q || (iso_req_o && iso_granted_q));
  a_stop_taken_isolated: assert property (@(posedge clk_i) disable iff (!rst_ni)
      !stop_taken || (iso_req_o && iso_granted_q && !cut_rst_req_o));

  // Isolation ends only after a CUT reset that followed the last stop, and a reset handshake
  // runs inside isolation with the clock running
  a_release_after_reset: assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(iso_prev_q && !iso_req_o) || !owes_reset);
  a_reset_isolated: assert property (@(posedge clk_i) disable iff (!rst_ni)
      !cut_rst_req_o || iso_req_o);
  a_reset_clock_runs: assert property (@(posedge clk_i) disable iff (!rst_ni)
      !cut_rst_req_o || !held_q);

  // Four-phase requests: a request falls only once acknowledged, in time or late
  a_iso_falls_acked: assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(iso_prev_q && !iso_req_o) || iso_granted_q || iso_ack_late_q);
  a_rst_falls_acked: assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(rst_prev_q && !cut_rst_req_o) || rst_granted_q || rst_ack_late_q);

  // Every wait ends by edge TIMEOUT + 4, with a time-out only if no acknowledge came in time
  a_iso_wait_bound: assert property (@(posedge clk_i) disable iff (!rst_ni)
      !iso_req_o || iso_granted_q || background_q || iso_age <= iso_limit + AGE_W'(4));
  a_rst_wait_bound: assert property (@(posedge clk_i) disable iff (!rst_ni)
      !cut_rst_req_o || rst_granted_q || background_q || rst_age <= rst_limit + AGE_W'(4));
  a_iso_timeout_due: assert property (@(posedge clk_i) disable iff (!rst_ni)
      !iso_timeout_done || (iso_req_o && !iso_granted_q && !background_q &&
                            iso_age >= iso_limit + AGE_W'(3)));
  a_rst_timeout_due: assert property (@(posedge clk_i) disable iff (!rst_ni)
      !rst_timeout_done || (cut_rst_req_o && !rst_granted_q && !background_q &&
                            rst_age >= rst_limit + AGE_W'(3)));
`endif

  // A whole run loads sum(T) + 1 times and compacts sum(T) of them
`ifndef OL_FORMAL_SKIP_LOADS
  a_run_loads: assert property (@(posedge clk_i) disable iff (!rst_ni)
      !run_whole || (loads_q == patterns + LOADS_W'(1) && compacted_q == patterns));
`endif

  c_run_whole: cover property (@(posedge clk_i) disable iff (!rst_ni)
      run_whole && patterns >= LOADS_W'(3));
  c_iso_timeout: cover property (@(posedge clk_i) disable iff (!rst_ni)
      iso_timeout_done && busy_o);
  c_rst_timeout: cover property (@(posedge clk_i) disable iff (!rst_ni)
      rst_timeout_done && busy_o);

`ifndef OL_FORMAL
`ifndef VERILATOR
  // The same rules over the past edges, for the simulator. Verilator 5.052 misjudges their
  // unbounded repetitions (a_run_loads_sva fails on runs that pass), so the coverage build runs
  // only the one-expression forms above.
  a_stop_isolated_sva: assert property (@(posedge clk_i) disable iff (!rst_ni)
      stop_taken |=> (iso_req_o && iso_granted_q) throughout held_q [*1:$] ##1 !held_q);
  a_release_after_reset_sva: assert property (@(posedge clk_i) disable iff (!rst_ni)
      $fell(iso_req_o) |-> $fell(cut_rst_req_o) && reset_after_clock_q || !owes_reset_q);
  a_iso_timeout_sva: assert property (@(posedge clk_i) disable iff (!rst_ni)
      $rose(iso_req_o) ##1 (!iso_ack_i && iso_req_o && !background_q)[*1:$] ##1
      (iso_age > iso_limit + AGE_W'(2) && !background_q) |-> ##[0:1] iso_timeout_done);
  a_rst_timeout_sva: assert property (@(posedge clk_i) disable iff (!rst_ni)
      $rose(cut_rst_req_o) ##1 (!cut_rst_ack_i && cut_rst_req_o && !background_q)[*1:$] ##1
      (rst_age > rst_limit + AGE_W'(2) && !background_q) |-> ##[0:1] rst_timeout_done);
  a_run_loads_sva: assert property (@(posedge clk_i) disable iff (!rst_ni)
      $rose(busy_o) ##0 ((!abort_i && !result_o.iso_timeout && !result_o.rst_timeout)
                         throughout (!run_end [*0:$] ##1 run_end)) |->
      loads_q == patterns + LOADS_W'(1) && compacted_q == patterns);
`endif
`endif

endmodule

module ol_lbist_seq_formal
  import ol_lbist_pkg::*;
(
    input logic              clk_i,
    input logic              rst_ni,
    input logic              start_i,
    input logic              abort_i,
    input logic              ext_set_i,
    input logic              ext_clear_i,
    input logic              test_mode_i,
    input logic              iso_ack_pin_i,
    input logic              cut_rst_ack_pin_i,
    input logic              occ_done_i
);

  // The job narrows the time-outs and pattern counts of the package
  if (TIMEOUT_W != 4 || COUNT_W != 2) begin : g_not_narrowed
    $error("ol_lbist_seq_formal: the package was not narrowed");
  end

  // Reset in the first cycle
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  m_reset_first: assume property (@(posedge clk_i) !init_q || !rst_ni);

  // One configuration and one table for the whole trace, at most three intervals. A register
  // that only holds itself starts at any value, which is how we get a free constant. No
  // property reads a seed or an expected signature, so they are fixed.
  localparam int unsigned USED = 3;

  lbist_cfg_t                   cfg_i;
  logic [USED-1:0][COUNT_W-1:0] counts_q;

  always_ff @(posedge clk_i) begin
    cfg_i    <= cfg_i;
    counts_q <= counts_q;
  end

  m_cfg_range: assume property (@(posedge clk_i)
      cfg_i.first <= cfg_i.last && cfg_i.last <= INTERVAL_W'(2));

  // Sequencer
  logic [INTERVAL_W-1:0] table_index_o;
  interval_t             table_entry_i;
  sig_write_t            sig_write_o;
  run_result_t           result_o;
  logic                  busy_o;
  logic                  pending_o;
  logic                  iso_req_o;
  logic                  iso_ack_i;
  logic                  cut_rst_req_o;
  logic                  cut_rst_ack_i;
  occ_cmd_t              occ_cmd_o;
  logic                  occ_ready_i;
  logic                  occ_idle_i;
  logic                  occ_abort_o;
  logic                  ext_active_i;
  logic [RING_W-1:0]     seed_o;
  logic                  sig_valid_i;
  logic                  ext_enable_i;
  logic [MISR_W-1:0]     signature_i;

  assign signature_i = '0;

  always_comb begin
    table_entry_i      = '0;
    table_entry_i.seed = RING_W'(1);
    if (table_index_o < INTERVAL_W'(USED)) begin
      table_entry_i.count = counts_q[table_index_o];
    end
  end

`ifdef OL_FORMAL_SKIP_HANDSHAKES
  // The load count is proved on runs without time-outs, outside external mode
  m_no_timeout: assume property (@(posedge clk_i) disable iff (!rst_ni)
      !result_o.iso_timeout && !result_o.rst_timeout);
  m_no_test_mode: assume property (@(posedge clk_i) !test_mode_i);
`endif

  ol_lbist_seq u_seq (
      .*
  );

  ol_lbist_seq_check u_check (
      .*
  );

  // Register file: START only as it would accept one, never with ABORT, and EXT.ENABLE set
  // over the TAP only in test mode with no run busy
  logic table_legal;

  always_comb begin
    table_legal = 1'b1;
    for (int unsigned i = 0; i < USED; i++) begin
      if (INTERVAL_W'(i) >= cfg_i.first && INTERVAL_W'(i) <= cfg_i.last && counts_q[i] == '0) begin
        table_legal = 1'b0;
      end
    end
  end

  m_start_accepted: assume property (@(posedge clk_i)
      !start_i || (!busy_o && !pending_o && !ext_enable_i && !ext_active_i && !abort_i &&
                   table_legal));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ext_enable_i <= 1'b0;
    end else if (!test_mode_i || ext_clear_i ||
                 (result_o.done && result_o.iso_timeout && !busy_o)) begin
      ext_enable_i <= 1'b0;
    end else if (ext_set_i && !busy_o && !start_i) begin
      ext_enable_i <= 1'b1;
    end
  end

  // SoC: four-phase acknowledges at the pins, through the top's synchronizers
  logic iso_ack_pin_q;
  logic cut_rst_ack_pin_q;

  always_ff @(posedge clk_i) begin
    iso_ack_pin_q     <= iso_ack_pin_i;
    cut_rst_ack_pin_q <= cut_rst_ack_pin_i;
  end

  m_iso_four_phase: assume property (@(posedge clk_i) disable iff (!rst_ni)
      iso_ack_pin_i == iso_ack_pin_q || (iso_ack_pin_i ? iso_req_o : !iso_req_o));
  m_rst_four_phase: assume property (@(posedge clk_i) disable iff (!rst_ni)
      cut_rst_ack_pin_i == cut_rst_ack_pin_q ||
      (cut_rst_ack_pin_i ? cut_rst_req_o : !cut_rst_req_o));

  ol_sync #(
      .WIDTH      (2),
      .RESET_VALUE(2'b00)
  ) u_ack_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i({iso_ack_pin_i, cut_rst_ack_pin_i}),
      .data_o({iso_ack_i, cut_rst_ack_i})
  );

  // Abstract clock controller: one command running and one queued, each finishing when the
  // free occ_done_i says so. An abort drops the queued command but a resume and ends a load or
  // flush at once. The last unload of an interval gives its signature three cycles after it ends.
  occ_cmd_t running_q;
  occ_cmd_t queued_q;
  logic     ext_q;
  logic     finish;
  logic     take;
  logic     keep_queued;
  logic     keep_taken;
  logic [2:0] sig_due_q;

  assign occ_ready_i = !queued_q.valid;
  assign occ_idle_i = !running_q.valid && !queued_q.valid;
  assign ext_active_i = ext_q;
  assign take = occ_cmd_o.valid && occ_ready_i;
  assign finish = running_q.valid &&
      (occ_done_i || (occ_abort_o && running_q.op inside {OCC_LOAD, OCC_FLUSH}));
  assign keep_queued = queued_q.valid && (!occ_abort_o || queued_q.op == OCC_RESUME);
  assign keep_taken = take && (!occ_abort_o || occ_cmd_o.op == OCC_RESUME);
  assign sig_valid_i = sig_due_q[2];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= '0;
      queued_q  <= '0;
      ext_q     <= 1'b0;
      sig_due_q <= '0;
    end else begin
      if (!running_q.valid || finish) begin
        running_q <= keep_queued ? queued_q : (keep_taken ? occ_cmd_o : '0);
        queued_q  <= keep_queued && keep_taken ? occ_cmd_o : '0;
      end else begin
        queued_q <= keep_queued ? queued_q : (keep_taken ? occ_cmd_o : '0);
      end
      if (finish && running_q.op == OCC_EXT_ENTER) begin
        ext_q <= 1'b1;
      end else if (finish && running_q.op == OCC_EXT_EXIT) begin
        ext_q <= 1'b0;
      end
      sig_due_q <= {sig_due_q[1:0], finish && occ_done_i && !occ_abort_o &&
                                    running_q.op == OCC_LOAD && running_q.last};
    end
  end

  // A command runs for at least one cycle
  logic running_new_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_new_q <= 1'b0;
    end else begin
      running_new_q <= (!running_q.valid || finish) && (keep_queued || keep_taken);
    end
  end

  m_command_takes_a_cycle: assume property (@(posedge clk_i) disable iff (!rst_ni)
      !running_new_q || !occ_done_i);

  logic unused_outputs;
  assign unused_outputs = ^{sig_write_o, seed_o};

endmodule
