// Control tests of tb_lbist: handshakes and time-outs, abort, START refusals, resets, registers
// and one external pattern

localparam int CT_ISO = 0;
localparam int CT_RST = 1;

// Pin monitor, on in the control tests
bit ct_monitor = 1'b0;
bit ct_logging = 1'b0;
realtime ct_cut_rise = -1ns;
realtime ct_cut_high_start = 0ns;
logic ct_iso_req_edge;
logic ct_iso_ack_edge;
logic ct_rst_req_edge;
logic ct_rst_ack_edge;
logic ct_rst_n_edge;
bit ct_stopped = 1'b0;
int ct_stopped_edges = 0;
int ct_grid_pulses = 0;
int ct_other_pulses = 0;
int ct_shift_count = 0;
longint ct_last_shift_edge = -1;
bit ct_scan_en_rose = 1'b0;

// Pulses of cut_clk_o on the clk_i grid since the last clear, and whether each shifted
longint ct_pulse_edge[$];
bit ct_pulse_shift[$];

// chain_si_o at each shift pulse
logic [CHAINS-1:0] ct_shift_si[$];

function automatic realtime ct_edge_time(longint k);
  return CLK_LOW + real'(k) * CLK_PERIOD;
endfunction

function automatic bit ct_on_grid(realtime t);
  realtime offset;
  offset = t - ct_edge_time(cycle_now());
  return offset < 2ps && offset > -2ps;
endfunction

function automatic void ct_log_clear();
  ct_pulse_edge.delete();
  ct_pulse_shift.delete();
  ct_shift_si.delete();
  ct_stopped_edges = 0;
  ct_grid_pulses = 0;
  ct_other_pulses = 0;
  ct_shift_count = 0;
  ct_last_shift_edge = -1;
  ct_scan_en_rose = 1'b0;
endfunction

always @(posedge clk) begin
  ct_iso_req_edge = iso_req;
  ct_iso_ack_edge = iso_ack;
  ct_rst_req_edge = cut_rst_req;
  ct_rst_ack_edge = cut_rst_ack;
  ct_rst_n_edge = rst_n;
end

always @(posedge cut_clk) begin
  ct_cut_rise = $realtime;
  ct_cut_high_start = $realtime;
  if (ct_logging) begin
    if (ct_on_grid($realtime)) begin
      ct_pulse_edge.push_back(cycle_now());
      ct_pulse_shift.push_back(cut_scan_en === 1'b1);
      ct_grid_pulses++;
      if (cut_scan_en === 1'b1) begin
        ct_shift_count++;
        ct_last_shift_edge = cycle_now();
      end
    end else begin
      ct_other_pulses++;
    end
    if (cut_scan_en === 1'b1) ct_shift_si.push_back(chain_si);
  end
end

// A gate or multiplexer that cut a pulse shows up as a short high phase, reset included
always @(negedge cut_clk) begin
  if (ct_monitor && $realtime - ct_cut_high_start < CLK_HIGH - 2ps)
    tb_fail($sformatf("cut_clk_o pulse of %0.3f ns", ($realtime - ct_cut_high_start) / 1ns));
end

always @(posedge cut_scan_en) if (ct_logging) ct_scan_en_rose = 1'b1;

// Stopped clock and CUT reset rules, half a cycle after each edge
always @(negedge clk) begin
  bit pulsed;
  longint k;
  k = cycle_now();
  pulsed = ct_cut_rise > ct_edge_time(k) - 2ps && ct_cut_rise < ct_edge_time(k) + 2ps;
  if (ct_monitor && ct_rst_n_edge === 1'b1 && rst_n === 1'b1 && k > rst_release_cycle + 2) begin
    if (ct_rst_req_edge === 1'b1 && ct_rst_ack_edge === 1'b1) ct_stopped = 1'b0;
    if (!pulsed) begin
      ct_stopped_edges++;
      ct_stopped = 1'b1;
      if (ct_iso_ack_edge !== 1'b1)
        tb_fail($sformatf("cut_clk_o stopped at edge %0d while iso_ack_i was low", k));
      if (ct_rst_req_edge === 1'b1)
        tb_fail($sformatf("cut_clk_o stopped at edge %0d while cut_rst_req_o was high", k));
    end
    if (ct_iso_req_edge === 1'b1 && iso_req === 1'b0 && ct_stopped)
      tb_fail($sformatf("iso_req_o fell at edge %0d with no CUT reset since the clock last stopped",
                        k));
  end
end

// Run settings and flow

function automatic void ct_short_run(int max_count, int max_intervals, int max_length = 24);
  st_random_table(max_count);
  st_random_range(max_intervals);
  st_length = $urandom_range(4, max_length);
  st_pulses = $urandom_range(1, 4);
  st_settle = $urandom_range(1, 7);
  st_divide = chance(70) ? 1 : 2;
  st_clear_mask();
  st_clear_faults();
  st_expect_clean = 100;
  st_expect_faulty = 0;
  st_irq_enable = IRQ_DONE | IRQ_FAIL;
endfunction

task automatic ct_prepare();
  st_build_cut();
  st_predict();
  st_program();
endtask

// Power-up, and with with_table set the random table of the self-test runs
task automatic ct_bring_up(bit with_table = 1'b1);
  ct_monitor = 1'b1;
  ct_logging = 1'b1;
  soc.set_rise_delays(1, 6, 1, 6);
  soc.set_fall_delays(1, 6, 1, 6);
  if (with_table) begin
    st_bring_up();
  end else begin
    power_up();
    for (int i = 0; i < 16; i++) actual_mirror[i] = 32'h0;
  end
  jtag_reset_tap();
endtask

longint ct_start_edge;
int ct_iso_requests;
int ct_rst_requests;

task automatic ct_start();
  bit [31:0] status;
  cut.clear_counts();
  ct_log_clear();
  handshake_wait = 0;
  done_rise_edge = -1;
  ct_iso_requests = soc.requests[CT_ISO];
  ct_rst_requests = soc.requests[CT_RST];
  reg_write(REG_CTRL, CTRL_START);
  ct_start_edge = apb_access_edge;
endtask

// Wait for irq_done_o (done is always enabled here) and give the edge at which it rose
task automatic ct_wait_done(longint limit, output longint end_edge);
  longint deadline;
  deadline = cycle_now() + limit;
  while (irq_done !== 1'b1 && cycle_now() < deadline) @(posedge clk);
  @(posedge clk);
  if (irq_done !== 1'b1) begin
    tb_fail($sformatf("irq_done_o not high %0d cycles on", limit));
    end_edge = -1;
  end else begin
    end_edge = done_rise_edge;
  end
endtask

task automatic ct_wait_request(int h, int count, longint limit);
  longint deadline;
  deadline = cycle_now() + limit;
  while (soc.requests[h] < count && cycle_now() < deadline) @(posedge clk);
  @(negedge clk);
  if (soc.requests[h] < count)
    tb_fail($sformatf("%s request did not rise within %0d cycles", h == CT_ISO ? "iso" : "cut_rst",
                      limit));
endtask

task automatic ct_wait_iso_low(longint limit);
  longint deadline;
  deadline = cycle_now() + limit;
  while (iso_req !== 1'b0 && cycle_now() < deadline) @(posedge clk);
  @(negedge clk);
  tb_check(iso_req === 1'b0, $sformatf("iso_req_o still high %0d cycles on", limit));
endtask

// ABORT whose APB access completes at edge target
task automatic ct_abort_at(longint target);
  while (cycle_now() < target - 2) @(posedge clk);
  if (cycle_now() != target - 2 || $realtime >= ct_edge_time(target - 2) + CLK_HIGH) begin
    tb_fail($sformatf("ABORT for edge %0d asked for too late, at cycle %0d", target, cycle_now()));
    return;
  end
  reg_write(REG_CTRL, CTRL_ABORT);
  tb_check(apb_access_edge == target,
           $sformatf("ABORT access at edge %0d, meant for %0d", apb_access_edge, target));
endtask

// STATUS and interrupts at the end of a run
task automatic ct_expect_end(string where, int verdict, bit iso_timeout, bit rst_timeout,
                             int pending);
  bit [31:0] status;
  bit [31:0] irq_status;
  bit fail;
  reg_read(REG_STATUS, status);
  tb_check(!status_busy(status) && status_verdict(status) == verdict &&
           status_iso_timeout(status) == iso_timeout && status_rst_timeout(status) == rst_timeout,
           $sformatf("%s: STATUS 0x%08h, expected verdict %0d, time-outs iso %0d rst %0d", where,
                     status, verdict, iso_timeout, rst_timeout));
  if (pending >= 0)
    tb_check(status_pending(status) == pending,
             $sformatf("%s: PENDING %0d, expected %0d", where, status_pending(status),
                       pending));
  fail = verdict == VERDICT_FAIL || verdict == VERDICT_TIMEOUT;
  reg_read(REG_IRQ_STATUS, irq_status);
  tb_check(irq_status[1:0] == {fail, 1'b1},
           $sformatf("%s: IRQ_STATUS 0x%0h, expected done and fail %0d", where, irq_status, fail));
  tb_check(irq_done === 1'b1 && irq_fail === fail,
           $sformatf("%s: irq_done_o %b irq_fail_o %b, expected 1 %b", where, irq_done, irq_fail,
                     fail));
endtask

// ACTUAL after a run that ended early: the model's signature where the interval completed and
// the old value elsewhere, and every interval listed in must_complete completed
task automatic ct_check_actual(string where, int must_complete_to, int must_keep);
  bit [31:0] actual;
  for (int i = 0; i < 16; i++) begin
    reg_read(reg_actual(i), actual);
    if (i >= st_first && i <= st_last) begin
      tb_check(actual == st_predicted[i] || actual == actual_mirror[i],
               $sformatf("%s: ACTUAL[%0d] 0x%08h, neither the model's 0x%08h nor the old 0x%08h",
                         where, i, actual, st_predicted[i], actual_mirror[i]));
      if (i <= must_complete_to)
        tb_check(actual == st_predicted[i],
                 $sformatf("%s: ACTUAL[%0d] 0x%08h, the completed interval gives 0x%08h", where,
                           i, actual, st_predicted[i]));
      if (i == must_keep && st_predicted[i] != actual_mirror[i])
        tb_check(actual == actual_mirror[i],
                 $sformatf("%s: ACTUAL[%0d] of the interval left unfinished changed to 0x%08h",
                           where, i, actual));
      actual_mirror[i] = actual;
    end else begin
      tb_check(actual == actual_mirror[i],
               $sformatf("%s: ACTUAL[%0d] outside the run changed to 0x%08h", where, i, actual));
    end
  end
endtask

// No shift pulse at or after the edge
function automatic void ct_no_shift_from(longint first, string where);
  foreach (ct_pulse_edge[p])
    if (ct_pulse_shift[p] && ct_pulse_edge[p] >= first) begin
      tb_fail($sformatf("%s: shift pulse at edge %0d, none allowed from edge %0d", where,
                        ct_pulse_edge[p], first));
      return;
    end
endfunction

function automatic bit ct_pulse_at(longint k, output bit shift);
  shift = 1'b0;
  foreach (ct_pulse_edge[p])
    if (ct_pulse_edge[p] == k) begin
      shift = ct_pulse_shift[p];
      return 1'b1;
    end
  return 1'b0;
endfunction

// The CUT reset handshake ran in this run, and iso_req_o fell with cut_rst_req_o
function automatic void ct_check_cut_reset(string where, bit expected);
  if (expected) begin
    tb_check(soc.requests[CT_RST] == ct_rst_requests + 1,
             $sformatf("%s: %0d CUT reset requests, expected one", where,
                       soc.requests[CT_RST] - ct_rst_requests));
    tb_check(soc.fall_edge[CT_ISO] == soc.fall_edge[CT_RST] && soc.fall_edge[CT_ISO] >= 0,
             $sformatf("%s: iso_req_o fell at edge %0d and cut_rst_req_o at %0d", where,
                       soc.fall_edge[CT_ISO], soc.fall_edge[CT_RST]));
  end else begin
    tb_check(soc.requests[CT_RST] == ct_rst_requests,
             $sformatf("%s: a CUT reset request where none belongs", where));
  end
endfunction

task automatic ct_normal_run(string what);
  soc.set_rise_delays(1, 6, 1, 6);
  soc.set_fall_delays(1, 6, 1, 6);
  ct_short_run(3, 2);
  st_run(what);
endtask

task automatic ct_clear_irq();
  reg_write(REG_IRQ_STATUS, IRQ_DONE | IRQ_FAIL);
endtask

// Handshake time-outs

task automatic test_ct_timeout_run(int h);
  string where;
  int timeout;
  longint end_edge;
  longint rise;
  bit [31:0] status;

  ct_bring_up();
  for (int round = 0; round < 2; round++) begin
    where = $sformatf("%s time-out in a run, round %0d", h == CT_ISO ? "isolation" : "CUT reset",
                      round);
    ct_short_run(2, 2);
    ct_prepare();
    timeout = $urandom_range(8, 80);
    reg_write(h == CT_ISO ? REG_ISO_TIMEOUT : REG_RST_TIMEOUT, timeout);
    soc.withhold(h, 1'b1);
    ct_start();
    ct_wait_request(h, (h == CT_ISO ? ct_iso_requests : ct_rst_requests) + 1,
                    longint'(st_patterns() + 1) * (st_length * st_divide + 40) + 200);
    rise = soc.rise_edge[h];
    ct_wait_done(timeout + 40, end_edge);
    tb_check(end_edge >= rise + timeout && end_edge <= rise + timeout + 4,
             $sformatf("%s: the run ended at edge %0d, the request rose at %0d, time-out %0d",
                       where, end_edge, rise, timeout));
    tb_check(soc.ack_level(h) === 1'b0, $sformatf("%s: acknowledge given early", where));
    ct_expect_end(where, VERDICT_TIMEOUT, h == CT_ISO, h == CT_RST, 1'b1);
    reg_read(REG_STATUS, status);
    if (h == CT_ISO) begin
      tb_check(!status_fail_valid(status), $sformatf("%s: FAIL_VALID set with no interval run",
                                                     where));
      tb_check(ct_stopped_edges == 0 && ct_shift_count == 0,
               $sformatf("%s: %0d stopped edges and %0d shifts without isolation", where,
                         ct_stopped_edges, ct_shift_count));
      ct_check_actual(where, -1, -1);
    end else begin
      ct_check_actual(where, st_last, -1);
    end
    tb_check(iso_req === 1'b1 && cut_rst_req === (h == CT_RST),
             $sformatf("%s: iso_req_o %b cut_rst_req_o %b while the acknowledge is withheld",
                       where, iso_req, cut_rst_req));

    // START refused while the handshake is unfinished, and nothing moves
    wait_cycles($urandom_range(1, 2 * timeout));
    ct_refused_start(3, {where, ", pending"}, CTRL_START);
    reg_read(REG_STATUS, status);
    tb_check(status_pending(status) && status_verdict(status) == VERDICT_TIMEOUT,
             $sformatf("%s: STATUS 0x%08h while still pending", where, status));

    // The rest of the sequence in the background
    soc.withhold(h, 1'b0);
    ct_wait_iso_low(40);
    ct_check_cut_reset(where, h == CT_RST);
    wait_idle();
    reg_read(REG_STATUS, status);
    tb_check(status_verdict(status) == VERDICT_TIMEOUT && status_refusal(status) == 3 &&
             !status_busy(status), $sformatf("%s: STATUS 0x%08h after the handshake finished",
                                             where, status));
    reg_write(h == CT_ISO ? REG_ISO_TIMEOUT : REG_RST_TIMEOUT, TIMEOUT_RESET);
    ct_clear_irq();
    ct_normal_run({where, ", normal run after"});
  end
endtask

// After rst_ni, with the time-outs at their reset values
task automatic test_ct_timeout_reset(int h);
  string where;
  longint end_edge;
  longint start;
  bit [31:0] status;
  bit [31:0] value;

  where = $sformatf("%s time-out in the reset sequence", h == CT_ISO ? "isolation" : "CUT reset");
  ct_bring_up();
  watchdog_limit = cycle_now() + 200_000;
  ct_log_clear();
  soc.withhold(h, 1'b1);
  assert_rst();
  wait_cycles($urandom_range(2, 6));
  ct_rst_requests = soc.requests[CT_RST];
  release_rst();
  check_pready_rise();
  start = rst_release_cycle + 2;
  for (int i = 0; i < 16; i++) actual_mirror[i] = 32'h0;

  reg_read(REG_STATUS, status);
  tb_check(status == 32'h2, $sformatf("%s: STATUS 0x%08h in the reset sequence", where, status));
  reg_read(h == CT_ISO ? REG_ISO_TIMEOUT : REG_RST_TIMEOUT, value);
  tb_check(value == TIMEOUT_RESET, $sformatf("%s: time-out register 0x%08h", where, value));
  ct_refused_start(3, {where, ", in the sequence"}, CTRL_START);

  // IRQ_ENABLE is writable in the sequence, and irq_done_o gives the edge of the end
  done_rise_edge = -1;
  reg_write(REG_IRQ_ENABLE, IRQ_DONE | IRQ_FAIL);
  ct_wait_done(65_536 + 200, end_edge);
  if (h == CT_RST) start = soc.rise_edge[CT_RST];
  reg_read(REG_IRQ_STATUS, value);
  tb_check(value[1:0] == 2'b11, $sformatf("%s: IRQ_STATUS 0x%0h", where, value));
  tb_check(irq_fail === 1'b1, $sformatf("%s: irq_fail_o low after the time-out", where));
  tb_check(end_edge >= start + 65_536 && end_edge <= start + 65_536 + 4,
           $sformatf("%s: done at edge %0d, %0d edges after the start of the wait", where,
                     end_edge, end_edge - start));
  reg_read(REG_STATUS, status);
  tb_check(!status_busy(status) && status_pending(status) &&
           status_verdict(status) == VERDICT_TIMEOUT && status_iso_timeout(status) == (h == CT_ISO)
           && status_rst_timeout(status) == (h == CT_RST),
           $sformatf("%s: STATUS 0x%08h after the time-out", where, status));
  tb_check(iso_req === 1'b1 && cut_rst_req === (h == CT_RST),
           $sformatf("%s: iso_req_o %b cut_rst_req_o %b after the time-out", where, iso_req,
                     cut_rst_req));
  ct_refused_start(3, {where, ", after the time-out"}, CTRL_START);

  // The CUT is reset before the system gets it back, whichever acknowledge was late
  soc.withhold(h, 1'b0);
  ct_wait_iso_low(200);
  ct_check_cut_reset(where, 1'b1);
  wait_idle();
  ct_clear_irq();
  ct_normal_run({where, ", normal run after"});
endtask

// An acknowledge first sampled at edge TIMEOUT completes the wait, one at TIMEOUT + 1 does not
task automatic test_ct_timeout_edge();
  string where;
  int timeout;
  int delay;
  longint end_edge;
  bit ended;

  ct_bring_up();
  for (int round = 0; round < 4; round++) begin
    int h;
    bit late;
    h = round / 2;
    late = round % 2;
    timeout = $urandom_range(8, 40);
    delay = late ? timeout + 1 : timeout;
    where = $sformatf("%s acknowledge at edge %0d, time-out %0d", h == CT_ISO ? "isolation" :
                      "CUT reset", delay, timeout);
    ct_short_run(2, 2);
    ct_prepare();
    reg_write(h == CT_ISO ? REG_ISO_TIMEOUT : REG_RST_TIMEOUT, timeout);
    soc.give_at(h, delay);
    if (!late) begin
      st_start(ended);
      if (ended) st_check(where);
    end else begin
      ct_start();
      ct_wait_done(longint'(st_patterns() + 1) * (st_length * st_divide + 40) + 400, end_edge);
      ct_expect_end(where, VERDICT_TIMEOUT, h == CT_ISO, h == CT_RST, -1);
      ct_wait_iso_low(40);
      ct_check_cut_reset(where, h == CT_RST);
      wait_idle();
      ct_check_actual(where, h == CT_RST ? st_last : -1, -1);
    end
    tb_check(soc.ack_edge[h] - soc.rise_edge[h] == delay,
             $sformatf("%s: the SoC model gave the acknowledge at edge %0d", where,
                       soc.ack_edge[h] - soc.rise_edge[h]));
    reg_write(h == CT_ISO ? REG_ISO_TIMEOUT : REG_RST_TIMEOUT, TIMEOUT_RESET);
    ct_clear_irq();
  end
  ct_normal_run("normal run after the time-out edges");
endtask

// START refusals

// A START that must be refused with the code, and that changes nothing else
task automatic ct_refused_start(int code, string where, bit [31:0] ctrl);
  bit [31:0] prior;
  bit [31:0] now_value;
  bit [31:0] irq_prior;
  bit [31:0] irq_now;
  int iso_prior;
  reg_read(REG_STATUS, prior);
  reg_read(REG_IRQ_STATUS, irq_prior);
  iso_prior = soc.requests[CT_ISO];
  reg_write(REG_CTRL, ctrl);
  reg_read(REG_STATUS, now_value);
  tb_check(status_refusal(now_value) == code,
           $sformatf("%s: REFUSAL %0d, expected %0d", where, status_refusal(now_value), code));
  if (code != 1) begin
    tb_check((now_value & ~32'h000F_0000) == (prior & ~32'h000F_0000),
             $sformatf("%s: STATUS 0x%08h after the refused START, 0x%08h before", where, now_value,
                       prior));
    reg_read(REG_IRQ_STATUS, irq_now);
    tb_check(irq_now == irq_prior, $sformatf("%s: IRQ_STATUS 0x%0h now_value, 0x%0h before", where,
                                                irq_now, irq_prior));
    wait_cycles(6);
    tb_check(soc.requests[CT_ISO] == iso_prior,
             $sformatf("%s: isolation requested by a refused START", where));
  end else begin
    tb_check(status_busy(now_value), $sformatf("%s: run no longer busy, STATUS 0x%08h", where, now_value));
  end
endtask

task automatic ct_refuse_cfg(int code, int length, int pulses, int settle, int divide);
  reg_write(REG_CFG, cfg_word(length, pulses, settle, divide));
  ct_refused_start(code, $sformatf("CFG L %0d P %0d S %0d D %0d", length, pulses, settle, divide),
                   CTRL_START);
endtask

task automatic test_ct_refusals();
  bit [31:0] good_cfg;
  int bad_divide[$];
  int i;
  bit [31:0] status;
  longint end_edge;

  ct_bring_up();
  ct_short_run(2, 3);
  ct_prepare();
  good_cfg = cfg_word(st_length, st_pulses, st_settle, st_divide);

  // Field refusals, each alone and under a lower one
  ct_refuse_cfg(5, 0, st_pulses, st_settle, st_divide);
  ct_refuse_cfg(5, 4097, st_pulses, st_settle, st_divide);
  ct_refuse_cfg(5, $urandom_range(4098, 8191), st_pulses, st_settle, st_divide);
  ct_refuse_cfg(6, st_length, 0, st_settle, st_divide);
  ct_refuse_cfg(6, st_length, $urandom_range(5, 7), st_settle, st_divide);
  ct_refuse_cfg(7, st_length, st_pulses, 0, st_divide);
  bad_divide = '{0, 3, 5, 6, 7, 9, 10, 11, 12, 13, 14, 15};
  bad_divide.shuffle();
  for (int d = 0; d < 4; d++) ct_refuse_cfg(8, st_length, st_pulses, st_settle, bad_divide[d]);
  ct_refuse_cfg(5, 0, 0, 0, 3);
  ct_refuse_cfg(6, st_length, 0, 0, 0);
  ct_refuse_cfg(7, st_length, st_pulses, 0, 6);
  reg_write(REG_CFG, good_cfg);

  if (st_first > 0) begin
    reg_write(REG_RANGE, {20'd0, 4'(st_first - 1), 4'd0, 4'(st_first)});
    ct_refused_start(9, "FIRST above LAST", CTRL_START);
  end
  reg_write(REG_RANGE, {20'd0, 4'($urandom_range(0, 14)), 4'd0, 4'd15});
  ct_refused_start(9, "FIRST 15 above LAST", CTRL_START);
  reg_write(REG_RANGE, {20'd0, 4'(st_last), 4'd0, 4'(st_first)});

  i = $urandom_range(st_first, st_last);
  reg_write(reg_count(i), 32'h0);
  ct_refused_start(10, $sformatf("COUNT[%0d] 0", i), CTRL_START);
  reg_write(reg_seed(i), 32'h0);
  ct_refused_start(10, $sformatf("COUNT[%0d] and SEED[%0d] 0", i, i), CTRL_START);
  reg_write(reg_count(i), st_count[i]);
  ct_refused_start(11, $sformatf("SEED[%0d] 0", i), CTRL_START);
  reg_write(REG_CFG, cfg_word(st_length, st_pulses, 0, st_divide));
  ct_refused_start(7, $sformatf("S 0 and SEED[%0d] 0", i), CTRL_START);
  reg_write(REG_CFG, good_cfg);
  reg_write(reg_seed(i), st_seed[i]);

  // Intervals outside the range do not count
  if (st_last < 15) begin
    reg_write(reg_count(15), 32'h0);
    reg_write(reg_seed(15), 32'h0);
  end

  // START with ABORT, also under a field refusal
  ct_refused_start(4, "START and ABORT", CTRL_START | CTRL_ABORT);
  reg_write(REG_CFG, cfg_word(0, st_pulses, st_settle, st_divide));
  ct_refused_start(4, "START and ABORT with L 0", CTRL_START | CTRL_ABORT);
  reg_write(REG_CFG, good_cfg);

  // Pending: the isolation acknowledge of the last run stays high
  soc.withhold_fall(CT_ISO, 1'b1);
  ct_start();
  ct_wait_done(longint'(st_patterns() + 1) * (st_length * st_divide + 40) + 400, end_edge);
  ct_expect_end("run before the pending refusals", st_verdict, 1'b0, 1'b0, 1);
  ct_refused_start(3, "pending after a run", CTRL_START);
  reg_write(REG_CFG, cfg_word(0, st_pulses, st_settle, st_divide));
  ct_refused_start(3, "pending with L 0", CTRL_START);
  ct_refused_start(3, "pending with START and ABORT", CTRL_START | CTRL_ABORT);
  reg_write(REG_CFG, good_cfg);
  soc.withhold_fall(CT_ISO, 1'b0);
  wait_idle();
  ct_check_actual("run before the pending refusals", st_last, -1);

  // Busy: the run goes on untouched, and START with ABORT aborts it
  ct_clear_irq();
  ct_start();
  ct_wait_request(CT_ISO, ct_iso_requests + 1, 100);
  ct_refused_start(1, "busy", CTRL_START);
  reg_write(REG_CFG, cfg_word(0, st_pulses, st_settle, st_divide), 1'b1);
  ct_refused_start(1, "busy, with a refused CFG write", CTRL_START);
  ct_wait_done(longint'(st_patterns() + 1) * (st_length * st_divide + 40) + 400, end_edge);
  ct_expect_end("run that saw refused STARTs", st_verdict, 1'b0, 1'b0, -1);
  wait_idle();
  ct_check_actual("run that saw refused STARTs", st_last, -1);
  reg_read(REG_STATUS, status);
  tb_check(status_refusal(status) == 1, $sformatf("REFUSAL after the run, STATUS 0x%08h", status));

  ct_clear_irq();
  ct_start();
  ct_wait_request(CT_ISO, ct_iso_requests + 1, 100);
  ct_refused_start(1, "busy, START and ABORT", CTRL_START | CTRL_ABORT);
  ct_wait_done(2_000, end_edge);
  ct_expect_end("run aborted by START and ABORT", VERDICT_ABORTED, 1'b0, 1'b0, -1);
  wait_idle();
  ct_check_actual("run aborted by START and ABORT", -1, -1);

  // External mode
  ct_clear_irq();
  ct_enter_external(1'b1);
  ct_refused_start(2, "external mode", CTRL_START);
  reg_write(REG_CFG, cfg_word(0, st_pulses, st_settle, st_divide));
  ct_refused_start(2, "external mode with L 0", CTRL_START);
  reg_write(REG_CFG, good_cfg);
  ct_exit_external(1'b0);
  tester.set_test_mode(1'b0);

  ct_clear_irq();
  ct_normal_run("normal run after the refusals");
endtask

// Writes while busy
task automatic test_ct_busy_writes();
  bit [31:0] value;
  bit [31:0] prior;
  bit [11:0] addr;
  bit [11:0] busy_regs[$];
  longint end_edge;
  int i;

  ct_bring_up();
  ct_short_run(4, 2);
  st_length = $urandom_range(300, 400);
  st_divide = 2;
  for (int n = st_first; n <= st_last; n++) st_count[n] = $urandom_range(3, 4);
  ct_prepare();
  ct_start();

  // The access right after START
  reg_write(REG_CFG, cfg_word(7, 1, 1, 1), 1'b1);

  busy_regs = '{REG_CFG, REG_RANGE, REG_ISO_TIMEOUT, REG_RST_TIMEOUT};
  for (int w = 0; w < 4; w++) busy_regs.push_back(reg_mask(w));
  for (int n = 0; n < 3; n++) begin
    i = $urandom_range(0, 15);
    busy_regs.push_back(reg_seed(i));
    busy_regs.push_back(reg_count(i));
    busy_regs.push_back(reg_expected(i));
  end
  foreach (busy_regs[r]) begin
    addr = busy_regs[r];
    reg_read(addr, prior);
    reg_write(addr, ~prior, 1'b1);
    reg_write(addr, $urandom, 1'b1, 4'($urandom_range(1, 15)));
    reg_read(addr, value);
    tb_check(value == prior, $sformatf("register 0x%03h written while busy: 0x%08h, was 0x%08h",
                                        addr, value, prior));
  end
  if (chance(50)) begin
    jtag_write(REG_CFG, $urandom, 1'b1);
    reg_expect(REG_CFG, cfg_word(st_length, st_pulses, st_settle, st_divide), 32'hFFFF_FFFF,
               "CFG after a TAP write while busy");
  end

  // Read-only registers answer as when idle
  reg_read(REG_STATUS, prior);
  tb_check(status_busy(prior), $sformatf("STATUS 0x%08h early in the run", prior));
  reg_write(REG_STATUS, 32'hFFFF_FFFF, 1'b1);
  reg_write(reg_actual(st_first), 32'h1234_5678, 1'b1);

  // These stay writable
  reg_write(REG_IRQ_ENABLE, IRQ_DONE);
  reg_expect(REG_IRQ_ENABLE, IRQ_DONE, 32'hFFFF_FFFF, "IRQ_ENABLE written while busy");
  reg_write(REG_IRQ_ENABLE, IRQ_DONE | IRQ_FAIL);
  reg_write(REG_IRQ_STATUS, IRQ_DONE | IRQ_FAIL);
  tester.set_test_mode(1'b1);
  wait_cycles(4);
  jtag_write(REG_EXT, EXT_ENABLE, 1'b1);
  jtag_read(REG_EXT, value);
  tb_check(value == EXT_TEST_MODE, $sformatf("EXT 0x%0h after ENABLE while busy", value));
  tester.set_test_mode(1'b0);
  reg_read(REG_STATUS, value);
  tb_check(status_busy(value), "the run ended before the ABORT");
  reg_write(REG_CTRL, CTRL_ABORT);
  ct_wait_done(4_000, end_edge);
  ct_expect_end("run aborted after writes while busy", VERDICT_ABORTED, 1'b0, 1'b0,
                -1);
  wait_idle();
  ct_check_actual("run aborted after writes while busy", -1, -1);

  // Idle again: the same writes go through
  reg_write(REG_ISO_TIMEOUT, 32'h0000_1234);
  reg_expect(REG_ISO_TIMEOUT, 32'h0000_1234, 32'hFFFF_FFFF, "ISO_TIMEOUT written when idle");
  reg_write(REG_ISO_TIMEOUT, TIMEOUT_RESET);
  ct_clear_irq();
  ct_normal_run("normal run after writes while busy");
endtask

// Abort

// Kinds of abort point
localparam int AB_ISO = 0;
localparam int AB_STOP = 1;
localparam int AB_SETTLE = 2;
localparam int AB_LOAD = 3;
localparam int AB_BURST = 4;
localparam int AB_UNLOAD = 5;
localparam int AB_RESET = 6;

task automatic ct_abort_once(int kind, int round);
  string where;
  longint limit;
  longint abort_edge;
  longint end_edge;
  longint e;
  int total;
  int m;
  int n;
  int j;
  bit shift;
  bit timed_out;
  int delay;
  bit [31:0] status;

  where = $sformatf("abort %0d, round %0d", kind, round);
  ct_short_run(2, 2);
  if (kind == AB_SETTLE) st_settle = $urandom_range(3, 7);
  if (kind == AB_BURST) st_pulses = $urandom_range(2, 4);
  ct_prepare();
  total = st_patterns();
  limit = longint'(total + 1) * (st_length * st_divide + 40) + 400;
  timed_out = 1'b0;
  if (kind == AB_ISO) begin
    soc.withhold(CT_ISO, 1'b1);
    if (round == 1) reg_write(REG_ISO_TIMEOUT, $urandom_range(60, 90));
  end
  if (kind == AB_RESET) soc.withhold(CT_RST, 1'b1);
  delay = $urandom_range(4, 8);
  if (kind == AB_STOP) soc.give_at(CT_ISO, delay);
  ct_start();
  where = {where, " (", st_settings(), ")"};

  case (kind)
    AB_ISO: begin
      ct_wait_request(CT_ISO, ct_iso_requests + 1, 100);
      wait_cycles($urandom_range(1, 10));
      reg_write(REG_CTRL, CTRL_ABORT);
      abort_edge = apb_access_edge;
      wait_cycles($urandom_range(4, 20));
      reg_read(REG_STATUS, status);
      tb_check(status_busy(status), $sformatf("%s: the run ended before the acknowledge", where));
      if (round == 1) begin
        // The time-out still applies and gives its verdict
        timed_out = 1'b1;
        ct_wait_done(200, end_edge);
        soc.withhold(CT_ISO, 1'b0);
      end else begin
        soc.give_at(CT_ISO, int'(cycle_now() - soc.rise_edge[CT_ISO]) + $urandom_range(2, 6));
        ct_wait_done(40, end_edge);
        tb_check(end_edge > soc.ack_edge[CT_ISO] && end_edge <= soc.ack_edge[CT_ISO] + 4,
                 $sformatf("%s: the run ended at edge %0d, acknowledge sampled at %0d", where,
                           end_edge, soc.ack_edge[CT_ISO]));
      end
    end
    AB_STOP: begin
      ct_wait_request(CT_ISO, ct_iso_requests + 1, 100);
      ct_abort_at(soc.rise_edge[CT_ISO] + delay + $urandom_range(0, 3));
      abort_edge = apb_access_edge;
      ct_wait_done(limit, end_edge);
    end
    AB_SETTLE: begin
      while (cut_scan_en !== 1'b1) @(posedge clk);
      e = cycle_now() - 1;
      ct_abort_at(e + $urandom_range(3, st_settle));
      abort_edge = apb_access_edge;
      ct_wait_done(limit, end_edge);
    end
    AB_LOAD, AB_UNLOAD: begin
      m = (kind == AB_UNLOAD) ? total + 1 : $urandom_range(1, total);
      n = (m - 1) * st_length + $urandom_range(1, st_length);
      wait (ct_shift_count >= n);
      ct_abort_at(cycle_now() + 2);
      abort_edge = apb_access_edge;
      ct_wait_done(limit, end_edge);
    end
    AB_BURST: begin
      m = $urandom_range(1, total);
      wait (ct_shift_count >= m * st_length);
      e = ct_last_shift_edge;
      j = $urandom_range(0, st_pulses - 1);
      ct_abort_at(e + 1 + st_settle + j);
      abort_edge = apb_access_edge;
      ct_wait_done(limit, end_edge);
      for (longint k = e + 1; k <= e + st_settle + st_pulses; k++) begin
        bit present;
        present = ct_pulse_at(k, shift);
        if (k <= e + st_settle)
          tb_check(!present, $sformatf("%s: pulse at edge %0d in the settle after shift edge %0d",
                                       where, k, e));
        else
          tb_check(present && !shift,
                   $sformatf("%s: capture pulse %0d of the burst at edge %0d missing", where,
                             k - e - st_settle, k));
      end
      ct_no_shift_from(e + 1, where);
    end
    AB_RESET: begin
      ct_wait_request(CT_RST, ct_rst_requests + 1, limit);
      wait_cycles($urandom_range(1, 10));
      reg_write(REG_CTRL, CTRL_ABORT);
      abort_edge = apb_access_edge;
      wait_cycles($urandom_range(1, 10));
      soc.withhold(CT_RST, 1'b0);
      ct_wait_done(100, end_edge);
    end
    default: ;
  endcase

  if (end_edge < 0) return;
  ct_no_shift_from(abort_edge + 2, where);
  ct_expect_end(where, timed_out ? VERDICT_TIMEOUT : VERDICT_ABORTED, timed_out, 1'b0, -1);
  tb_check(end_edge == soc.fall_edge[CT_ISO] || timed_out,
           $sformatf("%s: done at edge %0d, iso_req_o fell at %0d", where, end_edge,
                     soc.fall_edge[CT_ISO]));
  if (timed_out) ct_wait_iso_low(100);
  wait_idle();
  ct_expect_end(where, timed_out ? VERDICT_TIMEOUT : VERDICT_ABORTED, timed_out, 1'b0, 1'b0);
  if (kind == AB_ISO) ct_check_cut_reset(where, 1'b0);
  else if (kind != AB_STOP) ct_check_cut_reset(where, 1'b1);
  if (kind == AB_ISO) begin
    tb_check(ct_stopped_edges == 0, $sformatf("%s: clock stopped before isolation", where));
    reg_read(REG_STATUS, status);
    tb_check(!status_fail_valid(status), $sformatf("%s: FAIL_VALID set with no interval run",
                                                   where));
  end
  case (kind)
    AB_RESET: ct_check_actual(where, st_last, -1);
    // An unload cut short leaves its interval unfinished, one that gave every shift may
    // still complete in the flush
    AB_UNLOAD: ct_check_actual(where, st_last - 1,
                               (ct_shift_count < (total + 1) * st_length) ? st_last : -1);
    default: ct_check_actual(where, -1, -1);
  endcase
  reg_write(REG_ISO_TIMEOUT, TIMEOUT_RESET);
  ct_clear_irq();
endtask

task automatic test_ct_abort(int kind);
  ct_bring_up();
  for (int round = 0; round < 3; round++) ct_abort_once(kind, round);
  ct_normal_run("normal run after the aborts");
endtask

// ABORT around the cycle in which the run ends: only an ABORT prior that edge counts
task automatic test_ct_abort_end();
  longint ack_at;
  longint lag;
  longint abort_edge;
  longint end_edge;
  bit [31:0] status;
  string where;

  ct_bring_up();
  lag = -1;
  for (int round = 0; round < 8; round++) begin
    ct_short_run(1, 1);
    ct_prepare();
    soc.withhold(CT_RST, 1'b1);
    ct_start();
    ct_wait_request(CT_RST, ct_rst_requests + 1,
                    longint'(st_patterns() + 1) * (st_length * st_divide + 40) + 400);
    ack_at = cycle_now() + 6;
    soc.give_at(CT_RST, int'(ack_at - soc.rise_edge[CT_RST]));
    if (lag < 0) begin
      ct_wait_done(100, end_edge);
      abort_edge = -1;
      lag = end_edge - ack_at;
      where = $sformatf("run end %0d edges after the acknowledge", lag);
    end else begin
      ct_abort_at(ack_at + lag + $urandom_range(0, 2) - 1);
      abort_edge = apb_access_edge;
      ct_wait_done(100, end_edge);
      where = $sformatf("ABORT at edge %0d, run end at %0d", abort_edge, end_edge);
    end
    reg_read(REG_STATUS, status);
    // An ABORT completing at edge a finds no run if the run ends at edge a+1
    tb_check(status_verdict(status) == ((abort_edge >= 0 && abort_edge + 1 < end_edge) ?
                                        VERDICT_ABORTED : st_verdict),
             $sformatf("%s: VERDICT %0d, the run's own %0d", where, status_verdict(status),
                       st_verdict));
    tb_check(status_refusal(status) == 0, $sformatf("%s: STATUS 0x%08h", where, status));
    wait_idle();
    ct_check_actual(where, st_last, -1);
    ct_clear_irq();
  end
  ct_normal_run("normal run after the late aborts");
endtask

task automatic test_ct_abort_idle();
  bit [31:0] status_before;
  bit [31:0] status_after;
  bit [31:0] irq_prior;
  bit [31:0] irq_now;
  int iso_prior;

  ct_bring_up();
  for (int round = 0; round < 2; round++) begin
    if (round == 1) ct_normal_run("run before an idle ABORT");
    reg_read(REG_STATUS, status_before);
    reg_read(REG_IRQ_STATUS, irq_prior);
    iso_prior = soc.requests[CT_ISO];
    reg_write(REG_CTRL, CTRL_ABORT);
    wait_cycles(8);
    reg_read(REG_STATUS, status_after);
    reg_read(REG_IRQ_STATUS, irq_now);
    tb_check(status_after == status_before && irq_now == irq_prior &&
             soc.requests[CT_ISO] == iso_prior,
             $sformatf("ABORT with no run: STATUS 0x%08h to 0x%08h, IRQ_STATUS 0x%0h to 0x%0h",
                       status_before, status_after, irq_prior, irq_now));
  end
  ct_normal_run("normal run after an idle ABORT");
endtask

// Resets

// Output values while rst_ni is low
task automatic ct_check_reset_pins(string where, int cycles);
  #1ps;
  for (int half = 0; half < 2 * cycles; half++) begin
    tb_check(cut_scan_en === 1'b0 && cut_rst_req === 1'b0 && chain_si === '0 &&
             channel_out === '0 && irq_done === 1'b0 && irq_fail === 1'b0 && iso_req === 1'b1 &&
             pready === 1'b0 && prdata === '0 && pslverr === 1'b0,
             $sformatf("%s: in reset cut_scan_en_o %b cut_rst_req_o %b chain_si_o %h channel_out_o %h irq %b%b iso_req_o %b pready_o %b prdata_o %h pslverr_o %b",
                       where, cut_scan_en, cut_rst_req, chain_si, channel_out, irq_done, irq_fail,
                       iso_req, pready, prdata, pslverr));
    if (half == 0) @(negedge clk);
    else if (half % 2 == 1) @(posedge clk);
    else @(negedge clk);
    #1ps;
    if (half > 0) tb_check(cut_clk === clk,
                           $sformatf("%s: cut_clk_o %b, clk_i %b in reset", where, cut_clk, clk));
  end
endtask

// rst_ni with the state given, then the reset sequence and a normal run
localparam int RS_SHIFT = 0;
localparam int RS_BURST = 1;
localparam int RS_ISO = 2;
localparam int RS_CUT_RST = 3;
localparam int RS_EXT_SHIFT = 4;

task automatic test_ct_rst(int kind);
  string where;
  longint limit;
  int total;
  int m;
  bit [31:0] status;
  bit [31:0] value;

  ct_bring_up();
  for (int round = 0; round < 2; round++) begin
    where = $sformatf("rst_ni in state %0d, round %0d", kind, round);
    ct_short_run(2, 2, 40);
    if (kind == RS_BURST) st_pulses = $urandom_range(2, 4);
    ct_prepare();
    total = st_patterns();
    limit = longint'(total + 1) * (st_length * st_divide + 40) + 400;
    if (kind == RS_ISO) soc.withhold(CT_ISO, 1'b1);
    if (kind == RS_CUT_RST) soc.withhold(CT_RST, 1'b1);

    if (kind == RS_EXT_SHIFT) begin
      ct_enter_external(1'b1);
      ct_ext_edges($urandom_range(1, 3 * lbm_ext_load_edges()));
    end else begin
      ct_start();
      case (kind)
        RS_SHIFT: begin
          m = $urandom_range(1, total + 1);
          wait (ct_shift_count >= (m - 1) * st_length + $urandom_range(1, st_length));
        end
        RS_BURST: begin
          m = $urandom_range(1, total);
          wait (ct_shift_count >= m * st_length);
          wait_cycles(st_settle - 1 + $urandom_range(0, st_pulses - 2));
        end
        RS_ISO: begin
          ct_wait_request(CT_ISO, ct_iso_requests + 1, 100);
          wait_cycles($urandom_range(1, 10));
        end
        RS_CUT_RST: begin
          ct_wait_request(CT_RST, ct_rst_requests + 1, limit);
          wait_cycles($urandom_range(1, 10));
        end
        default: ;
      endcase
    end

    ct_rst_requests = soc.requests[CT_RST];
    assert_rst();
    ct_check_reset_pins(where, $urandom_range(3, 12));
    if (kind == RS_EXT_SHIFT) begin
      cut_external = 1'b0;
      tester.stop();
    end
    if (kind != RS_CUT_RST) soc.withhold(CT_RST, 1'b1);
    release_rst();
    check_pready_rise();
    for (int i = 0; i < 16; i++) actual_mirror[i] = 32'h0;

    // The reset sequence, held at its CUT reset request or its isolation wait
    if (kind == RS_ISO) begin
      wait_cycles($urandom_range(2, 20));
      tb_check(cut_rst_req === 1'b0, $sformatf("%s: CUT reset requested before isolation", where));
      reg_read(REG_STATUS, status);
      tb_check(status == 32'h2, $sformatf("%s: STATUS 0x%08h waiting for isolation", where,
                                          status));
      soc.withhold(CT_ISO, 1'b0);
    end
    ct_wait_request(CT_RST, ct_rst_requests + 1, 200);
    reg_read(REG_STATUS, status);
    tb_check(status == 32'h2, $sformatf("%s: STATUS 0x%08h in the reset sequence", where, status));
    reg_read(REG_CFG, value);
    tb_check(value == CFG_RESET, $sformatf("%s: CFG 0x%08h in the reset sequence", where, value));
    soc.withhold(CT_RST, 1'b0);
    ct_wait_iso_low(100);
    ct_check_cut_reset(where, 1'b1);
    wait_idle();
    reg_read(REG_STATUS, status);
    tb_check(status == 32'h0, $sformatf("%s: STATUS 0x%08h after the reset sequence", where,
                                        status));
    reg_read(REG_IRQ_STATUS, value);
    tb_check(value == 32'h0, $sformatf("%s: IRQ_STATUS 0x%0h after reset", where, value));
    reg_read(REG_EXT, value);
    tb_check((value & 32'h7) == 32'h0, $sformatf("%s: EXT 0x%0h after reset", where, value));
    tester.set_test_mode(1'b0);
    st_program_table();
    ct_normal_run({where, ", normal run after"});
  end
endtask

// TAP access word shifted by hand, with trst_ni at the point given: 0 in Shift-DR, 1 after the
// falling edge of TCK in Update-DR
task automatic ct_jtag_access_trst(bit [63:0] word, int point);
  bit tdo_value;
  int cut_bit;
  if (jtag_ir != IR_ACCESS) jtag_select(IR_ACCESS);
  jtag_step(1'b1, 1'b0, tdo_value);
  jtag_step(1'b0, 1'b0, tdo_value);
  jtag_step(1'b0, 1'b0, tdo_value);
  cut_bit = $urandom_range(1, ACCESS_BITS - 2);
  for (int b = 0; b < ACCESS_BITS; b++) begin
    if (point == 0 && b == cut_bit) break;
    jtag_step(b == ACCESS_BITS - 1, word[b], tdo_value);
  end
  if (point == 1) jtag_step(1'b1, 1'b0, tdo_value);
  @(negedge tck);
  #($urandom_range(1_000, 20_000) * 1ps);
  trst_n = 1'b0;
  repeat ($urandom_range(2, 5)) @(posedge tck);
  #($urandom_range(1_000, 20_000) * 1ps);
  trst_n = 1'b1;
  jtag_ir = IR_IDCODE;
endtask

task automatic test_ct_trst();
  bit [31:0] status;
  bit [31:0] value;
  int iso_prior;
  longint end_edge;
  bit [63:0] word;

  ct_bring_up();
  ct_short_run(3, 2, 40);
  ct_prepare();
  word = jtag_access_word(1'b1, 1'b1, REG_CTRL, CTRL_START);
  jtag_reset_tap();

  // Cut in Shift-DR: no access
  iso_prior = soc.requests[CT_ISO];
  ct_jtag_access_trst(word, 0);
  jtag_reset_tap();
  wait_cycles(20);
  reg_read(REG_STATUS, status);
  tb_check(!status_busy(status) && soc.requests[CT_ISO] == iso_prior,
           $sformatf("trst_ni in Shift-DR: STATUS 0x%08h, the START landed", status));

  // Cut after Update-DR: the START lands exactly once, so it is not refused as busy
  ct_log_clear();
  cut.clear_counts();
  ct_iso_requests = soc.requests[CT_ISO];
  ct_rst_requests = soc.requests[CT_RST];
  ct_jtag_access_trst(word, 1);
  reg_read(REG_STATUS, status);
  tb_check(status_busy(status) && status_refusal(status) == 0,
           $sformatf("trst_ni after Update-DR: STATUS 0x%08h", status));
  ct_wait_done(longint'(st_patterns() + 1) * (st_length * st_divide + 40) + 400, end_edge);
  ct_expect_end("run started through the TAP before trst_ni", st_verdict, 1'b0, 1'b0,
                -1);
  wait_idle();
  reg_read(REG_STATUS, status);
  tb_check(status_refusal(status) == 0 && soc.requests[CT_ISO] == ct_iso_requests + 1,
           $sformatf("trst_ni after Update-DR: STATUS 0x%08h and %0d runs", status,
                     soc.requests[CT_ISO] - ct_iso_requests));
  ct_check_actual("run started through the TAP before trst_ni", st_last, -1);
  ct_clear_irq();

  // The first accesses after trst_ni, over both ports
  trst_n = 1'b0;
  wait_cycles(3);
  fork
    begin
      #($urandom_range(1_000, 14_000) * 1ps);
      trst_n = 1'b1;
      jtag_ir = IR_IDCODE;
      jtag_step(1'b0, 1'b0, value[0]);
      value = $urandom;
      jtag_write(reg_expected(0), value);
      jtag_read(reg_expected(0), status);
      tb_check(status == value, $sformatf("TAP access after trst_ni: 0x%08h, wrote 0x%08h",
                                          status, value));
    end
    begin
      @(posedge trst_n);
      reg_expect(REG_ID, ID_VALUE, 32'hFFFF_FFFF, "ID read as trst_ni ends");
    end
  join
  ct_normal_run("normal run after trst_ni");
endtask

// APB access with its access phase in the cycle after edge first, and no wait state
task automatic ct_apb_at(longint first, bit write, bit [11:0] addr, bit [31:0] wdata,
                         output bit [31:0] rdata);
  while (cycle_now() < first - 1) @(posedge clk);
  tb_check(cycle_now() == first - 1 && $realtime < ct_edge_time(first - 1) + CLK_HIGH,
           $sformatf("APB access for edge %0d asked for too late, at cycle %0d", first,
                     cycle_now()));
  @(negedge clk);
  psel = 1'b1;
  penable = 1'b0;
  pwrite = write;
  paddr = addr;
  pwdata = wdata;
  pstrb = write ? 4'hF : 4'h0;
  @(negedge clk);
  penable = 1'b1;
  #1ns;
  tb_check(pready === 1'b1 && pslverr === 1'b0,
           $sformatf("APB access in the cycle after edge %0d: pready_o %b pslverr_o %b", first,
                     pready, pslverr));
  rdata = prdata;
  @(posedge clk);
  #1ns;
  psel = 1'b0;
  penable = 1'b0;
endtask

task automatic test_ct_first_access();
  bit [31:0] value;
  bit [31:0] data;
  bit [63:0] word;
  bit [63:0] captured;
  bit tdo_value;

  ct_bring_up();

  // APB, a write and a read in the first two cycles with pready_o high
  assert_rst();
  wait_cycles($urandom_range(2, 5));
  release_rst();
  value = 32'($urandom_range(1, 3));
  ct_apb_at(rst_release_cycle + 2, 1'b1, REG_IRQ_ENABLE, value, data);
  ct_apb_at(rst_release_cycle + 4, 1'b0, REG_IRQ_ENABLE, 32'h0, data);
  tb_check(data == value, $sformatf("IRQ_ENABLE 0x%0h written in the first cycle, read 0x%0h",
                                    value, data));
  wait_idle();
  reg_write(REG_IRQ_ENABLE, 32'h0);

  // TAP, an access made in reset does nothing, one made as the reset ends executes
  jtag_reset_tap();
  jtag_select(IR_ACCESS);
  assert_rst();
  value = $urandom | 32'h1;
  jtag_shift_dr(jtag_access_word(1'b1, 1'b1, reg_expected(0), value), ACCESS_BITS, captured, 4);
  jtag_poll();
  tb_check(!jtag_ready && jtag_in_reset,
           $sformatf("TAP access in reset: ready %b reset %b", jtag_ready, jtag_in_reset));

  // Park in Pause-DR with the next write shifted, and update it right after the release
  word = jtag_access_word(1'b1, 1'b1, reg_seed(0), value ^ 32'h5555_0000);
  jtag_step(1'b1, 1'b0, tdo_value);
  jtag_step(1'b0, 1'b0, tdo_value);
  jtag_step(1'b0, 1'b0, tdo_value);
  for (int b = 0; b < ACCESS_BITS; b++) jtag_step(b == ACCESS_BITS - 1, word[b], tdo_value);
  jtag_step(1'b0, 1'b0, tdo_value);
  release_rst();
  while (cycle_now() < rst_release_cycle + 2) @(posedge clk);
  jtag_step(1'b1, 1'b0, tdo_value);
  jtag_step(1'b1, 1'b0, tdo_value);
  jtag_step(1'b0, 1'b0, tdo_value);
  repeat (3) jtag_step(1'b0, 1'b0, tdo_value);
  jtag_poll();
  tb_check(jtag_ready && !jtag_error && !jtag_in_reset,
           $sformatf("TAP write as rst_ni ends: ready %b error %b reset %b", jtag_ready,
                     jtag_error, jtag_in_reset));
  reg_expect(reg_expected(0), 32'h0, 32'hFFFF_FFFF, "EXPECTED[0] after a TAP write in reset");
  reg_expect(reg_seed(0), value ^ 32'h5555_0000, 32'hFFFF_FFFF,
             "SEED[0] after a TAP write as rst_ni ends");
  wait_idle();
  st_program_table();
  for (int i = 0; i < 16; i++) actual_mirror[i] = 32'h0;
  ct_normal_run("normal run after the first accesses");
endtask

// Registers from the register table of the specification

typedef struct {
  bit [11:0] addr;
  bit [31:0] reset;
  bit [31:0] writable;
  bit read_only;
} ct_reg_t;

ct_reg_t ct_regs[$];

function automatic void ct_reg_table();
  ct_reg_t r;
  ct_regs.delete();
  r = '{12'h000, 32'h4C42_0101, 32'h0, 1'b1};
  ct_regs.push_back(r);
  r = '{12'h008, 32'h0, 32'h0, 1'b1};
  ct_regs.push_back(r);
  r = '{12'h010, 32'h0, 32'h3, 1'b0};
  ct_regs.push_back(r);
  r = '{12'h018, 32'h0122_0080, 32'h0F77_1FFF, 1'b0};
  ct_regs.push_back(r);
  r = '{12'h01C, 32'h0, 32'h0000_0F0F, 1'b0};
  ct_regs.push_back(r);
  r = '{12'h020, 32'h0001_0000, 32'h00FF_FFFF, 1'b0};
  ct_regs.push_back(r);
  r = '{12'h024, 32'h0001_0000, 32'h00FF_FFFF, 1'b0};
  ct_regs.push_back(r);
  for (int w = 0; w < 4; w++) begin
    r = '{12'h030 + 12'(4 * w), 32'h0, (32 * w < CHAINS) ? 32'hFFFF_FFFF : 32'h0, 1'b0};
    ct_regs.push_back(r);
  end
  for (int i = 0; i < 16; i++) begin
    r = '{12'h100 + 12'(16 * i), 32'h0, 32'hFFFF_FFFF, 1'b0};
    ct_regs.push_back(r);
    r = '{12'h104 + 12'(16 * i), 32'h0, 32'h0000_FFFF, 1'b0};
    ct_regs.push_back(r);
    r = '{12'h108 + 12'(16 * i), 32'h0, 32'hFFFF_FFFF, 1'b0};
    ct_regs.push_back(r);
    r = '{12'h10C + 12'(16 * i), 32'h0, 32'h0, 1'b1};
    ct_regs.push_back(r);
  end
endfunction

task automatic ct_read_any(bit use_tap, bit [11:0] addr, output bit [31:0] data,
                           input bit expect_err = 1'b0);
  if (use_tap) jtag_read(addr, data, expect_err);
  else reg_read(addr, data, expect_err);
endtask

task automatic ct_write_any(bit use_tap, bit [11:0] addr, bit [31:0] data, bit expect_err,
                            bit [3:0] strb = 4'hF);
  if (use_tap) jtag_write(addr, data, expect_err);
  else reg_write(addr, data, expect_err, strb);
endtask

function automatic bit [31:0] ct_byte_mask(bit [3:0] strb);
  return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
endfunction

task automatic test_ct_regs();
  bit [31:0] data;
  bit [31:0] expected[$];
  bit [31:0] value;
  bit [3:0] strb;
  bit use_tap;
  bit [11:0] unlisted[$];
  longint end_edge;

  ct_reg_table();
  ct_bring_up(1'b0);

  // Reset values over both ports, with IRQ_STATUS and EXT
  foreach (ct_regs[r]) begin
    use_tap = chance(30);
    ct_read_any(use_tap, ct_regs[r].addr, data);
    tb_check(data == ct_regs[r].reset,
             $sformatf("reset value of 0x%03h over the %s: 0x%08h, expected 0x%08h",
                       ct_regs[r].addr, use_tap ? "TAP" : "APB", data, ct_regs[r].reset));
    expected.push_back(ct_regs[r].reset);
  end
  reg_expect(REG_IRQ_STATUS, 32'h0, 32'hFFFF_FFFF, "IRQ_STATUS after reset");
  reg_expect(REG_EXT, 32'h0, 32'hFFFF_FFFF, "EXT after reset");
  jtag_read(REG_EXT, data);
  tb_check(data == 32'h0, $sformatf("EXT over the TAP after reset: 0x%0h", data));

  // Writes over either port and byte strobes on APB, read back over either port
  for (int pass = 0; pass < 3; pass++) begin
    foreach (ct_regs[r]) begin
      if (!chance(pass == 0 ? 100 : 40)) continue;
      use_tap = chance(25);
      value = (pass == 2) ? ~expected[r] : $urandom;
      strb = (use_tap || chance(50)) ? 4'hF : 4'($urandom_range(0, 15));
      ct_write_any(use_tap, ct_regs[r].addr, value, ct_regs[r].read_only, strb);
      if (!ct_regs[r].read_only)
        expected[r] = (expected[r] & ~(ct_byte_mask(strb) & ct_regs[r].writable)) |
                      (value & ct_byte_mask(strb) & ct_regs[r].writable);
      ct_read_any(chance(25), ct_regs[r].addr, data);
      tb_check(data == expected[r],
               $sformatf("0x%03h after writing 0x%08h with strobes %b over the %s: 0x%08h, expected 0x%08h",
                         ct_regs[r].addr, value, strb, use_tap ? "TAP" : "APB", data,
                         expected[r]));
    end
  end

  // Unlisted addresses
  unlisted = '{12'h028, 12'h02C, 12'h040, 12'h044, 12'h0FC, 12'h200, 12'h204, 12'h7F0, 12'hFFC};
  foreach (unlisted[u]) begin
    use_tap = chance(30);
    ct_read_any(use_tap, unlisted[u], data, 1'b1);
    ct_write_any(use_tap, unlisted[u], $urandom, 1'b1);
  end

  // CTRL and EXT refuse partial strobes, IRQ_STATUS clears by writing ones
  st_program_table();
  reg_write(REG_CFG, CFG_RESET);
  reg_write(REG_RANGE, 32'h0);
  reg_write(REG_ISO_TIMEOUT, TIMEOUT_RESET);
  reg_write(REG_RST_TIMEOUT, TIMEOUT_RESET);
  reg_write(REG_CTRL, CTRL_START, 1'b1, 4'($urandom_range(1, 14)));
  reg_read(REG_STATUS, data);
  tb_check(data == 32'h0, $sformatf("STATUS 0x%08h after a START with partial strobes", data));
  for (int i = 0; i < 16; i++) actual_mirror[i] = 32'h0;
  ct_short_run(2, 1);
  st_expect_clean = 0;
  st_expect_faulty = 0;
  ct_prepare();
  reg_write(REG_IRQ_ENABLE, IRQ_DONE | IRQ_FAIL);
  ct_start();
  ct_wait_done(longint'(st_patterns() + 1) * (st_length * st_divide + 40) + 400, end_edge);
  wait_idle();
  reg_expect(REG_IRQ_STATUS, 32'h3, 32'hFFFF_FFFF, "IRQ_STATUS after a failing run");
  reg_write(REG_IRQ_STATUS, IRQ_DONE);
  reg_expect(REG_IRQ_STATUS, IRQ_FAIL, 32'hFFFF_FFFF, "IRQ_STATUS after clearing done");
  tb_check(irq_done === 1'b0 && irq_fail === 1'b1, "interrupt pins after clearing done");
  reg_write(REG_IRQ_STATUS, 32'hFFFF_FFFC);
  reg_expect(REG_IRQ_STATUS, IRQ_FAIL, 32'hFFFF_FFFF, "IRQ_STATUS after writing unused ones");
  jtag_write(REG_IRQ_STATUS, IRQ_FAIL);
  reg_expect(REG_IRQ_STATUS, 32'h0, 32'hFFFF_FFFF, "IRQ_STATUS after clearing fail over the TAP");
  tb_check(irq_done === 1'b0 && irq_fail === 1'b0, "interrupt pins after clearing both");
  ct_check_actual("failing run", st_last, -1);
endtask

// EXT only through the TAP
task automatic test_ct_ext_access();
  bit [31:0] data;

  ct_bring_up();
  reg_write(REG_EXT, EXT_ENABLE, 1'b1);
  reg_expect(REG_EXT, 32'h0, 32'hFFFF_FFFF, "EXT after an APB write");
  jtag_write(REG_EXT, EXT_ENABLE, 1'b1);
  jtag_read(REG_EXT, data);
  tb_check(data == 32'h0, $sformatf("EXT 0x%0h after ENABLE with test_mode_i low", data));
  tb_check(iso_req === 1'b0, "isolation requested by a refused ENABLE");

  tester.set_test_mode(1'b1);
  wait_cycles(4);
  reg_expect(REG_EXT, EXT_TEST_MODE, 32'hFFFF_FFFF, "EXT with test_mode_i high");
  reg_write(REG_EXT, EXT_ENABLE, 1'b1);
  reg_expect(REG_EXT, EXT_TEST_MODE, 32'hFFFF_FFFF, "EXT after an APB write in test mode");
  ct_enter_external(1'b0);
  ct_exit_external(1'b0);
  tester.set_test_mode(1'b0);
  wait_cycles(4);
  reg_expect(REG_EXT, 32'h0, 32'hFFFF_FFFF, "EXT with test_mode_i low again");
  ct_normal_run("normal run after the EXT accesses");
endtask

// External mode

// Entry over the TAP, with test_mode_i high, until EXT.ACTIVE
task automatic ct_enter_external(bit set_test_mode);
  bit [31:0] data;
  longint deadline;
  if (set_test_mode) begin
    tester.set_test_mode(1'b1);
    wait_cycles(4);
  end
  cut_external = 1'b1;
  ct_log_clear();
  ct_iso_requests = soc.requests[CT_ISO];
  ct_rst_requests = soc.requests[CT_RST];
  jtag_write(REG_EXT, EXT_ENABLE);
  deadline = cycle_now() + 4_000;
  do begin
    jtag_read(REG_EXT, data);
  end while (!data[1] && cycle_now() < deadline);
  tb_check(data[3:0] == 4'b1011, $sformatf("EXT 0x%0h after entry", data));
  tb_check(iso_req === 1'b1 && iso_ack === 1'b1 && !ct_scan_en_rose && cut_scan_en === 1'b0,
           $sformatf("entry: iso_req_o %b iso_ack_i %b, cut_scan_en_o rose %b", iso_req, iso_ack,
                     ct_scan_en_rose));
  tester.setup(chance(30));
  tester.set_window(st_settle, st_pulses);
  void'(lbm_ext_begin());
endtask

// Exit over the TAP with scan_en_i low, ending with the CUT reset handshake
task automatic ct_exit_external(bit had_scan);
  bit [31:0] data;
  longint deadline;
  if (had_scan) tester.stop();
  ct_rst_requests = soc.requests[CT_RST];
  jtag_write(REG_EXT, 32'h0);
  deadline = cycle_now() + 4_000;
  do begin
    jtag_read(REG_EXT, data);
  end while (data[1] && cycle_now() < deadline);
  tb_check(data[2:0] == 3'b000, $sformatf("EXT 0x%0h after exit", data));
  ct_wait_iso_low(200);
  ct_check_cut_reset("exit from external mode", 1'b1);
  cut_external = 1'b0;
  lbm_cut_reset();
  wait_idle();
endtask

// Random datapath edges in external mode, with no check
task automatic ct_ext_edges(int count);
  logic [CHANNELS-1:0] bits[];
  logic [CHANNELS-1:0] out[];
  bits = new[count];
  foreach (bits[e]) bits[e] = CHANNELS'($urandom);
  tester.shift(count, bits, out);
endtask

// Edges driven and compared with the model under its don't-care mask
task automatic ct_ext_compare(string where, logic [CHANNELS-1:0] bits[], output int compared);
  logic [CHANNELS-1:0] out[];
  int unsigned model_out;
  int unsigned dont_care;
  int mismatches;
  tester.shift(bits.size(), bits, out);
  compared = 0;
  mismatches = 0;
  foreach (bits[e]) begin
    void'(lbm_ext_edge(int'(bits[e]), model_out, dont_care));
    for (int k = 0; k < CHANNELS; k++) begin
      if (dont_care[k]) continue;
      compared++;
      if (out[e][k] !== model_out[k]) begin
        mismatches++;
        if (mismatches <= 4)
          tb_fail($sformatf("%s: edge %0d channel %0d out %b, model %b", where, e, k, out[e][k],
                            model_out[k]));
      end
    end
  end
  if (mismatches > 4) tb_fail($sformatf("%s: %0d channel bits differ", where, mismatches));
endtask

// Injection stage of channel k, from the constant table of the specification
function automatic int ct_inject_stage(int k);
  case (CHANNELS)
    1: return 30;
    2: return (k == 0) ? 1 : 18;
    4: return 8 * k;
    default: begin
      int stages[8] = '{1, 8, 11, 14, 18, 22, 26, 30};
      return stages[k];
    end
  endcase
endfunction

// Chain inputs at the shift pulses of one load: at shift k (from 0) chain c takes
// PS(R_(I+k-1)), with the ring stepped by the specification's rule from its cleared state
function automatic void ct_check_load_inputs(string where, logic [CHANNELS-1:0] bits[],
                                             int header, int init);
  int unsigned ring[$];
  int mismatches;
  logic [CHAINS-1:0] expected;
  if (ct_shift_si.size() != st_length) begin
    tb_fail($sformatf("%s: %0d shift pulses, L is %0d", where, ct_shift_si.size(), st_length));
    return;
  end
  ring.push_back(0);
  for (int e = header; e < header + init + st_length; e++) begin
    int unsigned next;
    next = lbm_ring_step(ring[$]);
    for (int k = 0; k < CHANNELS; k++) next ^= int'(bits[e][k]) << ct_inject_stage(k);
    ring.push_back(next);
  end
  mismatches = 0;
  for (int k = 0; k < st_length; k++) begin
    for (int c = 0; c < CHAINS; c++) expected[c] = 1'(lbm_phase_shift(ring[init + k - 1], c));
    if (ct_shift_si[k] !== expected) begin
      mismatches++;
      if (mismatches <= 3)
        tb_fail($sformatf("%s: chain_si_o at shift %0d is %h, expected %h", where, k,
                          ct_shift_si[k], expected));
    end
  end
  if (mismatches > 3) tb_fail($sformatf("%s: chain_si_o wrong at %0d shifts", where, mismatches));
endfunction

task automatic test_ct_ext_pattern();
  int header;
  int init;
  int load;
  int group_bits;
  int cares;
  int encoded;
  int compared;
  int total_compared;
  int mismatches;
  int chain;
  int position;
  int value;
  int care_chain[$];
  int care_cell[$];
  int care_value[$];
  logic [CHANNELS-1:0] bits[];
  int unsigned word;
  bit [31:0] data;

  ct_bring_up();
  st_length = 128;
  st_pulses = 2;
  st_settle = 2;
  st_divide = 1;
  st_clear_mask();
  st_clear_faults();
  st_build_cut();
  void'(st_configure_model());
  reg_expect(REG_CFG, CFG_RESET, 32'hFFFF_FFFF, "CFG at the defaults");

  group_bits = $clog2(CHAINS / CHANNELS);
  header = lbm_ext_header_edges();
  init = lbm_ext_init_edges();
  load = lbm_ext_load_edges();
  tb_check(header == 1 + group_bits && init == 32 / CHANNELS && load == header + init + 128,
           $sformatf("model load of %0d + %0d + L edges, %0d in all", header, init, load));

  // One cube with 2% of the cells specified and a mask code per group
  encoded = 0;
  for (int attempt = 0; attempt < 4 && encoded != 1; attempt++) begin
    care_chain.delete();
    care_cell.delete();
    care_value.delete();
    lbm_cube_clear();
    cares = CHAINS * 128 / 50;
    for (int c = 0; c < cares; c++) begin
      do begin
        chain = $urandom_range(0, CHAINS - 1);
        position = $urandom_range(0, 127);
      end while (ct_care_taken(care_chain, care_cell, chain, position));
      value = $urandom_range(0, 1);
      care_chain.push_back(chain);
      care_cell.push_back(position);
      care_value.push_back(value);
      void'(lbm_cube_care(chain, position, value));
    end
    for (int k = 0; k < CHANNELS; k++)
      void'(lbm_cube_mask(k, chance(50) ? 0 : ((1 << group_bits) |
                                                $urandom_range(0, (1 << group_bits) - 1))));
    lbm_cube_fill(chance(50) ? 0 : $urandom);
    encoded = lbm_cube_encode();
  end
  if (encoded != 1) begin
    tb_fail($sformatf("the model encoded no cube in four tries (%0d)", encoded));
    return;
  end
  bits = new[load];
  foreach (bits[e]) begin
    void'(lbm_cube_channel(e, word));
    bits[e] = CHANNELS'(word);
  end

  ct_enter_external(1'b1);
  total_compared = 0;

  // Load of the cube, then its care bits in the CUT
  ct_log_clear();
  ct_ext_compare("load of the cube", bits, compared);
  ct_check_load_inputs("load of the cube", bits, header, init);
  total_compared += compared;
  mismatches = 0;
  foreach (care_chain[c]) begin
    value = cut.cell_value(care_chain[c], care_cell[c]);
    if (value != care_value[c]) begin
      mismatches++;
      if (mismatches <= 4)
        tb_fail($sformatf("care bit at chain %0d cell %0d: CUT %0d, cube %0d", care_chain[c],
                          care_cell[c], value, care_value[c]));
    end
  end
  for (chain = 0; chain < CHAINS; chain++)
    for (position = 0; position < 128; position++) begin
      value = lbm_cut_cell(chain, position);
      if (value != CELL_X && cut.cell_value(chain, position) != value) begin
        mismatches++;
        if (mismatches <= 4)
          tb_fail($sformatf("chain %0d cell %0d after the load: CUT %0d, model %0d", chain, position,
                            cut.cell_value(chain, position), value));
      end
    end
  if (mismatches > 4) tb_fail($sformatf("%0d cells differ after the load", mismatches));

  // Capture, a second load of random channel bits, and the flush
  ct_log_clear();
  tester.capture_window();
  void'(lbm_ext_capture());
  tb_check(ct_grid_pulses == st_pulses && ct_shift_count == 0,
           $sformatf("capture window gave %0d pulses (%0d shifts), P is %0d", ct_grid_pulses,
                     ct_shift_count, st_pulses));
  foreach (bits[e]) bits[e] = CHANNELS'($urandom);
  ct_log_clear();
  ct_ext_compare("second load", bits, compared);
  ct_check_load_inputs("second load", bits, header, init);
  total_compared += compared;
  bits = new[2];
  bits[0] = '0;
  bits[1] = '0;
  ct_ext_compare("flush", bits, compared);
  total_compared += compared;
  tb_check(total_compared >= CHANNELS * (header + init + 128 - 4),
           $sformatf("only %0d channel bits compared", total_compared));

  jtag_read(REG_EXT, data);
  tb_check(data[2] == 1'b0, $sformatf("PROTO_ERR set, EXT 0x%0h", data));
  ct_exit_external(1'b1);
  tester.set_test_mode(1'b0);
  ct_normal_run("normal run after the external pattern");
endtask

function automatic bit ct_care_taken(int chains[$], int cells[$], int chain, int position);
  foreach (chains[c])
    if (chains[c] == chain && cells[c] == position) return 1'b1;
  return 1'b0;
endfunction

task automatic run_control_test(string name, output bit found);
  found = 1'b1;
  case (name)
    "ct_timeout_iso_run": test_ct_timeout_run(CT_ISO);
    "ct_timeout_rst_run": test_ct_timeout_run(CT_RST);
    "ct_timeout_iso_reset": test_ct_timeout_reset(CT_ISO);
    "ct_timeout_rst_reset": test_ct_timeout_reset(CT_RST);
    "ct_timeout_edge": test_ct_timeout_edge();
    "ct_abort_iso": test_ct_abort(AB_ISO);
    "ct_abort_stop": test_ct_abort(AB_STOP);
    "ct_abort_settle": test_ct_abort(AB_SETTLE);
    "ct_abort_load": test_ct_abort(AB_LOAD);
    "ct_abort_burst": test_ct_abort(AB_BURST);
    "ct_abort_unload": test_ct_abort(AB_UNLOAD);
    "ct_abort_cut_rst": test_ct_abort(AB_RESET);
    "ct_abort_end": test_ct_abort_end();
    "ct_abort_idle": test_ct_abort_idle();
    "ct_refusals": test_ct_refusals();
    "ct_busy_writes": test_ct_busy_writes();
    "ct_rst_shift": test_ct_rst(RS_SHIFT);
    "ct_rst_burst": test_ct_rst(RS_BURST);
    "ct_rst_iso": test_ct_rst(RS_ISO);
    "ct_rst_cut_rst": test_ct_rst(RS_CUT_RST);
    "ct_rst_ext_shift": test_ct_rst(RS_EXT_SHIFT);
    "ct_trst": test_ct_trst();
    "ct_first_access": test_ct_first_access();
    "ct_regs": test_ct_regs();
    "ct_ext_access": test_ct_ext_access();
    "ct_ext_pattern": test_ct_ext_pattern();
    default: found = 1'b0;
  endcase
endtask
