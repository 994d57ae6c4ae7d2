// Unit testbench of the memory collar with in-field windows

module ol_collar_tb;
  import ol_pkg::*;

  // Collars under test, each with its own macro, selected by the test name or +mem=N
  localparam int unsigned NUM_DUTS = 3;
  localparam int unsigned DUT_MEMS[NUM_DUTS] = '{1, 0, 2};
  localparam string DUT_NAMES[NUM_DUTS] = '{"256x8", "4096x32", "8192x64"};

  localparam realtime CLK_HALF = 7.8125ns;
  localparam longint WATCHDOG_CYCLES = 4_000_000;
  localparam longint STALL_CYCLES = 20_000;
  localparam int unsigned WAIT_LIMIT = 4;
  localparam int unsigned IDLE_TIMEOUT = 2_000;
  localparam int unsigned MAX_WORDS = 1 << MAX_ADDR_W;

  typedef struct packed {
    logic                  ready;
    logic                  rvalid;
    logic                  err;
    logic [MAX_DATA_W-1:0] rdata;
    logic                  men;
    logic                  wen;
    logic                  ren;
    logic [MAX_ADDR_W-1:0] addr;
    logic [MAX_DATA_W-1:0] din;
    logic [MAX_DATA_W-1:0] bm;
    collar_ret_t           ret_collar;
    collar_ret_t           ret_engine;
    collar_stat_t          stat;
  } dut_out_t;

  typedef struct {
    bit                    fence;
    logic [MAX_DATA_W-1:0] data;
  } beat_t;

  // Stimulus, shared by every collar and taken only by the selected one
  logic                        clk;
  logic                        rst_n;
  logic                        ctrl_reset;
  logic                        func_req;
  logic                        func_we;
  logic       [MAX_ADDR_W-1:0] func_addr;
  logic       [MAX_DATA_W-1:0] func_wdata;
  logic       [MAX_DATA_W-1:0] func_bmask;
  test_op_t                    engine_op;
  collar_ctrl_t                ctrl;
  logic                        chain_update;
  chain_ctrl_t                 chain_ctrl;
  logic                        chain_in;
  int unsigned                 dut_sel;

  dut_out_t                    dut_out            [NUM_DUTS];
  dut_out_t                    sel;

  initial begin
    clk = 1'b0;
    forever #(CLK_HALF) clk = ~clk;
  end

  for (genvar k = 0; k < NUM_DUTS; k++) begin : g_dut
    localparam int unsigned MEM = DUT_MEMS[k];
    localparam geom_t G = GEOM_MIXED[MEM];
    localparam int unsigned REQ_STAGES = int'(G.req_stages);
    localparam int unsigned RSP_STAGES = int'(G.rsp_stages);

    logic                             active;
    logic                             rst_local;
    logic                             stage_clear;
    test_op_t                         op_sent;
    test_op_t    [              1:0] req_q;
    test_op_t                         op_collar;
    collar_ret_t [              1:0] rsp_q;
    collar_ret_t                      ret_collar;
    collar_stat_t                     stat;
    repair_t                          repair;
    logic                             chain_out;
    logic        [MAX_DATA_W-1:0]     dout;

    assign active = (dut_sel == k);
    assign rst_local = rst_n & active;
    assign stage_clear = ~rst_local | ctrl_reset | ctrl.resync;
    assign op_sent = active ? engine_op : '0;

    // Request and return stages
    always @(posedge clk) begin
      if (stage_clear) begin
        req_q <= '0;
        rsp_q <= '0;
      end else begin
        req_q <= {req_q[0], op_sent};
        rsp_q <= {rsp_q[0], ret_collar};
      end
    end

    assign op_collar = (REQ_STAGES == 0) ? op_sent : req_q[REQ_STAGES-1];

    ol_collar #(
        .MEM_INDEX(MEM),
        .GEOM     (G)
    ) u_collar (
        .clk_i         (clk),
        .rst_ni        (rst_local),
        .ctrl_reset_i  (ctrl_reset & active),
        .func_req_i    (func_req & active),
        .func_we_i     (func_we),
        .func_addr_i   (func_addr),
        .func_wdata_i  (func_wdata),
        .func_bmask_i  (func_bmask),
        .func_ready_o  (dut_out[k].ready),
        .func_rvalid_o (dut_out[k].rvalid),
        .func_err_o    (dut_out[k].err),
        .func_rdata_o  (dut_out[k].rdata),
        .mem_men_o     (dut_out[k].men),
        .mem_wen_o     (dut_out[k].wen),
        .mem_ren_o     (dut_out[k].ren),
        .mem_addr_o    (dut_out[k].addr),
        .mem_din_o     (dut_out[k].din),
        .mem_bm_o      (dut_out[k].bm),
        .mem_dout_i    (dout),
        .mem_repair_o  (repair),
        .op_i          (op_collar),
        .ret_o         (ret_collar),
        .ctrl_i        (active ? ctrl : '0),
        .stat_o        (stat),
        .chain_i       (active ? chain_ctrl : '0),
        .chain_data_i  (chain_in),
        .chain_data_o  (chain_out),
        .chain_update_i(chain_update & active)
    );

    ol_mem_model #(
        .MEM_INDEX(MEM),
        .ADDR_BITS(int'(G.addr_bits)),
        .WIDTH    (int'(G.data_width)),
        .COL_BITS (int'(G.col_bits))
    ) u_mem (
        .clk_i       (clk),
        .men_i       (dut_out[k].men),
        .wen_i       (dut_out[k].wen),
        .ren_i       (dut_out[k].ren),
        .addr_i      (dut_out[k].addr),
        .din_i       (dut_out[k].din),
        .bm_i        (dut_out[k].bm),
        .dout_o      (dout),
        .rep_row_en_i({repair.row1_en, repair.row0_en}),
        .rep_row_i   ({repair.row1, repair.row0}),
        .rep_io_en_i (repair.io_en),
        .rep_io_i    (repair.io_idx)
    );

    assign dut_out[k].ret_collar = ret_collar;
    assign dut_out[k].ret_engine = (RSP_STAGES == 0) ? ret_collar : rsp_q[RSP_STAGES-1];
    assign dut_out[k].stat = stat;
  end

  assign sel = dut_out[dut_sel];

  // Repair register and chain output of the selected collar
  repair_t sel_repair;
  logic    sel_chain_out;

  always_comb begin
    case (dut_sel)
      0: begin
        sel_repair = g_dut[0].repair;
        sel_chain_out = g_dut[0].chain_out;
      end
      1: begin
        sel_repair = g_dut[1].repair;
        sel_chain_out = g_dut[1].chain_out;
      end
      default: begin
        sel_repair = g_dut[2].repair;
        sel_chain_out = g_dut[2].chain_out;
      end
    endcase
  end

  // Result
  string       test_name;
  int unsigned seed;
  bit          failed;
  longint      cycle;

  function automatic void fail(input string reason);
    if (!failed) begin
      failed = 1'b1;
      $error("TEST FAILED: %s (cycle %0d)", reason, cycle);
    end
    $finish;
  endfunction

  // Random numbers from the seed alone, the same in every simulator. The traffic block draws
  // from a stream of its own, because the test thread draws at the same falling edges and the
  // order of the two processes in that time step would otherwise pick every number.
  logic [63:0] rng_state;
  logic [63:0] traffic_rng_state;

  function automatic logic [63:0] rand64();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state;
  endfunction

  function automatic int unsigned rand_below(input int unsigned limit);
    return int'(rand64() % 64'(limit));
  endfunction

  function automatic bit chance(input int unsigned percent);
    return rand_below(100) < percent;
  endfunction

  // Geometry of the selected collar
  int unsigned addr_bits;
  int unsigned data_width;
  int unsigned col_bits;
  int unsigned words;
  int unsigned mem_index;
  logic [MAX_DATA_W-1:0] data_mask;

  // Background word as the specification's table gives it
  function automatic logic [MAX_DATA_W-1:0] pattern(input bg_e background, input logic polarity,
                                                    input int unsigned addr);
    logic [MAX_DATA_W-1:0] word;
    logic row0;
    logic col0;
    row0 = addr[col_bits];
    col0 = addr[0];
    word = '0;
    for (int unsigned i = 0; i < data_width; i++) begin
      case (background)
        BG_SOLID: word[i] = 1'b0;
        BG_CHECKER: word[i] = row0 ^ col0 ^ i[0];
        BG_ROW_STRIPE: word[i] = row0;
        default: word[i] = col0 ^ i[0];
      endcase
      word[i] = word[i] ^ polarity;
    end
    return word;
  endfunction

  // Physical address of a row-fast index
  function automatic int unsigned row_fast(input int unsigned index);
    int unsigned row_w;
    row_w = addr_bits - col_bits;
    return ((index & ((1 << row_w) - 1)) << col_bits) | (index >> row_w);
  endfunction

  // Backdoor of the selected macro
  function automatic void mem_poke(input int unsigned addr, input logic [MAX_DATA_W-1:0] data);
    case (dut_sel)
      0: g_dut[0].u_mem.poke(int'(addr), data);
      1: g_dut[1].u_mem.poke(int'(addr), data);
      default: g_dut[2].u_mem.poke(int'(addr), data);
    endcase
  endfunction

  // Words of a repaired row are read from their spare row.
  function automatic logic [MAX_DATA_W-1:0] mem_peek(input int unsigned addr);
    case (dut_sel)
      0: return g_dut[0].u_mem.data_q[g_dut[0].u_mem.word_slot(int'(addr))] & data_mask;
      1: return g_dut[1].u_mem.data_q[g_dut[1].u_mem.word_slot(int'(addr))] & data_mask;
      default: return g_dut[2].u_mem.data_q[g_dut[2].u_mem.word_slot(int'(addr))] & data_mask;
    endcase
  endfunction

  // Scoreboard: last functional write per address and the bits it has defined
  logic [MAX_DATA_W-1:0] last_write [MAX_WORDS];
  logic [MAX_DATA_W-1:0] known_bits[MAX_WORDS];

  function automatic void forget_all();
    for (int unsigned addr = 0; addr < MAX_WORDS; addr++) begin
      known_bits[addr] = '0;
    end
  endfunction

  // Reference of soft_walk_writes: stuck-at cells in the array, and every word followed from the
  // macro pins. A test read of a word that waits for its save is the save, a test write of a word
  // that waits for its restore is the restore, and every other test access is an element
  // operation that goes through the repair and the faults.
  localparam int unsigned SPARE_BASE = MAX_WORDS;

  bit                    follow;
  logic [MAX_DATA_W-1:0] ref_word      [MAX_WORDS + 8];
  logic [MAX_DATA_W-1:0] stuck_mask    [MAX_WORDS];
  logic [MAX_DATA_W-1:0] stuck_value   [MAX_WORDS];
  bit                    ref_redirected[MAX_WORDS];
  logic [MAX_DATA_W-1:0] ref_shadow    [MAX_WORDS];
  bit                    save_due      [MAX_WORDS];
  bit                    restore_due   [MAX_WORDS];
  logic [MAX_DATA_W-1:0] read_due      [$];
  int unsigned           faulty_rows   [$];
  longint                faulty_writes;
  longint                faulty_reads;

  function automatic int unsigned ref_slot(input int unsigned addr);
    int unsigned row;
    row = addr >> col_bits;
    if (tb_repair.row0_en && int'(tb_repair.row0) == row) begin
      return SPARE_BASE + (addr & ((1 << col_bits) - 1));
    end
    if (tb_repair.row1_en && int'(tb_repair.row1) == row) begin
      return SPARE_BASE + 4 + (addr & ((1 << col_bits) - 1));
    end
    return addr;
  endfunction

  function automatic logic [MAX_DATA_W-1:0] stuck(input int unsigned slot,
                                                  input logic [MAX_DATA_W-1:0] value);
    if (slot >= SPARE_BASE) begin
      return value & data_mask;
    end
    return ((value & ~stuck_mask[slot]) | (stuck_value[slot] & stuck_mask[slot])) & data_mask;
  endfunction

  function automatic logic [MAX_DATA_W-1:0] ref_read(input int unsigned addr);
    return stuck(ref_slot(addr), ref_word[ref_slot(addr)]);
  endfunction

  function automatic void ref_write(input int unsigned addr, input logic [MAX_DATA_W-1:0] data,
                                    input logic [MAX_DATA_W-1:0] mask);
    int unsigned slot;
    slot = ref_slot(addr);
    ref_word[slot] = (ref_word[slot] & ~mask) | (data & mask);
  endfunction

  function automatic bit faulty_row(input int unsigned addr);
    foreach (faulty_rows[i]) begin
      if (faulty_rows[i] == (addr >> col_bits)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // A test-side access at the macro pins of a collar in service
  function automatic void ref_test_op(input int unsigned addr, input bit write,
                                      input logic [MAX_DATA_W-1:0] data,
                                      input logic [MAX_DATA_W-1:0] mask);
    if (!write && save_due[addr]) begin
      save_due[addr] = 1'b0;
      ref_redirected[addr] = 1'b1;
      ref_shadow[addr] = ref_read(addr);
    end else if (write && restore_due[addr]) begin
      if (((data ^ ref_shadow[addr]) & data_mask) != '0 || (mask & data_mask) != data_mask) begin
        fail($sformatf("restore of 0x%0h writes 0x%0h with mask 0x%0h, shadow 0x%0h", addr, data,
                       mask, ref_shadow[addr]));
      end
      restore_due[addr] = 1'b0;
      ref_redirected[addr] = 1'b0;
      ref_write(addr, ref_shadow[addr], data_mask);
    end else if (!ref_redirected[addr]) begin
      fail($sformatf("test %s of 0x%0h, a word in service", write ? "write" : "read", addr));
    end else if (write) begin
      ref_write(addr, data, mask & data_mask);
    end else begin
      read_due.push_back(ref_read(addr));
    end
  endfunction

  // Saves and restores that a window command will issue
  function automatic void ref_window_op(input op_kind_e kind, input int unsigned base);
    case (kind)
      OP_WIN_OPEN: begin
        for (int unsigned k = 0; k < WIN_WORDS; k++) save_due[base+k] = 1'b1;
      end
      OP_WIN_SLIDE: begin
        for (int unsigned k = 0; k < WIN_SLIDE; k++) begin
          restore_due[base-WIN_SLIDE+k] = 1'b1;
          save_due[base+WIN_WORDS-WIN_SLIDE+k] = 1'b1;
        end
      end
      default: begin
        for (int unsigned k = 0; k < WIN_WORDS; k++) restore_due[base+k] = 1'b1;
      end
    endcase
  endfunction

  // Every word of the array and of the spare rows in use, as a functional read would see it
  function automatic void check_reference(input string where);
    for (int unsigned addr = 0; addr < words; addr++) begin
      int unsigned slot;
      slot = ref_slot(addr);
      if (ref_redirected[addr] || save_due[addr] || restore_due[addr]) begin
        fail($sformatf("%s: word 0x%0h still in a window", where, addr));
      end
      if (stuck(slot, mem_peek(addr)) != ref_read(addr)) begin
        fail($sformatf("%s: word 0x%0h reads 0x%0h, reference 0x%0h", where, addr,
                       stuck(slot, mem_peek(addr)), ref_read(addr)));
      end
    end
  endfunction

  function automatic void check_memory(input string where);
    if (follow) begin
      check_reference(where);
      return;
    end
    for (int unsigned addr = 0; addr < words; addr++) begin
      logic [MAX_DATA_W-1:0] diff;
      diff = (mem_peek(addr) ^ last_write[addr]) & known_bits[addr];
      if (diff != '0) begin
        fail($sformatf("%s: macro word 0x%0h is 0x%0h, last functional write 0x%0h (known 0x%0h)",
                       where, addr, mem_peek(addr), last_write[addr], known_bits[addr]));
      end
    end
  endfunction

  // Controller side model
  // The collar takes its controls and the controller reset into registers of its own, so the
  // model follows them one cycle after they are driven.
  collar_mode_e tb_mode;
  collar_ctrl_t ctrl_seen;
  bit           reset_seen;
  bit           tb_loaded;
  bit           traffic_on;
  int unsigned  load_pct;
  int unsigned  window_pct;

  // Span of addresses that may be redirected, from the engine's own commands
  bit           span_valid;
  int unsigned  span_lo;
  int unsigned  span_hi;

  // Engine
  int unsigned  credits;
  beat_t        expect_q[$];
  bit           engine_stop;
  bit           walk_active;
  longint       last_progress;
  logic [MAX_DATA_W-1:0] test_data [MAX_WORDS];

  // Statistics
  int unsigned  max_wait;
  longint       steals;
  longint       shadow_xfers;
  longint       func_xfers;
  longint       read_checks;
  longint       beat_checks;
  longint       windows_done;
  int unsigned  resets_open;

  // Functional request, held until accepted
  bit                    req_active;
  logic                  req_we;
  logic [MAX_ADDR_W-1:0] req_addr;
  logic [MAX_DATA_W-1:0] req_wdata;
  logic [MAX_DATA_W-1:0] req_bmask;

  function automatic int unsigned traffic_addr();
    if (span_valid && chance(window_pct)) begin
      int unsigned lo;
      int unsigned hi;
      lo = (span_lo >= 4) ? span_lo - 4 : 0;
      hi = (span_hi + 4 <= words) ? span_hi + 4 : words;
      return lo + rand_below(hi - lo);
    end
    return rand_below(words);
  endfunction

  always @(negedge clk) begin
    logic [63:0] test_rng_state;
    test_rng_state = rng_state;
    rng_state = traffic_rng_state;
    if (!req_active && traffic_on && chance(load_pct)) begin
      req_active = 1'b1;
      req_we = rand64() % 2 == 0;
      // Bits above the memory's address size are ignored, so they get noise.
      req_addr = MAX_ADDR_W'(traffic_addr()) | (MAX_ADDR_W'(rand64()) & ~MAX_ADDR_W'(words - 1));
      req_wdata = rand64();
      req_bmask = chance(50) ? '1 : rand64();
    end
    traffic_rng_state = rng_state;
    rng_state = test_rng_state;
    func_req = req_active;
    func_we = req_we;
    func_addr = req_addr;
    func_wdata = req_wdata;
    func_bmask = req_bmask;
  end

  // Monitor
  bit                    rsp_read_q;
  bit                    rsp_err_q;
  bit                    rsp_refused_read_q;
  logic [MAX_DATA_W-1:0] rsp_expect_q;
  logic [MAX_DATA_W-1:0] rsp_known_q;
  int unsigned           wait_count;

  function automatic bit in_span(input int unsigned addr);
    return span_valid && addr >= span_lo && addr < span_hi;
  endfunction

  always @(posedge clk) begin
    bit xfer;
    int unsigned addr;
    cycle++;
    if (cycle > WATCHDOG_CYCLES) begin
      fail("watchdog");
    end
    if (walk_active && cycle - last_progress > STALL_CYCLES) begin
      fail("window walk makes no progress");
    end

    if (!rst_n) begin
      rsp_read_q = 1'b0;
      rsp_err_q = 1'b0;
      rsp_refused_read_q = 1'b0;
      wait_count = 0;
      req_active = 1'b0;
    end else begin
      // Responses to the last cycle's transfer
      if (sel.rvalid !== (rsp_read_q || rsp_refused_read_q)) begin
        fail($sformatf("func_rvalid_o is %b", sel.rvalid));
      end
      if (sel.err !== rsp_err_q) begin
        fail($sformatf("func_err_o is %b", sel.err));
      end
      if (rsp_read_q) begin
        read_checks++;
        if (((sel.rdata ^ rsp_expect_q) & rsp_known_q) != '0 ||
            (sel.rdata & ~data_mask) != '0) begin
          fail($sformatf("functional read returns 0x%0h, expected 0x%0h (known 0x%0h)", sel.rdata,
                         rsp_expect_q, rsp_known_q));
        end
      end
      if (rsp_refused_read_q && sel.rdata != '0) begin
        fail("refused read returns data");
      end
      rsp_read_q = 1'b0;
      rsp_err_q = 1'b0;
      rsp_refused_read_q = 1'b0;

      // Ready as the mode and the repair allow
      if (!tb_loaded && sel.ready) begin
        fail("func_ready_o high before the repair is loaded");
      end
      if (tb_loaded && tb_mode != CM_SERVICE && !sel.ready) begin
        fail("func_ready_o low outside service");
      end

      // This cycle's transfer
      xfer = func_req && sel.ready;
      addr = int'(func_addr) & (words - 1);
      if (xfer) begin
        func_xfers++;
        req_active = 1'b0;
        wait_count = 0;
        if (tb_mode == CM_CLAIMED || (tb_mode == CM_DIRTY && !func_we)) begin
          rsp_err_q = 1'b1;
          rsp_refused_read_q = !func_we;
        end else begin
          if (sel.men) begin
            if (sel.wen !== func_we || sel.ren !== !func_we || sel.addr !== MAX_ADDR_W'(addr) ||
                (func_we && (sel.din !== (func_wdata & data_mask) ||
                             sel.bm !== (func_bmask & data_mask)))) begin
              fail("macro access differs from the accepted functional request");
            end
          end else begin
            shadow_xfers++;
            if (tb_mode != CM_SERVICE || !in_span(addr)) begin
              fail($sformatf("transfer to 0x%0h served without the macro outside the window",
                             addr));
            end
          end
          if (func_we) begin
            last_write[addr] = (last_write[addr] & ~func_bmask) | (func_wdata & func_bmask);
            known_bits[addr] = known_bits[addr] | (func_bmask & data_mask);
          end else begin
            rsp_read_q = 1'b1;
            rsp_expect_q = last_write[addr];
            rsp_known_q = known_bits[addr];
          end
          if (follow) begin
            if (faulty_row(addr)) begin
              if (func_we) faulty_writes++;
              else faulty_reads++;
            end
            if (!func_we) begin
              rsp_expect_q = ref_redirected[addr] ? ref_shadow[addr] : ref_read(addr);
              rsp_known_q = data_mask;
            end else if (ref_redirected[addr]) begin
              ref_shadow[addr] = (ref_shadow[addr] & ~func_bmask) | (func_wdata & func_bmask);
            end else begin
              ref_write(addr, func_wdata, func_bmask & data_mask);
            end
          end
        end
      end else if (func_req && tb_loaded && tb_mode == CM_SERVICE) begin
        wait_count++;
        if (wait_count > max_wait) begin
          max_wait = wait_count;
        end
        if (wait_count > WAIT_LIMIT) begin
          fail($sformatf("functional request waits %0d cycles", wait_count));
        end
      end else begin
        wait_count = 0;
      end

      // Test-side macro accesses in service stay in the window
      if (sel.men && !xfer && tb_mode == CM_SERVICE) begin
        if (!in_span(int'(sel.addr))) begin
          fail($sformatf("test-side access to 0x%0h outside the window", sel.addr));
        end
        if (follow) begin
          ref_test_op(int'(sel.addr) & (words - 1), sel.wen, sel.din, sel.bm);
        end
        if (func_req) begin
          steals++;
        end
      end

      // Return path at the collar and at the engine
      if ((reset_seen || ctrl_seen.resync) && (sel.ret_collar.credit || sel.ret_collar.valid)) begin
        fail("credit or beat while the controller is in reset or resynchronizes");
      end
      if (sel.stat.test_idle && sel.stat.window_open) begin
        fail("test_idle with a window open");
      end
      // The engine drops everything in flight while it is reset.
      if (sel.ret_engine.credit && !engine_stop) begin
        credits++;
        last_progress = cycle;
        if (credits > QUEUE_DEPTH) begin
          fail("more credits than the queue depth");
        end
      end
      if (sel.ret_engine.valid && !engine_stop) begin
        beat_t beat;
        last_progress = cycle;
        if (expect_q.size() == 0) begin
          fail("return beat without an op");
        end
        beat = expect_q.pop_front();
        beat_checks++;
        if (sel.ret_engine.fence != beat.fence) begin
          fail($sformatf("beat fence flag %b, expected %b", sel.ret_engine.fence, beat.fence));
        end
        if (!beat.fence && follow) begin
          if (read_due.size() == 0) begin
            fail("test read returns before it reached the macro");
          end
          beat.data = read_due.pop_front();
        end
        if (!beat.fence && sel.ret_engine.data !== (beat.data & data_mask)) begin
          fail($sformatf("test read returns 0x%0h, expected 0x%0h", sel.ret_engine.data,
                         beat.data));
        end
      end

      // Mode and repair, as the controller drives them
      if (chain_update && !ctrl_reset) begin
        tb_loaded = 1'b1;
      end
      unique case (tb_mode)
        CM_SERVICE: if (ctrl_seen.claim) tb_mode = CM_CLAIMED;
        CM_CLAIMED: if (ctrl_seen.finish) tb_mode = CM_DIRTY;
        default: begin
          if (ctrl_seen.claim) begin
            tb_mode = CM_CLAIMED;
          end else if (ctrl_seen.release_svc) begin
            tb_mode = CM_SERVICE;
          end
        end
      endcase
      ctrl_seen = ctrl_reset ? '0 : ctrl;
      reset_seen = ctrl_reset;
    end
  end

  // Engine
  function automatic test_op_t make_op(input op_kind_e kind, input int unsigned index,
                                       input addr_mode_e addr_mode, input bg_e background,
                                       input logic polarity);
    test_op_t op;
    op = '0;
    op.valid = 1'b1;
    op.kind = kind;
    op.index = MAX_ADDR_W'(index);
    op.addr_mode = addr_mode;
    op.background = background;
    op.polarity = polarity;
    op.element = ELEM_W'(rand64());
    op.step = STEP_W'(rand64());
    op.mask = MAX_MEMS'(1) << mem_index;
    // Bits of other memories are set at random and change nothing here.
    op.mask |= MAX_MEMS'(rand64());
    return op;
  endfunction

  task automatic send(input test_op_t op, input bit counted, input logic [MAX_DATA_W-1:0] data);
    while (counted && credits == 0 && !engine_stop) begin
      @(negedge clk);
    end
    if (engine_stop) begin
      return;
    end
    engine_op = op;
    last_progress = cycle;
    if (counted) begin
      credits--;
      if (op.kind == OP_FENCE) begin
        expect_q.push_back('{fence: 1'b1, data: '0});
      end else if (op.kind inside {OP_READ, OP_READ_RAW} && int'(op.index) < words) begin
        expect_q.push_back('{fence: 1'b0, data: data});
      end
    end
    @(negedge clk);
    engine_op = '0;
  endtask

  task automatic send_write(input int unsigned addr, input bg_e background, input logic polarity);
    send(make_op(OP_WRITE, addr, ADDR_COL_FAST, background, polarity), 1'b1, '0);
    test_data[addr] = pattern(background, polarity, addr);
  endtask

  task automatic send_read(input int unsigned addr);
    send(make_op(chance(80) ? OP_READ : OP_READ_RAW, addr, ADDR_COL_FAST, BG_SOLID, 1'b0), 1'b1,
         test_data[addr]);
  endtask

  task automatic wait_returns();
    while (!engine_stop && (expect_q.size() != 0 || credits != QUEUE_DEPTH)) begin
      @(negedge clk);
    end
  endtask

  task automatic send_fence();
    send(make_op(OP_FENCE, 0, ADDR_COL_FAST, BG_SOLID, 1'b0), 1'b1, '0);
    wait_returns();
  endtask

  // Elements of one window: the staying words hold the last window's writes.
  task automatic window_elements(input int unsigned base, input bit first);
    bg_e background;
    logic polarity;
    background = bg_e'(rand_below(4));
    polarity = rand64() % 2 == 0;
    if (!first) begin
      for (int unsigned k = 0; k < WIN_WORDS - WIN_SLIDE; k++) begin
        send_read(base + k);
      end
    end
    for (int unsigned k = 0; k < WIN_WORDS; k++) begin
      send_write(base + k, background, polarity);
    end
    for (int unsigned k = 0; k < WIN_WORDS; k++) begin
      send_read(base + k);
      send_write(base + k, background, !polarity);
    end
    for (int unsigned k = WIN_WORDS; k > 0; k--) begin
      send_read(base + k - 1);
    end
  endtask

  // Window walk over at most max_windows windows (0 for the rest of the memory)
  task automatic window_walk_from(input int unsigned first_base, input int unsigned max_windows);
    int unsigned base;
    int unsigned last_base;
    last_base = words - WIN_WORDS;
    if (max_windows > 0 && first_base + (max_windows - 1) * WIN_SLIDE < last_base) begin
      last_base = first_base + (max_windows - 1) * WIN_SLIDE;
    end
    walk_active = 1'b1;
    last_progress = cycle;
    base = first_base;
    span_lo = base;
    span_hi = base + WIN_WORDS;
    span_valid = 1'b1;
    // The base is a physical address in either address mode.
    send(make_op(OP_WIN_OPEN, base, addr_mode_e'(rand64() % 2), BG_SOLID, 1'b0), 1'b1, '0);
    forever begin
      window_elements(base, base == first_base);
      send_fence();
      if (engine_stop) begin
        break;
      end
      span_lo = base;
      windows_done++;
      if (base >= last_base) begin
        send(make_op(OP_WIN_CLOSE, base, ADDR_COL_FAST, BG_SOLID, 1'b0), 1'b1, '0);
        break;
      end
      span_hi = base + WIN_WORDS + WIN_SLIDE;
      send(make_op(OP_WIN_SLIDE, base + WIN_SLIDE, ADDR_COL_FAST, BG_SOLID, 1'b0), 1'b1, '0);
      base += WIN_SLIDE;
    end
    if (!engine_stop) begin
      wait_returns();
      wait_idle("close");
      span_valid = 1'b0;
      check_memory("after the close");
    end
    walk_active = 1'b0;
  endtask

  task automatic window_walk(input int unsigned max_windows);
    window_walk_from(0, max_windows);
  endtask

  task automatic wait_idle(input string where);
    int unsigned waited;
    waited = 0;
    while (!sel.stat.test_idle) begin
      @(negedge clk);
      waited++;
      if (waited > IDLE_TIMEOUT) begin
        fail($sformatf("no test_idle after the %s", where));
      end
    end
    if (sel.stat.window_open) begin
      fail($sformatf("window still open after the %s", where));
    end
  endtask

  // Controller resynchronization after either reset
  task automatic resync();
    ctrl.resync = 1'b1;
    repeat (RESYNC_CYCLES) @(negedge clk);
    ctrl.resync = 1'b0;
    // The collar's flush ends a cycle later, as the engine's first op does in the top
    @(negedge clk);
    credits = QUEUE_DEPTH;
    expect_q.delete();
  endtask

  task automatic load_repair();
    chain_update = 1'b1;
    @(negedge clk);
    chain_update = 1'b0;
  endtask

  // One chain operation as the repair controller runs it: capture, one rotation of this
  // collar's segment with the new bits, update.
  repair_t tb_repair;

  task automatic chain_load(input repair_t value);
    repair_t captured;
    chain_ctrl.capture = 1'b1;
    @(negedge clk);
    chain_ctrl.capture = 1'b0;
    // One shift more than the segment has bits, for the collar's chain input flop
    for (int unsigned k = 0; k <= REPAIR_SEG_W; k++) begin
      if (k < REPAIR_SEG_W) begin
        captured[k] = sel_chain_out;
      end
      chain_ctrl.shift = 1'b1;
      chain_in = (k < REPAIR_SEG_W) ? value[k] : 1'b0;
      // The rotation is slow next to the traffic, as with sixteen collars on the chain.
      @(negedge clk);
      chain_ctrl.shift = 1'b0;
      repeat (rand_below(3)) @(negedge clk);
    end
    if (captured != tb_repair) begin
      fail($sformatf("chain capture 0x%0h, repair register 0x%0h", captured, tb_repair));
    end
    chain_update = 1'b1;
    @(negedge clk);
    chain_update = 1'b0;
    tb_repair = value;
    if (sel_repair.row0_en != value.row0_en || sel_repair.row1_en != value.row1_en) begin
      fail("repair outputs do not follow the update");
    end
  endtask

  function automatic int unsigned row_count();
    return words >> col_bits;
  endfunction

  function automatic repair_t with_row(input repair_t base, input int unsigned entry,
                                       input bit enable, input int unsigned row);
    repair_t value;
    value = base;
    if (entry == 0) begin
      value.row0_en = enable;
      value.row0 = MAX_ROW_W'(row);
    end else begin
      value.row1_en = enable;
      value.row1 = MAX_ROW_W'(row);
    end
    return value;
  endfunction

  task automatic pulse(input int unsigned which);
    case (which)
      0: ctrl.claim = 1'b1;
      1: ctrl.finish = 1'b1;
      default: ctrl.release_svc = 1'b1;
    endcase
    @(negedge clk);
    ctrl.claim = 1'b0;
    ctrl.finish = 1'b0;
    ctrl.release_svc = 1'b0;
  endtask

  // Controller reset alone: the collar restores the window on its own.
  task automatic controller_reset();
    engine_stop = 1'b1;
    resets_open += sel.stat.window_open;
    ctrl_reset = 1'b1;
    expect_q.delete();
    repeat (1 + rand_below(6)) @(negedge clk);
    ctrl_reset = 1'b0;
    resync();
    wait_idle("controller reset");
    span_valid = 1'b0;
    check_memory("after the own restore");
    engine_stop = 1'b0;
  endtask

  // Collar reset alone: the window is dropped and functional data is void.
  task automatic collar_reset();
    engine_stop = 1'b1;
    resets_open += sel.stat.window_open;
    repeat (rand_below(14)) #1ns;
    rst_n = 1'b0;
    forget_all();
    tb_loaded = 1'b0;
    tb_repair = '0;
    tb_mode = CM_SERVICE;
    ctrl_seen = '0;
    span_valid = 1'b0;
    expect_q.delete();
    @(posedge clk);
    if (sel.stat.window_open || sel.ready) begin
      fail("collar reset leaves the window open or ready high");
    end
    repeat (1 + rand_below(4)) @(negedge clk);
    rst_n = 1'b1;
    resync();
    repeat (rand_below(20)) @(negedge clk);
    load_repair();
    engine_stop = 1'b0;
  endtask

  // A walk cut short by one of the resets
  task automatic walk_with_reset(input bit memory_side, input int unsigned max_windows,
                                 input int unsigned cut);
    bit done;
    done = 1'b0;
    fork
      begin
        window_walk(max_windows);
        done = 1'b1;
      end
      begin
        repeat (cut) begin
          if (!done) @(negedge clk);
        end
        if (!done) begin
          if (memory_side) begin
            collar_reset();
          end else begin
            controller_reset();
          end
        end
      end
    join
  endtask

  // Tests
  function automatic int unsigned walk_windows(input int unsigned fallback);
    int unsigned value;
    if ($value$plusargs("windows=%d", value)) begin
      return value;
    end
    return fallback;
  endfunction

  // A full walk, then short walks from other bases as a repair window would open them
  task automatic test_window_walk();
    window_walk(walk_windows(0));
    for (int unsigned n = 0; n < 4; n++) begin
      window_walk_from(WIN_SLIDE * (1 + rand_below(words / WIN_SLIDE - 2)), 1 + rand_below(3));
    end
  endtask

  task automatic test_window_busy();
    load_pct = 100;
    window_pct = 75;
    window_walk(walk_windows(words > 1024 ? 64 : 0));
    if (steals == 0) begin
      fail("no steal under continuous traffic");
    end

    // The own restore steals its cycles too.
    for (int unsigned episode = 0; episode < 4; episode++) begin
      walk_with_reset(1'b0, 0, 20 + rand_below(600));
    end
    if (resets_open == 0) begin
      fail("no controller reset met an open window");
    end
  endtask

  // Every offset around the open, where save data is in flight, then random points
  task automatic test_window_rst(input bit memory_side);
    for (int unsigned load = 0; load <= 100; load += 50) begin
      for (int unsigned offset = 0; offset < 16; offset++) begin
        load_pct = load;
        walk_with_reset(memory_side, 2, offset);
      end
    end
    for (int unsigned episode = 0; episode < 8; episode++) begin
      load_pct = chance(50) ? 100 : 50;
      walk_with_reset(memory_side, 0, 20 + rand_below((episode < 4) ? 400 : 4_000));
    end
    if (resets_open < 8) begin
      fail($sformatf("only %0d resets met an open window", resets_open));
    end
    load_pct = 50;
    window_walk(walk_windows(words > 1024 ? 32 : 0));
  endtask

  // Repair window over one row: save the row, change the register while it is redirected,
  // restore it into its new place. A taken entry is first given back the same way, so the old
  // row's data returns to the array.
  task automatic repair_window(input repair_t value, input int unsigned row);
    int unsigned addr;
    addr = row << col_bits;
    span_lo = addr;
    span_hi = addr + (1 << col_bits);
    span_valid = 1'b1;
    send(make_op(OP_ROW_OPEN, addr, addr_mode_e'(rand64() % 2), BG_SOLID, 1'b0), 1'b1, '0);
    send_fence();
    chain_load(value);
    send(make_op(OP_WIN_CLOSE, addr, ADDR_COL_FAST, BG_SOLID, 1'b0), 1'b1, '0);
    wait_returns();
    wait_idle("repair window");
    span_valid = 1'b0;
    windows_done++;
    check_memory("after a repair window");
  endtask

  task automatic test_repair_window();
    window_pct = 90;
    for (int unsigned round = 0; round < 12; round++) begin
      int unsigned row;
      int unsigned entry;
      row = rand_below(row_count());
      if ((tb_repair.row0_en && (int'(tb_repair.row0) == row)) ||
          (tb_repair.row1_en && (int'(tb_repair.row1) == row))) begin
        continue;
      end
      if (!tb_repair.row0_en) begin
        entry = 0;
      end else if (!tb_repair.row1_en) begin
        entry = 1;
      end else begin
        entry = round % 2;
        repair_window(with_row(tb_repair, entry, 1'b0, 0),
                      entry == 0 ? int'(tb_repair.row0) : int'(tb_repair.row1));
      end
      repair_window(with_row(tb_repair, entry, 1'b1, row), row);
      repeat (rand_below(50)) @(negedge clk);
    end
    // A window walk over repaired rows
    window_walk(walk_windows(words > 1024 ? 32 : 0));
  endtask

  // Soft repair inside a walk: at a window boundary a row of the window takes a free spare
  // while it is redirected, and the window's elements run again before the slide.
  task automatic test_soft_walk();
    int unsigned base;
    int unsigned last_base;
    int unsigned repairs;
    window_pct = 75;
    last_base = words - WIN_WORDS;
    if (last_base > 64 * WIN_SLIDE) begin
      last_base = 64 * WIN_SLIDE;
    end
    walk_active = 1'b1;
    last_progress = cycle;
    base = 0;
    repairs = 0;
    span_lo = base;
    span_hi = base + WIN_WORDS;
    span_valid = 1'b1;
    send(make_op(OP_WIN_OPEN, base, ADDR_COL_FAST, BG_SOLID, 1'b0), 1'b1, '0);
    forever begin
      window_elements(base, base == 0);
      send_fence();
      if ((!tb_repair.row0_en || !tb_repair.row1_en) && chance(10)) begin
        int unsigned row;
        row = (base >> col_bits) + rand_below(WIN_WORDS >> col_bits);
        chain_load(with_row(tb_repair, tb_repair.row0_en ? 1 : 0, 1'b1, row));
        repairs++;
        window_elements(base, 1'b1);
        send_fence();
      end
      span_lo = base;
      windows_done++;
      if (base >= last_base) begin
        send(make_op(OP_WIN_CLOSE, base, ADDR_COL_FAST, BG_SOLID, 1'b0), 1'b1, '0);
        break;
      end
      span_hi = base + WIN_WORDS + WIN_SLIDE;
      send(make_op(OP_WIN_SLIDE, base + WIN_SLIDE, ADDR_COL_FAST, BG_SOLID, 1'b0), 1'b1, '0);
      base += WIN_SLIDE;
    end
    wait_returns();
    wait_idle("close");
    span_valid = 1'b0;
    walk_active = 1'b0;
    check_memory("after the walk with soft repairs");
    if (repairs == 0) begin
      fail("no soft repair in the walk");
    end
    $display("soft repairs %0d", repairs);
  endtask

  function automatic void mem_load_faults(input string path);
    case (dut_sel)
      0: g_dut[0].u_mem.load_faults(path);
      1: g_dut[1].u_mem.load_faults(path);
      default: g_dut[2].u_mem.load_faults(path);
    endcase
  endfunction

  // Stuck-at cells in six rows of the walk, in the macro and in the reference alike
  task automatic place_stuck_rows(input int unsigned last_base);
    string scratch;
    string path;
    int file;
    int unsigned rows;
    rows = (last_base + WIN_WORDS) >> col_bits;
    if (!$value$plusargs("scratch=%s", scratch)) begin
      fail("no +scratch= folder for the fault list");
      scratch = ".";
    end
    path = $sformatf("%s/collar_soft_walk_%s_s%0d.faults", scratch, DUT_NAMES[dut_sel], seed);
    file = $fopen(path, "w");
    if (file == 0) begin
      fail($sformatf("cannot write the fault list %s", path));
    end
    $fdisplay(file, "# stuck-at cells of memory %0d, written by the testbench", mem_index);
    while (faulty_rows.size() < 6) begin
      int unsigned row;
      int unsigned addr;
      int unsigned bit_index;
      logic value;
      row = 1 + rand_below(rows - 2);
      if (faulty_row(row << col_bits)) begin
        continue;
      end
      faulty_rows.push_back(row);
      addr = (row << col_bits) | rand_below(1 << col_bits);
      bit_index = rand_below(data_width);
      value = rand64() % 2 == 0;
      stuck_mask[addr][bit_index] = 1'b1;
      stuck_value[addr][bit_index] = value;
      $fdisplay(file, "%0d sa%0d 0x%0h.%0d", mem_index, value, addr, bit_index);
    end
    $fclose(file);
    mem_load_faults(path);
  endtask

  // The soft walk with stuck rows under traffic that reaches them: a window that holds a faulty
  // row repairs it while a spare is free. Functional reads, test reads and the array are checked
  // against the reference, which takes nothing from the collar.
  task automatic test_soft_walk_writes();
    int unsigned base;
    int unsigned last_base;
    int unsigned repairs;
    window_pct = 75;
    last_base = words - WIN_WORDS;
    if (last_base > 64 * WIN_SLIDE) begin
      last_base = 64 * WIN_SLIDE;
    end
    for (int unsigned addr = 0; addr < MAX_WORDS; addr++) begin
      ref_word[addr] = last_write[addr] & data_mask;
      stuck_mask[addr] = '0;
      stuck_value[addr] = '0;
      ref_redirected[addr] = 1'b0;
      save_due[addr] = 1'b0;
      restore_due[addr] = 1'b0;
    end
    for (int unsigned slot = SPARE_BASE; slot < SPARE_BASE + 8; slot++) begin
      ref_word[slot] = '0;
    end
    place_stuck_rows(last_base);
    follow = 1'b1;

    walk_active = 1'b1;
    last_progress = cycle;
    base = 0;
    repairs = 0;
    span_lo = base;
    span_hi = base + WIN_WORDS;
    span_valid = 1'b1;
    ref_window_op(OP_WIN_OPEN, base);
    send(make_op(OP_WIN_OPEN, base, ADDR_COL_FAST, BG_SOLID, 1'b0), 1'b1, '0);
    forever begin
      window_elements(base, base == 0);
      send_fence();
      for (int unsigned k = 0; k < WIN_WORDS; k += 1 << col_bits) begin
        int unsigned row;
        row = (base + k) >> col_bits;
        if (faulty_row(base + k) && (!tb_repair.row0_en || !tb_repair.row1_en) &&
            !(tb_repair.row0_en && int'(tb_repair.row0) == row) &&
            !(tb_repair.row1_en && int'(tb_repair.row1) == row)) begin
          chain_load(with_row(tb_repair, tb_repair.row0_en ? 1 : 0, 1'b1, row));
          repairs++;
          window_elements(base, 1'b1);
          send_fence();
        end
      end
      span_lo = base;
      windows_done++;
      if (base >= last_base) begin
        ref_window_op(OP_WIN_CLOSE, base);
        send(make_op(OP_WIN_CLOSE, base, ADDR_COL_FAST, BG_SOLID, 1'b0), 1'b1, '0);
        break;
      end
      span_hi = base + WIN_WORDS + WIN_SLIDE;
      ref_window_op(OP_WIN_SLIDE, base + WIN_SLIDE);
      send(make_op(OP_WIN_SLIDE, base + WIN_SLIDE, ADDR_COL_FAST, BG_SOLID, 1'b0), 1'b1, '0);
      base += WIN_SLIDE;
    end
    wait_returns();
    wait_idle("close");
    span_valid = 1'b0;
    walk_active = 1'b0;
    check_memory("after the walk with soft repairs");
    if (repairs != 2) begin
      fail($sformatf("%0d soft repairs in the walk, expected both spares taken", repairs));
    end
    if (read_due.size() != 0) begin
      fail($sformatf("%0d test reads reached the macro and never returned", read_due.size()));
    end
    $display("soft repairs %0d, faulty rows %0d", repairs, faulty_rows.size());
    $display("functional writes %0d and reads %0d in the faulty rows", faulty_writes,
             faulty_reads);
    if (faulty_writes == 0 || faulty_reads == 0) begin
      fail("no functional write or read reached a faulty row");
    end
  endtask

  // Claim, test ops, finish, dirty traffic and release, as before the windows
  task automatic test_offline_regress();
    int unsigned written[$];
    for (int unsigned round = 0; round < 3; round++) begin
      written.delete();
      load_pct = round == 2 ? 100 : 50;
      // The claim lands in ctrl_q, owned_q follows one cycle later when a functional read
      // was accepted in the claim's cycle, and stat_q shows it a cycle after that.
      pulse(0);
      repeat (3) @(negedge clk);
      if (!sel.stat.owned) begin
        fail("not owned three cycles after the claim");
      end
      for (int unsigned n = 0; n < 200; n++) begin
        int unsigned index;
        int unsigned addr;
        addr_mode_e addr_mode;
        bg_e background;
        logic polarity;
        index = rand_below(chance(5) ? MAX_WORDS : words);
        addr_mode = addr_mode_e'(rand64() % 2);
        addr = (addr_mode == ADDR_ROW_FAST && index < words) ? row_fast(index) : index;
        background = bg_e'(rand_below(4));
        polarity = rand64() % 2 == 0;
        if (chance(5)) begin
          // An op for other memories only
          test_op_t other;
          other = make_op(OP_WRITE, index, addr_mode, background, polarity);
          other.mask[mem_index] = 1'b0;
          send(other, 1'b0, '0);
        end else if (chance(50) || written.size() == 0) begin
          send(make_op(OP_WRITE, index, addr_mode, background, polarity), 1'b1, '0);
          if (index < words) begin
            test_data[addr] = pattern(background, polarity, addr);
            known_bits[addr] = '0;
            written.push_back(addr);
          end
        end else begin
          addr = written[rand_below(written.size())];
          // Reads name the word through either address mode.
          if (chance(50)) begin
            send(make_op(OP_READ, addr, ADDR_COL_FAST, BG_SOLID, 1'b0), 1'b1, test_data[addr]);
          end else begin
            int unsigned row_w;
            row_w = addr_bits - col_bits;
            index = ((addr & ((1 << col_bits) - 1)) << row_w) | (addr >> col_bits);
            send(make_op(OP_READ, index, ADDR_ROW_FAST, BG_SOLID, 1'b0), 1'b1, test_data[addr]);
          end
        end
      end
      send_fence();
      foreach (written[i]) begin
        if (mem_peek(written[i]) !== test_data[written[i]]) begin
          fail($sformatf("test write missing at 0x%0h", written[i]));
        end
      end
      pulse(1);
      repeat (200) @(negedge clk);
      if (round == 1) begin
        // A claim of a dirty memory
        pulse(0);
        repeat (20) @(negedge clk);
        pulse(1);
        repeat (20) @(negedge clk);
      end
      pulse(2);
      repeat (200) @(negedge clk);
      check_memory("after the release");
    end
  endtask

  // Main
  initial begin
    int unsigned value;
    bit chosen;

    failed = 1'b0;
    cycle = 0;
    rst_n = 1'b0;
    ctrl_reset = 1'b0;
    engine_op = '0;
    ctrl = '0;
    ctrl_seen = '0;
    reset_seen = 1'b0;
    chain_update = 1'b0;
    chain_ctrl = '0;
    chain_in = 1'b0;
    tb_repair = '0;
    func_req = 1'b0;
    func_we = 1'b0;
    func_addr = '0;
    func_wdata = '0;
    func_bmask = '0;
    req_active = 1'b0;
    traffic_on = 1'b0;
    tb_mode = CM_SERVICE;
    tb_loaded = 1'b0;
    span_valid = 1'b0;
    credits = QUEUE_DEPTH;
    engine_stop = 1'b0;
    walk_active = 1'b0;
    max_wait = 0;
    steals = 0;
    shadow_xfers = 0;
    func_xfers = 0;
    read_checks = 0;
    beat_checks = 0;
    windows_done = 0;
    resets_open = 0;
    wait_count = 0;
    rsp_read_q = 1'b0;
    rsp_err_q = 1'b0;
    rsp_refused_read_q = 1'b0;

    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "window_walk_256x8";
    end
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    rng_state = 64'h9E37_79B9_7F4A_7C15 ^ (64'(seed) << 1);
    if (rng_state == '0) begin
      rng_state = 64'h1;
    end
    void'(rand64());
    traffic_rng_state = rand64() | 64'h1;
    load_pct = 50;
    if ($value$plusargs("load=%d", value)) begin
      load_pct = value;
    end
    window_pct = 50;

    // Geometry from the name's suffix, or +mem=N
    chosen = 1'b0;
    dut_sel = 1;
    for (int unsigned k = 0; k < NUM_DUTS; k++) begin
      string suffix;
      suffix = {"_", DUT_NAMES[k]};
      if (test_name.len() > suffix.len() &&
          test_name.substr(test_name.len() - suffix.len(), test_name.len() - 1) == suffix) begin
        dut_sel = k;
        test_name = test_name.substr(0, test_name.len() - suffix.len() - 1);
        chosen = 1'b1;
      end
    end
    if (!chosen && $value$plusargs("mem=%d", value)) begin
      chosen = 1'b0;
      for (int unsigned k = 0; k < NUM_DUTS; k++) begin
        if (DUT_MEMS[k] == value) begin
          dut_sel = k;
          chosen = 1'b1;
        end
      end
      if (!chosen) begin
        fail($sformatf("+mem=%0d has no collar in this testbench", value));
      end
    end
    mem_index = DUT_MEMS[dut_sel];
    addr_bits = int'(GEOM_MIXED[mem_index].addr_bits);
    data_width = int'(GEOM_MIXED[mem_index].data_width);
    col_bits = int'(GEOM_MIXED[mem_index].col_bits);
    words = 1 << addr_bits;
    data_mask = (data_width >= MAX_DATA_W) ? '1 : ((MAX_DATA_W'(1) << data_width) - 1'b1);
    $display("test %s on memory %0d (%s), seed %0d, load %0d%%", test_name, mem_index,
             DUT_NAMES[dut_sel], seed, load_pct);

    // Random contents, known to the scoreboard. The backdoor goes through the macro's repair
    // inputs, so it waits for a clock edge in reset. At time zero a two-state simulator can see
    // a random repair there, because rst_n starts low without a falling edge.
    repeat (3) @(negedge clk);
    forget_all();
    for (int unsigned addr = 0; addr < words; addr++) begin
      last_write[addr] = rand64() & data_mask;
      known_bits[addr] = data_mask;
      mem_poke(addr, last_write[addr]);
    end

    rst_n = 1'b1;
    resync();
    load_repair();
    traffic_on = 1'b1;
    repeat (20) @(negedge clk);

    case (test_name)
      "window_walk": test_window_walk();
      "window_busy": test_window_busy();
      "window_rst_ctrl": test_window_rst(1'b0);
      "window_rst_mem": test_window_rst(1'b1);
      "offline_regress": test_offline_regress();
      "repair_window": test_repair_window();
      "soft_walk": test_soft_walk();
      "soft_walk_writes": test_soft_walk_writes();
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    traffic_on = 1'b0;
    repeat (10) @(negedge clk);
    if (sel.stat.window_open || !sel.stat.test_idle) begin
      fail("collar not idle at the end");
    end
    check_memory("at the end");
    if (func_xfers == 0 || read_checks == 0) begin
      fail("no functional traffic was checked");
    end
    $display("%0d cycles, windows %0d, transfers %0d (%0d from the shadow)", cycle, windows_done,
             func_xfers, shadow_xfers);
    $display("reads checked %0d, beats checked %0d", read_checks, beat_checks);
    $display("longest functional wait %0d cycles, test accesses beside a request %0d", max_wait,
             steals);
    $display("resets with a window open %0d", resets_open);
    $display("TEST PASSED");
    $finish;
  end

endmodule
