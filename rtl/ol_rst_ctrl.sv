// Reset sequencing and isolation for the controller and the collars.
// A reset request on one side alone is held, synchronized, raises that side's isolation and
// asserts its internal reset one cycle later, so a flop across the boundary never sees an
// asynchronous reset edge. The release is synchronous and the isolation drops one cycle after it.
// With both inputs low together (power-up) everything asserts at once, because the clock may not
// run yet, and the sequencers take that reset through a reset synchronizer so that every internal
// reset comes from a flop. The busy outputs cover the whole sequence from the input's fall, and
// the synchronized power-up reset goes out too, for state that must outlive either side's reset.

`include "ol_assert.svh"

module ol_rst_ctrl (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic mem_rst_ni,
    output logic ctrl_rst_no,
    output logic mem_rst_no,
    output logic por_rst_no,
    output logic ctrl_iso_o,
    output logic mem_iso_o,
    output logic ctrl_busy_o,
    output logic mem_busy_o
);

  localparam int unsigned CTRL = 0;
  localparam int unsigned MEM = 1;
  localparam int unsigned SIDES = 2;

  // Power-up: both inputs low
  // The OR pulses low when one input rises as the other falls. We let it reach only the flops of
  // the two synchronizers, because whichever of them take the pulse, the sequence that follows is
  // one that both inputs low together or a short pulse on one input would also give.
  logic por_n;
  logic por_sync_n;

  assign por_n = rst_ni | mem_rst_ni;

  ol_rst_sync u_por_sync (
      .clk_i (clk_i),
      .rst_ni(por_n),
      .rst_no(por_sync_n)
  );

  // Reset requests
  // A request is held from the input's fall until the side is isolated, so a pulse shorter than
  // a clock period is never lost and the busy level has no gap before the isolation.
  logic             held_ctrl_q;
  logic             held_mem_q;
  logic [SIDES-1:0] held_q;
  logic [SIDES-1:0] request;
  logic [SIDES-1:0] request_sync;
  logic [SIDES-1:0] iso_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_ctrl_q <= 1'b1;
    end else if (iso_q[CTRL]) begin
      held_ctrl_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge mem_rst_ni) begin
    if (!mem_rst_ni) begin
      held_mem_q <= 1'b1;
    end else if (iso_q[MEM]) begin
      held_mem_q <= 1'b0;
    end
  end

  assign held_q[CTRL]  = held_ctrl_q;
  assign held_q[MEM]   = held_mem_q;
  // Once isolated, the side follows its input again, so the release is not delayed.
  assign request[CTRL] = ~rst_ni | (held_q[CTRL] & ~iso_q[CTRL]);
  assign request[MEM]  = ~mem_rst_ni | (held_q[MEM] & ~iso_q[MEM]);

  ol_sync #(
      .WIDTH      (SIDES),
      .RESET_VALUE({SIDES{1'b1}})
  ) u_request_sync (
      .clk_i (clk_i),
      .rst_ni(por_n),
      .data_i(request),
      .data_o(request_sync)
  );

  // Sequencers
  // The outputs come straight from flops so that no decode glitch reaches a reset net.
  logic [SIDES-1:0] rst_n_q;
  logic [SIDES-1:0] entering_q;

  for (genvar side = 0; side < SIDES; side++) begin : g_side
    always_ff @(posedge clk_i or negedge por_sync_n) begin
      if (!por_sync_n) begin
        iso_q[side] <= 1'b1;
        rst_n_q[side] <= 1'b0;
        entering_q[side] <= 1'b0;
      end else if (!iso_q[side]) begin
        // running
        if (request_sync[side]) begin
          iso_q[side] <= 1'b1;
          entering_q[side] <= 1'b1;
        end
      end else if (entering_q[side]) begin
        // isolated, reset follows even if the request has gone again
        rst_n_q[side] <= 1'b0;
        entering_q[side] <= 1'b0;
      end else if (!rst_n_q[side]) begin
        // in reset
        if (!request_sync[side]) begin
          rst_n_q[side] <= 1'b1;
        end
      end else if (request_sync[side]) begin
        // released, still isolated
        rst_n_q[side] <= 1'b0;
      end else begin
        iso_q[side] <= 1'b0;
      end
    end
  end

  assign por_rst_no  = por_sync_n;
  assign ctrl_rst_no = rst_n_q[CTRL];
  assign ctrl_iso_o  = iso_q[CTRL];
  assign mem_rst_no  = rst_n_q[MEM];
  assign mem_iso_o   = iso_q[MEM];

  // Busy from the input's fall to the release of the internal reset
  assign ctrl_busy_o = held_q[CTRL] | entering_q[CTRL] | ~rst_n_q[CTRL];
  assign mem_busy_o  = held_q[MEM] | entering_q[MEM] | ~rst_n_q[MEM];

  // Ordering checks
`ifndef SYNTHESIS
  // High at the first clock edge after a power-up reset, which may assert between two edges
  logic powerup_q;

  always_ff @(posedge clk_i or negedge por_sync_n) begin
    if (!por_sync_n) begin
      powerup_q <= 1'b1;
    end else begin
      powerup_q <= 1'b0;
    end
  end

  `OL_ASSERT(a_ctrl_iso_first, $fell(ctrl_rst_no) |-> $past(ctrl_iso_o) || powerup_q, clk_i,
             por_sync_n)
  `OL_ASSERT(a_mem_iso_first, $fell(mem_rst_no) |-> $past(mem_iso_o) || powerup_q, clk_i,
             por_sync_n)
  `OL_ASSERT(a_ctrl_iso_in_reset, !ctrl_rst_no |-> ctrl_iso_o, clk_i, por_sync_n)
  `OL_ASSERT(a_mem_iso_in_reset, !mem_rst_no |-> mem_iso_o, clk_i, por_sync_n)
  `OL_ASSERT(a_ctrl_iso_last, $fell(ctrl_iso_o) |-> ctrl_rst_no && $past(ctrl_rst_no), clk_i,
             por_sync_n)
  `OL_ASSERT(a_mem_iso_last, $fell(mem_iso_o) |-> mem_rst_no && $past(mem_rst_no), clk_i,
             por_sync_n)
  `OL_ASSERT(a_ctrl_release_third, $rose(ctrl_rst_no) |-> $past(rst_ni, 3), clk_i, por_sync_n)
  `OL_ASSERT(a_mem_release_third, $rose(mem_rst_no) |-> $past(mem_rst_ni, 3), clk_i, por_sync_n)
  `OL_ASSERT(a_entering_isolated, (entering_q & ~iso_q) == '0, clk_i, por_sync_n)
  `OL_ASSERT(a_ctrl_busy_in_reset, !ctrl_rst_no |-> ctrl_busy_o, clk_i, por_sync_n)
  `OL_ASSERT(a_mem_busy_in_reset, !mem_rst_no |-> mem_busy_o, clk_i, por_sync_n)
  `OL_COVER(c_ctrl_alone, $fell(ctrl_rst_no) && mem_rst_no, clk_i, por_sync_n)
  `OL_COVER(c_mem_alone, $fell(mem_rst_no) && ctrl_rst_no, clk_i, por_sync_n)
  `OL_COVER(c_back_into_reset, $fell(ctrl_rst_no) && $past(ctrl_iso_o, 2), clk_i, por_sync_n)
`endif

endmodule
