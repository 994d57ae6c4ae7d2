// Core under test behind the scan pins of ol_lbist, with its pin checks and pulse counts

module ol_lbist_cut_model #(
  parameter int unsigned CHAINS = 64
) (
  input  logic              clk_i,
  input  logic              rst_ni,
  input  logic              cut_clk_i,
  input  logic              cut_scan_en_i,
  input  logic [CHAINS-1:0] chain_si_i,
  output logic [CHAINS-1:0] chain_so_o,
  input  logic              iso_req_i,
  input  logic              iso_ack_i,
  input  logic              cut_rst_req_i,
  input  logic              cut_rst_ack_i,
  input  logic              cut_reset_i,
  input  logic              external_i
);
  timeunit 1ns;
  timeprecision 1ps;

  import "DPI-C" function int lbc_configure(input int chains, input int length,
                                            input int unsigned seed);
  import "DPI-C" function void lbc_fault_clear();
  import "DPI-C" function int lbc_fault_add(input int kind, input int chain, input int position);
  import "DPI-C" function void lbc_reset();
  import "DPI-C" function void lbc_unknown();
  import "DPI-C" function void lbc_shift(input logic [127:0] chain_si);
  import "DPI-C" function void lbc_capture(input int at_speed);
  import "DPI-C" function void lbc_scan_out(output logic [127:0] chain_so);
  import "DPI-C" function int lbc_cell(input int chain, input int position);
  import "DPI-C" function int lbc_set_cell(input int chain, input int position, input int value);
  import "DPI-C" function int lbc_gate(input int chain, input int position, output int kind,
                                       output int a, output int b, output int d);
  import "DPI-C" function int lbc_fanout(input int chain, input int position);
  import "DPI-C" function int lbc_fanout_cell(input int k);

  // Edges closer than this to the clk_i grid count as on it
  localparam realtime TOLERANCE = 0.002ns;

  // Set by the tests. A tester that breaks the protocol in a capture window can move scan
  // enable next to the burst, so the tests pause the settle and burst-length checks there.
  bit abort_seen = 1'b0;
  bit protocol_break = 1'b0;
  int length = 0;
  int pulses = 1;
  int settle = 1;

  // Counts since clear_counts
  int shift_pulses;
  int loads;
  int load_min;
  int load_max;
  int load_shifts;
  int captures;
  int bursts;
  int shift_gap_min;
  int shift_gap_max;
  int errors = 0;

  // clk_i grid and the values sampled just before each edge
  realtime first_edge;
  realtime period;
  longint edges_seen = 0;
  longint current_edge = -1;
  logic rst_at_edge;
  logic iso_req_at_edge;
  logic iso_ack_at_edge;
  logic rst_req_at_edge;
  logic rst_ack_at_edge;

  // Pulse history
  bit have_pulse = 1'b0;
  realtime last_pulse_time;
  realtime rise_time;
  bit rise_checked = 1'b0;
  longint last_grid_pulse = -10;
  bit last_grid_capture = 1'b0;
  bit last_pulse_shift = 1'b0;
  longint last_shift_edge = -10;

  // Scan enable changes
  bit se_change_open = 1'b0;
  realtime se_change_time;
  longint se_change_edge = -10;

  // Stopped edges and bursts
  bit prev_pulsed = 1'b1;
  bit in_group = 1'b0;
  bit group_functional = 1'b0;
  int group_len = 0;
  bit stop_pending = 1'b0;

  initial chain_so_o = 'x;

  function automatic void pin_error(string text);
    errors++;
    if (errors <= 20) $error("CUT pins: %s (edge %0d)", text, current_edge);
  endfunction

  function automatic void clear_counts();
    shift_pulses = 0;
    loads = 0;
    load_min = 0;
    load_max = 0;
    load_shifts = 0;
    captures = 0;
    bursts = 0;
    shift_gap_min = 0;
    shift_gap_max = 0;
  endfunction

  function automatic void drive_scan_out();
    logic [127:0] so;
    lbc_scan_out(so);
    chain_so_o <= so[CHAINS-1:0];
  endfunction

  // New chains of the given length and capture logic from the seed, every cell unknown
  function automatic int configure(int chain_length, int unsigned seed);
    int status;
    status = lbc_configure(CHAINS, chain_length, seed);
    length = (status == 0) ? chain_length : 0;
    drive_scan_out();
    return status;
  endfunction

  function automatic void set_timing(int capture_pulses, int settle_cycles);
    pulses = capture_pulses;
    settle = settle_cycles;
  endfunction

  function automatic int add_fault(int kind, int chain, int position);
    return lbc_fault_add(kind, chain, position);
  endfunction

  function automatic void clear_faults();
    lbc_fault_clear();
  endfunction

  function automatic int cell_value(int chain, int position);
    return lbc_cell(chain, position);
  endfunction

  // Edge index of a time on the clk_i grid, or -1 off the grid
  function automatic longint edge_at(realtime t);
    longint k;
    realtime offset;
    if (edges_seen < 2) return -1;
    k = longint'($rtoi((t - first_edge) / period + 0.5));
    offset = t - first_edge - real'(k) * period;
    if (offset < 0) offset = -offset;
    return (offset < TOLERANCE) ? k : -1;
  endfunction

  always @(posedge clk_i) begin
    if (edges_seen == 0) first_edge = $realtime;
    else if (edges_seen == 1) period = $realtime - first_edge;
    current_edge = edges_seen;
    edges_seen++;
    rst_at_edge = rst_ni;
    iso_req_at_edge = iso_req_i;
    iso_ack_at_edge = iso_ack_i;
    rst_req_at_edge = cut_rst_req_i;
    rst_ack_at_edge = cut_rst_ack_i;
  end

  // Shift or capture at each rising edge of the CUT clock, from the pin values before the edge
  always @(posedge cut_clk_i) begin
    realtime now;
    longint k;
    bit checking;
    bit shift;
    bit at_speed;
    now = $realtime;
    k = edge_at(now);
    checking = (rst_ni === 1'b1) && (edges_seen >= 2);
    if (checking && $isunknown(cut_scan_en_i)) pin_error("cut_scan_en_o unknown at a pulse");
    shift = (cut_scan_en_i === 1'b1);

    if (checking && !protocol_break && se_change_open &&
        now - se_change_time < real'(settle) * period - TOLERANCE)
      pin_error($sformatf("pulse %0.3f ns after a change of cut_scan_en_o, S is %0d",
                          now - se_change_time, settle));
    se_change_open = 1'b0;

    at_speed = have_pulse && (now - last_pulse_time - period < TOLERANCE) &&
               (last_pulse_time + period - now < TOLERANCE);

    if (length > 0) begin
      if (shift) begin
        lbc_shift(128'(chain_si_i));
        if (last_pulse_shift && k >= 0 && last_shift_edge >= 0) begin
          int gap;
          gap = int'(k - last_shift_edge);
          if (shift_gap_min == 0 || gap < shift_gap_min) shift_gap_min = gap;
          if (gap > shift_gap_max) shift_gap_max = gap;
        end
        shift_pulses++;
        load_shifts++;
      end else begin
        lbc_capture(int'(at_speed));
        if (load_shifts > 0) begin
          if (loads == 0 || load_shifts < load_min) load_min = load_shifts;
          if (load_shifts > load_max) load_max = load_shifts;
          loads++;
          load_shifts = 0;
        end
        captures++;
      end
      drive_scan_out();
    end

    last_shift_edge = shift ? k : -10;
    last_pulse_shift = shift;
    have_pulse = 1'b1;
    last_pulse_time = now;
    rise_time = now;
    rise_checked = checking;
    if (k >= 0) begin
      last_grid_pulse = k;
      last_grid_capture = !shift;
    end
  end

  always @(negedge cut_clk_i) begin
    if (rise_checked && rst_ni === 1'b1 && $realtime - rise_time < period / 2 - TOLERANCE)
      pin_error($sformatf("cut_clk_o pulse of %0.3f ns", $realtime - rise_time));
    rise_checked = 1'b0;
  end

  always @(cut_clk_i) begin
    if (rst_ni === 1'b1 && edges_seen >= 2 && $isunknown(cut_clk_i))
      pin_error("cut_clk_o unknown");
  end

  // In self-test, scan enable changes at the edge right after a pulse, and in every mode the
  // next pulse comes S periods after it at the earliest
  always @(cut_scan_en_i) begin
    if (rst_ni !== 1'b1 || edges_seen < 2) begin
      se_change_open = 1'b0;
    end else begin
      se_change_time = $realtime;
      se_change_open = 1'b1;
      if (!external_i) begin
        longint k;
        k = edge_at($realtime);
        if (k < 0) pin_error("cut_scan_en_o changed between edges of clk_i");
        else if (last_grid_pulse == k)
          pin_error($sformatf("cut_scan_en_o changed at edge %0d, which has a pulse", k));
        else if (last_grid_pulse != k - 1 && !(abort_seen && cut_scan_en_i === 1'b0))
          pin_error($sformatf("cut_scan_en_o changed at edge %0d with no pulse at the edge before",
                              k));
        se_change_edge = k;
      end
    end
  end

  // Stopped clock, bursts and the CUT reset handshake, half a period after each edge
  function automatic void close_group();
    if (!group_functional) begin
      if (group_len != pulses && !protocol_break)
        pin_error($sformatf("capture burst of %0d pulses, P is %0d", group_len, pulses));
      bursts++;
    end
    in_group = 1'b0;
  endfunction

  always @(negedge clk_i) begin
    bit pulsed;
    if (edges_seen >= 2) begin
      pulsed = (last_grid_pulse == current_edge);
      if (rst_at_edge !== 1'b1) begin
        in_group = 1'b0;
        prev_pulsed = 1'b1;
      end else begin
        if (!external_i && pulsed && se_change_edge == current_edge)
          pin_error("pulse at the edge where cut_scan_en_o changed");
        if (rst_req_at_edge === 1'b1 && rst_ack_at_edge === 1'b1) stop_pending = 1'b0;
        if (pulsed) begin
          if (last_grid_capture) begin
            if (!prev_pulsed) begin
              in_group = 1'b1;
              group_len = 1;
              group_functional = 1'b0;
            end else if (in_group) begin
              group_len++;
            end
            if (iso_req_at_edge !== 1'b1 || rst_req_at_edge === 1'b1) group_functional = 1'b1;
          end else if (in_group) begin
            close_group();
          end
        end else begin
          if (iso_ack_at_edge !== 1'b1 && !external_i)
            pin_error("clk_i edge without a cut_clk_o pulse while iso_ack_i is low");
          stop_pending = 1'b1;
          if (in_group) close_group();
        end
      end
      prev_pulsed = pulsed;
    end
  end

  always @(iso_req_i) begin
    if (iso_req_i === 1'b0 && rst_ni === 1'b1 && edges_seen >= 2 && stop_pending)
      pin_error("iso_req_o fell with no CUT reset handshake since the clock was last stopped");
    if (iso_req_i === 1'b0) abort_seen = 1'b0;
  end

  always @(posedge cut_reset_i) begin
    lbc_reset();
    drive_scan_out();
  end

endmodule
