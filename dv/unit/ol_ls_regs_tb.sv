// Unit testbench of the lockstep register file

module ol_ls_regs_tb
  import ol_ls_pkg::*;
#(
    parameter int unsigned STATE_WORDS = 64
);

  localparam realtime CLK_HALF = 7.812ns;
  localparam realtime DRIVE_DELAY = 1ns;
  localparam int unsigned RANDOM_ACCESSES = 6000;
  localparam int unsigned ERROR_COUNT_MAX = 16'hFFFF;

  // Stimulus
  logic                        clk;
  logic                        rst_n;
  logic                        psel;
  logic                        penable;
  logic                        pwrite;
  logic        [LS_ADDR_W-1:0] paddr;
  logic        [LS_DATA_W-1:0] pwdata;
  logic        [LS_STRB_W-1:0] pstrb;
  mode_e                       mode;
  cause_e                      cause;
  logic                        busy;
  logic                        replay_valid;
  count_t                      count;
  logic                        bus_error;
  logic        [   ADDR_W-1:0] bus_error_addr;
  logic                        inject_done;
  group_mask_t                 inject_mask;
  logic                        first_valid;
  group_mask_t                 first_mask;
  logic        [COUNTER_W-1:0] first_cycle;
  logic        [   ADDR_W-1:0] first_pc;
  logic        [   DATA_W-1:0] ckpt_data;

  // Responses
  logic                        pready;
  logic        [LS_DATA_W-1:0] prdata;
  logic                        pslverr;
  cfg_t                        cfg;
  cmd_t                        cmd;
  inject_t                     inject;
  logic        [    INDEX_W:0] ckpt_index;
  logic                        irq;

  ol_ls_regs #(
      .STATE_WORDS(STATE_WORDS)
  ) u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .psel_i          (psel),
      .penable_i       (penable),
      .pwrite_i        (pwrite),
      .paddr_i         (paddr),
      .pwdata_i        (pwdata),
      .pstrb_i         (pstrb),
      .pprot_i         (3'b000),
      .pready_o        (pready),
      .prdata_o        (prdata),
      .pslverr_o       (pslverr),
      .cfg_o           (cfg),
      .cmd_o           (cmd),
      .inject_o        (inject),
      .mode_i          (mode),
      .cause_i         (cause),
      .busy_i          (busy),
      .replay_valid_i  (replay_valid),
      .count_i         (count),
      .bus_error_i     (bus_error),
      .bus_error_addr_i(bus_error_addr),
      .inject_done_i   (inject_done),
      .inject_mask_i   (inject_mask),
      .first_valid_i   (first_valid),
      .first_mask_i    (first_mask),
      .first_cycle_i   (first_cycle),
      .first_pc_i      (first_pc),
      .ckpt_index_o    (ckpt_index),
      .ckpt_data_i     (ckpt_data),
      .irq_o           (irq)
  );

  initial begin
    clk = 1'b0;
    forever #(CLK_HALF) clk = ~clk;
  end

  // Result
  string       test_name;
  int unsigned seed;
  longint      cycle;

  function automatic void fail(input string reason);
    $error("TEST FAILED: %s (cycle %0d, %t)", reason, cycle, $realtime);
    $finish;
  endfunction

  // Random numbers from the seed alone
  logic [63:0] rng_state;

  function automatic logic [63:0] rand64();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state;
  endfunction

  function automatic bit chance(input int unsigned percent);
    return (rand64() % 64'd100) < 64'(percent);
  endfunction

  // The checkpoint window answers with a value of its index
  function automatic logic [DATA_W-1:0] window_value(input logic [INDEX_W:0] index);
    return 32'hC0DE_0000 ^ (32'(index) * 32'h0101_0101);
  endfunction

  assign ckpt_data = window_value(ckpt_index);

  // Reference register file
  typedef struct {
    logic [31:0] boot_addr;
    logic [3:0]  retry;
    logic [15:0] progress;
    logic [15:0] drain_timeout;
    logic [1:0]  region_enable;
    logic [31:0] base[REGIONS];
    logic [31:0] mask[REGIONS];
    logic [3:0]  irq_status;
    logic [3:0]  irq_enable;
    logic [1:0]  inject_group;
    logic [6:0]  inject_bit;
    logic [6:0]  ckpt_index;
    logic [3:0]  refusal;
    logic [31:0] mismatches;
    logic [31:0] rollbacks;
    logic [31:0] records;
    logic        bus_valid;
    logic [15:0] bus_count;
    logic [31:0] bus_addr;
    logic        inject_done;
    logic        inject_passed;
    logic [3:0]  inject_mask;
    logic [1:0]  injected_group;
  } model_t;

  model_t      m;
  cmd_t        expected_cmd;
  inject_t     expected_inject;
  mode_e       previous_mode;
  int unsigned stopped_for;
  bit          decoded;
  bit          late_seen;
  int unsigned refusals_seen   [7];
  int unsigned commands_taken;

  task automatic model_reset();
    m.boot_addr = 32'h0;
    m.retry = 4'd3;
    m.progress = 16'd256;
    m.drain_timeout = 16'd1024;
    m.region_enable = '0;
    foreach (m.base[region]) begin
      m.base[region] = '0;
      m.mask[region] = '0;
    end
    m.irq_status = '0;
    m.irq_enable = '0;
    m.inject_group = '0;
    m.inject_bit = '0;
    m.ckpt_index = '0;
    m.refusal = '0;
    m.mismatches = '0;
    m.rollbacks = '0;
    m.records = '0;
    m.bus_valid = 1'b0;
    m.bus_count = '0;
    m.bus_addr = '0;
    m.inject_done = 1'b0;
    m.inject_passed = 1'b0;
    m.inject_mask = '0;
    m.injected_group = '0;
    expected_cmd = '0;
    expected_inject = '0;
    previous_mode = MODE_STOPPED;
    stopped_for = 0;
    decoded = 1'b0;
  endtask

  function automatic int unsigned width_of(input logic [1:0] group);
    case (group)
      2'd0:    return 33;
      2'd1:    return 72;
      2'd2:    return 114;
      default: return 2;
    endcase
  endfunction

  function automatic logic [31:0] merge(input logic [31:0] old_word, input logic [31:0] data,
                                        input logic [3:0] strb);
    logic [31:0] word;
    word = old_word;
    for (int lane = 0; lane < 4; lane++) begin
      if (strb[lane]) word[8*lane+:8] = data[8*lane+:8];
    end
    return word;
  endfunction

  function automatic bit is_config_offset(input logic [11:0] addr);
    return addr inside {12'h020, 12'h024, 12'h028, 12'h02C, 12'h030, 12'h038, 12'h03C, 12'h040,
                        12'h044};
  endfunction

  // Register value as software reads it
  function automatic logic [31:0] read_value(input logic [11:0] addr);
    logic [31:0] status;
    status = {
      8'h0,
      m.inject_mask,
      2'b00,
      m.inject_passed,
      m.inject_done,
      2'b00,
      busy,
      replay_valid,
      m.refusal,
      cause,
      2'b00,
      mode
    };
    case (addr)
      12'h000: return 32'h4C53_0102;
      12'h008: return status;
      12'h00C: return 32'(m.irq_status);
      12'h010: return 32'(m.irq_enable);
      12'h014: return {17'h0, m.inject_bit, 6'h0, m.inject_group};
      12'h020: return m.boot_addr;
      12'h024: return 32'(m.retry);
      12'h028: return 32'(m.progress);
      12'h02C: return 32'(m.drain_timeout);
      12'h030: return 32'(m.region_enable);
      12'h038: return m.base[0];
      12'h03C: return m.mask[0];
      12'h040: return m.base[1];
      12'h044: return m.mask[1];
      12'h050: return m.mismatches;
      12'h054: return m.rollbacks;
      12'h058: return m.records;
      12'h060: return {first_valid, 27'h0, first_mask};
      12'h064: return first_cycle;
      12'h068: return first_pc;
      12'h070: return {m.bus_valid, 15'h0, m.bus_count};
      12'h074: return m.bus_addr;
      12'h078: return 32'(m.ckpt_index);
      12'h07C: return window_value(m.ckpt_index);
      default: return '0;
    endcase
  endfunction

  // Refusal of an access in this cycle, in the order of the checks
  function automatic logic [3:0] refusal_of(input bit write, input logic [11:0] addr,
                                            input logic [31:0] data, input logic [3:0] strb);
    logic [4:0] bits;
    bit         live;
    bit         window;
    bits   = strb[0] ? data[4:0] : 5'h0;
    live   = (mode == MODE_RUN) || (mode == MODE_RECOVER);
    window = !write && addr == 12'h07C;
    if (write && addr == 12'h004) begin
      if ($countones(bits) != 1) return 4'd3;
      if ((bits[0] && live) || (bits[1] && !live) || ((bits[2] || bits[3]) && mode != MODE_STOPPED))
        return 4'd1;
      if (((bits[0] || bits[2]) && busy) || (bits[3] && stopped_for < 8)) return 4'd2;
      if (bits[3] && m.inject_bit >= width_of(m.inject_group)) return 4'd5;
      return 4'd0;
    end
    if (window && !(m.ckpt_index < STATE_WORDS || m.ckpt_index == 7'd64)) return 4'd5;
    if (write && is_config_offset(addr) && live) return 4'd4;
    if (window && live) return 4'd6;
    return 4'd0;
  endfunction

  task automatic model_write(input logic [11:0] addr, input logic [31:0] data,
                             input logic [3:0] strb);
    logic [31:0] word;
    word = merge(read_value(addr), data, strb);
    case (addr)
      12'h004: begin
        expected_cmd = cmd_t'(data[4:0]);
        if (data[3]) begin
          expected_inject = '{valid: 1'b1, group: m.inject_group, bit_index: m.inject_bit};
        end
        commands_taken++;
      end
      12'h00C: m.irq_status &= ~(strb[0] ? data[3:0] : 4'h0);
      12'h010: m.irq_enable = word[3:0];
      12'h014: begin
        m.inject_group = word[1:0];
        m.inject_bit   = word[14:8];
      end
      12'h020: m.boot_addr = {word[31:2], 2'b00};
      12'h024: m.retry = word[3:0];
      12'h028: m.progress = word[15:0];
      12'h02C: m.drain_timeout = word[15:0];
      12'h030: m.region_enable = word[1:0];
      12'h038: m.base[0] = word;
      12'h03C: m.mask[0] = word;
      12'h040: m.base[1] = word;
      12'h044: m.mask[1] = word;
      12'h078: m.ckpt_index = word[6:0];
      default: ;
    endcase
  endtask

  function automatic logic [31:0] saturate(input logic [31:0] value);
    return (value == '1) ? value : value + 1;
  endfunction

  // Checks in the middle of each cycle, then the effects of the edge that ends it
  always @(negedge clk) begin
    if (rst_n) begin
      cmd_t           next_cmd;
      inject_t        next_inject;
      logic    [ 3:0] refusal;
      logic    [ 3:0] events;
      logic    [31:0] expected;
      bit             access;

      // Commands and configuration
      if (cmd !== expected_cmd) fail($sformatf("cmd %b, expected %b", cmd, expected_cmd));
      if (inject.valid !== expected_inject.valid ||
          (inject.valid && (inject.group !== expected_inject.group ||
                            inject.bit_index !== expected_inject.bit_index))) begin
        fail("inject pulse");
      end
      if (cfg.boot_addr !== m.boot_addr || cfg.retry_limit !== m.retry ||
          cfg.progress !== m.progress || cfg.drain_timeout !== m.drain_timeout) begin
        fail("configuration outputs");
      end
      for (int region = 0; region < REGIONS; region++) begin
        if (cfg.regions[region].enable !== m.region_enable[region] ||
            cfg.regions[region].base !== m.base[region] ||
            cfg.regions[region].mask !== m.mask[region]) begin
          fail($sformatf("region %0d outputs", region));
        end
      end
      if (ckpt_index !== m.ckpt_index) fail("window index");
      if (irq !== |(m.irq_status & m.irq_enable)) fail("irq_o");

      // The access phase of this cycle
      next_cmd = '0;
      next_inject = '0;
      access = psel && penable;
      if (access && !decoded) begin
        if (pready !== 1'b0) fail("access without its setup phase must wait");
        late_seen = 1'b1;
        decoded   = 1'b1;
      end else if (access) begin
        if (pready !== 1'b1) fail("pready low in a decoded access phase");
        refusal  = refusal_of(pwrite, paddr, pwdata, pstrb);
        expected = (pwrite || refusal != 0) ? '0 : read_value(paddr);
        if (pslverr !== (refusal != 0)) begin
          fail($sformatf("pslverr %b at %h, expected refusal %0d", pslverr, paddr, refusal));
        end
        if (prdata !== expected) begin
          fail($sformatf("read %h: %h, expected %h", paddr, prdata, expected));
        end
        refusals_seen[refusal]++;
        if (refusal != 0) begin
          m.refusal = refusal;
        end else if (pwrite) begin
          expected_cmd = '0;
          expected_inject = '0;
          model_write(paddr, pwdata, pstrb);
          next_cmd = expected_cmd;
          next_inject = expected_inject;
        end
        decoded = 1'b0;
      end else begin
        if (pslverr !== 1'b0 || prdata !== '0) fail("response outside an access phase");
        // The only wait state is the decode cycle of an access phase without its setup phase
        if (pready !== 1'b1) fail("pready low outside an access phase");
        decoded = psel && !penable;
      end

      // Events of this cycle
      if (cmd.clear) begin
        m.mismatches = '0;
        m.rollbacks = '0;
        m.records = '0;
        m.bus_valid = 1'b0;
        m.bus_count = '0;
      end
      if (cmd.inject) begin
        m.inject_done = 1'b0;
        m.inject_passed = 1'b0;
        m.inject_mask = '0;
        m.injected_group = inject.group;
      end
      if (count.mismatch) m.mismatches = saturate(m.mismatches);
      if (count.rollback) m.rollbacks = saturate(m.rollbacks);
      if (count.record) m.records = saturate(m.records);
      if (bus_error) begin
        m.bus_valid = 1'b1;
        if (m.bus_count != 16'hFFFF) m.bus_count++;
        m.bus_addr = bus_error_addr;
      end
      if (inject_done) begin
        m.inject_done   = 1'b1;
        m.inject_mask   = inject_mask;
        m.inject_passed = inject_mask == 4'(1 << m.injected_group);
      end
      events = {
        inject_done, bus_error, mode == MODE_FATAL && previous_mode != MODE_FATAL, count.rollback
      };
      m.irq_status |= events;
      previous_mode = mode;
      stopped_for = (mode != MODE_STOPPED) ? 0 : (stopped_for < 8) ? stopped_for + 1 : 8;

      expected_cmd = next_cmd;
      expected_inject = next_inject;
      cycle++;
    end else begin
      decoded = 1'b0;
    end
  end

  // Environment: the controller's modes, the ports and the comparator
  bit          quiet;
  bit          command_seen;
  bit          inject_pending;
  logic [ 1:0] inject_group;
  logic [31:0] capture_count;

  initial begin
    mode = MODE_STOPPED;
    cause = CAUSE_NONE;
    busy = 1'b0;
    replay_valid = 1'b0;
    count = '0;
    bus_error = 1'b0;
    bus_error_addr = '0;
    inject_done = 1'b0;
    inject_mask = '0;
    first_valid = 1'b0;
    first_mask = '0;
    first_cycle = '0;
    first_pc = '0;
    capture_count = '0;
    quiet = 1'b0;
    command_seen = 1'b0;
    inject_pending = 1'b0;
    inject_group = '0;
    forever begin
      @(posedge clk);
      #(DRIVE_DELAY);
      inject_done = 1'b0;
      if (!quiet) begin
        count = '0;
        bus_error = 1'b0;
      end
      if (!rst_n) continue;

      // The controller leaves a mode on a command in the next cycle and holds it for one more
      if (cmd.start || cmd.resume || cmd.stop) begin
        mode  = MODE_RECOVER;
        cause = CAUSE_NONE;
      end else if (!quiet && !command_seen && cmd == '0 && chance(3)) begin
        mode  = mode_e'(rand64() % 64'd4);
        cause = (mode == MODE_FATAL) ? cause_e'(1 + rand64() % 64'd9) : CAUSE_NONE;
      end
      command_seen = cmd != '0;
      if (chance(5)) busy = !busy;
      if (chance(5)) replay_valid = !replay_valid;

      // The comparator answers an injection in the next cycle
      if (inject_pending) begin
        inject_done = 1'b1;
        inject_mask = chance(70) ? group_mask_t'(1 << inject_group) : group_mask_t'(rand64());
      end
      inject_pending = inject.valid;
      inject_group   = inject.group;

      // Events stay clear of the cycle of CLEAR, whose order against them is free
      if (!cmd.clear && !quiet) begin
        count = 3'(rand64()) & {3{chance(20)}};
        bus_error = chance(3);
        bus_error_addr = ADDR_W'(rand64());
        if (chance(2)) begin
          capture_count++;
          first_valid = 1'b1;
          first_mask = group_mask_t'(rand64());
          first_cycle = capture_count * 32'd7 + 32'(cycle);
          first_pc = ADDR_W'(rand64());
        end
      end
    end
  end

  // APB host
  task automatic apb_access(input bit write, input logic [11:0] addr, input logic [31:0] data,
                            input logic [3:0] strb);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = data;
    pstrb = strb;
    @(posedge clk);
    #(DRIVE_DELAY);
    penable = 1'b1;
    do begin
      @(posedge clk);
    end while (!pready);
    #(DRIVE_DELAY);
    psel = 1'b0;
    penable = 1'b0;
    pwdata = 32'(rand64());
    paddr = 12'(rand64());
  endtask

  task automatic idle(input int unsigned cycles);
    repeat (cycles) begin
      @(posedge clk);
      #(DRIVE_DELAY);
    end
  endtask

  function automatic logic [11:0] random_offset();
    logic [11:0] offsets[25];
    offsets = '{
        12'h000,
        12'h004,
        12'h008,
        12'h00C,
        12'h010,
        12'h014,
        12'h020,
        12'h024,
        12'h028,
        12'h02C,
        12'h030,
        12'h038,
        12'h03C,
        12'h040,
        12'h044,
        12'h050,
        12'h054,
        12'h058,
        12'h060,
        12'h064,
        12'h068,
        12'h070,
        12'h074,
        12'h078,
        12'h07C
    };
    if (chance(3)) return 12'(rand64());
    if (chance(20)) return 12'h004;
    return offsets[rand64()%64'd25];
  endfunction

  function automatic logic [31:0] random_data(input logic [11:0] addr);
    logic [31:0] data;
    data = 32'(rand64());
    if (addr == 12'h004 && chance(85)) data = (data & ~32'h1F) | (32'h1 << (rand64() % 64'd5));
    if (addr == 12'h014 && chance(80)) data[14:8] = 7'(rand64() % 64'(width_of(data[1:0]) + 3));
    if (addr == 12'h078 && chance(80)) data[6:0] = chance(20) ? 7'd64 : 7'(rand64() % 64'd80);
    return data;
  endfunction

  task automatic test_random();
    for (int unsigned i = 0; i < RANDOM_ACCESSES; i++) begin
      logic [11:0] addr;
      bit          write;
      addr  = random_offset();
      write = chance(55);
      apb_access(write, addr, random_data(addr), chance(85) ? 4'hF : 4'(rand64()));
      if (chance(60)) idle(int'(rand64() % 64'd4));
    end
    for (int code = 1; code <= 6; code++) begin
      if (refusals_seen[code] == 0) fail($sformatf("refusal %0d never seen", code));
    end
    $display("%0d accesses, %0d commands, refusals %p", RANDOM_ACCESSES, commands_taken,
             refusals_seen);
  endtask

  // The block leaves reset while a transfer waits between its setup and access phases
  task automatic test_reset_access();
    test_random();
    quiet = 1'b1;
    idle(4);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = 12'h000;
    rst_n = 1'b0;
    model_reset();
    @(posedge clk);
    #(DRIVE_DELAY);
    penable = 1'b1;
    rst_n   = 1'b1;
    do begin
      @(posedge clk);
    end while (!pready);
    #(DRIVE_DELAY);
    psel = 1'b0;
    penable = 1'b0;
    if (!late_seen) fail("no access without its setup phase");
    quiet = 1'b0;
    test_random();
  endtask

  // Store bus errors saturate at 16 bits
  task automatic test_bus_errors();
    quiet = 1'b1;
    idle(2);
    repeat (ERROR_COUNT_MAX + 3) begin
      bus_error = 1'b1;
      bus_error_addr = ADDR_W'(rand64());
      idle(1);
    end
    bus_error = 1'b0;
    apb_access(1'b0, 12'h070, '0, '0);
    if (m.bus_count != 16'hFFFF) fail("bus error count did not saturate in the model");
    apb_access(1'b0, 12'h074, '0, '0);
    apb_access(1'b1, 12'h004, 32'h10, 4'hF);
    apb_access(1'b0, 12'h070, '0, '0);
    quiet = 1'b0;
  endtask

  // Write one to clear honours the byte strobe, and an event wins over its clear
  task automatic test_irq();
    quiet = 1'b1;
    idle(2);
    apb_access(1'b1, 12'h010, 32'hF, 4'hF);
    count = '{mismatch: 1'b1, rollback: 1'b1, record: 1'b0};
    bus_error = 1'b1;
    idle(1);
    count = '0;
    bus_error = 1'b0;
    idle(2);
    if (irq !== 1'b1) fail("irq_o after events");
    apb_access(1'b1, 12'h00C, 32'hF, 4'hE);
    apb_access(1'b0, 12'h00C, '0, '0);
    apb_access(1'b1, 12'h00C, 32'h1, 4'h1);
    apb_access(1'b0, 12'h00C, '0, '0);
    apb_access(1'b1, 12'h010, 32'h1, 4'hF);
    idle(2);
    if (irq !== 1'b0) fail("irq_o with the only enabled bit cleared");
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b1;
    paddr = 12'h00C;
    pwdata = 32'h1;
    pstrb = 4'hF;
    idle(1);
    penable = 1'b1;
    count   = '{mismatch: 1'b1, rollback: 1'b1, record: 1'b0};
    idle(1);
    count = '0;
    psel = 1'b0;
    penable = 1'b0;
    idle(2);
    if (irq !== 1'b1) fail("a clear in the cycle of the event won");
    apb_access(1'b1, 12'h00C, 32'hF, 4'hF);
    idle(2);
    if (irq !== 1'b0) fail("irq_o after the last clear");
    quiet = 1'b0;
    test_random();
  endtask

  initial begin
    cycle = 0;
    late_seen = 1'b0;
    commands_taken = 0;
    foreach (refusals_seen[code]) refusals_seen[code] = 0;
    rst_n = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    model_reset();
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng_state = 64'h9E37_79B9_7F4A_7C15 ^ (64'(seed) << 1);
    void'(rand64());
    $display("test %s, seed %0d", test_name, seed);

    repeat (3) @(posedge clk);
    #(DRIVE_DELAY);
    if (pready !== 1'b0 || irq !== 1'b0 || cmd !== '0) fail("outputs in reset");
    rst_n = 1'b1;

    case (test_name)
      "random": test_random();
      "reset_access": test_reset_access();
      "bus_errors": test_bus_errors();
      "irq": test_irq();
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    idle(4);
    $display("TEST PASSED");
    $finish;
  end

endmodule
