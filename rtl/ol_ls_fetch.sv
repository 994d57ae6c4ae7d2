// Fetch port of the lockstep block. Fetches go straight to a registered SoC request with a skid
// register behind it, so the ready we give the core comes from flops alone. A fetch into a device
// region is never sent: it waits until its own request has been verified and every older fetch
// has been answered, and then gets an error response. Responses are counted in every mode and
// reach the core only while it is out of reset.

`include "ol_assert.svh"

module ol_ls_fetch
  import ol_ls_pkg::*;
#(
    parameter int unsigned OUTSTANDING = 4
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  fetch_req_t               p_req_i,
    output logic                     p_ready_o,
    output rsp_t                     p_rsp_o,
    output fetch_req_t               soc_req_o,
    input  logic                     soc_ready_i,
    input  rsp_t                     soc_rsp_i,
    input  region_t    [REGIONS-1:0] regions_i,
    input  logic                     core_live_i,
    input  logic                     verify_i,
    input  logic                     flush_i,
    output logic                     busy_o
);

  localparam int unsigned COUNT_W = $clog2(OUTSTANDING + 1);
  // A fetch reaches stage U at most MAX_DELAY + 2 cycles after it was accepted
  localparam int unsigned UNVERIFIED_MAX = MAX_DELAY + 3;
  localparam int unsigned UNVERIFIED_W = $clog2(UNVERIFIED_MAX + 1);

  // Request registers
  fetch_req_t                out_q;
  fetch_req_t                skid_q;
  logic        [COUNT_W-1:0] inflight_q;
  logic                      device_wait_q;
  int unsigned               owed;
  logic                      room;
  logic                      accept;
  logic                      device;
  logic                      sent;
  logic                      out_free;

  assign owed = 32'(inflight_q) + 32'(out_q.valid) + 32'(skid_q.valid);
  assign room = owed < OUTSTANDING;
  assign p_ready_o = core_live_i && room && !skid_q.valid && !device_wait_q;

  assign accept = p_req_i.valid && p_ready_o;
  assign device = in_region(regions_i, p_req_i.addr);
  assign sent = out_q.valid && soc_ready_i;
  assign out_free = !out_q.valid || soc_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_q  <= '0;
      skid_q <= '0;
    end else begin
      if (out_free) begin
        if (skid_q.valid) begin
          out_q  <= skid_q;
          skid_q <= '0;
        end else if (accept && !device) begin
          out_q <= p_req_i;
        end else begin
          out_q <= '0;
        end
      end else if (accept && !device) begin
        skid_q <= p_req_i;
      end
    end
  end

  assign soc_req_o = out_q;

  // In flight at the SoC
  logic live_rsp;

  assign live_rsp = soc_rsp_i.valid && (inflight_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inflight_q <= '0;
    end else if (sent && !live_rsp) begin
      inflight_q <= inflight_q + COUNT_W'(1);
    end else if (live_rsp && !sent) begin
      inflight_q <= inflight_q - COUNT_W'(1);
    end
  end

  // Device fetch
  logic [UNVERIFIED_W-1:0] unverified_q;
  logic                    older_done;
  logic                    device_answer;

  assign older_done = (inflight_q == '0) && !out_q.valid && !skid_q.valid;
  assign device_answer = device_wait_q && (unverified_q == '0) && older_done && core_live_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unverified_q  <= '0;
      device_wait_q <= 1'b0;
    end else if (flush_i) begin
      unverified_q  <= '0;
      device_wait_q <= 1'b0;
    end else begin
      if (accept && !verify_i) begin
        unverified_q <= unverified_q + UNVERIFIED_W'(1);
      end else if (verify_i && !accept) begin
        unverified_q <= unverified_q - UNVERIFIED_W'(1);
      end
      if (accept && device) begin
        device_wait_q <= 1'b1;
      end else if (device_answer) begin
        device_wait_q <= 1'b0;
      end
    end
  end

  // Response to the core
  rsp_t rsp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_q <= '0;
    end else if (live_rsp && core_live_i) begin
      rsp_q <= soc_rsp_i;
    end else if (device_answer) begin
      rsp_q <= '{valid: 1'b1, err: 1'b1, data: '0};
    end else begin
      rsp_q <= '0;
    end
  end

  assign p_rsp_o = rsp_q;
  assign busy_o  = (inflight_q != '0) || out_q.valid || skid_q.valid;

  // Handshakes
  `OL_ASSERT(a_inflight_bound, owed <= OUTSTANDING, clk_i, rst_ni)
  `OL_ASSERT(a_skid_only_stalled, skid_q.valid |-> out_q.valid, clk_i, rst_ni)
  `OL_ASSERT(a_soc_req_held, out_q.valid && !soc_ready_i |=> out_q == $past(out_q), clk_i, rst_ni)
  `OL_ASSERT(a_one_response, !(live_rsp && device_answer), clk_i, rst_ni)
  `OL_ASSERT(a_verify_counted, verify_i |-> unverified_q != '0, clk_i, rst_ni)
  `OL_ASSERT(a_unverified_bound, 32'(unverified_q) <= UNVERIFIED_MAX, clk_i, rst_ni)
  `OL_ASSERT(a_no_accept_in_flush, !(flush_i && accept), clk_i, rst_ni)
  `OL_ASSERT_KNOWN(a_ready_known, p_ready_o, clk_i, rst_ni)
  `OL_ASSERT_KNOWN(a_rsp_known, rsp_q.valid, clk_i, rst_ni)

  `OL_COVER(c_skid, skid_q.valid, clk_i, rst_ni)
  `OL_COVER(c_full, 32'(inflight_q) == OUTSTANDING, clk_i, rst_ni)
  `OL_COVER(c_device_answer, device_answer, clk_i, rst_ni)
  `OL_COVER(c_device_behind_inflight, device_wait_q && inflight_q != '0, clk_i, rst_ni)
  `OL_COVER(c_absorbed, live_rsp && !core_live_i, clk_i, rst_ni)
  `OL_COVER(c_stray_response, soc_rsp_i.valid && inflight_q == '0, clk_i, rst_ni)

endmodule
