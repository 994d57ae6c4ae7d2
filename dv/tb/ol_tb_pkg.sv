// Drivers, scoreboard and reference-model imports of the top-level testbench

package ol_tb_pkg;
  timeunit 1ns;
  timeprecision 1ps;

  // Reference model
  import "DPI-C" function void olm_reset(input int num_mems);
  import "DPI-C" function void olm_set_geom(input int mem, input int addr_bits, input int width,
                                            input int col_bits);
  import "DPI-C" function int olm_load_faults(input string path);
  import "DPI-C" function void olm_clear_faults();
  import "DPI-C" function void olm_poke(input int mem, input int addr, input longint data);
  import "DPI-C" function longint olm_peek(input int mem, input int addr);
  import "DPI-C" function void olm_set_repair(input int mem, input int row0_en, input int row0,
                                              input int row1_en, input int row1, input int io_en,
                                              input int io);
  import "DPI-C" function void olm_set_ucode(input int bank, input int elem, input int word);
  import "DPI-C" function int olm_run(input int mem_mask, input int alg, input int background,
                                      input int either_down, input int addr_mode, input int misr,
                                      input int log_en);
  import "DPI-C" function int olm_verdict(input int mem);
  import "DPI-C" function int olm_ff_valid(input int mem);
  import "DPI-C" function int olm_ff_addr(input int mem);
  import "DPI-C" function int olm_ff_element(input int mem);
  import "DPI-C" function int olm_ff_step(input int mem);
  import "DPI-C" function longint olm_ff_expected(input int mem);
  import "DPI-C" function longint olm_ff_actual(input int mem);
  import "DPI-C" function int olm_log_count();
  import "DPI-C" function int olm_log_mem(input int index);
  import "DPI-C" function int olm_log_addr(input int index);
  import "DPI-C" function int olm_log_element(input int index);
  import "DPI-C" function int olm_log_step(input int index);
  import "DPI-C" function longint olm_log_mask(input int index);
  import "DPI-C" function int olm_ff_retention(input int mem);
  import "DPI-C" function int olm_log_retention(input int index);
  import "DPI-C" function void olm_failmap_keep(input int mem, input int restart);
  import "DPI-C" function int olm_repair_covers(input int mem, input int row0_en, input int row0,
                                                input int row1_en, input int row1,
                                                input int io_en, input int io);
  import "DPI-C" function longint olm_misr(input int mem);
  import "DPI-C" function int olm_fuse_word(input int index, input int valid_record,
                                            input int row0_en, input int row0, input int row1_en,
                                            input int row1, input int io_en, input int io);
  import "DPI-C" function int unsigned olm_reg(input string name);
  import "DPI-C" function int olm_program_word(input int alg, input int elem);
  import "DPI-C" function int olm_set_retention_delay(input int cycles);
  import "DPI-C" function int olm_bira_exhaustive(input int mem);
  import "DPI-C" function int olm_bira_row(input int k);
  import "DPI-C" function int olm_bira_io();
  import "DPI-C" function void olm_write(input int mem, input int addr, input longint data,
                                         input longint bmask);
  import "DPI-C" function longint olm_read(input int mem, input int addr);

  // Clock
  localparam realtime CLK_PERIOD = 15.625ns;
  localparam realtime CLK_HIGH = 7.812ns;
  localparam realtime CLK_LOW = 7.813ns;
  localparam realtime TCK_PERIOD_MIN = 62.5ns;

  // Field values of the register header
  localparam int unsigned ID_VALUE = 32'h4F4C0100;

  localparam int unsigned CMD_RUN_PROD = 1;
  localparam int unsigned CMD_RUN_INFIELD = 2;
  localparam int unsigned CMD_GROUP_SHIFT = 4;
  localparam int unsigned CMD_BIRA = 1 << 8;
  localparam int unsigned CMD_LOG = 1 << 9;
  localparam int unsigned CMD_RETENTION = 1 << 10;
  localparam int unsigned CMD_MISR = 1 << 11;
  localparam int unsigned CMD_MISR_CHECK = 1 << 12;
  localparam int unsigned CMD_ABORT = 1 << 16;
  localparam int unsigned CMD_COMMIT = 1 << 24;

  localparam int unsigned STATUS_RUN_ACTIVE = 1 << 0;
  localparam int unsigned STATUS_RUN_TYPE_SHIFT = 1;
  localparam int unsigned STATUS_BOOT_PENDING = 1 << 3;
  localparam int unsigned STATUS_PROD_PENDING = 1 << 4;
  localparam int unsigned STATUS_INFIELD_PENDING = 1 << 5;
  localparam int unsigned STATUS_POWER_PENDING = 1 << 8;
  localparam int unsigned STATUS_ALG_PENDING = 1 << 9;
  localparam int unsigned STATUS_RUNCFG_PENDING = 1 << 10;
  localparam int unsigned STATUS_WINDOW_PENDING = 1 << 11;
  localparam int unsigned STATUS_SWREP_SHIFT = 12;
  localparam int unsigned STATUS_FIFO_EMPTY = 1 << 16;
  localparam int unsigned STATUS_FIFO_COUNT_SHIFT = 17;
  localparam int unsigned STATUS_FIRST_VALID = 1 << 24;
  localparam int unsigned STATUS_FIRST_MEM_SHIFT = 28;

  localparam int unsigned SWREP_IDLE = 0;
  localparam int unsigned SWREP_BUSY = 1;
  localparam int unsigned SWREP_DONE = 2;
  localparam int unsigned SWREP_REFUSED = 3;

  localparam int unsigned IRQ_DONE = 1 << 0;
  localparam int unsigned IRQ_FAIL = 1 << 1;
  localparam int unsigned IRQ_REPAIR = 1 << 2;

  localparam int unsigned BUDGET_RESET = 8'hFF;

  localparam int unsigned ALG_ROM = 0;
  localparam int unsigned ALG_RAM0 = 1;
  localparam int unsigned ALG_RAM1 = 2;
  localparam int unsigned ALG_RETENTION = 3;
  localparam int unsigned ALG_BG_SHIFT = 2;
  localparam int unsigned ALG_EITHER_DOWN = 1 << 4;

  localparam int unsigned MODE_ROW_FAST = 1 << 0;

  localparam int unsigned VERDICT_NONE = 0;
  localparam int unsigned VERDICT_PASS = 1;
  localparam int unsigned VERDICT_FAIL = 2;
  localparam int unsigned VERDICT_SKIPPED = 3;
  localparam int unsigned VERDICT_CANCELLED = 4;
  localparam int unsigned VERDICT_ABORTED = 5;

  localparam int unsigned FIFO_ELEMENT_SHIFT = 13;
  localparam int unsigned FIFO_STEP_SHIFT = 17;
  localparam int unsigned FIFO_RETENTION = 1 << 19;
  localparam int unsigned FIFO_MEM_SHIFT = 20;
  localparam int unsigned FIFO_VALID = 1 << 31;

  localparam int unsigned SWREP_TARGET_SHIFT = 4;
  localparam int unsigned SWREP_ROW0 = 0;
  localparam int unsigned SWREP_ROW1 = 1;
  localparam int unsigned SWREP_IO = 2;
  localparam int unsigned SWREP_ROW_ANY = 3;
  localparam int unsigned SWREP_ENABLE = 1 << 6;
  localparam int unsigned SWREP_VALUE_SHIFT = 8;

  localparam int unsigned MEMCFG_GROUP_SHIFT = 8;

  localparam int unsigned MEMST_STATE_SHIFT = 4;
  localparam int unsigned MEMST_FUSE_ERR = 1 << 9;
  localparam int unsigned MEMST_MISR_MATCH = 1 << 10;
  localparam int unsigned MEMST_BIRA_DONE = 1 << 11;
  localparam int unsigned MEMST_BIRA_REPAIRABLE = 1 << 12;
  localparam int unsigned MEMST_BIRA_OVERFLOW = 1 << 13;

  localparam int unsigned STATE_SERVICE = 0;
  localparam int unsigned STATE_CLAIMED = 1;
  localparam int unsigned STATE_OFFLINE = 2;
  localparam int unsigned STATE_WINDOW = 3;
  localparam int unsigned STATE_REPAIRING = 4;
  localparam int unsigned STATE_DIRTY = 5;

  localparam int unsigned FF_ELEMENT_SHIFT = 16;
  localparam int unsigned FF_STEP_SHIFT = 20;
  localparam int unsigned FF_RETENTION = 1 << 22;
  localparam int unsigned FF_VALID = 1 << 31;

  localparam int unsigned UC_ORDER_UP = 0;
  localparam int unsigned UC_ORDER_DOWN = 1;
  localparam int unsigned UC_ORDER_EITHER = 2;
  localparam int unsigned UC_COUNT_SHIFT = 2;
  localparam int unsigned UC_LAST = 1 << 4;

  localparam int unsigned FUSE_ROW0_EN = 1 << 12;
  localparam int unsigned FUSE_ROW1_SHIFT = 13;
  localparam int unsigned FUSE_ROW1_EN = 1 << 25;
  localparam int unsigned FUSE_IO_SHIFT = 26;
  localparam int unsigned FUSE_W1_IO_EN = 1 << 0;
  localparam int unsigned FUSE_W1_PARITY_SHIFT = 24;

  // JTAG
  localparam bit [3:0] IR_IDCODE = 4'h1;
  localparam bit [3:0] IR_ACCESS = 4'h8;
  localparam bit [3:0] IR_BYPASS = 4'hF;
  localparam bit [3:0] IR_CAPTURE = 4'b0101;
  localparam int unsigned ACCESS_BITS = 46;

  // March C- as the microcode table of the specification gives it
  localparam int unsigned MARCH_CM_WORDS[6] = '{'h0002, 'h0124, 'h0064, 'h0125, 'h0065, 'h0032};

  // Cycle of the latest rising edge of clk_i, from the simulation time
  function automatic longint cycle_now();
    /*verilator no_inline_task*/
    realtime since_first;
    since_first = $realtime - CLK_LOW;
    if (since_first < 0) return 0;
    return longint'($floor(since_first / CLK_PERIOD + 1.0e-6));
  endfunction

  // Failure reporting
  int unsigned fail_count;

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

  // A wide condition passes when any bit is set, so a masked register value checks as written
  function automatic void tb_check(longint unsigned condition, string reason);
    /*verilator no_inline_task*/
    if (condition == 0) tb_fail(reason);
  endfunction

  function automatic longint unsigned width_mask(int width);
    /*verilator no_inline_task*/
    return (width >= 64) ? 64'hFFFF_FFFF_FFFF_FFFF : ((64'd1 << width) - 1);
  endfunction

  function automatic bit chance(real probability);
    /*verilator no_inline_task*/
    return real'($urandom_range(999_999)) < probability * 1.0e6;
  endfunction

  function automatic longint unsigned random_word(int width);
    /*verilator no_inline_task*/
    return {$urandom, $urandom} & width_mask(width);
  endfunction

  // APB4 master. Every transfer starts on a fresh clock edge. Starting one in the time step in
  // which the last one ended is simulator-dependent once the caller has waited on anything in
  // between, so back-to-back transfers come only from burst_write.
  class ol_apb_driver;
    virtual ol_apb_if vif;
    int max_wait;
    int last_wait;
    longint last_cycle;
    bit stop_burst;
    bit [31:0] burst_values[$];

    function new(virtual ol_apb_if vif);
      this.vif = vif;
      max_wait = 0;
    endfunction

    task idle();
      vif.cb.psel <= 1'b0;
      vif.cb.penable <= 1'b0;
    endtask

    // Setup and access phase of one transfer, from the edge the caller sits on
    task transfer(input bit write, input bit [11:0] addr, input bit [31:0] wdata,
                  input bit [3:0] strb, output bit [31:0] rdata, output bit err);
      int waits;
      vif.cb.psel <= 1'b1;
      vif.cb.penable <= 1'b0;
      vif.cb.pwrite <= write;
      vif.cb.paddr <= addr;
      vif.cb.pwdata <= write ? wdata : $urandom;
      vif.cb.pstrb <= write ? strb : 4'h0;
      vif.cb.pprot <= 3'($urandom);
      @(vif.cb);
      vif.cb.penable <= 1'b1;
      waits = 0;
      forever begin
        @(vif.cb);
        if (vif.cb.pready) break;
        waits++;
        if (waits > 10_000) begin
          tb_fail($sformatf("APB access to 0x%03h never ready", addr));
          break;
        end
      end
      rdata = vif.cb.prdata;
      err = vif.cb.pslverr;
      last_wait = waits;
      last_cycle = cycle_now();
      if (waits > max_wait)
        tb_fail($sformatf("APB access to 0x%03h took %0d wait states, at most %0d allowed",
                          addr, waits, max_wait));
    endtask

    task access(input bit write, input bit [11:0] addr, input bit [31:0] wdata,
                input bit [3:0] strb, output bit [31:0] rdata, output bit err);
      @(vif.cb);
      transfer(write, addr, wdata, strb, rdata, err);
      vif.cb.psel <= 1'b0;
      vif.cb.penable <= 1'b0;
    endtask

    // Back-to-back writes of random data until stop_burst is set
    task burst_write(input bit [11:0] addr);
      bit [31:0] rdata;
      bit err;
      burst_values.delete();
      stop_burst = 1'b0;
      @(vif.cb);
      while (!stop_burst) begin
        bit [31:0] value;
        value = $urandom;
        burst_values.push_back(value);
        transfer(1'b1, addr, value, 4'hF, rdata, err);
        if (err) tb_fail($sformatf("APB burst write to 0x%03h refused", addr));
      end
      vif.cb.psel <= 1'b0;
      vif.cb.penable <= 1'b0;
    endtask
  endclass

  // Result of one register access through the TAP
  typedef struct {
    bit [31:0] rdata;
    bit ready;
    bit overrun;
    bit error;
    bit in_reset;
    bit [9:0] zero;
  } jtag_result_t;

  // IEEE 1149.1 host. TMS and TDI change on the falling edge of TCK, TDO is sampled on the rising
  // edge. An Update-DR followed by N cycles in Run-Test/Idle means N rising edges of TCK with the
  // TAP in Run-Test/Idle, the edge that leaves it included.
  class ol_jtag_driver;
    virtual ol_jtag_if vif;
    bit [3:0] ir;
    int rti_cycles;
    event update_dr;
    int bad_tdo_en;
    bit [63:0] updated;

    function new(virtual ol_jtag_if vif);
      this.vif = vif;
      ir = IR_IDCODE;
      rti_cycles = 4;
    endfunction

    task step(input bit tms, input bit tdi, output bit tdo);
      @(negedge vif.tck);
      vif.tms = tms;
      vif.tdi = tdi;
      @(posedge vif.tck);
      tdo = vif.tdo;
    endtask

    task step_shift(input bit tms, input bit tdi, output bit tdo);
      step(tms, tdi, tdo);
      if (vif.tdo_en !== 1'b1) bad_tdo_en++;
    endtask

    // From any state to Run-Test/Idle through Test-Logic-Reset
    task reset_tap();
      bit tdo;
      repeat (5) step(1'b1, 1'b0, tdo);
      step(1'b0, 1'b0, tdo);
      ir = IR_IDCODE;
    endtask

    // After trst_ni the TAP sits in Test-Logic-Reset
    task leave_reset();
      bit tdo;
      step(1'b0, 1'b0, tdo);
      ir = IR_IDCODE;
    endtask

    task shift_ir(input bit [3:0] code, output bit [3:0] captured);
      bit tdo;
      step(1'b1, 1'b0, tdo);
      step(1'b1, 1'b0, tdo);
      step(1'b0, 1'b0, tdo);
      step(1'b0, 1'b0, tdo);
      for (int i = 0; i < 4; i++) begin
        step_shift(i == 3, code[i], tdo);
        captured[i] = tdo;
      end
      step(1'b1, 1'b0, tdo);
      step(1'b0, 1'b0, tdo);
      ir = code;
    endtask

    task select(input bit [3:0] code);
      bit [3:0] captured;
      shift_ir(code, captured);
      if (captured !== IR_CAPTURE)
        tb_fail($sformatf("Capture-IR gave %b, expected %b", captured, IR_CAPTURE));
    endtask

    // DR scan from Run-Test/Idle back to Run-Test/Idle with rti cycles there
    task shift_dr(input bit [63:0] data, input int length, output bit [63:0] captured,
                  input int rti);
      bit tdo;
      captured = '0;
      step(1'b1, 1'b0, tdo);
      step(1'b0, 1'b0, tdo);
      step(1'b0, 1'b0, tdo);
      for (int i = 0; i < length; i++) begin
        step_shift(i == length - 1, data[i], tdo);
        captured[i] = tdo;
      end
      step(1'b1, 1'b0, tdo);
      @(negedge vif.tck);
      updated = data;
      ->update_dr;
      vif.tms = 1'b0;
      @(posedge vif.tck);
      for (int i = 1; i < rti; i++) step(1'b0, 1'b0, tdo);
    endtask

    static function bit [63:0] access_word(bit valid, bit write, bit [11:0] addr,
                                           bit [31:0] wdata);
      return {18'd0, valid, write, addr, wdata};
    endfunction

    static function jtag_result_t decode(bit [63:0] captured);
      jtag_result_t result;
      result.rdata = captured[31:0];
      result.ready = captured[32];
      result.overrun = captured[33];
      result.error = captured[34];
      result.in_reset = captured[35];
      result.zero = captured[45:36];
      return result;
    endfunction

    // Capture with valid clear: reads the result of the last access and starts nothing
    task poll(output jtag_result_t result, input int rti = 1);
      bit [63:0] captured;
      if (ir != IR_ACCESS) select(IR_ACCESS);
      shift_dr(access_word(1'b0, 1'b0, 12'h0, $urandom), ACCESS_BITS, captured, rti);
      result = decode(captured);
    endtask

    // One register access: Update-DR with valid set, rti cycles in Run-Test/Idle, then a
    // capture with valid clear
    task access(input bit write, input bit [11:0] addr, input bit [31:0] wdata,
                output jtag_result_t result, input int rti = -1);
      bit [63:0] captured;
      if (rti < 0) rti = rti_cycles;
      if (ir != IR_ACCESS) select(IR_ACCESS);
      shift_dr(access_word(1'b1, write, addr, wdata), ACCESS_BITS, captured, rti);
      poll(result);
    endtask
  endclass

  // Register reads of one instance of a JTAG chain, which the chain's instances use for their
  // own checks
  virtual class ol_chain_port;
    pure virtual task read(int node, int unsigned addr, output bit [31:0] data);
    pure virtual task poll(int node, output jtag_result_t result);
  endclass

  typedef struct {
    bit we;
    int addr;
    longint unsigned wdata;
    longint unsigned mask;
  } func_request_t;

  // Functional request generator for one memory, with room for directed requests
  class ol_func_traffic;
    virtual ol_func_if vif;
    int mem;
    int words;
    int width;
    real load;
    real write_share;
    int hot_words[16];
    bit check_wait;
    int wait_limit;
    int max_wait;
    bit pending;
    bit pending_directed;
    int waited;
    longint transfers;
    func_request_t directed[$];
    int directed_done;
    bit capture_next;
    bit last_err;
    bit last_rvalid;
    longint unsigned last_rdata;
    int last_wait;
    longint last_transfer_cycle;

    function new(virtual ol_func_if vif, int mem, int words, int width);
      this.vif = vif;
      this.mem = mem;
      this.words = words;
      this.width = width;
      load = 0.0;
      write_share = 0.5;
      wait_limit = 4;
      check_wait = 1'b0;
      foreach (hot_words[i]) hot_words[i] = $urandom_range(words - 1);
    endfunction

    function void set_load(real load, real write_share = 0.5);
      this.load = load;
      this.write_share = write_share;
    endfunction

    // Words that faulty cells or their couplings reach, which functional data must not use
    bit avoid[int];

    function int pick_addr();
      int addr;
      for (int tries = 0; tries < 64; tries++) begin
        if (chance(0.5)) addr = hot_words[$urandom_range(15)];
        else addr = $urandom_range(words - 1);
        if (!avoid.exists(addr)) break;
      end
      if (avoid.exists(addr)) begin
        addr = $urandom_range(words - 1);
        while (avoid.exists(addr)) addr = (addr + 1) % words;
      end
      return addr;
    endfunction

    function longint unsigned pick_mask();
      case ($urandom_range(3))
        0: return width_mask(width);
        1: return random_word(width);
        2: return random_word(width) & random_word(width);
        default: return 64'd1 << $urandom_range(width - 1);
      endcase
    endfunction

    task drive(bit we, int addr, longint unsigned wdata, longint unsigned mask);
      vif.cb.req <= 1'b1;
      vif.cb.we <= we;
      vif.cb.addr <= 13'(addr);
      vif.cb.wdata <= wdata;
      vif.cb.bmask <= mask;
      pending = 1'b1;
      waited = 0;
    endtask

    task start();
      fork
        run();
      join_none
    endtask

    // A held request keeps its payload until the collar takes it
    task run();
      vif.cb.req <= 1'b0;
      pending = 1'b0;
      forever begin
        @(vif.cb);
        if (capture_next) begin
          last_err = vif.cb.err;
          last_rvalid = vif.cb.rvalid;
          last_rdata = vif.cb.rdata;
          capture_next = 1'b0;
          directed_done++;
        end
        if (pending) begin
          if (vif.cb.ready) begin
            pending = 1'b0;
            transfers++;
            if (pending_directed) begin
              capture_next = 1'b1;
              last_wait = waited;
              last_transfer_cycle = cycle_now();
              pending_directed = 1'b0;
            end
          end else begin
            waited++;
            if (check_wait && waited > max_wait) max_wait = waited;
            if (check_wait && waited > wait_limit)
              tb_fail($sformatf("memory %0d: functional request waited %0d cycles", mem, waited));
          end
        end
        if (!pending) begin
          if (directed.size() > 0) begin
            func_request_t request;
            request = directed.pop_front();
            drive(request.we, request.addr, request.wdata, request.mask);
            pending_directed = 1'b1;
          end else if (load > 0.0 && chance(load)) begin
            bit we;
            we = chance(write_share);
            drive(we, pick_addr(), random_word(64), we ? pick_mask() : random_word(64));
          end else begin
            vif.cb.req <= 1'b0;
            vif.cb.we <= 1'b0;
          end
        end
      end
    endtask

    // One directed request; returns once its response cycle has passed
    task access(input bit we, input int addr, input longint unsigned wdata,
                input longint unsigned mask, output bit err, output longint unsigned rdata);
      func_request_t request;
      int done_before;
      request.we = we;
      request.addr = addr;
      request.wdata = wdata;
      request.mask = mask;
      done_before = directed_done;
      directed.push_back(request);
      wait (directed_done != done_before);
      err = last_err;
      rdata = last_rdata;
    endtask
  endclass

  // Copy of every functional write to one memory, and the check of every accepted read. Bits
  // that the test side wrote stay marked until RELEASE, and an accepted read of one fails.
  class ol_func_scoreboard;
    int mem;
    int words;
    int width;
    int req_stages;
    longint unsigned wmask;
    longint unsigned value[];
    longint unsigned known[];
    longint unsigned tested[];
    bit in_service;
    longint service_from;
    bit expect_refused_reads;
    longint reads_checked;
    longint writes;
    longint refused_reads;
    longint refused_writes;
    longint accepted_reads;
    longint test_writes;

    function new(int mem, int words, int width, int req_stages);
      this.mem = mem;
      this.words = words;
      this.width = width;
      this.req_stages = req_stages;
      wmask = width_mask(width);
      value = new[words];
      known = new[words];
      tested = new[words];
      in_service = 1'b1;
    endfunction

    function void preload(int addr, longint unsigned data);
      value[addr] = data & wmask;
      known[addr] = wmask;
      tested[addr] = '0;
    endfunction

    function void write(int addr, longint unsigned data, longint unsigned mask);
      mask &= wmask;
      value[addr] = (value[addr] & ~mask) | (data & mask);
      known[addr] |= mask;
      tested[addr] &= ~mask;
      writes++;
    endfunction

    function void test_write(int addr, longint unsigned mask);
      mask &= wmask;
      known[addr] &= ~mask;
      tested[addr] |= mask;
      test_writes++;
    endfunction

    // The memory may be claimed from here on, until RELEASE or a collar reset
    function void leave_service();
      in_service = 1'b0;
    endfunction

    // RELEASE hands the test's words back as they are. The collar serves again from the
    // R + 3-th cycle after the APB access cycle of the write, so a refusal from then on fails.
    function void release_words(longint access_cycle);
      foreach (tested[i]) tested[i] = '0;
      expect_refused_reads = 1'b0;
      in_service = 1'b1;
      service_from = access_cycle + req_stages + 3;
    endfunction

    // Void after a collar reset
    function void forget_all();
      foreach (known[i]) begin
        known[i] = '0;
        tested[i] = '0;
      end
    endfunction

    function void collar_reset();
      forget_all();
      expect_refused_reads = 1'b0;
      in_service = 1'b1;
    endfunction

    // A spare never written holds no defined data
    function void forget_row(int row, int col_bits);
      for (int col = 0; col < (1 << col_bits); col++) begin
        int addr;
        addr = (row << col_bits) | col;
        if (addr < words) known[addr] = '0;
      end
    endfunction

    function void forget_bit(int bit_index);
      foreach (known[i]) known[i][bit_index] = 1'b0;
    endfunction

    function void check_read(int addr, longint unsigned data);
      longint unsigned diff;
      accepted_reads++;
      if (expect_refused_reads) begin
        tb_fail($sformatf("memory %0d: read of 0x%0h accepted while reads must be refused",
                          mem, addr));
        return;
      end
      if (data & ~wmask)
        tb_fail($sformatf("memory %0d: read data 0x%0h has bits above the width", mem, data));
      if (tested[addr] != 0) begin
        tb_fail($sformatf("memory %0d: read of 0x%0h returned test data (bits 0x%0h)", mem,
                          addr, tested[addr]));
        return;
      end
      diff = (data ^ value[addr]) & known[addr];
      if (diff != 0)
        tb_fail($sformatf("memory %0d: read of 0x%0h gave 0x%0h, expected 0x%0h (bits 0x%0h)",
                          mem, addr, data & wmask, value[addr], known[addr]));
      reads_checked++;
    endfunction
  endclass

  // Functional transfers and macro pins of one memory, in every test and every collar mode. The
  // monitor sees only pins, so it infers the in-field window from the test side's accesses: a
  // word of a memory in service counts as redirected from a test-side read of it (the save read
  // comes first) until a functional transfer to it is next seen at the macro. An accepted
  // transfer that the macro does not see must hit such a word, and a test-side write in service
  // must too. The restore writes functional data back, so test writes in service do not mark
  // the scoreboard. A test that compares read data with the reference model itself clears
  // check_data, and every other rule stays on.
  class ol_func_monitor;
    virtual ol_func_if vif;
    ol_func_scoreboard scoreboard;
    int mem;
    int words;
    int col_bits;
    int wait_limit;
    longint unsigned wmask;
    bit check_data;
    bit redirected[];
    longint last_test_access;
    longint first_refused;
    longint last_refused;
    longint last_accepted;
    bit record_test_cycles;
    longint test_cycles[$];
    bit record_accepted;
    longint accepted_cycles[$];
    longint test_accesses;
    longint shadow_transfers;
    longint collar_resets;
    int max_wait;

    function new(virtual ol_func_if vif, ol_func_scoreboard scoreboard, int col_bits);
      this.vif = vif;
      this.scoreboard = scoreboard;
      mem = scoreboard.mem;
      words = scoreboard.words;
      wmask = scoreboard.wmask;
      this.col_bits = col_bits;
      wait_limit = 4;
      check_data = 1'b1;
      redirected = new[words];
      last_test_access = -1;
      first_refused = -1;
      last_refused = -1;
      last_accepted = -1;
    endfunction

    function void fail(string what);
      tb_fail($sformatf("memory %0d: %s", mem, what));
    endfunction

    task start();
      fork
        run();
      join_none
    endtask

    task run();
      bit prev_transfer;
      bit prev_we;
      int prev_addr;
      longint unsigned prev_wdata;
      longint unsigned prev_bmask;
      bit prev_men;
      bit prev_wen;
      bit prev_ren;
      int prev_mem_addr;
      longint unsigned prev_din;
      longint unsigned prev_bm;
      bit in_reset;
      int waited;
      longint cycle;
      prev_transfer = 1'b0;
      prev_men = 1'b0;
      in_reset = 1'b1;
      waited = 0;
      forever begin
        bit explained;
        @(vif.mon);
        cycle = cycle_now();

        // Collar reset: functional data is void and a live window is dropped. The internal reset
        // follows the input by up to four edges and the collar holds func_ready_o low until its
        // repair is reloaded, so test operations still in the collar may reach the macro until
        // then and nothing is checked.
        if (!vif.rst_n && !in_reset) begin
          scoreboard.collar_reset();
          foreach (redirected[i]) redirected[i] = 1'b0;
          collar_resets++;
          in_reset = 1'b1;
        end
        if (in_reset) begin
          in_reset = !(vif.rst_n && vif.mon.ready);
          waited = 0;
          prev_transfer = 1'b0;
          prev_men = 1'b0;
          if (in_reset) continue;
        end

        // last cycle's transfer, now that its response is known
        explained = 1'b0;
        if (prev_transfer) begin
          if (vif.mon.err) begin
            if (first_refused < 0) first_refused = cycle - 1;
            last_refused = cycle - 1;
            if (prev_we) scoreboard.refused_writes++;
            else scoreboard.refused_reads++;
            if (scoreboard.in_service && cycle > scoreboard.service_from)
              fail($sformatf("%s of 0x%0h refused while the memory is in service",
                             prev_we ? "write" : "read", prev_addr));
          end else begin
            bit at_macro;
            last_accepted = cycle - 1;
            if (record_accepted) accepted_cycles.push_back(cycle - 1);
            at_macro = prev_men && prev_mem_addr == prev_addr &&
                       (prev_we ? prev_wen && !prev_ren : prev_ren && !prev_wen);
            if (at_macro && prev_we &&
                (((prev_din ^ prev_wdata) & prev_bmask & wmask) != 0 ||
                 ((prev_bm ^ prev_bmask) & wmask) != 0))
              fail($sformatf("accepted write to 0x%0h reached the macro with other data or mask",
                             prev_addr));
            if (at_macro) begin
              explained = 1'b1;
              if (prev_addr < words) redirected[prev_addr] = 1'b0;
            end else if (prev_men) begin
              fail($sformatf("test operation at 0x%0h in the cycle of an accepted %s of 0x%0h",
                             prev_mem_addr, prev_we ? "write" : "read", prev_addr));
            end else if (!scoreboard.in_service || prev_addr >= words ||
                         !redirected[prev_addr]) begin
              fail($sformatf("accepted %s of 0x%0h did not reach the macro outside a window",
                             prev_we ? "write" : "read", prev_addr));
            end else begin
              shadow_transfers++;
            end
            if (prev_we) scoreboard.write(prev_addr, prev_wdata, prev_bmask);
            else if (check_data) scoreboard.check_read(prev_addr, vif.mon.rdata);
          end
        end

        // a macro access that no accepted transfer explains belongs to the test side
        if (prev_men && !explained) begin
          last_test_access = cycle - 1;
          test_accesses++;
          if (record_test_cycles) test_cycles.push_back(cycle - 1);
          if (prev_mem_addr >= words) begin
            fail($sformatf("test operation at 0x%0h, beyond the memory", prev_mem_addr));
          end else if (scoreboard.in_service) begin
            if (prev_ren) redirected[prev_mem_addr] = 1'b1;
            else if (!redirected[prev_mem_addr])
              fail($sformatf("test write to 0x%0h, a word in service outside a window",
                             prev_mem_addr));
          end else if (prev_wen) begin
            scoreboard.test_write(prev_mem_addr, prev_bm);
          end
        end

        // wait bound of a memory in service
        if (vif.mon.req && !vif.mon.ready) waited++;
        else waited = 0;
        if (waited > max_wait && scoreboard.in_service) max_wait = waited;
        if (waited == wait_limit + 1 && scoreboard.in_service)
          fail($sformatf("functional request waited more than %0d cycles", wait_limit));

        prev_transfer = vif.mon.req && vif.mon.ready;
        prev_we = vif.mon.we;
        prev_addr = int'(vif.mon.addr) & (words - 1);
        prev_wdata = vif.mon.wdata;
        prev_bmask = vif.mon.bmask;
        prev_men = vif.mon.men;
        prev_wen = vif.mon.wen;
        prev_ren = vif.mon.ren;
        prev_mem_addr = int'(vif.mon.mem_addr);
        prev_din = vif.mon.din;
        prev_bm = vif.mon.bm;
      end
    endtask
  endclass

endpackage
