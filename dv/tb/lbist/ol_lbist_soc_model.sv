// SoC side of the isolation and CUT reset handshakes of ol_lbist

module ol_lbist_soc_model (
  input  logic clk_i,
  input  logic rst_ni,
  input  logic iso_req_i,
  output logic iso_ack_o,
  input  logic cut_rst_req_i,
  output logic cut_rst_ack_o,
  output logic cut_reset_o
);
  timeunit 1ns;
  timeprecision 1ps;

  localparam int ISO = 0;
  localparam int RST = 1;

  // Delays in edges, the rise counted from the edge at which the request rose (edge 0) to the
  // edge at which the acknowledge is first sampled high, the fall from the request's fall
  int rise_min[2] = '{1, 1};
  int rise_max[2] = '{6, 6};
  int fall_min[2] = '{1, 1};
  int fall_max[2] = '{6, 6};

  // Test controls
  bit hold_rise[2] = '{1'b0, 1'b0};
  bit hold_fall[2] = '{1'b0, 1'b0};
  int exact_delay[2] = '{0, 0};

  // Edge 0 of the current request, the edge at which its acknowledge was first sampled high,
  // and the edge at which the request fell
  longint rise_edge[2] = '{-1, -1};
  longint ack_edge[2] = '{-1, -1};
  longint fall_edge[2] = '{-1, -1};
  longint ack_fall_edge[2] = '{-1, -1};
  int requests[2] = '{0, 0};
  int errors = 0;

  longint edge_count = -1;
  logic ack[2] = '{1'b0, 1'b0};
  logic req_before[2] = '{1'b0, 1'b0};
  longint rise_due[2] = '{-1, -1};
  longint fall_due[2] = '{-1, -1};
  bit reset_seen = 1'b0;
  logic reset_pulse = 1'b0;

  assign iso_ack_o = ack[ISO];
  assign cut_rst_ack_o = ack[RST];
  assign cut_reset_o = reset_pulse;

  // Own random stream, so the test thread's draws do not depend on this block
  int unsigned rng = 32'h5EED_50C1;

  initial begin
    int unsigned seed;
    if ($value$plusargs("seed=%d", seed)) rng = rng ^ (seed * 32'h9E37_79B9);
    if (rng == 0) rng = 1;
  end

  function automatic int draw(int low, int high);
    rng ^= rng << 13;
    rng ^= rng >> 17;
    rng ^= rng << 5;
    if (high <= low) return low;
    return low + int'(rng % (high - low + 1));
  endfunction

  function automatic string label(int h);
    return (h == ISO) ? "iso" : "cut_rst";
  endfunction

  function automatic void rule_error(string text);
    errors++;
    if (errors <= 20) $error("SoC handshake: %s (edge %0d)", text, edge_count);
  endfunction

  // Test controls, called hierarchically
  function automatic void set_rise_delays(int iso_low, int iso_high, int rst_low, int rst_high);
    rise_min[ISO] = (iso_low < 1) ? 1 : iso_low;
    rise_max[ISO] = (iso_high < rise_min[ISO]) ? rise_min[ISO] : iso_high;
    rise_min[RST] = (rst_low < 1) ? 1 : rst_low;
    rise_max[RST] = (rst_high < rise_min[RST]) ? rise_min[RST] : rst_high;
  endfunction

  function automatic void set_fall_delays(int iso_low, int iso_high, int rst_low, int rst_high);
    fall_min[ISO] = (iso_low < 1) ? 1 : iso_low;
    fall_max[ISO] = (iso_high < fall_min[ISO]) ? fall_min[ISO] : iso_high;
    fall_min[RST] = (rst_low < 1) ? 1 : rst_low;
    fall_max[RST] = (rst_high < fall_min[RST]) ? fall_min[RST] : rst_high;
  endfunction

  // Withhold the rise of an acknowledge until released or given at an exact edge
  function automatic void withhold(int h, bit on);
    hold_rise[h] = on;
  endfunction

  function automatic void withhold_fall(int h, bit on);
    hold_fall[h] = on;
  endfunction

  // First sample the acknowledge high at edge k of the waiting request, or of the next one
  // if none waits. Also ends a withhold.
  function automatic void give_at(int h, int k);
    hold_rise[h] = 1'b0;
    if (rise_edge[h] >= 0 && ack_edge[h] < 0 && ack[h] === 1'b0) begin
      rise_due[h] = rise_edge[h] + k;
      exact_delay[h] = 0;
    end else begin
      exact_delay[h] = k;
    end
  endfunction

  function automatic bit waiting(int h);
    return rise_edge[h] >= 0 && ack[h] === 1'b0 && req_before[h] === 1'b1;
  endfunction

  function automatic logic ack_level(int h);
    return ack[h];
  endfunction

  always @(posedge clk_i) edge_count++;

  always @(negedge rst_ni) reset_seen = 1'b1;

  // Requests change at rising edges, so at the falling edge after edge n a change is read as
  // made at edge n, and the acknowledges change here, half a cycle away from any edge
  always @(negedge clk_i) begin
    logic req[2];
    bit checking;
    req[ISO] = iso_req_i;
    req[RST] = cut_rst_req_i;
    checking = (rst_ni === 1'b1) && !reset_seen && edge_count >= 1;
    reset_seen = 1'b0;
    reset_pulse <= 1'b0;

    for (int h = 0; h < 2; h++) begin
      if (checking && $isunknown(req[h])) rule_error($sformatf("%s request unknown", label(h)));

      if (req[h] === 1'b1 && req_before[h] !== 1'b1) begin
        if (checking && ack[h] !== 1'b0)
          rule_error($sformatf("%s request rose while its acknowledge was high", label(h)));
        rise_edge[h] = edge_count;
        ack_edge[h] = -1;
        fall_edge[h] = -1;
        ack_fall_edge[h] = -1;
        requests[h]++;
        rise_due[h] = edge_count + ((exact_delay[h] > 0) ? exact_delay[h] :
                                    draw(rise_min[h], rise_max[h]));
        exact_delay[h] = 0;
      end

      if (req[h] === 1'b0 && req_before[h] === 1'b1) begin
        fall_edge[h] = edge_count;
        if (ack[h] === 1'b1) begin
          fall_due[h] = edge_count + draw(fall_min[h], fall_max[h]);
        end else begin
          if (checking)
            rule_error($sformatf("%s request fell before its acknowledge rose", label(h)));
          rise_due[h] = -1;
        end
      end

      // Drive so that the new level is first sampled at the due edge
      if (req[h] === 1'b1 && ack[h] === 1'b0 && !hold_rise[h] && rise_due[h] >= 0 &&
          edge_count >= rise_due[h] - 1) begin
        ack[h] = 1'b1;
        ack_edge[h] = edge_count + 1;
        rise_due[h] = -1;
        if (h == RST) reset_pulse <= 1'b1;
      end else if (req[h] === 1'b0 && ack[h] === 1'b1 && !hold_fall[h] && fall_due[h] >= 0 &&
                   edge_count >= fall_due[h] - 1) begin
        ack[h] = 1'b0;
        ack_fall_edge[h] = edge_count + 1;
        fall_due[h] = -1;
      end

      req_before[h] = req[h];
    end
  end

endmodule
