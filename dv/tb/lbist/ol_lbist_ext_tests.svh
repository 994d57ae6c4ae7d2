// External-mode tests of tb_lbist, checked against the reference model

// Load shape of the build
int ex_header;
int ex_init;
int ex_load;
int ex_group_bits;

// Loads of a session. Load m takes the channel bits from m * ex_load on, and cube m has the
// care bits from ex_care_first[m] up to ex_care_first[m + 1].
logic [CHANNELS-1:0] ex_bits[$];
int unsigned ex_codes[$];
int ex_care_first[$];
int ex_care_chain[$];
int ex_care_cell[$];
int ex_care_value[$];
int ex_unencodable = 0;
int ex_cubes_loaded = 0;

// Channel outputs of the session at the pins, with the model's values and don't-care bits
logic [CHANNELS-1:0] ex_pin_out[$];
logic [CHANNELS-1:0] ex_model_out[$];
logic [CHANNELS-1:0] ex_model_dc[$];
longint ex_compared = 0;

// Model-only passes, fault-free and with the faults
logic [CHANNELS-1:0] ex_pass_out[$];
logic [CHANNELS-1:0] ex_pass_dc[$];
logic [CHANNELS-1:0] ex_clean_out[$];
logic [CHANNELS-1:0] ex_clean_dc[$];
int ex_cell0[CHAINS];

// Chains with an X after the last capture of the model
bit ex_x_chain[CHAINS];

// Scan enable edges at the pins
realtime ex_scan_en_fall = 0ns;
realtime ex_cut_se_fall = 0ns;
realtime ex_cut_se_rise = 0ns;

realtime ex_scan_en_rise = 0ns;
always @(negedge scan_en) ex_scan_en_fall = $realtime;
always @(posedge scan_en) ex_scan_en_rise = $realtime;
always @(negedge cut_scan_en) ex_cut_se_fall = $realtime;
always @(posedge cut_scan_en) ex_cut_se_rise = $realtime;

function automatic realtime ex_abs(realtime t);
  return (t < 0) ? -t : t;
endfunction

function automatic string ex_edge_name(int index);
  int loads;
  loads = ex_care_first.size() - 1;
  if (index >= loads * ex_load)
    return $sformatf("flush edge %0d", index - loads * ex_load);
  return $sformatf("load %0d edge %0d", index / ex_load, index % ex_load);
endfunction

// Settings

task automatic ex_setup(int length, int pulses, int settle);
  bit [31:0] valid;
  st_length = length;
  st_pulses = pulses;
  st_settle = settle;
  st_divide = 1;
  st_clear_faults();
  st_build_cut();
  void'(st_configure_model());
  ex_group_bits = $clog2(CHAINS / CHANNELS);
  ex_header = lbm_ext_header_edges();
  ex_init = lbm_ext_init_edges();
  ex_load = lbm_ext_load_edges();
  tb_check(ex_header == 1 + ex_group_bits && ex_init == 32 / CHANNELS &&
           ex_load == ex_header + ex_init + length,
           $sformatf("model load of %0d + %0d + L edges, %0d in all, at L %0d", ex_header,
                     ex_init, ex_load, length));
  reg_write(REG_CFG, cfg_word(length, pulses, settle, 1));
  for (int w = 0; w < 4; w++) begin
    valid = (32 * w >= CHAINS) ? 32'h0 : 32'hFFFF_FFFF;
    st_mask[w] &= valid;
    reg_write(reg_mask(w), st_mask[w]);
  end
  ex_bits.delete();
  ex_codes.delete();
  ex_care_first.delete();
  ex_care_chain.delete();
  ex_care_cell.delete();
  ex_care_value.delete();
  ex_care_first.push_back(0);
endtask

function automatic void ex_watchdog(int loads);
  longint need;
  need = cycle_now() + longint'(loads + 2) * (ex_load + 20) * 26 + 40_000;
  if (need > watchdog_limit) watchdog_limit = need;
endfunction

function automatic void ex_apply_faults();
  cut.clear_faults();
  lbm_fault_clear();
  foreach (st_fault_kind[f]) begin
    if (cut.add_fault(st_fault_kind[f], st_fault_chain[f], st_fault_cell[f]) != 0)
      tb_fail($sformatf("testbench CUT refused the fault%s", st_fault_text()));
    if (lbm_fault_add(st_fault_kind[f], st_fault_chain[f], st_fault_cell[f]) != 0)
      tb_fail($sformatf("model refused the fault%s", st_fault_text()));
  end
endfunction

// Cubes

function automatic int unsigned ex_observe_one(int chain);
  return (1 << ex_group_bits) | (chain / CHANNELS);
endfunction

function automatic void ex_random_codes(int one_percent, output int unsigned codes[CHANNELS]);
  for (int k = 0; k < CHANNELS; k++)
    codes[k] = chance(one_percent) ?
               ex_observe_one(k + CHANNELS * $urandom_range(0, CHAINS / CHANNELS - 1)) : 0;
endfunction

// A random cube of the given number of care bits under the codes, redrawn until the model
// encodes it. The last load of a session has no care bits.
function automatic bit ex_add_cube(int cares, int unsigned codes[CHANNELS]);
  int chain;
  int position;
  int value;
  int status;
  int unsigned word;
  bit taken[int];
  for (int attempt = 0; attempt < 20; attempt++) begin
    lbm_cube_clear();
    taken.delete();
    while (ex_care_chain.size() > ex_care_first[$]) begin
      void'(ex_care_chain.pop_back());
      void'(ex_care_cell.pop_back());
      void'(ex_care_value.pop_back());
    end
    for (int c = 0; c < cares; c++) begin
      do begin
        chain = $urandom_range(0, CHAINS - 1);
        position = $urandom_range(0, st_length - 1);
      end while (taken.exists(chain * st_length + position));
      taken[chain * st_length + position] = 1'b1;
      value = $urandom_range(0, 1);
      ex_care_chain.push_back(chain);
      ex_care_cell.push_back(position);
      ex_care_value.push_back(value);
      void'(lbm_cube_care(chain, position, value));
    end
    for (int k = 0; k < CHANNELS; k++) void'(lbm_cube_mask(k, codes[k]));
    lbm_cube_fill(chance(30) ? 0 : $urandom);
    status = lbm_cube_encode();
    if (status < 0) begin
      tb_fail($sformatf("model encoder error %0d", status));
      return 1'b0;
    end
    if (status == 1) begin
      for (int e = 0; e < ex_load; e++) begin
        void'(lbm_cube_channel(e, word));
        ex_bits.push_back(CHANNELS'(word));
      end
      for (int k = 0; k < CHANNELS; k++) ex_codes.push_back(codes[k]);
      ex_care_first.push_back(ex_care_chain.size());
      return 1'b1;
    end
    ex_unencodable++;
  end
  tb_fail($sformatf("no encodable cube of %0d care bits in 20 draws", cares));
  return 1'b0;
endfunction

function automatic int ex_cares_at(int percent);
  int cares;
  cares = CHAINS * st_length * percent / 100;
  return (cares < 1) ? 1 : cares;
endfunction

// Cubes of 2% care bits under random codes, then one load without care bits to unload the last
function automatic bit ex_make_cubes(int count, int one_percent, bit last_observe_all);
  int unsigned codes[CHANNELS];
  for (int m = 0; m < count; m++) begin
    ex_random_codes(one_percent, codes);
    if (!ex_add_cube(ex_cares_at(2), codes)) return 1'b0;
  end
  if (last_observe_all) for (int k = 0; k < CHANNELS; k++) codes[k] = 0;
  else ex_random_codes(one_percent, codes);
  return ex_add_cube(0, codes);
endfunction

function automatic int ex_loads();
  return ex_care_first.size() - 1;
endfunction

function automatic void ex_load_bits(int m, output logic [CHANNELS-1:0] bits[]);
  bits = new[ex_load];
  foreach (bits[e]) bits[e] = ex_bits[m * ex_load + e];
endfunction

// Model passes

// The whole session in the model alone, with a capture after each load but the last and the
// flush. Cell 0 of every chain is kept after the last capture.
function automatic void ex_model_pass();
  int unsigned model_out;
  int unsigned dont_care;
  int loads;
  loads = ex_loads();
  ex_pass_out.delete();
  ex_pass_dc.delete();
  void'(lbm_ext_begin());
  for (int m = 0; m < loads; m++) begin
    for (int e = 0; e < ex_load; e++) begin
      void'(lbm_ext_edge(int'(ex_bits[m * ex_load + e]), model_out, dont_care));
      ex_pass_out.push_back(CHANNELS'(model_out));
      ex_pass_dc.push_back(CHANNELS'(dont_care));
    end
    if (m < loads - 1) begin
      void'(lbm_ext_capture());
      for (int c = 0; c < CHAINS; c++) ex_cell0[c] = lbm_cut_cell(c, 0);
    end
  end
  for (int e = 0; e < 2; e++) begin
    void'(lbm_ext_edge(0, model_out, dont_care));
    ex_pass_out.push_back(CHANNELS'(model_out));
    ex_pass_dc.push_back(CHANNELS'(dont_care));
  end
endfunction

function automatic void ex_keep_clean();
  ex_clean_out = ex_pass_out;
  ex_clean_dc = ex_pass_dc;
endfunction

// Channel bits defined in both and different
function automatic logic [CHANNELS-1:0] ex_pass_difference(int index);
  return (ex_pass_out[index] ^ ex_clean_out[index]) & ~ex_pass_dc[index] & ~ex_clean_dc[index];
endfunction

function automatic int ex_first_pass_difference();
  foreach (ex_pass_out[i]) if (ex_pass_difference(i) != '0) return i;
  return -1;
endfunction

// Pins against the fault-free pass, on bits defined in both
function automatic int ex_first_pin_difference(output int count);
  int first;
  logic [CHANNELS-1:0] differ;
  first = -1;
  count = 0;
  foreach (ex_pin_out[i]) begin
    differ = '0;
    for (int k = 0; k < CHANNELS; k++)
      if (!ex_clean_dc[i][k] && !ex_model_dc[i][k] && ex_pin_out[i][k] !== ex_clean_out[i][k])
        differ[k] = 1'b1;
    if (differ != '0) begin
      count++;
      if (first < 0) first = i;
    end
  end
  return first;
endfunction

// Session at the pins

task automatic ex_enter(bit slow);
  ct_enter_external(1'b1);
  tester.setup(slow);
  tester.set_window(st_settle, st_pulses);
  tb_check(channel_out === '0 && cut_scan_en === 1'b0,
           $sformatf("after entry channel_out_o %h cut_scan_en_o %b", channel_out, cut_scan_en));
  ex_pin_out.delete();
  ex_model_out.delete();
  ex_model_dc.delete();
  void'(lbm_ext_begin());
  $display("external session: L %0d P %0d S %0d, scan_clk_i period %0.3f ns%s", st_length,
           st_pulses, st_settle, tester.period / 1ns, st_fault_text());
endtask

// Exit over the TAP with scan_en_i low, and PROTO_ERR as given after it
task automatic ex_exit(string where, bit proto_err);
  bit [31:0] data;
  longint deadline;
  tester.stop();
  ct_rst_requests = soc.requests[CT_RST];
  jtag_write(REG_EXT, 32'h0);
  deadline = cycle_now() + 4_000;
  do begin
    jtag_read(REG_EXT, data);
  end while (data[1] && cycle_now() < deadline);
  tb_check(data[3:0] == {1'b1, proto_err, 2'b00},
           $sformatf("%s: EXT 0x%0h after the exit", where, data));
  ct_wait_iso_low(200);
  ct_check_cut_reset(where, 1'b1);
  tb_check(cut_scan_en === 1'b0, $sformatf("%s: cut_scan_en_o high after the exit", where));
  cut_external = 1'b0;
  lbm_cut_reset();
  wait_idle();
endtask

// Edges given with scan_en_i high, each compared with the model under its don't-care bits
task automatic ex_shift(string where, logic [CHANNELS-1:0] bits[]);
  logic [CHANNELS-1:0] out[];
  int unsigned model_out;
  int unsigned dont_care;
  int mismatches;
  int index;
  tester.shift(bits.size(), bits, out);
  mismatches = 0;
  foreach (bits[e]) begin
    void'(lbm_ext_edge(int'(bits[e]), model_out, dont_care));
    index = ex_pin_out.size();
    ex_pin_out.push_back(out[e]);
    ex_model_out.push_back(CHANNELS'(model_out));
    ex_model_dc.push_back(CHANNELS'(dont_care));
    for (int k = 0; k < CHANNELS; k++) begin
      if (dont_care[k]) continue;
      ex_compared++;
      if (out[e][k] !== model_out[k]) begin
        mismatches++;
        if (mismatches <= 4)
          tb_fail($sformatf("%s: edge %0d (session edge %0d) channel %0d is %b, model %b",
                            where, e, index, k, out[e][k], model_out[k]));
      end
    end
  end
  if (mismatches > 4) tb_fail($sformatf("%s: %0d channel bits differ", where, mismatches));
endtask

function automatic void ex_check_cares(string where, int m);
  int value;
  int mismatches;
  mismatches = 0;
  for (int i = ex_care_first[m]; i < ex_care_first[m + 1]; i++) begin
    value = cut.cell_value(ex_care_chain[i], ex_care_cell[i]);
    if (value != ex_care_value[i]) begin
      mismatches++;
      if (mismatches <= 4)
        tb_fail($sformatf("%s: care bit at chain %0d cell %0d is %0d in the CUT, cube %0d",
                          where, ex_care_chain[i], ex_care_cell[i], value, ex_care_value[i]));
    end
  end
  if (mismatches > 4) tb_fail($sformatf("%s: %0d care bits missed", where, mismatches));
endfunction

// Every cell of the testbench CUT that the model knows
function automatic void ex_check_cells(string where);
  int model_value;
  int value;
  int mismatches;
  mismatches = 0;
  for (int c = 0; c < CHAINS; c++)
    for (int x = 0; x < st_length; x++) begin
      model_value = lbm_cut_cell(c, x);
      if (model_value == CELL_X) continue;
      value = cut.cell_value(c, x);
      if (value != model_value) begin
        mismatches++;
        if (mismatches <= 4)
          tb_fail($sformatf("%s: chain %0d cell %0d is %0d in the CUT, model %0d", where, c, x,
                            value, model_value));
      end
    end
  if (mismatches > 4) tb_fail($sformatf("%s: %0d cells differ", where, mismatches));
endfunction

// Load m of the session, with its chain inputs, care bits and, if asked, every cell
task automatic ex_do_load(string where, int m, bit all_cells);
  logic [CHANNELS-1:0] bits[];
  string name;
  name = $sformatf("%s, load %0d", where, m);
  ex_load_bits(m, bits);
  ct_log_clear();
  ex_shift(name, bits);
  ct_check_load_inputs(name, bits, ex_header, ex_init);
  ex_check_cares(name, m);
  if (all_cells) ex_check_cells(name);
  ex_cubes_loaded++;
endtask

task automatic ex_flush(string where);
  logic [CHANNELS-1:0] bits[];
  bits = new[2];
  bits[0] = '0;
  bits[1] = '0;
  ex_shift({where, ", flush"}, bits);
endtask

// Burst of the last window: P capture pulses at consecutive edges of clk_i, cut_scan_en_o down
// with scan_en_i and up again by the block at the edge after the last pulse
function automatic void ex_check_burst(string where, bit any_scan_enable);
  longint first;
  longint last;
  realtime last_time;
  bit short_raise;
  if (ct_pulse_edge.size() != st_pulses || ct_other_pulses != 0) begin
    tb_fail($sformatf("%s: window gave %0d pulses on clk_i and %0d off it, P is %0d", where,
                      ct_pulse_edge.size(), ct_other_pulses, st_pulses));
    return;
  end
  first = ct_pulse_edge[0];
  last = ct_pulse_edge[st_pulses - 1];
  tb_check(last - first == st_pulses - 1,
           $sformatf("%s: burst from edge %0d to %0d, P is %0d", where, first, last, st_pulses));
  if (any_scan_enable) return;
  foreach (ct_pulse_shift[p])
    tb_check(!ct_pulse_shift[p], $sformatf("%s: pulse %0d of the burst shifts", where, p));
  last_time = ct_edge_time(last);
  short_raise = ex_scan_en_fall - ex_scan_en_rise < 4 * CLK_PERIOD;
  // After a raise of fewer than four clk_i cycles the block's own level still holds
  // cut_scan_en_o, which then falls at a clk_i edge up to three cycles later
  if (short_raise)
    tb_check(ex_cut_se_fall > ex_scan_en_fall - 1ps &&
             ex_cut_se_fall - ex_scan_en_fall < 3 * CLK_PERIOD + 1ps,
             $sformatf("%s: cut_scan_en_o fell %0.3f ns after a short scan_en_i", where,
                       (ex_cut_se_fall - ex_scan_en_fall) / 1ns));
  else
    tb_check(ex_abs(ex_cut_se_fall - ex_scan_en_fall) < 1ps,
             $sformatf("%s: cut_scan_en_o fell %0.3f ns after scan_en_i", where,
                       (ex_cut_se_fall - ex_scan_en_fall) / 1ns));
  tb_check(last_time - ex_scan_en_fall <=
           (st_settle + st_pulses + 4 + (short_raise ? 3 : 0)) * CLK_PERIOD,
           $sformatf("%s: last pulse %0.3f ns after the fall of scan_en_i, S %0d P %0d", where,
                     (last_time - ex_scan_en_fall) / 1ns, st_settle, st_pulses));
  tb_check(ex_abs(ex_cut_se_rise - (last_time + CLK_PERIOD)) < 2ps,
           $sformatf("%s: cut_scan_en_o rose %0.3f ns after the last pulse", where,
                     (ex_cut_se_rise - last_time) / 1ns));
endfunction

task automatic ex_capture(string where, bit all_cells);
  ct_log_clear();
  tester.capture_window();
  void'(lbm_ext_capture());
  ex_check_burst(where, 1'b0);
  if (all_cells) ex_check_cells({where, ", after the capture"});
endtask

// The CUT model's settle and burst-length checks pause over a broken window, since a raised
// scan_en_i reaches cut_scan_en_o at once
task automatic ex_broken_window(int kind);
  cut.protocol_break = 1'b1;
  tester.broken_window(kind);
  cut.protocol_break = 1'b0;
endtask

function automatic void ex_void_cut();
  for (int c = 0; c < CHAINS; c++)
    for (int x = 0; x < st_length; x++) void'(lbm_cut_set_cell(c, x, CELL_X));
endfunction

task automatic ex_expect_ext(string where, bit [3:0] expected);
  bit [31:0] data;
  jtag_read(REG_EXT, data);
  tb_check(data == 32'(expected), $sformatf("%s: EXT 0x%0h, expected 0x%0h", where, data,
                                            expected));
endtask

// Loads, captures and the flush of the prepared cubes
task automatic ex_run_loads(string where, int cell_every);
  int loads;
  loads = ex_loads();
  ex_watchdog(loads);
  for (int m = 0; m < loads; m++) begin
    ex_do_load(where, m, m % cell_every == 0 || m == loads - 1);
    if (m < loads - 1)
      ex_capture($sformatf("%s, capture %0d", where, m), m % cell_every == 0 || m == loads - 2);
  end
  ex_flush(where);
endtask

// The detection of the session's faults: the pins differ from the fault-free pass first at
// the edge where the faulty pass does
function automatic void ex_check_detection(string where, int predicted, bit must_detect);
  int first;
  int count;
  first = ex_first_pin_difference(count);
  if (must_detect)
    tb_check(predicted >= 0, $sformatf("%s: the model predicts no detection", where));
  tb_check(first == predicted,
           $sformatf("%s: first detection at the pins at %s (%0d), model at %s (%0d)", where,
                     first < 0 ? "none" : ex_edge_name(first), first,
                     predicted < 0 ? "none" : ex_edge_name(predicted), predicted));
  if (predicted >= 0)
    $display("%s: detected at %s, %0d edges differ from the fault-free run", where,
             ex_edge_name(first), count);
endfunction

// Faults of a kind until the model's faulty pass differs from the fault-free one; 0 gives
// stuck-at, 1 transition, 2 both
function automatic int ex_find_faults(int kind, int max_faults, int tries);
  int found;
  for (int t = 0; t < tries; t++) begin
    int number;
    st_clear_faults();
    number = $urandom_range(1, max_faults);
    for (int f = 0; f < number; f++) begin
      int pick;
      pick = (kind == 2) ? $urandom_range(0, 1) : kind;
      st_random_faults(pick == 0 ? $urandom_range(STUCK_AT_0, STUCK_AT_1) :
                                   $urandom_range(SLOW_TO_RISE, SLOW_TO_FALL), 1);
    end
    ex_apply_faults();
    ex_model_pass();
    found = ex_first_pass_difference();
    if (found >= 0) return found;
  end
  return -1;
endfunction

// Tests

task automatic ex_bring_up();
  ct_bring_up();
  st_clear_mask();
  st_at_speed = 1'b1;
  ex_compared = 0;
  ex_cubes_loaded = 0;
  ex_unencodable = 0;
endtask

// Sessions of encoded cubes at L 128, the faults by session in turn from first_kind: none,
// stuck-at, transition, both. Every channel bit is compared, and every faulty session must be
// detected where the model says.
task automatic test_ex_cubes(int sessions, int per_session, int first_kind);
  int predicted;
  int kind;
  string where;

  ex_bring_up();
  for (int s = 0; s < sessions; s++) begin
    kind = (first_kind + s) % 4;
    ex_setup(128, (kind >= 2) ? $urandom_range(2, 4) : $urandom_range(1, 4),
             $urandom_range(1, 7));
    where = $sformatf("cube session %0d", s);
    if (!ex_make_cubes(per_session, 25, 1'b0)) return;
    lbm_fault_clear();
    ex_model_pass();
    ex_keep_clean();
    predicted = -1;
    if (kind > 0) begin
      predicted = ex_find_faults(kind - 1, 3, 40);
      if (predicted < 0) begin
        tb_fail($sformatf("%s: no detected fault of kind %0d in 40 draws", where, kind - 1));
        return;
      end
    end else begin
      st_clear_faults();
      ex_apply_faults();
    end
    ex_enter(s % 2 == 1);
    ex_run_loads(where, 8);
    ex_check_detection(where, predicted, kind > 0);
    ex_expect_ext({where, ", end"}, 4'b1011);
    ex_exit(where, 1'b0);
  end
  $display("%0d cubes loaded, %0d drawn cubes not encodable, %0d channel bits compared",
           ex_cubes_loaded, ex_unencodable, ex_compared);
  tb_check(ex_cubes_loaded >= sessions * per_session,
           $sformatf("only %0d cubes loaded", ex_cubes_loaded));
endtask

// Observe-one and observe-all codes in every group, with X sources placed each pattern in the
// chains the next load's codes leave unobserved. The first session also keeps an X source in
// a chain masked by MASK.
bit ex_seen_all[CHANNELS];
bit ex_seen_one[CHANNELS];
bit ex_seen_x_masked[CHANNELS];

function automatic void ex_find_x_chains();
  for (int c = 0; c < CHAINS; c++) begin
    ex_x_chain[c] = 1'b0;
    for (int x = 0; x < st_length && !ex_x_chain[c]; x++)
      if (lbm_cut_cell(c, x) == CELL_X) ex_x_chain[c] = 1'b1;
  end
endfunction

// Codes for the load after pattern m, from the X chains of its response
function automatic void ex_mask_codes(int m, int static_chain, output int unsigned codes[CHANNELS],
                                      output bit has_x[CHANNELS]);
  int clean[$];
  for (int k = 0; k < CHANNELS; k++) begin
    has_x[k] = 1'b0;
    clean.delete();
    for (int c = k; c < CHAINS; c += CHANNELS) begin
      if (c == static_chain) continue;
      if (ex_x_chain[c]) has_x[k] = 1'b1;
      else clean.push_back(c);
    end
    if (has_x[k]) begin
      if (clean.size() == 0) begin
        tb_fail($sformatf("pattern %0d: every chain of group %0d holds an X", m, k));
        codes[k] = 0;
      end else begin
        codes[k] = ex_observe_one(clean[$urandom_range(0, clean.size() - 1)]);
      end
    end else if ((m / 2 + k) % 2 == 0) begin
      codes[k] = 0;
    end else begin
      codes[k] = ex_observe_one(clean[$urandom_range(0, clean.size() - 1)]);
    end
  end
endfunction

task automatic ex_masks_session(int session, int patterns);
  string where;
  int static_chain;
  int static_cell;
  int unsigned codes[CHANNELS];
  bit has_x[CHANNELS];
  int start;
  int stop;
  int x_sources;
  logic [CHANNELS-1:0] exposed;

  where = $sformatf("mask session %0d", session);
  st_clear_mask();
  static_chain = -1;
  if (session == 0) begin
    static_chain = $urandom_range(0, CHAINS - 1);
    static_cell = $urandom_range(0, 15);
    st_mask[static_chain / 32][static_chain % 32] = 1'b1;
  end
  ex_setup($urandom_range(16, 64), session == 0 ? 1 : 2, $urandom_range(1, 7));
  ex_random_codes(50, codes);
  if (!ex_add_cube(ex_cares_at(2), codes)) return;
  st_clear_faults();
  ex_apply_faults();
  ex_enter(chance(40));
  ex_watchdog(patterns + 1);

  for (int m = 0; m <= patterns; m++) begin
    ex_do_load(where, m, 1'b1);

    // The response under the codes of load m - 1 has left up to edge 1 of this load
    if (m >= 2) begin
      start = (m - 1) * ex_load + 2;
      stop = m * ex_load + 1;
      exposed = '0;
      for (int i = start; i <= stop; i++) exposed |= ex_model_dc[i];
      tb_check(exposed == '0,
               $sformatf("%s: the model sees an X on channels %b in the unload of load %0d", where,
                         exposed, m - 1));
    end
    if (m == patterns) break;

    // X sources of this pattern, in every other group
    st_clear_faults();
    if (static_chain >= 0) st_add_fault(X_SOURCE, static_chain, static_cell % st_length);
    x_sources = 0;
    for (int k = 0; k < CHANNELS; k++) begin
      int chain;
      if ((m + k) % 2 != 0) continue;
      do chain = k + CHANNELS * $urandom_range(0, CHAINS / CHANNELS - 1);
      while (chain == static_chain);
      st_add_fault(X_SOURCE, chain, $urandom_range(0, st_length - 1));
      x_sources++;
    end
    ex_apply_faults();
    ex_capture($sformatf("%s, capture %0d", where, m), 1'b1);

    ex_find_x_chains();
    ex_mask_codes(m, static_chain, codes, has_x);
    for (int k = 0; k < CHANNELS; k++) begin
      if (codes[k] == 0) ex_seen_all[k] = 1'b1;
      else ex_seen_one[k] = 1'b1;
      if (has_x[k] && codes[k] != 0) ex_seen_x_masked[k] = 1'b1;
    end
    if (!ex_add_cube(m + 1 == patterns ? 0 : ex_cares_at(2), codes)) return;
  end
  ex_flush(where);
  start = (patterns) * ex_load + 2;
  exposed = '0;
  for (int i = start; i < ex_model_dc.size(); i++) exposed |= ex_model_dc[i];
  tb_check(exposed == '0, $sformatf("%s: the model sees an X on channels %b in the last unload",
                                    where, exposed));
  ex_expect_ext({where, ", end"}, 4'b1011);
  ex_exit(where, 1'b0);
endtask

task automatic test_ex_masks(int patterns);
  ex_bring_up();
  for (int k = 0; k < CHANNELS; k++) begin
    ex_seen_all[k] = 1'b0;
    ex_seen_one[k] = 1'b0;
    ex_seen_x_masked[k] = 1'b0;
  end
  ex_masks_session(0, patterns);
  ex_masks_session(1, patterns);
  for (int k = 0; k < CHANNELS; k++)
    tb_check(ex_seen_all[k] && ex_seen_one[k] && ex_seen_x_masked[k],
             $sformatf("group %0d: observe-all %0d, observe-one %0d, observe-one over an X %0d",
                       k, ex_seen_all[k], ex_seen_one[k], ex_seen_x_masked[k]));
  $display("%0d loads, %0d channel bits compared", ex_cubes_loaded, ex_compared);
endtask

// Chains of 1, 2, 3 and 128 cells, each with a stuck-at fault in cell 0 of one chain that the
// last pattern flips. With P = 1 only that cell differs, so only response bit L - 1 differs,
// which leaves at edge 1 of the next load or of the flush.
task automatic test_ex_lengths();
  int lengths[4];
  int chain;
  int predicted;
  int loads;
  int last;
  string where;
  logic [CHANNELS-1:0] differ;

  lengths = '{1, 2, 3, 128};
  ex_bring_up();
  foreach (lengths[n]) begin
    where = $sformatf("L %0d", lengths[n]);
    ex_setup(lengths[n], 1, $urandom_range(1, 7));
    if (!ex_make_cubes(lengths[n] == 128 ? 4 : 10, 30, 1'b1)) return;
    loads = ex_loads();
    lbm_fault_clear();
    ex_model_pass();
    ex_keep_clean();

    chain = $urandom_range(0, CHAINS - 1);
    for (int c = 0; c < CHAINS && ex_cell0[chain] == CELL_X; c++) chain = (chain + 1) % CHAINS;
    if (ex_cell0[chain] == CELL_X) begin
      tb_fail($sformatf("%s: cell 0 unknown in every chain after the last capture", where));
      return;
    end
    st_clear_faults();
    st_add_fault(ex_cell0[chain] == 1 ? STUCK_AT_0 : STUCK_AT_1, chain, 0);
    ex_apply_faults();
    ex_model_pass();
    predicted = ex_first_pass_difference();

    // Independent of the model's timing: bit L - 1 of each response and nothing else
    last = loads * ex_load + 1;
    foreach (ex_pass_out[i]) begin
      differ = ex_pass_difference(i);
      if (differ != '0)
        tb_check(i % ex_load == 1 && i >= ex_load && differ == CHANNELS'(1) << (chain % CHANNELS),
                 $sformatf("%s: faulty pass differs at %s on channels %b", where, ex_edge_name(i),
                           differ));
    end
    tb_check(ex_pass_difference(last) != '0,
             $sformatf("%s: the model does not see the fault at flush edge 1", where));
    for (int i = loads * ex_load; i <= last; i++)
      tb_check(ex_pass_dc[i] == '0, $sformatf("%s: flush edge %0d not defined", where,
                                              i - loads * ex_load));

    ex_enter(chance(50));
    ex_run_loads(where, 1);
    ex_check_detection(where, predicted, 1'b1);
    tb_check(ex_pin_out.size() == last + 1 &&
             ((ex_pin_out[last] ^ ex_clean_out[last]) & (CHANNELS'(1) << (chain % CHANNELS))) != 0,
             $sformatf("%s: flush edge 1 does not show the fault", where));
    ex_expect_ext({where, ", end"}, 4'b1011);
    ex_exit(where, 1'b0);
  end
  $display("%0d loads, %0d channel bits compared", ex_cubes_loaded, ex_compared);
endtask

// Every P with S of 1 and 7 at 32 MHz. For P of 2 or more a transition fault that only
// at-speed pulses expose must be caught, and at P = 1 one must not be.
task automatic test_ex_capture();
  int predicted;
  int settle;
  string where;

  ex_bring_up();
  for (int pulses = 1; pulses <= 4; pulses++)
    for (int pick = 0; pick < 2; pick++) begin
      settle = pick ? 7 : 1;
      where = $sformatf("P %0d S %0d", pulses, settle);
      ex_setup($urandom_range(16, 96), pulses, settle);
      if (!ex_make_cubes(5, 20, 1'b0)) return;
      lbm_set_at_speed(1);
      lbm_fault_clear();
      ex_model_pass();
      ex_keep_clean();
      predicted = -1;
      for (int t = 0; t < 200 && (predicted < 0 || pulses == 1); t++) begin
        st_clear_faults();
        st_random_faults($urandom_range(SLOW_TO_RISE, SLOW_TO_FALL), 1);
        ex_apply_faults();
        lbm_set_at_speed(0);
        ex_model_pass();
        tb_check(ex_first_pass_difference() < 0,
                 $sformatf("%s: model with at-speed pulses off sees the fault%s", where,
                           st_fault_text()));
        lbm_set_at_speed(1);
        ex_model_pass();
        predicted = ex_first_pass_difference();
        if (pulses == 1) begin
          tb_check(predicted < 0, $sformatf("%s: model catches%s with one pulse", where,
                                            st_fault_text()));
          break;
        end
      end
      if (pulses > 1 && predicted < 0) begin
        tb_fail($sformatf("%s: no transition fault caught in 200 draws", where));
        return;
      end

      ex_enter(1'b0);
      tb_check(tester.window_periods() == 12,
               $sformatf("%s: window of %0d periods at %0.3f ns", where, tester.window_periods(),
                         tester.period / 1ns));
      ex_run_loads(where, 1);
      ex_check_detection(where, predicted, pulses > 1);
      ex_expect_ext({where, ", end"}, 4'b1011);
      ex_exit(where, 1'b0);
    end
  $display("%0d loads, %0d channel bits compared", ex_cubes_loaded, ex_compared);
endtask

// Protocol breaks: scan_en_i raised inside the window (kind 0) or a scan_clk_i edge given in
// it (kind 1). The burst completes, PROTO_ERR is set and cleared over the TAP, the void
// response is not compared, and the pattern after it is.
task automatic test_ex_proto(int rounds);
  string where;
  int loads;
  int kind;
  bit [31:0] data;

  ex_bring_up();
  ex_setup($urandom_range(24, 128), $urandom_range(1, 4), $urandom_range(1, 7));
  if (!ex_make_cubes(2 * rounds + 1, 25, 1'b0)) return;
  st_clear_faults();
  ex_apply_faults();
  loads = ex_loads();
  ex_enter(chance(40));
  ex_watchdog(loads);
  for (int m = 0; m < loads; m++) begin
    ex_do_load("protocol breaks", m, 1'b1);
    if (m == loads - 1) break;
    if (m % 2 == 1 || m / 2 >= rounds) begin
      ex_capture($sformatf("protocol breaks, capture %0d", m), 1'b1);
      continue;
    end

    kind = (m / 2) % 2;
    where = $sformatf("protocol break of kind %0d after load %0d", kind, m);
    ct_log_clear();
    ex_broken_window(kind);
    ex_check_burst(where, kind == 0);
    if (kind == 1) tb_check(ct_shift_si.size() == 0, $sformatf("%s: the CUT shifted", where));
    void'(lbm_ext_capture());
    ex_void_cut();
    wait_cycles(4);
    ex_expect_ext(where, 4'b1111);
    jtag_write(REG_EXT, EXT_ENABLE | EXT_PROTO_ERR);
    ex_expect_ext({where, ", cleared"}, 4'b1011);
  end
  ex_flush("protocol breaks");
  jtag_read(REG_EXT, data);
  tb_check(data[3:0] == 4'b1011, $sformatf("EXT 0x%0h after the protocol breaks", data));
  ex_exit("protocol breaks", 1'b0);
  $display("%0d loads, %0d channel bits compared", ex_cubes_loaded, ex_compared);
endtask

// Loads cut short by a capture window in the header, the initialization or the shift phase.
// The window restarts the phase count, so the full load after it must match the model. A cut
// in the header comes after header_min edges or more. With one edge, scan_en_i is high for one
// period only, which at 32 MHz is less than the three cycles its rise may take to synchronize.
task automatic test_ex_partial(int rounds, int header_min);
  string where;
  logic [CHANNELS-1:0] bits[];
  logic [CHANNELS-1:0] part[];
  int loads;
  int cut_at;
  int phase;

  ex_bring_up();
  for (int round = 0; round < rounds; round++) begin
    where = $sformatf("partial loads, round %0d", round);
    ex_setup($urandom_range(8, 96), $urandom_range(1, 4), $urandom_range(1, 7));
    if (!ex_make_cubes(7, 25, 1'b0)) return;
    st_clear_faults();
    ex_apply_faults();
    loads = ex_loads();
    ex_enter(chance(40));
    ex_watchdog(loads);
    for (int m = 0; m < loads; m++) begin
      if (m % 2 == 1 && m < loads - 1) begin
        phase = (m / 2) % 3;
        case (phase)
          0: cut_at = $urandom_range(header_min, (header_min == 1) ? 1 : ex_header);
          1: cut_at = $urandom_range(ex_header + 1, ex_header + ex_init);
          default: cut_at = $urandom_range(ex_header + ex_init + 1, ex_load - 1);
        endcase
        ex_load_bits(m, bits);
        part = new[cut_at];
        foreach (part[e]) part[e] = bits[e];
        ex_shift($sformatf("%s, load %0d cut after %0d edges", where, m, cut_at), part);
        ex_check_cells($sformatf("%s, load %0d cut after %0d edges", where, m, cut_at));
      end else begin
        ex_do_load(where, m, 1'b1);
      end
      if (m < loads - 1) ex_capture($sformatf("%s, capture %0d", where, m), 1'b1);
    end
    ex_flush(where);
    ex_expect_ext({where, ", end"}, 4'b1011);
    ex_exit(where, 1'b0);
  end
  $display("%0d loads, %0d channel bits compared", ex_cubes_loaded, ex_compared);
endtask

// Exit requested in mid-shift (round 0 over the TAP, round 1 by test_mode_i), taken after the
// burst of the next window. Round 0 also has START refused in external mode, round 1 an entry
// refused without test_mode_i, and round 2 keeps PROTO_ERR through the exit and a refused
// entry.
task automatic ex_exit_window(string where);
  bit [31:0] data;
  longint deadline;
  int rst_prior;
  rst_prior = soc.requests[CT_RST];
  ct_log_clear();
  deadline = cycle_now() + 400;
  fork
    tester.stop();
    begin
      while (ct_grid_pulses < st_pulses && cycle_now() < deadline) begin
        @(posedge clk);
        #1ps;
      end
      tb_check(ct_grid_pulses == st_pulses && ct_shift_count == 0 && ct_other_pulses == 0,
               $sformatf("%s: %0d pulses (%0d shifting, %0d off clk_i) at the last burst", where,
                         ct_grid_pulses, ct_shift_count, ct_other_pulses));
      void'(lbm_ext_capture());
      ex_check_cells({where, ", after the last burst"});
    end
  join
  deadline = cycle_now() + 4_000;
  do begin
    jtag_read(REG_EXT, data);
  end while (data[1] && cycle_now() < deadline);
  tb_check(data[2:0] == 3'b000, $sformatf("%s: EXT 0x%0h after the exit", where, data));
  if (ct_pulse_edge.size() <= st_pulses)
    tb_fail($sformatf("%s: %0d pulses after the exit window", where, ct_pulse_edge.size()));
  else
    tb_check(ct_pulse_edge[st_pulses - 1] - ct_pulse_edge[0] == st_pulses - 1 &&
             ct_pulse_edge[st_pulses] - ct_pulse_edge[st_pulses - 1] > st_settle,
             $sformatf("%s: burst from edge %0d to %0d, first functional pulse at %0d", where,
                       ct_pulse_edge[0], ct_pulse_edge[st_pulses - 1],
                       ct_pulse_edge[st_pulses]));
  ct_rst_requests = rst_prior;
  ct_wait_iso_low(200);
  ct_check_cut_reset(where, 1'b1);
  for (int i = 0; i < 8; i++) begin
    @(negedge clk);
    #1ps;
    tb_check(cut_clk === 1'b0 && cut_scan_en === 1'b0,
             $sformatf("%s: cut_clk_o %b cut_scan_en_o %b after the exit", where, cut_clk,
                       cut_scan_en));
    @(posedge clk);
    #1ps;
    tb_check(cut_clk === 1'b1, $sformatf("%s: no functional pulse after the exit", where));
  end
  cut_external = 1'b0;
  lbm_cut_reset();
  wait_idle();
endtask

task automatic test_ex_exit();
  string where;
  logic [CHANNELS-1:0] bits[];
  int request_edge;
  int rst_prior;
  int iso_prior;
  bit [31:0] status;
  bit [31:0] status_after;

  ex_bring_up();
  for (int round = 0; round < 2; round++) begin
    where = $sformatf("exit %s in mid-shift", round == 0 ? "over the TAP" : "by test_mode_i");
    ex_setup($urandom_range(64, 128), $urandom_range(1, 4), $urandom_range(1, 7));
    if (!ex_make_cubes(2, 25, 1'b0)) return;
    st_clear_faults();
    ex_apply_faults();
    ex_enter(round == 1 || chance(30));
    ex_watchdog(3);
    ex_do_load(where, 0, 1'b1);
    ex_capture({where, ", capture 0"}, 1'b1);
    if (round == 0) ct_refused_start(2, "START in external mode", CTRL_START);

    // The request lands while load 1 shifts
    rst_prior = soc.requests[CT_RST];
    request_edge = $urandom_range(1, ex_load / 4);
    ex_load_bits(1, bits);
    ct_log_clear();
    fork
      ex_shift({where, ", load 1"}, bits);
      begin
        while (tester.edges < request_edge) @(posedge scan_clk);
        @(negedge clk);
        if (round == 0) jtag_write(REG_EXT, 32'h0);
        else tester.set_test_mode(1'b0);
      end
    join
    ct_check_load_inputs({where, ", load 1"}, bits, ex_header, ex_init);
    ex_check_cares({where, ", load 1"}, 1);
    wait_cycles(4);
    ex_expect_ext({where, ", after the request"}, round == 0 ? 4'b1010 : 4'b0010);
    tb_check(iso_req === 1'b1 && soc.requests[CT_RST] == rst_prior && cut_scan_en === 1'b1,
             $sformatf("%s: iso_req_o %b cut_scan_en_o %b, %0d CUT reset requests early", where,
                       iso_req, cut_scan_en, soc.requests[CT_RST] - rst_prior));

    // Load 2 follows with no capture and unloads pattern 1
    ex_do_load(where, 2, 1'b1);
    ex_flush(where);
    ex_exit_window(where);

    if (round == 1) begin
      reg_read(REG_STATUS, status);
      iso_prior = soc.requests[CT_ISO];
      jtag_write(REG_EXT, EXT_ENABLE, 1'b1);
      wait_cycles(20);
      reg_read(REG_STATUS, status_after);
      tb_check(iso_req === 1'b0 && soc.requests[CT_ISO] == iso_prior && status_after == status,
               $sformatf("entry without test_mode_i: iso_req_o %b, STATUS 0x%08h from 0x%08h",
                         iso_req, status_after, status));
      ex_expect_ext("entry without test_mode_i", 4'b0000);
    end
  end

  // PROTO_ERR kept through the exit and a refused entry, cleared on its own. The chain length
  // stays, so the CUT holds no X from a rebuild and the exit leaves no X in the lane register.
  where = "PROTO_ERR through the exit";
  ex_setup(st_length, $urandom_range(1, 4), $urandom_range(1, 7));
  if (!ex_make_cubes(1, 25, 1'b0)) return;
  ex_enter(chance(30));
  ex_do_load(where, 0, 1'b1);
  ct_log_clear();
  ex_broken_window($urandom_range(0, 1));
  ex_expect_ext(where, 4'b1111);
  ex_exit(where, 1'b1);
  tester.set_test_mode(1'b0);
  wait_cycles(4);
  ex_expect_ext({where, ", test_mode_i low"}, 4'b0100);
  iso_prior = soc.requests[CT_ISO];
  jtag_write(REG_EXT, EXT_ENABLE | EXT_PROTO_ERR, 1'b1);
  wait_cycles(20);
  tb_check(iso_req === 1'b0 && soc.requests[CT_ISO] == iso_prior,
           "entry with PROTO_ERR set and without test_mode_i requested isolation");
  ex_expect_ext({where, ", refused entry"}, 4'b0100);
  jtag_write(REG_EXT, EXT_PROTO_ERR);
  ex_expect_ext({where, ", cleared"}, 4'b0000);

  // A session after it all
  where = "session after the exits";
  ex_setup($urandom_range(16, 128), $urandom_range(1, 4), $urandom_range(1, 7));
  if (!ex_make_cubes(3, 25, 1'b0)) return;
  ex_enter(chance(30));
  ex_run_loads(where, 1);
  ex_expect_ext({where, ", end"}, 4'b1011);
  ex_exit(where, 1'b0);
  tester.set_test_mode(1'b0);
  ct_normal_run("normal run after the external sessions");
endtask

// rst_ni in mid-shift with scan_clk_i low: no short pulse, the datapath cleared, EXT cleared
// and the CUT reset handshake in the reset sequence. A session after it matches the model.
task automatic test_ex_rst(int rounds);
  string where;
  logic [CHANNELS-1:0] bits[];
  logic [CHANNELS-1:0] part[];
  int cut_at;
  int rst_prior;
  bit [31:0] data;

  ex_bring_up();
  for (int round = 0; round < rounds; round++) begin
    where = $sformatf("rst_ni in mid-shift, round %0d", round);
    ex_setup($urandom_range(16, 128), $urandom_range(1, 4), $urandom_range(1, 7));
    if (!ex_make_cubes(2, 25, 1'b0)) return;
    st_clear_faults();
    ex_apply_faults();
    ex_enter(chance(40));
    ex_watchdog(4);
    ex_do_load(where, 0, 1'b0);
    ex_capture({where, ", capture 0"}, 1'b0);

    ex_load_bits(1, bits);
    cut_at = $urandom_range(1, ex_load - 1);
    part = new[cut_at];
    foreach (part[e]) part[e] = bits[e];
    ex_shift({where, ", part of load 1"}, part);
    tb_check(scan_clk === 1'b0 && scan_en === 1'b1, $sformatf("%s: scan_clk_i %b scan_en_i %b",
                                                              where, scan_clk, scan_en));

    rst_prior = soc.requests[CT_RST];
    assert_rst();
    ct_check_reset_pins(where, $urandom_range(3, 12));
    cut_external = 1'b0;
    tester.stop();
    release_rst();
    check_pready_rise();
    tb_check(channel_out === '0, $sformatf("%s: channel_out_o %h after the release", where,
                                           channel_out));
    ct_wait_request(CT_RST, rst_prior + 1, 400);
    ct_wait_iso_low(400);
    ct_rst_requests = rst_prior;
    ct_check_cut_reset(where, 1'b1);
    wait_idle();
    jtag_read(REG_EXT, data);
    tb_check(data[3:0] == 4'b1000, $sformatf("%s: EXT 0x%0h after the reset", where, data));
    tb_check(channel_out === '0 && cut_scan_en === 1'b0,
             $sformatf("%s: channel_out_o %h cut_scan_en_o %b after the reset sequence", where,
                       channel_out, cut_scan_en));
    for (int i = 0; i < 16; i++) actual_mirror[i] = 32'h0;
    st_program_table();

    // The same settings again after the reset, in a new session
    ex_setup(st_length, st_pulses, st_settle);
    if (!ex_make_cubes(2, 25, 1'b0)) return;
    ex_enter(chance(40));
    ex_run_loads({where, ", session after"}, 1);
    ex_expect_ext({where, ", end"}, 4'b1011);
    ex_exit(where, 1'b0);
  end
  tester.set_test_mode(1'b0);
  ct_normal_run("normal run after the resets");
endtask

// A session left with X in flight in the lane register, since X sources in cells 0 and 1 of an
// observed chain reach the last two shift edges and no flush follows. The next entry clears
// the datapath, and its session must match the model.
task automatic test_ex_reentry(int rounds);
  string where;
  int chain;
  int length;

  ex_bring_up();
  length = $urandom_range(16, 64);
  for (int round = 0; round < rounds; round++) begin
    where = $sformatf("exit with X in flight, round %0d", round);
    ex_setup(length, 1, $urandom_range(1, 7));
    if (!ex_make_cubes(1, 0, 1'b1)) return;
    chain = $urandom_range(0, CHAINS - 1);
    st_add_fault(X_SOURCE, chain, 0);
    st_add_fault(X_SOURCE, chain, 1);
    ex_apply_faults();
    ex_enter(chance(40));
    ex_watchdog(4);
    ex_do_load(where, 0, 1'b1);
    ex_capture({where, ", capture 0"}, 1'b1);
    ex_do_load(where, 1, 1'b1);

    // The model alone shows the X leaving at the two edges that never come
    for (int e = 0; e < 2; e++) begin
      int unsigned model_out;
      int unsigned dont_care;
      void'(lbm_ext_edge(0, model_out, dont_care));
      tb_check(dont_care != 0, $sformatf("%s: the model has no X in flight for edge %0d", where,
                                         e));
    end
    ex_exit(where, 1'b0);

    where = $sformatf("session after an exit with X in flight, round %0d", round);
    ex_setup(length, $urandom_range(1, 4), $urandom_range(1, 7));
    if (!ex_make_cubes(2, 25, 1'b0)) return;
    ex_enter(chance(40));
    ex_run_loads(where, 1);
    ex_expect_ext({where, ", end"}, 4'b1011);
    ex_exit(where, 1'b0);
  end
endtask

task automatic run_ext_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    "ext_cubes": test_ex_cubes(4, 52, 0);
    "ext_cubes_small": test_ex_cubes(2, 10, 1);
    "ext_masks": test_ex_masks(12);
    "ext_lengths": test_ex_lengths();
    "ext_capture": test_ex_capture();
    "ext_proto": test_ex_proto(3);
    "ext_exit": test_ex_exit();
    "ext_rst": test_ex_rst(2);
    "ext_partial": test_ex_partial(2, 2);
    "ext_partial_one": test_ex_partial(2, 1);
    "ext_reentry": test_ex_reentry(2);
    default: found = 1'b0;
  endcase
endtask
