// Tester driver on the external-mode pins of ol_lbist

module ol_lbist_tester #(
  parameter int unsigned CHANNELS = 4
) (
  output logic                test_mode_o,
  output logic                scan_clk_o,
  output logic                scan_en_o,
  output logic [CHANNELS-1:0] channel_in_o,
  input  logic [CHANNELS-1:0] channel_out_i
);
  timeunit 1ns;
  timeprecision 1ps;

  localparam realtime FAST_PERIOD = 31.25ns;
  localparam realtime CLK_PERIOD = 15.625ns;

  // Shift clock grid: rising edges at grid_origin + n * period
  realtime period = FAST_PERIOD;
  realtime grid_origin = 0ns;
  realtime next_rise = 0ns;
  bit slow = 1'b0;

  // Capture window settings, copied from CFG by the tests
  int settle = 7;
  int pulses = 4;

  // Counts since the last clear
  int edges = 0;
  int windows = 0;

  initial begin
    test_mode_o = 1'b0;
    scan_clk_o = 1'b0;
    scan_en_o = 1'b0;
    channel_in_o = '0;
  end

  // Own random stream, as in the SoC model
  int unsigned rng = 32'h7E57_E12A;

  initial begin
    int unsigned seed;
    if ($value$plusargs("seed=%d", seed)) rng = rng ^ (seed * 32'h85EB_CA6B);
    if (rng == 0) rng = 1;
  end

  function automatic int unsigned draw(int unsigned low, int unsigned high);
    rng ^= rng << 13;
    rng ^= rng >> 17;
    rng ^= rng << 5;
    if (high <= low) return low;
    return low + rng % (high - low + 1);
  endfunction

  // clk_i of the testbench rises at CLK_FIRST_RISE + k * CLK_PERIOD. A pin that changes at the
  // same instant races the block's synchronizers in simulation, which a synchronizer's latency
  // assertion reports, so such a change waits 2 ps.
  localparam realtime CLK_FIRST_RISE = 7.813ns;

  task automatic clear_of_clk();
    longint k;
    realtime offset;
    k = longint'($floor(($realtime - CLK_FIRST_RISE) / CLK_PERIOD + 0.5));
    offset = $realtime - CLK_FIRST_RISE - real'(k) * CLK_PERIOD;
    if (offset < 1ps && offset > -1ps) #2ps;
  endtask

  function automatic void set_test_mode(bit on);
    test_mode_o = on;
  endfunction

  function automatic void set_window(int settle_cycles, int capture_pulses);
    settle = settle_cycles;
    pulses = capture_pulses;
  endfunction

  // New shift clock for a session: 32 MHz or a slow rate, with a period a few hundred
  // picoseconds off the clk_i grid and a random phase, so the two clocks drift past each other
  function automatic void setup(bit slow_rate);
    slow = slow_rate;
    if (slow_rate) period = draw(80_000, 400_000) * 1ps;
    else period = FAST_PERIOD + draw(0, 700) * 1ps;
    grid_origin = $realtime + draw(0, int'(period / 1ps)) * 1ps;
    next_rise = grid_origin + period;
    edges = 0;
    windows = 0;
  endfunction

  // Move the next rising edge to the first grid point at least half a period ahead
  function automatic void align();
    while (next_rise < $realtime + period / 2) next_rise += period;
  endfunction

  // One rising edge of scan_clk_i with the given channel bits, and channel_out_o strobed at
  // the falling edge that follows
  task automatic edge_step(input logic [CHANNELS-1:0] channel_bits,
                           output logic [CHANNELS-1:0] channel_out);
    align();
    channel_in_o = channel_bits;
    #(next_rise - $realtime);
    clear_of_clk();
    scan_clk_o = 1'b1;
    #(period / 2);
    channel_out = channel_out_i;
    clear_of_clk();
    scan_clk_o = 1'b0;
    next_rise += period;
    edges++;
  endtask

  // A run of edges with scan_en_i high, such as a load of H + I + L edges or a flush of two
  task automatic shift(input int count, input logic [CHANNELS-1:0] channel_bits[],
                       output logic [CHANNELS-1:0] channel_out[]);
    logic [CHANNELS-1:0] out_bits;
    channel_out = new[count];
    if (scan_en_o !== 1'b1) begin
      align();
      #(next_rise - period / 2 - $realtime);
      clear_of_clk();
      scan_en_o = 1'b1;
    end
    for (int e = 0; e < count; e++) begin
      edge_step((e < channel_bits.size()) ? channel_bits[e] : '0, out_bits);
      channel_out[e] = out_bits;
    end
  endtask

  task automatic flush(output logic [CHANNELS-1:0] channel_out[]);
    logic [CHANNELS-1:0] zeros[];
    shift(2, zeros, channel_out);
  endtask

  // Window length in shift periods: 2S + P + 5 cycles of clk_i, and at least 12 periods of a
  // 32 MHz clock
  function automatic int window_periods();
    realtime need;
    int count;
    need = (2 * settle + pulses + 5) * CLK_PERIOD;
    if (need < 12 * FAST_PERIOD) need = 12 * FAST_PERIOD;
    count = 1;
    while (count * period < need) count++;
    return count;
  endfunction

  // Lower scan_en_i with scan_clk_i low after the last rising edge, hold both low for the
  // window and raise scan_en_i half a period before the next grid edge
  task automatic capture_window();
    int span;
    align();
    clear_of_clk();
    scan_en_o = 1'b0;
    span = window_periods();
    next_rise += span * period;
    #(next_rise - period / 2 - $realtime);
    clear_of_clk();
    scan_en_o = 1'b1;
    windows++;
  endtask

  // Protocol breaks inside a window: scan_en_i raised early (kind 0) or a rising edge of
  // scan_clk_i given (kind 1). The break comes from two to 2S + P cycles of clk_i after the
  // fall. A window may end soon after that, since the settle before the burst can run from the
  // fall, and a slow shift clock would otherwise put the break after the window.
  task automatic broken_window(int kind);
    int span;
    realtime start;
    align();
    clear_of_clk();
    scan_en_o = 1'b0;
    start = $realtime;
    span = window_periods();
    #(draw(int'(2 * CLK_PERIOD / 1ps),
           int'(((2 * settle + pulses) * CLK_PERIOD - 2ns) / 1ps)) * 1ps);
    if (kind == 0) begin
      clear_of_clk();
      scan_en_o = 1'b1;
    end else begin
      clear_of_clk();
      scan_clk_o = 1'b1;
      #(period / 2);
      clear_of_clk();
      scan_clk_o = 1'b0;
    end
    next_rise = start + span * period + period / 2;
    align();
    #(next_rise - period / 2 - $realtime);
    clear_of_clk();
    scan_en_o = 1'b1;
    windows++;
  endtask

  // scan_en_i low with no window to follow, as before an exit
  task automatic stop();
    align();
    clear_of_clk();
    scan_en_o = 1'b0;
    #(period / 2);
  endtask

endmodule
