// Formal checker of the lockstep comparator, with a proof harness at full width

module ol_ls_cmp_check
  import ol_ls_pkg::*;
(
    input logic                 clk_i,
    input logic                 rst_ni,
    input sample_t              primary_i,
    input core_out_t            shadow_i,
    input inject_t              inject_i,
    input sample_t              stage_u_o,
    input logic                 flag_o,
    input group_mask_t          mask_o,
    input logic                 inject_done_o,
    input group_mask_t          inject_mask_o,
    input logic                 first_capture_i,
    input logic                 first_clear_i,
    input logic [   ADDR_W-1:0] ckpt_pc_i,
    input logic                 first_valid_o,
    input group_mask_t          first_mask_o,
    input logic [COUNTER_W-1:0] first_cycle_o,
    input logic [   ADDR_W-1:0] first_pc_o
);

  // The shadow's outputs as compared, with the injected bit turned over
  core_out_t shadow_seen;

  always_comb begin
    shadow_seen = shadow_i;
    if (inject_i.valid) begin
      for (int unsigned index = 0; index < FETCH_BITS; index++) begin
        if (inject_i.group == 2'(GROUP_FETCH) && 32'(inject_i.bit_index) == index) begin
          shadow_seen.fetch[index] = !shadow_i.fetch[index];
        end
      end
      for (int unsigned index = 0; index < DATA_BITS; index++) begin
        if (inject_i.group == 2'(GROUP_DATA) && 32'(inject_i.bit_index) == index) begin
          shadow_seen.data[index] = !shadow_i.data[index];
        end
      end
      for (int unsigned index = 0; index < RETIRE_BITS; index++) begin
        if (inject_i.group == 2'(GROUP_RETIRE) && 32'(inject_i.bit_index) == index) begin
          shadow_seen.retire[index] = !shadow_i.retire[index];
        end
      end
      for (int unsigned index = 0; index < STATUS_BITS; index++) begin
        if (inject_i.group == 2'(GROUP_STATUS) && 32'(inject_i.bit_index) == index) begin
          shadow_seen.status[index] = !shadow_i.status[index];
        end
      end
    end
  end

  // Groups that differ in this compare cycle
  group_mask_t differ;

  always_comb begin
    differ               = '0;
    differ[GROUP_FETCH]  = primary_i.out.fetch != shadow_seen.fetch;
    differ[GROUP_DATA]   = primary_i.out.data != shadow_seen.data;
    differ[GROUP_RETIRE] = primary_i.out.retire != shadow_seen.retire;
    differ[GROUP_STATUS] = primary_i.out.status != shadow_seen.status;
  end

  // After a flag, compare cycles are ignored up to the first one whose primary sample was taken
  // after an edge with the primary in reset, which is compared again
  logic window_q;
  logic compared;
  logic flagged;

  assign compared = !window_q || primary_i.under_reset;
  assign flagged  = compared && (differ != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_q <= 1'b0;
    end else begin
      window_q <= flagged || (window_q && !primary_i.under_reset);
    end
  end

  // The last compare cycle, as stage C and stage U see it
  logic        started_q;
  logic        flagged_q;
  group_mask_t differ_q;
  sample_t     primary_q;
  inject_t     inject_q;
  logic        equal_q;
  group_mask_t inject_mask_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q     <= 1'b0;
      flagged_q     <= 1'b0;
      differ_q      <= '0;
      primary_q     <= '0;
      inject_q      <= '0;
      equal_q       <= 1'b1;
      inject_mask_q <= '0;
    end else begin
      started_q     <= 1'b1;
      flagged_q     <= flagged;
      differ_q      <= differ;
      primary_q     <= primary_i;
      inject_q      <= inject_i;
      equal_q       <= primary_i.out == shadow_i;
      inject_mask_q <= inject_mask_o;
    end
  end

  // Cycles from the end of reset, and the first mismatch record of the last cycle
  typedef struct packed {
    logic                 valid;
    group_mask_t          mask;
    logic [COUNTER_W-1:0] cycle;
    logic [ADDR_W-1:0]    pc;
  } first_t;

  logic [COUNTER_W-1:0] cycles_q;
  first_t               first;
  first_t               first_q;
  first_t               captured_q;
  logic                 capture_q;
  logic                 capture_prev_q;
  logic                 clear_q;

  assign first = '{valid: first_valid_o, mask: first_mask_o, cycle: first_cycle_o, pc: first_pc_o};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycles_q       <= '0;
      first_q        <= '0;
      captured_q     <= '0;
      capture_q      <= 1'b0;
      capture_prev_q <= 1'b0;
      clear_q        <= 1'b0;
    end else begin
      cycles_q       <= cycles_q + COUNTER_W'(1);
      first_q        <= first;
      captured_q     <= '{valid: 1'b1, mask: mask_o, cycle: cycles_q, pc: ckpt_pc_i};
      capture_q      <= first_capture_i;
      capture_prev_q <= capture_q;
      clear_q        <= first_clear_i;
    end
  end

  // Flag and mask
  a_flag: assert property (@(posedge clk_i) disable iff (!rst_ni) flag_o == flagged_q);
  a_mask: assert property (@(posedge clk_i) disable iff (!rst_ni) mask_o == differ_q);
  a_stage_u: assert property (@(posedge clk_i) disable iff (!rst_ni) stage_u_o == primary_q);

  // Injection: the result is the mask of the injected cycle, which is exactly the chosen
  // group when the cores agree
  a_inject_done: assert property (@(posedge clk_i) disable iff (!rst_ni)
      inject_done_o == inject_q.valid);
  a_inject_mask: assert property (@(posedge clk_i) disable iff (!rst_ni)
      inject_q.valid ? inject_mask_o == differ_q : inject_mask_o == inject_mask_q);
  a_inject_group: assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(inject_q.valid && equal_q) || inject_mask_o == group_mask_t'(1 << inject_q.group));

  // First mismatch record: it changes only on a capture or a clear. The clear pulse comes one
  // cycle after its CLEAR access, so a capture in the pulse's cycle or in the one before it is
  // set after the clear.
  a_first_hold: assert property (@(posedge clk_i) disable iff (!rst_ni)
      capture_q || clear_q || first == first_q);
  a_first_capture: assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(capture_q && !clear_q) || first == captured_q);
  a_first_clear: assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(clear_q && !capture_q && !capture_prev_q) || first == '0);

`ifndef OL_FORMAL_SKIP_CLEAR
  // CLEAR accessed in the cycle before a capture, then in the capture's own cycle
  a_first_clear_capture: assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(clear_q && capture_q) || first == captured_q);
  a_first_clear_after_capture: assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(clear_q && capture_prev_q && !capture_q) || first == first_q);
`endif

`ifndef OL_FORMAL
  // The same rules over the past edges, for the simulator
  a_flag_sva: assert property (@(posedge clk_i) disable iff (!rst_ni)
      started_q |-> flag_o == $past(flagged));
  a_mask_sva: assert property (@(posedge clk_i) disable iff (!rst_ni)
      started_q |-> mask_o == $past(differ));
  a_stage_u_sva: assert property (@(posedge clk_i) disable iff (!rst_ni)
      started_q |-> stage_u_o == $past(primary_i));
  a_inject_done_sva: assert property (@(posedge clk_i) disable iff (!rst_ni)
      inject_i.valid |=> inject_done_o && inject_mask_o == $past(differ));
  a_inject_quiet_sva: assert property (@(posedge clk_i) disable iff (!rst_ni)
      !inject_i.valid |=> !inject_done_o && $stable(inject_mask_o));
  a_inject_group_sva: assert property (@(posedge clk_i) disable iff (!rst_ni)
      inject_i.valid && primary_i.out == shadow_i |=>
      inject_mask_o == group_mask_t'(1 << $past(inject_i.group)));
  a_first_hold_sva: assert property (@(posedge clk_i) disable iff (!rst_ni)
      !first_capture_i && !first_clear_i |=> $stable(first));
  a_first_capture_sva: assert property (@(posedge clk_i) disable iff (!rst_ni)
      first_capture_i && !first_clear_i |=>
      first_valid_o && first_mask_o == $past(mask_o) && first_cycle_o == $past(cycles_q) &&
      first_pc_o == $past(ckpt_pc_i));
  a_first_clear_sva: assert property (@(posedge clk_i) disable iff (!rst_ni)
      first_clear_i && !first_capture_i && !$past(first_capture_i) |=> first == '0);
`ifndef OL_FORMAL_SKIP_CLEAR
  a_first_clear_capture_sva: assert property (@(posedge clk_i) disable iff (!rst_ni)
      first_clear_i && first_capture_i |=>
      first_valid_o && first_mask_o == $past(mask_o) && first_cycle_o == $past(cycles_q) &&
      first_pc_o == $past(ckpt_pc_i));
  a_first_clear_after_capture_sva: assert property (@(posedge clk_i) disable iff (!rst_ni)
      first_capture_i ##1 (first_clear_i && !first_capture_i) |=>
      first_valid_o && first_mask_o == $past(mask_o, 2) && first_cycle_o == $past(cycles_q, 2) &&
      first_pc_o == $past(ckpt_pc_i, 2));
`endif
`endif

endmodule

module ol_ls_cmp_formal
  import ol_ls_pkg::*;
(
    input logic              clk_i,
    input logic              rst_ni,
    input sample_t           primary_i,
    input core_out_t         shadow_i,
    input inject_t           inject_i,
    input logic              first_capture_i,
    input logic              first_clear_i,
    input logic [ADDR_W-1:0] ckpt_pc_i
);

  // Reset in the first cycle
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  m_reset_first: assume property (@(posedge clk_i) !init_q || !rst_ni);

  // The registers refuse an injection with a bit at or above its group's width
  m_inject_in_range: assume property (@(posedge clk_i)
      !inject_i.valid || 32'(inject_i.bit_index) < group_bits(inject_i.group));

  sample_t                     stage_u_o;
  logic                        flag_o;
  group_mask_t                 mask_o;
  logic                        inject_done_o;
  group_mask_t                 inject_mask_o;
  logic                        first_valid_o;
  group_mask_t                 first_mask_o;
  logic        [COUNTER_W-1:0] first_cycle_o;
  logic        [   ADDR_W-1:0] first_pc_o;

  ol_ls_cmp u_cmp (
      .*
  );

  // The controller captures the first mismatch only on a flag
  m_capture_on_flag: assume property (@(posedge clk_i) disable iff (!rst_ni)
      !first_capture_i || flag_o);

  ol_ls_cmp_check u_check (
      .*
  );

  // Invariants for the induction
  l_window: assert property (@(posedge clk_i) disable iff (!rst_ni)
      u_cmp.ignore_q == u_check.window_q);
  l_cycles: assert property (@(posedge clk_i) disable iff (!rst_ni)
      u_cmp.cycle_q == u_check.cycles_q);

endmodule
