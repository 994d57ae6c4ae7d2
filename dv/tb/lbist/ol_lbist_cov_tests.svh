// Directed tests of tb_lbist for the corners that the other tests leave to chance: requests that
// meet in one cycle, an abort in the flush, external-mode time-outs and a cancelled entry,
// window corners and a PROTO_ERR clear during a protocol break

// Falls of cut_scan_en_o
realtime cv_cut_se_fall = 0ns;
always @(negedge cut_scan_en) cv_cut_se_fall = $realtime;

// Wait until time t, if it is still ahead
task automatic cv_wait_until(realtime t);
  if (t > $realtime) #(t - $realtime);
endtask

// Register write whose APB access completes at edge target
task automatic cv_write_at(longint target, bit [11:0] addr, bit [31:0] data);
  /*verilator no_inline_task*/
  while (cycle_now() < target - 2) @(posedge clk);
  if (cycle_now() != target - 2 || $realtime >= ct_edge_time(target - 2) + CLK_HIGH) begin
    tb_fail($sformatf("write for edge %0d asked for too late, at cycle %0d", target, cycle_now()));
    return;
  end
  reg_write(addr, data);
  tb_check(apb_access_edge == target,
           $sformatf("write to 0x%03h at edge %0d, meant for %0d", addr, apb_access_edge, target));
endtask

// TAP access scanned in and held in Pause-DR, and its Update-DR later
task automatic cv_tap_hold(bit write, bit [11:0] addr, bit [31:0] wdata);
  /*verilator no_inline_task*/
  bit [63:0] word;
  bit tdo_value;
  if (jtag_ir != IR_ACCESS) jtag_select(IR_ACCESS);
  word = jtag_access_word(1'b1, write, addr, wdata);
  jtag_step(1'b1, 1'b0, tdo_value);
  jtag_step(1'b0, 1'b0, tdo_value);
  jtag_step(1'b0, 1'b0, tdo_value);
  for (int i = 0; i < ACCESS_BITS; i++) jtag_step_shift(i == ACCESS_BITS - 1, word[i], tdo_value);
  jtag_step(1'b0, 1'b0, tdo_value);
endtask

task automatic cv_tap_release();
  /*verilator no_inline_task*/
  bit tdo_value;
  jtag_step(1'b1, 1'b0, tdo_value);
  jtag_step(1'b1, 1'b0, tdo_value);
  for (int i = 0; i < jtag_rti_cycles; i++) jtag_step(1'b0, 1'b0, tdo_value);
endtask

// Requests that meet

// TAP reads of CFG while APB reads of ID run back to back, so that TAP requests arrive in setup
// and in access phases. Both must read right.
task automatic cv_apb_tap();
  bit [31:0] cfg_value;
  bit [31:0] data;
  bit [31:0] id;
  bit tap_done;
  int apb_reads;

  cfg_value = cfg_word($urandom_range(1, 4096), $urandom_range(1, 4), $urandom_range(1, 7),
                       1 << $urandom_range(0, 3));
  reg_write(REG_CFG, cfg_value);
  for (int round = 0; round < 8; round++) begin
    tap_done = 1'b0;
    apb_reads = 0;
    fork
      begin
        jtag_read(REG_CFG, data);
        tap_done = 1'b1;
      end
      while (!tap_done) begin
        reg_read(REG_ID, id);
        apb_reads++;
        tb_check(id == ID_VALUE, $sformatf("APB read of ID beside the TAP gave 0x%08h", id));
      end
    join
    tb_check(data == cfg_value,
             $sformatf("TAP read of CFG beside %0d APB reads gave 0x%08h, expected 0x%08h",
                       apb_reads, data, cfg_value));
  end
endtask

// A write to IRQ_STATUS (use_abort clear) or an ABORT at edges around the end of a run. The run
// ends at the edge at which iso_req_o falls, which round 0 measures from the CUT reset
// acknowledge. A W1C at that edge or before leaves done set, and an ABORT counts only if the run
// is still busy after the edge that follows its access.
task automatic cv_end_meets(bit use_abort);
  longint ack_at;
  longint lag;
  longint access;
  longint end_edge;
  bit [31:0] status;
  bit [31:0] irq_status;
  bit done_set;
  bit fail_set;
  int verdict;
  string where;

  lag = -1;
  for (int round = 0; round < 4; round++) begin
    ct_short_run(1, 1);
    ct_prepare();
    soc.withhold(CT_RST, 1'b1);
    ct_start();
    ct_wait_request(CT_RST, ct_rst_requests + 1,
                    longint'(st_patterns() + 1) * (st_length * st_divide + 40) + 400);
    ack_at = cycle_now() + 8;
    soc.give_at(CT_RST, int'(ack_at - soc.rise_edge[CT_RST]));
    access = -1;
    if (round > 0) begin
      access = ack_at + lag + round - (use_abort ? 3 : 2);
      if (use_abort) ct_abort_at(access);
      else cv_write_at(access, REG_IRQ_STATUS, IRQ_DONE | IRQ_FAIL);
    end
    ct_wait_iso_low(100);
    #1ps;
    end_edge = soc.fall_edge[CT_ISO];
    if (round == 0) lag = end_edge - ack_at;
    where = $sformatf("%s at edge %0d, run end at %0d", use_abort ? "ABORT" : "IRQ_STATUS clear",
                      access, end_edge);
    wait_cycles(2);

    verdict = st_verdict;
    if (use_abort && access >= 0 && access + 1 < end_edge) verdict = VERDICT_ABORTED;
    reg_read(REG_STATUS, status);
    tb_check(status_verdict(status) == verdict && status_refusal(status) == 0,
             $sformatf("%s: STATUS 0x%08h, expected verdict %0d", where, status, verdict));
    done_set = use_abort || access < 0 || access <= end_edge;
    fail_set = done_set && verdict == VERDICT_FAIL;
    reg_read(REG_IRQ_STATUS, irq_status);
    tb_check(irq_status[1:0] == {fail_set, done_set},
             $sformatf("%s: IRQ_STATUS 0x%0h, expected done %0d fail %0d", where, irq_status,
                       done_set, fail_set));
    tb_check(irq_done === done_set && irq_fail === fail_set,
             $sformatf("%s: irq_done_o %b irq_fail_o %b", where, irq_done, irq_fail));
    wait_idle();
    ct_check_actual(where, st_last, -1);
    ct_clear_irq();
  end
endtask

task automatic test_cv_requests_meet();
  ct_bring_up();
  cv_apb_tap();
  cv_end_meets(1'b0);
  cv_end_meets(1'b1);
  ct_normal_run("normal run after the meeting requests");
endtask

// ABORT from the edge before the last shift of the final unload to two edges after it, which
// puts it in the flush that follows. No shift may come from the second edge after the access,
// and the run ends aborted with its CUT reset. The last interval may or may not complete.
task automatic test_cv_abort_flush();
  string where;
  longint limit;
  longint last_shift;
  longint abort_edge;
  longint end_edge;
  int shifts;

  ct_bring_up();
  for (int round = 0; round < 4; round++) begin
    ct_short_run(2, 1, 8);
    st_divide = 1;
    ct_prepare();
    shifts = (st_patterns() + 1) * st_length;
    limit = longint'(st_patterns() + 1) * (st_length + 40) + 400;
    ct_start();
    wait (ct_shift_count >= shifts - 3);
    last_shift = ct_last_shift_edge + 3;
    ct_abort_at(last_shift - 1 + round);
    abort_edge = apb_access_edge;
    where = $sformatf("ABORT at edge %0d, last shift due at %0d (%s)", abort_edge, last_shift,
                      st_settings());
    ct_wait_done(limit, end_edge);
    if (end_edge < 0) return;
    ct_no_shift_from(abort_edge + 2, where);
    ct_expect_end(where, VERDICT_ABORTED, 1'b0, 1'b0, -1);
    tb_check(end_edge == soc.fall_edge[CT_ISO],
             $sformatf("%s: done at edge %0d, iso_req_o fell at %0d", where, end_edge,
                       soc.fall_edge[CT_ISO]));
    wait_idle();
    ct_check_cut_reset(where, 1'b1);
    ct_check_actual(where, st_last - 1, -1);
    ct_clear_irq();
  end
  ct_normal_run("normal run after the aborts in the flush");
endtask

// External-mode handshakes

// The wait for the acknowledge of handshake h, which rose at edge rise, timed out at done
task automatic cv_check_timeout(string where, int h, longint rise, int timeout);
  longint end_edge;
  ct_wait_done(timeout + 40, end_edge);
  tb_check(end_edge >= rise + timeout && end_edge <= rise + timeout + 4,
           $sformatf("%s: ended at edge %0d, the request rose at %0d, time-out %0d", where,
                     end_edge, rise, timeout));
  tb_check(soc.ack_level(h) === 1'b0, $sformatf("%s: acknowledge given early", where));
  ct_expect_end(where, VERDICT_TIMEOUT, h == CT_ISO, h == CT_RST, 1'b1);
endtask

task automatic cv_expect_ext(string where, bit [3:0] expected);
  bit [31:0] data;
  jtag_read(REG_EXT, data);
  tb_check(data == 32'(expected), $sformatf("%s: EXT 0x%0h, expected 0x%0h", where, data,
                                            expected));
endtask

// An isolation time-out at entry, a CUT reset time-out at exit, and an entry whose enable is
// cleared while the isolation acknowledge is still awaited
task automatic test_cv_ext_handshakes();
  string where;
  int timeout;
  int iso_prior;
  longint rise;
  bit [31:0] status_before;
  bit [31:0] status_after;
  bit [31:0] irq_before;
  bit [31:0] irq_after;

  ct_bring_up();
  st_length = $urandom_range(4, 32);
  st_pulses = $urandom_range(1, 4);
  st_settle = $urandom_range(1, 7);
  st_divide = 1;
  st_clear_faults();
  st_build_cut();
  reg_write(REG_CFG, cfg_word(st_length, st_pulses, st_settle, 1));
  reg_write(REG_IRQ_ENABLE, IRQ_DONE | IRQ_FAIL);
  tester.set_test_mode(1'b1);
  wait_cycles(4);

  where = "isolation time-out at entry";
  timeout = $urandom_range(8, 60);
  reg_write(REG_ISO_TIMEOUT, timeout);
  soc.withhold(CT_ISO, 1'b1);
  ct_log_clear();
  iso_prior = soc.requests[CT_ISO];
  ct_rst_requests = soc.requests[CT_RST];
  done_rise_edge = -1;
  jtag_write(REG_EXT, EXT_ENABLE);
  ct_wait_request(CT_ISO, iso_prior + 1, 400);
  rise = soc.rise_edge[CT_ISO];
  cv_check_timeout(where, CT_ISO, rise, timeout);
  cv_expect_ext(where, 4'b1000);
  tb_check(ct_stopped_edges == 0, $sformatf("%s: cut_clk_o stopped", where));
  soc.withhold(CT_ISO, 1'b0);
  ct_wait_iso_low(40);
  ct_check_cut_reset(where, 1'b0);
  wait_idle();
  reg_write(REG_ISO_TIMEOUT, TIMEOUT_RESET);
  ct_clear_irq();

  where = "CUT reset time-out at exit";
  timeout = $urandom_range(8, 60);
  reg_write(REG_RST_TIMEOUT, timeout);
  ct_enter_external(1'b0);
  ct_ext_edges($urandom_range(4, 40));
  tester.stop();
  soc.withhold(CT_RST, 1'b1);
  ct_rst_requests = soc.requests[CT_RST];
  done_rise_edge = -1;
  jtag_write(REG_EXT, 32'h0);
  ct_wait_request(CT_RST, ct_rst_requests + 1, 400);
  rise = soc.rise_edge[CT_RST];
  cv_check_timeout(where, CT_RST, rise, timeout);
  tb_check(iso_req === 1'b1 && cut_rst_req === 1'b1,
           $sformatf("%s: iso_req_o %b cut_rst_req_o %b while the acknowledge is withheld",
                     where, iso_req, cut_rst_req));
  soc.withhold(CT_RST, 1'b0);
  ct_wait_iso_low(40);
  ct_check_cut_reset(where, 1'b1);
  cut_external = 1'b0;
  lbm_cut_reset();
  wait_idle();
  cv_expect_ext(where, 4'b1000);
  reg_write(REG_RST_TIMEOUT, TIMEOUT_RESET);
  ct_clear_irq();

  where = "entry cancelled before the isolation acknowledge";
  reg_read(REG_STATUS, status_before);
  reg_read(REG_IRQ_STATUS, irq_before);
  soc.withhold(CT_ISO, 1'b1);
  iso_prior = soc.requests[CT_ISO];
  jtag_write(REG_EXT, EXT_ENABLE);
  ct_wait_request(CT_ISO, iso_prior + 1, 400);
  jtag_write(REG_EXT, 32'h0);
  soc.withhold(CT_ISO, 1'b0);
  ct_wait_iso_low(100);
  wait_idle();
  cv_expect_ext(where, 4'b1000);
  reg_read(REG_STATUS, status_after);
  reg_read(REG_IRQ_STATUS, irq_after);
  tb_check(status_after == status_before && irq_after == irq_before,
           $sformatf("%s: STATUS 0x%08h to 0x%08h, IRQ_STATUS 0x%0h to 0x%0h", where,
                     status_before, status_after, irq_before, irq_after));
  tester.set_test_mode(1'b0);
  ct_normal_run("normal run after the external-mode handshakes");
endtask

// Capture windows

// One datapath edge with scan_en_i high from 1 ns before the rise of scan_clk_i to 1 ns after
// its fall, the shortest raise the tester rules allow
task automatic cv_short_edge();
  tester.align();
  #(tester.next_rise - 1ns - $realtime);
  tester.clear_of_clk();
  tester.scan_en_o = 1'b1;
  #(tester.next_rise - $realtime);
  tester.clear_of_clk();
  tester.scan_clk_o = 1'b1;
  #(tester.period / 2);
  tester.clear_of_clk();
  tester.scan_clk_o = 1'b0;
  #1ns;
  tester.clear_of_clk();
  tester.scan_en_o = 1'b0;
  tester.next_rise += tester.period;
  tester.edges++;
endtask

// Burst of the window since the last log clear: P pulses at consecutive edges of clk_i, none
// shifting and none off the grid
function automatic void cv_check_burst(string where);
  if (ct_pulse_edge.size() < st_pulses || ct_other_pulses != 0) begin
    tb_fail($sformatf("%s: %0d pulses on clk_i and %0d off it, P is %0d", where,
                      ct_pulse_edge.size(), ct_other_pulses, st_pulses));
    return;
  end
  tb_check(ct_pulse_edge[st_pulses - 1] - ct_pulse_edge[0] == st_pulses - 1,
           $sformatf("%s: burst from edge %0d to %0d, P is %0d", where, ct_pulse_edge[0],
                     ct_pulse_edge[st_pulses - 1], st_pulses));
  for (int p = 0; p < st_pulses; p++)
    tb_check(!ct_pulse_shift[p], $sformatf("%s: pulse %0d of the burst shifts", where, p));
endfunction

// Each round: a load, a window, one edge with the shortest raise and the window after it, in
// which test_mode_i falls 0 to 2 cycles after the last pulse of the burst. The exit is then
// taken in that window: cut_scan_en_o falls, S cycles pass and the functional clock returns
// before the CUT reset handshake.
task automatic cv_window_exit(int round);
  string where;
  realtime fall;
  longint deadline;
  longint last;
  bit [31:0] data;

  where = $sformatf("exit after the burst, round %0d", round);
  st_length = $urandom_range(4, 32);
  st_pulses = $urandom_range(1, 4);
  st_settle = 7;
  st_build_cut();
  reg_write(REG_CFG, cfg_word(st_length, st_pulses, st_settle, 1));
  ct_enter_external(1'b1);
  tester.setup(1'b0);
  tester.set_window(st_settle, st_pulses);
  ct_ext_edges($urandom_range(8, 40));

  ct_log_clear();
  tester.stop();
  fall = $realtime - tester.period / 2;
  cv_wait_until(fall + tester.window_periods() * tester.period);
  cv_check_burst({where, ", first window"});

  ct_log_clear();
  cv_short_edge();
  fall = $realtime;
  deadline = cycle_now() + 200;
  while (ct_grid_pulses < st_pulses && cycle_now() < deadline) begin
    @(posedge clk);
    #1ps;
  end
  cv_check_burst({where, ", window after the short raise"});
  if (ct_pulse_edge.size() < st_pulses) return;
  tb_check(cv_cut_se_fall > fall - 1ps && cv_cut_se_fall - fall < 3 * CLK_PERIOD + 1ps,
           $sformatf("%s: cut_scan_en_o fell %0.3f ns after a short scan_en_i", where,
                     (cv_cut_se_fall - fall) / 1ns));
  tb_check(ct_edge_time(ct_pulse_edge[0]) - cv_cut_se_fall > st_settle * CLK_PERIOD - 2ps,
           $sformatf("%s: first pulse %0.3f ns after cut_scan_en_o fell, S %0d", where,
                     (ct_edge_time(ct_pulse_edge[0]) - cv_cut_se_fall) / 1ns, st_settle));
  last = ct_pulse_edge[st_pulses - 1];
  wait_cycles(round % 3);
  #1ns;
  tester.set_test_mode(1'b0);

  deadline = cycle_now() + 4_000;
  do begin
    jtag_read(REG_EXT, data);
  end while (data[1] && cycle_now() < deadline);
  tb_check(data[3:0] == 4'b0000, $sformatf("%s: EXT 0x%0h after the exit", where, data));
  if (ct_pulse_edge.size() <= st_pulses)
    tb_fail($sformatf("%s: no functional pulse after the exit", where));
  else
    tb_check(ct_pulse_edge[st_pulses] - last > st_settle,
             $sformatf("%s: last burst pulse at edge %0d, first functional pulse at %0d, S %0d",
                       where, last, ct_pulse_edge[st_pulses], st_settle));
  ct_wait_iso_low(200);
  ct_check_cut_reset(where, 1'b1);
  tb_check(cut_scan_en === 1'b0, $sformatf("%s: cut_scan_en_o high after the exit", where));
  cut_external = 1'b0;
  lbm_cut_reset();
  wait_idle();
endtask

// A protocol break of scan_clk_i edges at every cycle of the window, with a TAP write that
// clears PROTO_ERR released into it. The flag must be set afterwards, whether the clear met an
// event or came before the last ones.
task automatic cv_proto_clear();
  string where;
  realtime fall;
  realtime half;
  bit [31:0] data;

  where = "PROTO_ERR clear in a broken window";
  st_length = $urandom_range(4, 32);
  st_pulses = 4;
  st_settle = 7;
  st_build_cut();
  reg_write(REG_CFG, cfg_word(st_length, st_pulses, st_settle, 1));
  ct_enter_external(1'b1);
  tester.setup(1'b0);
  tester.set_window(st_settle, st_pulses);
  ct_ext_edges($urandom_range(8, 40));
  cv_tap_hold(1'b1, REG_EXT, EXT_ENABLE | EXT_PROTO_ERR);

  ct_log_clear();
  cut.protocol_break = 1'b1;
  tester.stop();
  fall = $realtime - tester.period / 2;
  half = CLK_PERIOD / 2 + 0.3ns;
  fork
    cv_tap_release();
    begin
      for (int k = 0; k < 19; k++) begin
        #(half);
        tester.clear_of_clk();
        tester.scan_clk_o = 1'b1;
        #(half);
        tester.clear_of_clk();
        tester.scan_clk_o = 1'b0;
      end
    end
  join
  cv_wait_until(fall + tester.window_periods() * tester.period);
  cut.protocol_break = 1'b0;
  jtag_poll();
  tb_check(jtag_ready && !jtag_error && !jtag_in_reset,
           $sformatf("%s: TAP write ready %b error %b reset %b", where, jtag_ready, jtag_error,
                     jtag_in_reset));
  cv_check_burst(where);
  tb_check(ct_shift_si.size() == 0, $sformatf("%s: the CUT shifted", where));
  cv_expect_ext(where, 4'b1111);
  jtag_write(REG_EXT, EXT_ENABLE | EXT_PROTO_ERR);
  cv_expect_ext({where, ", cleared with quiet pins"}, 4'b1011);
  ct_exit_external(1'b0);
  tester.set_test_mode(1'b0);
endtask

task automatic test_cv_ext_windows();
  ct_bring_up();
  st_divide = 1;
  st_clear_faults();
  for (int round = 0; round < 3; round++) cv_window_exit(round);
  cv_proto_clear();
  ct_normal_run("normal run after the external windows");
endtask

task automatic run_cov_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    "cov_requests_meet": test_cv_requests_meet();
    "cov_abort_flush": test_cv_abort_flush();
    "cov_ext_handshakes": test_cv_ext_handshakes();
    "cov_ext_windows": test_cv_ext_windows();
    default: found = 1'b0;
  endcase
endtask
