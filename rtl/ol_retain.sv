// Retention pauses. Before each read element of the retention pass we hold the engine at the
// element boundary until every credit is home, which means the last write has reached the macro,
// and then for RET_DELAY more cycles. The engine looks at the pause only while it waits at an
// element boundary. We drive it from the element number and drop it in the cycle the count runs
// out, and the pass costs nothing beyond the drain and the delay.

`include "ol_assert.svh"

module ol_retain
  import ol_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Run
    input alg_sel_e        alg_i,
    input logic     [31:0] delay_i,
    input logic            abort_i,

    // Engine
    input  logic              busy_i,
    input  logic [ELEM_W-1:0] element_i,
    input  logic              credits_home_i,
    input  logic              op_valid_i,
    input  logic [ELEM_W-1:0] op_element_i,
    output logic              pause_o
);

  localparam int unsigned DELAY_W = 32;

  function automatic logic read_element(input logic [ELEM_W-1:0] element);
    logic opens_with_read;
    opens_with_read = 1'b0;
    for (int unsigned elem = 0; elem < RETENTION_ELEMS; elem++) begin
      if (element == ELEM_W'(elem)) begin
        opens_with_read = RETENTION_PASS[elem].ops[0].kind == UOP_READ;
      end
    end
    return opens_with_read;
  endfunction

  // Pause state
  logic at_read;
  logic expired;
  logic released_d;
  logic released_q;
  logic [DELAY_W-1:0] remaining_d;
  logic [DELAY_W-1:0] remaining_q;

  assign at_read = busy_i && (alg_i == ALG_RETENTION) && read_element(element_i);
  assign expired = credits_home_i && (remaining_q == '0);

  // The pause is combinational because the engine samples it in the first cycle of the element,
  // the same cycle the element number changes.
  assign pause_o = at_read && !released_q && !expired;

  // A credit that leaves during the count restarts it, so the delay is always counted from the
  // last op that came home.
  always_comb begin
    released_d  = released_q;
    remaining_d = remaining_q;
    if (!at_read) begin
      released_d  = 1'b0;
      remaining_d = delay_i;
    end else if (!released_q) begin
      if (expired || abort_i) begin
        released_d = 1'b1;
      end else if (credits_home_i) begin
        remaining_d = remaining_q - 1'b1;
      end else begin
        remaining_d = delay_i;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      released_q  <= 1'b0;
      remaining_q <= '0;
    end else begin
      released_q  <= released_d;
      remaining_q <= remaining_d;
    end
  end

`ifndef SYNTHESIS
  // Checker counts, kept apart from the pause logic
  logic [DELAY_W:0] paused_home_q;
  logic [DELAY_W:0] home_run_q;
  logic [ELEM_W-1:0] last_element_q;
  logic op_read;
  logic first_read;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      paused_home_q <= '0;
      home_run_q <= '0;
      last_element_q <= '0;
    end else begin
      if (!pause_o) begin
        paused_home_q <= '0;
      end else if (credits_home_i && !(&paused_home_q)) begin
        paused_home_q <= paused_home_q + 1'b1;
      end
      if (!credits_home_i) begin
        home_run_q <= '0;
      end else if (!(&home_run_q)) begin
        home_run_q <= home_run_q + 1'b1;
      end
      if (op_valid_i) begin
        last_element_q <= op_element_i;
      end
    end
  end

  assign op_read = (alg_i == ALG_RETENTION) && read_element(op_element_i);
  assign first_read = op_valid_i && op_read && (op_element_i != last_element_q);

  // The op on the bus issued one cycle earlier, so home_run_q includes its issue cycle
  `OL_ASSERT(a_read_after_delay, first_read |-> home_run_q > {1'b0, delay_i}, clk_i, rst_ni)
  `OL_ASSERT(a_pause_length, $fell(pause_o) && busy_i && !$past(abort_i)
                             |-> paused_home_q >= {1'b0, delay_i}, clk_i, rst_ni)
`endif

  `OL_ASSERT(a_no_issue_paused, pause_o |=> !op_valid_i, clk_i, rst_ni)
  `OL_ASSERT(a_pause_retention, pause_o |-> alg_i == ALG_RETENTION, clk_i, rst_ni)
  `OL_ASSERT(a_pause_busy, pause_o |-> busy_i, clk_i, rst_ni)
  `OL_ASSERT(a_abort_releases, pause_o && abort_i |=> !pause_o, clk_i, rst_ni)
  `OL_ASSERT(a_abort_ends_run, pause_o && abort_i && credits_home_i |-> ##[1:2] !busy_i, clk_i,
             rst_ni)
  `OL_ASSERT_KNOWN(a_pause_known, pause_o, clk_i, rst_ni)
  `OL_COVER(c_pause_drain, pause_o && !credits_home_i, clk_i, rst_ni)
  `OL_COVER(c_pause_delay, pause_o && credits_home_i, clk_i, rst_ni)
  `OL_COVER(c_pause_abort, pause_o && abort_i, clk_i, rst_ni)

endmodule
