// Host side of tb_lbist: failure reporting, registers over APB and JTAG, resets, model imports

// Reference model
import "DPI-C" function int lbm_configure(input int chains, input int channels, input int length,
                                          input int pulses, input int settle, input int divide,
                                          input int unsigned mask0, input int unsigned mask1,
                                          input int unsigned mask2, input int unsigned mask3,
                                          input int unsigned cut_seed);
import "DPI-C" function int lbm_set_mask(input int word, input int unsigned value);
import "DPI-C" function void lbm_fault_clear();
import "DPI-C" function int lbm_fault_add(input int kind, input int chain, input int position);
import "DPI-C" function void lbm_set_at_speed(input int on);
import "DPI-C" function int lbm_cut_gate(input int chain, input int position, output int kind,
                                         output int a, output int b, output int d);
import "DPI-C" function int unsigned lbm_ring_step(input int unsigned ring);
import "DPI-C" function int lbm_phase_shift(input int unsigned ring, input int chain);
import "DPI-C" function int unsigned lbm_misr_step(input int unsigned misr,
                                                   input int unsigned lane);
import "DPI-C" function int lbm_signature(input int unsigned seed, input int count,
                                          output int unsigned signature);
import "DPI-C" function int lbm_chain_in(input int unsigned seed, input int shift,
                                         input int chain);
import "DPI-C" function int lbm_set_interval(input int interval, input int unsigned seed,
                                             input int count, input int unsigned expected);
import "DPI-C" function int lbm_run(input int first, input int last);
import "DPI-C" function int lbm_verdict();
import "DPI-C" function int lbm_fail_interval();
import "DPI-C" function int unsigned lbm_actual(input int interval);
import "DPI-C" function int lbm_actual_unknown(input int interval);
import "DPI-C" function int lbm_ext_header_edges();
import "DPI-C" function int lbm_ext_init_edges();
import "DPI-C" function int lbm_ext_load_edges();
import "DPI-C" function int lbm_ext_begin();
import "DPI-C" function int lbm_ext_edge(input int unsigned channel_in,
                                         output int unsigned channel_out,
                                         output int unsigned dont_care);
import "DPI-C" function int lbm_ext_capture();
import "DPI-C" function int lbm_cut_cell(input int chain, input int position);
import "DPI-C" function int lbm_cut_set_cell(input int chain, input int position, input int value);
import "DPI-C" function void lbm_cut_reset();
import "DPI-C" function void lbm_cube_clear();
import "DPI-C" function int lbm_cube_care(input int chain, input int position, input int value);
import "DPI-C" function int lbm_cube_mask(input int group, input int unsigned code);
import "DPI-C" function void lbm_cube_fill(input int unsigned seed);
import "DPI-C" function int lbm_cube_encode();
import "DPI-C" function int lbm_cube_channel(input int edge_index, output int unsigned channel_in);

// Fault kinds and cell values, shared by both CUT models
localparam int STUCK_AT_0 = 0;
localparam int STUCK_AT_1 = 1;
localparam int SLOW_TO_RISE = 2;
localparam int SLOW_TO_FALL = 3;
localparam int X_SOURCE = 4;
localparam int CELL_X = 2;

// Register map
localparam bit [11:0] REG_ID = 12'h000;
localparam bit [11:0] REG_CTRL = 12'h004;
localparam bit [11:0] REG_STATUS = 12'h008;
localparam bit [11:0] REG_IRQ_STATUS = 12'h00C;
localparam bit [11:0] REG_IRQ_ENABLE = 12'h010;
localparam bit [11:0] REG_EXT = 12'h014;
localparam bit [11:0] REG_CFG = 12'h018;
localparam bit [11:0] REG_RANGE = 12'h01C;
localparam bit [11:0] REG_ISO_TIMEOUT = 12'h020;
localparam bit [11:0] REG_RST_TIMEOUT = 12'h024;

function automatic bit [11:0] reg_mask(int word);
  /*verilator no_inline_task*/
  return 12'h030 + 12'(4 * word);
endfunction

function automatic bit [11:0] reg_seed(int interval);
  /*verilator no_inline_task*/
  return 12'h100 + 12'(16 * interval);
endfunction

function automatic bit [11:0] reg_count(int interval);
  /*verilator no_inline_task*/
  return 12'h104 + 12'(16 * interval);
endfunction

function automatic bit [11:0] reg_expected(int interval);
  /*verilator no_inline_task*/
  return 12'h108 + 12'(16 * interval);
endfunction

function automatic bit [11:0] reg_actual(int interval);
  /*verilator no_inline_task*/
  return 12'h10C + 12'(16 * interval);
endfunction

localparam bit [31:0] ID_VALUE = 32'h4C42_0101;
localparam bit [31:0] CFG_RESET = 32'h0122_0080;
localparam bit [31:0] TIMEOUT_RESET = 32'h0001_0000;

localparam bit [31:0] CTRL_START = 32'h1;
localparam bit [31:0] CTRL_ABORT = 32'h2;

localparam bit [31:0] IRQ_DONE = 32'h1;
localparam bit [31:0] IRQ_FAIL = 32'h2;

localparam bit [31:0] EXT_ENABLE = 32'h1;
localparam bit [31:0] EXT_ACTIVE = 32'h2;
localparam bit [31:0] EXT_PROTO_ERR = 32'h4;
localparam bit [31:0] EXT_TEST_MODE = 32'h8;

localparam int VERDICT_NONE = 0;
localparam int VERDICT_PASS = 1;
localparam int VERDICT_FAIL = 2;
localparam int VERDICT_ABORTED = 3;
localparam int VERDICT_TIMEOUT = 4;

function automatic bit status_busy(bit [31:0] status);
  /*verilator no_inline_task*/
  return status[0];
endfunction

function automatic bit status_pending(bit [31:0] status);
  /*verilator no_inline_task*/
  return status[1];
endfunction

function automatic int status_verdict(bit [31:0] status);
  /*verilator no_inline_task*/
  return int'(status[6:4]);
endfunction

function automatic bit status_fail_valid(bit [31:0] status);
  /*verilator no_inline_task*/
  return status[8];
endfunction

function automatic int status_fail_interval(bit [31:0] status);
  /*verilator no_inline_task*/
  return int'(status[15:12]);
endfunction

function automatic int status_refusal(bit [31:0] status);
  /*verilator no_inline_task*/
  return int'(status[19:16]);
endfunction

function automatic bit status_iso_timeout(bit [31:0] status);
  /*verilator no_inline_task*/
  return status[20];
endfunction

function automatic bit status_rst_timeout(bit [31:0] status);
  /*verilator no_inline_task*/
  return status[21];
endfunction

function automatic bit [31:0] cfg_word(int length, int pulses, int settle, int divide);
  /*verilator no_inline_task*/
  return {4'd0, 4'(divide), 1'b0, 3'(settle), 1'b0, 3'(pulses), 3'd0, 13'(length)};
endfunction

// Cycle of the latest rising edge of clk_i, from the simulation time
function automatic longint cycle_now();
  /*verilator no_inline_task*/
  realtime since_first;
  since_first = $realtime - CLK_LOW;
  if (since_first < 0) return 0;
  return longint'($floor(since_first / CLK_PERIOD + 1.0e-6));
endfunction

// Failure reporting
int unsigned fail_count = 0;

function automatic void tb_fail(string reason);
  /*verilator no_inline_task*/
  fail_count++;
  $display("TEST FAILED: %s (time %0t, cycle %0d)", reason, $realtime, cycle_now());
  $error("%s", reason);
  if (fail_count >= 20) begin
    $display("TEST FAILED: too many failures, stopping");
    $finish;
  end
endfunction

function automatic void tb_check(bit condition, string reason);
  /*verilator no_inline_task*/
  if (!condition) tb_fail(reason);
endfunction

function automatic bit chance(int percent);
  /*verilator no_inline_task*/
  return $urandom_range(99) < percent;
endfunction

task automatic wait_cycles(int count);
  /*verilator no_inline_task*/
  repeat (count) @(posedge clk);
endtask

// The CUT model lets an abort lower cut_scan_en_o at any edge without a pulse, so it is told
// of every CTRL write with ABORT set, and of every START without it, which ends that leave
function automatic void note_ctrl_write(bit [31:0] data);
  /*verilator no_inline_task*/
  if (data[1]) cut.abort_seen = 1'b1;
  else if (data[0]) cut.abort_seen = 1'b0;
endfunction

// APB4 master. Requests change at the falling edge of clk_i and the response is sampled just
// after it, well before the rising edge that completes the access.
longint apb_access_edge;
int apb_max_wait = 0;

task automatic apb_access(input bit write, input bit [11:0] addr, input bit [31:0] wdata,
                          input bit [3:0] strb, output bit [31:0] rdata, output bit err);
  /*verilator no_inline_task*/
  int waits;
  @(negedge clk);
  psel = 1'b1;
  penable = 1'b0;
  pwrite = write;
  paddr = addr;
  pwdata = write ? wdata : $urandom;
  pstrb = write ? strb : 4'h0;
  pprot = 3'($urandom);
  @(negedge clk);
  penable = 1'b1;
  waits = 0;
  forever begin
    #1ns;
    if (pready === 1'b1) break;
    waits++;
    if (waits > 10_000) begin
      tb_fail($sformatf("APB access to 0x%03h never ready", addr));
      break;
    end
    @(negedge clk);
  end
  rdata = prdata;
  err = pslverr;
  @(posedge clk);
  apb_access_edge = cycle_now();
  if (write && addr == REG_CTRL && strb == 4'hF) note_ctrl_write(wdata);
  if (waits > apb_max_wait)
    tb_fail($sformatf("APB access to 0x%03h took %0d wait states", addr, waits));
  #1ns;
  psel = 1'b0;
  penable = 1'b0;
endtask

task automatic reg_write(bit [11:0] addr, bit [31:0] data, bit expect_err = 1'b0,
                         bit [3:0] strb = 4'hF);
  /*verilator no_inline_task*/
  bit [31:0] rdata;
  bit err;
  apb_access(1'b1, addr, data, strb, rdata, err);
  if (err !== expect_err)
    tb_fail($sformatf("APB write of 0x%08h to 0x%03h: pslverr_o %b, expected %b", data, addr, err,
                      expect_err));
endtask

task automatic reg_read(bit [11:0] addr, output bit [31:0] data, input bit expect_err = 1'b0);
  /*verilator no_inline_task*/
  bit err;
  apb_access(1'b0, addr, 32'h0, 4'h0, data, err);
  if (err !== expect_err)
    tb_fail($sformatf("APB read of 0x%03h: pslverr_o %b, expected %b", addr, err, expect_err));
endtask

task automatic reg_expect(bit [11:0] addr, bit [31:0] expected, bit [31:0] mask, string what);
  /*verilator no_inline_task*/
  bit [31:0] data;
  reg_read(addr, data);
  if ((data & mask) !== (expected & mask))
    tb_fail($sformatf("%s: read 0x%08h, expected 0x%08h under mask 0x%08h", what, data, expected,
                      mask));
endtask

// IEEE 1149.1 host on the TAP of ol_lbist, as the ol_mbist testbench drives it. TMS and TDI
// change at the falling edge of TCK and TDO is sampled at the rising edge.
localparam bit [3:0] IR_IDCODE = 4'h1;
localparam bit [3:0] IR_ACCESS = 4'h8;
localparam bit [3:0] IR_BYPASS = 4'hF;
localparam bit [3:0] IR_CAPTURE = 4'b0101;
localparam int ACCESS_BITS = 46;

bit [3:0] jtag_ir = IR_IDCODE;
int jtag_rti_cycles = 4;
int jtag_bad_tdo_en = 0;

// Result of a register access through the TAP
bit [31:0] jtag_rdata;
bit jtag_ready;
bit jtag_overrun;
bit jtag_error;
bit jtag_in_reset;
bit [9:0] jtag_zero;

task automatic jtag_step(input bit tms_value, input bit tdi_value, output bit tdo_value);
  /*verilator no_inline_task*/
  @(negedge tck);
  tms = tms_value;
  tdi = tdi_value;
  @(posedge tck);
  tdo_value = tdo;
endtask

task automatic jtag_step_shift(input bit tms_value, input bit tdi_value, output bit tdo_value);
  /*verilator no_inline_task*/
  jtag_step(tms_value, tdi_value, tdo_value);
  if (tdo_en !== 1'b1) jtag_bad_tdo_en++;
endtask

// From any state to Run-Test/Idle through Test-Logic-Reset
task automatic jtag_reset_tap();
  /*verilator no_inline_task*/
  bit tdo_value;
  repeat (5) jtag_step(1'b1, 1'b0, tdo_value);
  jtag_step(1'b0, 1'b0, tdo_value);
  jtag_ir = IR_IDCODE;
endtask

task automatic jtag_shift_ir(input bit [3:0] code, output bit [3:0] captured);
  /*verilator no_inline_task*/
  bit tdo_value;
  jtag_step(1'b1, 1'b0, tdo_value);
  jtag_step(1'b1, 1'b0, tdo_value);
  jtag_step(1'b0, 1'b0, tdo_value);
  jtag_step(1'b0, 1'b0, tdo_value);
  for (int i = 0; i < 4; i++) begin
    jtag_step_shift(i == 3, code[i], tdo_value);
    captured[i] = tdo_value;
  end
  jtag_step(1'b1, 1'b0, tdo_value);
  jtag_step(1'b0, 1'b0, tdo_value);
  jtag_ir = code;
endtask

task automatic jtag_select(input bit [3:0] code);
  /*verilator no_inline_task*/
  bit [3:0] captured;
  jtag_shift_ir(code, captured);
  if (captured !== IR_CAPTURE)
    tb_fail($sformatf("Capture-IR gave %b, expected %b", captured, IR_CAPTURE));
endtask

// DR scan from Run-Test/Idle back to Run-Test/Idle with rti cycles there
task automatic jtag_shift_dr(input bit [63:0] data, input int length, output bit [63:0] captured,
                             input int rti);
  /*verilator no_inline_task*/
  bit tdo_value;
  captured = '0;
  jtag_step(1'b1, 1'b0, tdo_value);
  jtag_step(1'b0, 1'b0, tdo_value);
  jtag_step(1'b0, 1'b0, tdo_value);
  for (int i = 0; i < length; i++) begin
    jtag_step_shift(i == length - 1, data[i], tdo_value);
    captured[i] = tdo_value;
  end
  jtag_step(1'b1, 1'b0, tdo_value);
  @(negedge tck);
  if (jtag_ir == IR_ACCESS && length == ACCESS_BITS && data[45] && data[44] &&
      data[43:32] == REG_CTRL)
    note_ctrl_write(data[31:0]);
  tms = 1'b0;
  @(posedge tck);
  for (int i = 1; i < rti; i++) jtag_step(1'b0, 1'b0, tdo_value);
endtask

function automatic bit [63:0] jtag_access_word(bit valid, bit write, bit [11:0] addr,
                                               bit [31:0] wdata);
  /*verilator no_inline_task*/
  return {18'd0, valid, write, addr, wdata};
endfunction

function automatic void jtag_decode(bit [63:0] captured);
  /*verilator no_inline_task*/
  jtag_rdata = captured[31:0];
  jtag_ready = captured[32];
  jtag_overrun = captured[33];
  jtag_error = captured[34];
  jtag_in_reset = captured[35];
  jtag_zero = captured[45:36];
endfunction

// Capture with valid clear: the result of the last access, starting nothing
task automatic jtag_poll(input int rti = 1);
  /*verilator no_inline_task*/
  bit [63:0] captured;
  if (jtag_ir != IR_ACCESS) jtag_select(IR_ACCESS);
  jtag_shift_dr(jtag_access_word(1'b0, 1'b0, 12'h0, $urandom), ACCESS_BITS, captured, rti);
  jtag_decode(captured);
endtask

// One register access: Update-DR with valid set, rti cycles in Run-Test/Idle, then a poll.
// The result is left in jtag_rdata and the flags.
task automatic jtag_access(input bit write, input bit [11:0] addr, input bit [31:0] wdata,
                           input int rti = -1);
  /*verilator no_inline_task*/
  bit [63:0] captured;
  if (rti < 0) rti = jtag_rti_cycles;
  if (jtag_ir != IR_ACCESS) jtag_select(IR_ACCESS);
  jtag_shift_dr(jtag_access_word(1'b1, write, addr, wdata), ACCESS_BITS, captured, rti);
  jtag_poll();
endtask

task automatic jtag_write(bit [11:0] addr, bit [31:0] data, bit expect_err = 1'b0);
  /*verilator no_inline_task*/
  jtag_access(1'b1, addr, data);
  if (!jtag_ready || jtag_error !== expect_err || jtag_in_reset)
    tb_fail($sformatf("TAP write of 0x%08h to 0x%03h: ready %b, error %b (expected %b), reset %b",
                      data, addr, jtag_ready, jtag_error, expect_err, jtag_in_reset));
endtask

task automatic jtag_read(bit [11:0] addr, output bit [31:0] data, input bit expect_err = 1'b0);
  /*verilator no_inline_task*/
  jtag_access(1'b0, addr, 32'h0);
  if (!jtag_ready || jtag_error !== expect_err || jtag_in_reset)
    tb_fail($sformatf("TAP read of 0x%03h: ready %b, error %b (expected %b), reset %b", addr,
                      jtag_ready, jtag_error, expect_err, jtag_in_reset));
  data = jtag_rdata;
endtask

// Resets. Each edge of a reset comes at a random point of the clk_i cycle away from its edges.
task automatic assert_rst();
  /*verilator no_inline_task*/
  @(posedge clk);
  #($urandom_range(1_000, 14_000) * 1ps);
  rst_n = 1'b0;
endtask

task automatic release_rst();
  /*verilator no_inline_task*/
  @(posedge clk);
  #($urandom_range(1_000, 14_000) * 1ps);
  rst_n = 1'b1;
  rst_release_cycle = cycle_now();
endtask

// pready_o comes up at the second rising edge after the release
task automatic check_pready_rise();
  /*verilator no_inline_task*/
  @(posedge clk);
  #1ns;
  tb_check(pready === 1'b0, "pready_o high after the first edge after the rst_ni release");
  @(posedge clk);
  #1ns;
  tb_check(pready === 1'b1, "pready_o low after the second edge after the rst_ni release");
endtask

// Wait until the reset sequence or the last run has finished its handshakes
task automatic wait_idle(int limit = 20_000);
  /*verilator no_inline_task*/
  bit [31:0] status;
  longint deadline;
  deadline = cycle_now() + limit;
  forever begin
    reg_read(REG_STATUS, status);
    if (!status_busy(status) && !status_pending(status)) break;
    if (cycle_now() > deadline) begin
      tb_fail($sformatf("STATUS 0x%08h: still busy or pending after %0d cycles", status, limit));
      break;
    end
    wait_cycles(8);
  end
endtask

task automatic power_up();
  rst_n = 1'b0;
  trst_n = 1'b0;
  wait_cycles($urandom_range(3, 12));
  fork
    begin
      release_rst();
      check_pready_rise();
    end
    begin
      wait_cycles($urandom_range(1, 8));
      #($urandom_range(1_000, 14_000) * 1ps);
      trst_n = 1'b1;
    end
  join
  reg_expect(REG_ID, ID_VALUE, 32'hFFFF_FFFF, "ID");
  wait_idle();
endtask
