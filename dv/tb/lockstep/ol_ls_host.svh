// Host side of tb_lockstep: failure reporting, APB registers, commands and resets

// Field helpers of the registers
localparam bit [31:0] CMD_START = 32'h01;
localparam bit [31:0] CMD_STOP = 32'h02;
localparam bit [31:0] CMD_RESUME = 32'h04;
localparam bit [31:0] CMD_INJECT = 32'h08;
localparam bit [31:0] CMD_CLEAR = 32'h10;

localparam bit [31:0] IRQ_ROLLBACK = 32'h1;
localparam bit [31:0] IRQ_FATAL = 32'h2;
localparam bit [31:0] IRQ_BUS_ERROR = 32'h4;
localparam bit [31:0] IRQ_INJECT_DONE = 32'h8;

function automatic int status_mode(bit [31:0] status);
  /*verilator no_inline_task*/
  return int'(status[1:0]);
endfunction

function automatic int status_cause(bit [31:0] status);
  /*verilator no_inline_task*/
  return int'(status[7:4]);
endfunction

function automatic int status_refusal(bit [31:0] status);
  /*verilator no_inline_task*/
  return int'(status[11:8]);
endfunction

function automatic bit status_replay(bit [31:0] status);
  /*verilator no_inline_task*/
  return status[12];
endfunction

function automatic bit status_busy(bit [31:0] status);
  /*verilator no_inline_task*/
  return status[13];
endfunction

function automatic bit status_inject_done(bit [31:0] status);
  /*verilator no_inline_task*/
  return status[16];
endfunction

function automatic bit status_inject_passed(bit [31:0] status);
  /*verilator no_inline_task*/
  return status[17];
endfunction

function automatic bit [3:0] status_inject_mask(bit [31:0] status);
  /*verilator no_inline_task*/
  return status[23:20];
endfunction

function automatic string mode_name(int mode);
  /*verilator no_inline_task*/
  case (mode)
    0: return "STOPPED";
    1: return "RUN";
    2: return "RECOVER";
    3: return "FATAL";
    default: return "?";
  endcase
endfunction

function automatic string cause_name(int cause);
  /*verilator no_inline_task*/
  case (cause)
    0: return "NONE";
    1: return "RETRY";
    2: return "CKPT_PARITY";
    3: return "QUEUE_PARITY";
    4: return "REPLAY_PARITY";
    5: return "REPLAY_MISMATCH";
    6: return "CONFIG";
    7: return "STORE_UNPAIRED";
    8: return "DEVICE_RECORD";
    9: return "DRAIN_TIMEOUT";
    default: return "?";
  endcase
endfunction

// Cycle of the latest rising edge of clk_i, from the simulation time
function automatic longint cycle_now();
  /*verilator no_inline_task*/
  realtime since_first;
  since_first = $realtime - CLK_LOW;
  if (since_first < 0) return 0;
  return longint'($floor(since_first / CLK_PERIOD + 1.0e-6)) + 1;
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

// APB4 master. Requests change at the falling edge of clk_i and the response is sampled just
// after it, well before the rising edge that completes the access.
longint apb_done_cycle = 0;
int apb_wait_limit = 1;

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
    if (waits > 1000) begin
      tb_fail($sformatf("APB access to 0x%03h never ready", addr));
      break;
    end
    @(negedge clk);
  end
  rdata = prdata;
  err = pslverr;
  @(posedge clk);
  apb_done_cycle = cycle_now();
  if (waits > apb_wait_limit && rst_n === 1'b1)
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
  if (err && data !== 32'h0)
    tb_fail($sformatf("refused read of 0x%03h returned 0x%08h", addr, data));
endtask

task automatic reg_expect(bit [11:0] addr, bit [31:0] expected, bit [31:0] mask, string what);
  /*verilator no_inline_task*/
  bit [31:0] data;
  reg_read(addr, data);
  if ((data & mask) !== (expected & mask))
    tb_fail($sformatf("%s: read 0x%08h, expected 0x%08h under mask 0x%08h", what, data, expected,
                      mask));
endtask

task automatic read_status(output bit [31:0] status);
  /*verilator no_inline_task*/
  reg_read(LS_REG_STATUS, status);
endtask

// A write that must be refused with the given code, and the code in STATUS
task automatic expect_refusal(bit [11:0] addr, bit [31:0] data, int code, string what);
  /*verilator no_inline_task*/
  bit [31:0] status;
  reg_write(addr, data, 1'b1);
  read_status(status);
  if (status_refusal(status) != code)
    tb_fail($sformatf("%s: refusal code %0d (%s), expected %0d", what, status_refusal(status),
                      refusal_name(code), code));
endtask

task automatic expect_read_refusal(bit [11:0] addr, int code, string what);
  /*verilator no_inline_task*/
  bit [31:0] data;
  bit [31:0] status;
  reg_read(addr, data, 1'b1);
  read_status(status);
  if (status_refusal(status) != code)
    tb_fail($sformatf("%s: refusal code %0d, expected %0d (%s)", what, status_refusal(status),
                      code, refusal_name(code)));
endtask

function automatic string refusal_name(int code);
  /*verilator no_inline_task*/
  case (code)
    0: return "NONE";
    1: return "MODE";
    2: return "BUSY";
    3: return "COMMAND";
    4: return "CONFIG";
    5: return "INDEX";
    6: return "WINDOW";
    default: return "?";
  endcase
endfunction

// Commands
task automatic command(bit [31:0] cmd, bit expect_err = 1'b0);
  /*verilator no_inline_task*/
  reg_write(LS_REG_CMD, cmd, expect_err);
endtask

task automatic wait_mode(int mode, int limit = 20_000, string what = "");
  /*verilator no_inline_task*/
  bit [31:0] status;
  longint deadline;
  deadline = cycle_now() + limit;
  forever begin
    read_status(status);
    if (status_mode(status) == mode) break;
    if (cycle_now() > deadline) begin
      tb_fail($sformatf("%s: mode %s after %0d cycles, expected %s (STATUS 0x%08h)", what,
                        mode_name(status_mode(status)), limit, mode_name(mode), status));
      break;
    end
    wait_cycles(4);
  end
endtask

// Wait until both ports owe nothing, so that START and RESUME are taken
task automatic wait_not_busy(int limit = 20_000);
  /*verilator no_inline_task*/
  bit [31:0] status;
  longint deadline;
  deadline = cycle_now() + limit;
  forever begin
    read_status(status);
    if (!status_busy(status)) break;
    if (cycle_now() > deadline) begin
      tb_fail($sformatf("STATUS 0x%08h: a port still owes after %0d cycles", status, limit));
      break;
    end
    wait_cycles(4);
  end
endtask

task automatic expect_mode(int mode, string what);
  /*verilator no_inline_task*/
  bit [31:0] status;
  read_status(status);
  if (status_mode(status) != mode)
    tb_fail($sformatf("%s: mode %s, expected %s (STATUS 0x%08h)", what,
                      mode_name(status_mode(status)), mode_name(mode), status));
endtask

task automatic expect_fatal(int cause, string what, int limit = 20_000);
  /*verilator no_inline_task*/
  bit [31:0] status;
  wait_mode(3, limit, what);
  read_status(status);
  if (status_cause(status) != cause)
    tb_fail($sformatf("%s: fatal cause %0d (%s), expected %0d (%s)", what, status_cause(status),
                      cause_name(status_cause(status)), cause, cause_name(cause)));
  if (alarm_fatal !== 2'b10)
    tb_fail($sformatf("%s: alarm_fatal_o %b in FATAL", what, alarm_fatal));
endtask

// Configuration: the SoC model's device range as region 0, and a second region by test
bit [31:0] cfg_boot_addr = 32'h0000_0000;
bit [3:0] cfg_retry = 4'd3;
bit [15:0] cfg_progress = 16'd256;
bit [15:0] cfg_drain_timeout = 16'd1024;
bit [1:0] cfg_region_enable = 2'b01;
bit [31:0] cfg_region_base[2] = '{32'h8000_0000, 32'h0000_0000};
bit [31:0] cfg_region_mask[2] = '{32'h8000_0000, 32'h0000_0000};

task automatic configure();
  /*verilator no_inline_task*/
  reg_write(LS_REG_BOOT_ADDR, cfg_boot_addr);
  reg_write(LS_REG_RETRY, 32'(cfg_retry));
  reg_write(LS_REG_PROGRESS, 32'(cfg_progress));
  reg_write(LS_REG_DRAIN_TIMEOUT, 32'(cfg_drain_timeout));
  reg_write(LS_REG_REGION0_BASE, cfg_region_base[0]);
  reg_write(LS_REG_REGION0_MASK, cfg_region_mask[0]);
  reg_write(LS_REG_REGION1_BASE, cfg_region_base[1]);
  reg_write(LS_REG_REGION1_MASK, cfg_region_mask[1]);
  reg_write(LS_REG_REGION_ENABLE, 32'(cfg_region_enable));
  reg_expect(LS_REG_BOOT_ADDR, {cfg_boot_addr[31:2], 2'b00}, 32'hFFFF_FFFF, "BOOT_ADDR");
  reg_expect(LS_REG_RETRY, 32'(cfg_retry), 32'hFFFF_FFFF, "RETRY");
  reg_expect(LS_REG_REGION_ENABLE, 32'(cfg_region_enable), 32'hFFFF_FFFF, "REGION_ENABLE");
endtask

// Checkpoint window, in STOPPED or FATAL
task automatic read_checkpoint(output bit [31:0] words[MAX_STATE_WORDS], output bit [31:0] pc);
  /*verilator no_inline_task*/
  for (int i = 0; i < STATE_WORDS; i++) begin
    reg_write(LS_REG_CKPT_INDEX, i);
    reg_read(LS_REG_CKPT_DATA, words[i]);
  end
  reg_write(LS_REG_CKPT_INDEX, 32'(CKPT_PC_INDEX));
  reg_read(LS_REG_CKPT_DATA, pc);
endtask

// Resets. Each edge of rst_ni comes at a random point of the clk_i cycle away from its edges.
longint rst_release_cycle = 0;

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

// Power-up: reset, ID, configuration, the program in memory and in the model
task automatic power_up();
  /*verilator no_inline_task*/
  rst_n = 1'b0;
  wait_cycles($urandom_range(3, 12));
  release_rst();
  wait_cycles(2);
  reg_expect(LS_REG_ID, LS_ID, 32'hFFFF_FFFF, "ID");
  expect_mode(0, "after rst_ni");
  reg_expect(LS_REG_RETRY, 32'(RETRY_RESET), 32'hFFFF_FFFF, "RETRY reset value");
  reg_expect(LS_REG_PROGRESS, 32'(PROGRESS_RESET), 32'hFFFF_FFFF, "PROGRESS reset value");
  reg_expect(LS_REG_DRAIN_TIMEOUT, 32'(TIMEOUT_RESET), 32'hFFFF_FFFF, "DRAIN_TIMEOUT reset value");
endtask
