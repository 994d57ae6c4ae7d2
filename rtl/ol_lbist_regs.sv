// Register file of the logic BIST block, shared by the APB4 slave and the TAP.
// We decode every access one cycle before it executes, as ol_apb does: an APB transfer in its
// setup phase and a TAP request in any other cycle, so one access runs per cycle and a TAP
// request waits at most one cycle. START is checked here against the configuration and table as
// they stand, and the run itself is left to the sequencer, which reports back through result_i.

`include "ol_assert.svh"

module ol_lbist_regs
  import ol_lbist_pkg::*;
  import ol_pkg::REG_ADDR_W;
  import ol_pkg::REG_DATA_W;
  import ol_pkg::REG_STRB_W;
  import ol_pkg::host_req_t;
  import ol_pkg::host_rsp_t;
#(
    parameter int unsigned CHAINS = 64
) (
    input logic clk_i,
    input logic rst_ni,

    // APB4
    input  logic                  psel_i,
    input  logic                  penable_i,
    input  logic                  pwrite_i,
    input  logic [REG_ADDR_W-1:0] paddr_i,
    input  logic [REG_DATA_W-1:0] pwdata_i,
    input  logic [REG_STRB_W-1:0] pstrb_i,
    input  logic [           2:0] pprot_i,
    output logic                  pready_o,
    output logic [REG_DATA_W-1:0] prdata_o,
    output logic                  pslverr_o,

    // TAP access
    input  host_req_t tap_req_i,
    output host_rsp_t tap_rsp_o,

    // Synchronized test mode strap
    input logic test_mode_i,

    // Configuration and commands
    output lbist_cfg_t              cfg_o,
    output logic       [CHAINS-1:0] mask_o,
    output logic                    start_o,
    output logic                    abort_o,
    output logic                    ext_enable_o,

    // Interval table
    input  logic       [INTERVAL_W-1:0] table_index_i,
    output interval_t                   table_entry_o,
    input  sig_write_t                  sig_write_i,

    // Sequencer and clock controller state
    input run_result_t result_i,
    input logic        busy_i,
    input logic        pending_i,
    input logic        ext_active_i,
    input logic        proto_err_i,

    // Interrupts
    output logic irq_done_o,
    output logic irq_fail_o
);

  localparam int unsigned WORD_BYTES = REG_STRB_W;
  localparam int unsigned IRQ_W = 2;
  localparam int unsigned MASK_WORDS = CHAINS / REG_DATA_W;
  localparam int unsigned MASK_SLOTS = MAX_CHAINS / REG_DATA_W;
  localparam int unsigned MASK_IDX_W = $clog2(MASK_SLOTS);

  // Field positions
  localparam int unsigned CTRL_START = 0;
  localparam int unsigned CTRL_ABORT = 1;

  localparam int unsigned STATUS_BUSY = 0;
  localparam int unsigned STATUS_PENDING = 1;
  localparam int unsigned STATUS_VERDICT = 4;
  localparam int unsigned STATUS_FAIL_VALID = 8;
  localparam int unsigned STATUS_FAIL_INTERVAL = 12;
  localparam int unsigned STATUS_REFUSAL = 16;
  localparam int unsigned STATUS_ISO_TIMEOUT = 20;
  localparam int unsigned STATUS_RST_TIMEOUT = 21;

  localparam int unsigned IRQ_DONE = 0;
  localparam int unsigned IRQ_FAIL = 1;

  localparam int unsigned EXT_ENABLE = 0;
  localparam int unsigned EXT_ACTIVE = 1;
  localparam int unsigned EXT_PROTO_ERR = 2;
  localparam int unsigned EXT_TEST_MODE = 3;

  localparam int unsigned CFG_LENGTH = 0;
  localparam int unsigned CFG_PULSES = 16;
  localparam int unsigned CFG_SETTLE = 20;
  localparam int unsigned CFG_DIVIDE = 24;

  localparam int unsigned RANGE_FIRST = 0;
  localparam int unsigned RANGE_LAST = 8;

  // Registers
  typedef enum logic [3:0] {
    REG_NONE,
    REG_ID,
    REG_CTRL,
    REG_STATUS,
    REG_IRQ_STATUS,
    REG_IRQ_ENABLE,
    REG_EXT,
    REG_CFG,
    REG_RANGE,
    REG_ISO_TIMEOUT,
    REG_RST_TIMEOUT,
    REG_MASK,
    REG_SEED,
    REG_COUNT,
    REG_EXPECTED,
    REG_ACTUAL
  } reg_e;

  // Decoded access, one cycle ahead of its execution
  typedef struct packed {
    logic                  valid;
    logic                  from_tap;
    logic                  write;
    reg_e                  kind;
    logic [INTERVAL_W-1:0] index;
    logic [REG_DATA_W-1:0] wdata;
    logic [REG_STRB_W-1:0] strb;
    logic                  refused;
  } access_t;

  function automatic reg_e decode_kind(input logic [REG_ADDR_W-1:0] addr);
    reg_e kind;
    kind = REG_NONE;
    if (addr[11:8] == LB_TABLE[11:8] && addr[1:0] == 2'b00) begin
      unique case (addr[3:2])
        2'd0:    kind = REG_SEED;
        2'd1:    kind = REG_COUNT;
        2'd2:    kind = REG_EXPECTED;
        default: kind = REG_ACTUAL;
      endcase
    end else if (addr[11:4] == LB_MASK0[11:4] && addr[1:0] == 2'b00) begin
      kind = REG_MASK;
    end else begin
      unique case (addr)
        LB_ID:          kind = REG_ID;
        LB_CTRL:        kind = REG_CTRL;
        LB_STATUS:      kind = REG_STATUS;
        LB_IRQ_STATUS:  kind = REG_IRQ_STATUS;
        LB_IRQ_ENABLE:  kind = REG_IRQ_ENABLE;
        LB_EXT:         kind = REG_EXT;
        LB_CFG:         kind = REG_CFG;
        LB_RANGE:       kind = REG_RANGE;
        LB_ISO_TIMEOUT: kind = REG_ISO_TIMEOUT;
        LB_RST_TIMEOUT: kind = REG_RST_TIMEOUT;
        default:        kind = REG_NONE;
      endcase
    end
    return kind;
  endfunction

  // Refusals that depend on the access alone
  function automatic access_t decode(
      input logic from_tap, input logic write, input logic [REG_ADDR_W-1:0] addr,
      input logic [REG_DATA_W-1:0] wdata, input logic [REG_STRB_W-1:0] strb);
    access_t access;
    access.valid = 1'b1;
    access.from_tap = from_tap;
    access.write = write;
    access.kind = decode_kind(addr);
    access.index = (access.kind == REG_MASK) ? INTERVAL_W'(addr[3:2]) : addr[7:4];
    access.wdata = wdata;
    access.strb = strb;
    access.refused = (access.kind == REG_NONE) ||
        (write && (access.kind inside {REG_ID, REG_STATUS, REG_ACTUAL})) ||
        (write && (access.kind inside {REG_CTRL, REG_EXT}) && (strb != '1)) ||
        (write && (access.kind == REG_EXT) && !from_tap);
    return access;
  endfunction

  // Registers that a run reads
  function automatic logic held_while_busy(input reg_e kind);
    return kind inside {REG_CFG, REG_RANGE, REG_ISO_TIMEOUT, REG_RST_TIMEOUT, REG_MASK, REG_SEED,
                        REG_COUNT, REG_EXPECTED};
  endfunction

  // Byte lanes of a read-write register
  function automatic logic [REG_DATA_W-1:0] merge_bytes(input logic [REG_DATA_W-1:0] old_word,
                                                        input logic [REG_DATA_W-1:0] wdata,
                                                        input logic [REG_STRB_W-1:0] strb);
    logic [REG_DATA_W-1:0] word;
    word = old_word;
    for (int unsigned lane = 0; lane < WORD_BYTES; lane++) begin
      if (strb[lane]) begin
        word[8*lane+:8] = wdata[8*lane+:8];
      end
    end
    return word;
  endfunction

  // Source of the next access
  logic    apb_setup;
  logic    apb_access;
  logic    apb_held;
  logic    apb_late;
  logic    tap_waiting;
  logic    tap_taken_q;
  logic    load_tap;
  access_t apb_decoded;
  access_t tap_decoded;
  access_t acc_q;
  access_t acc_d;
  access_t acc;

  assign apb_setup = psel_i && !penable_i;
  assign apb_access = psel_i && penable_i;
  assign apb_held = acc_q.valid && !acc_q.from_tap;
  assign tap_waiting = tap_req_i.valid && !tap_taken_q;
  assign load_tap = !apb_setup && tap_waiting;

  assign apb_decoded = decode(1'b0, pwrite_i, paddr_i, pwdata_i, pstrb_i);
  assign tap_decoded = decode(
      1'b1, tap_req_i.write, tap_req_i.addr, tap_req_i.wdata, tap_req_i.strb
  );

  always_comb begin
    acc_d = apb_setup ? apb_decoded : tap_decoded;
    acc_d.valid = apb_setup || load_tap;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_q <= '0;
      tap_taken_q <= 1'b0;
    end else begin
      acc_q <= acc_d;
      tap_taken_q <= tap_req_i.valid && (tap_taken_q || load_tap);
    end
  end

  // An access phase whose setup phase fell into the reset was never decoded. It executes from
  // the bus directly, so that pready_o stays high at every cycle outside reset.
  assign apb_late = apb_access && !apb_held;
  assign acc = apb_late ? apb_decoded : acc_q;

  // Execution
  logic apb_exec;
  logic tap_exec;
  logic exec;

  assign apb_exec = apb_access && rst_ni;
  assign tap_exec = acc_q.valid && acc_q.from_tap;
  assign exec = apb_exec || tap_exec;

  // A START accepted in the cycle before raises busy_i one cycle later, so it counts as busy.
  logic start_q;
  logic busy;

  assign busy = busy_i || start_q;

  // Refusals that depend on the state
  logic ext_enable_q;
  logic busy_refused;
  logic ext_refused;
  logic refused;
  logic write_ok;
  reg_e write_kind;

  assign busy_refused = busy && held_while_busy(acc.kind);
  assign ext_refused = (acc.kind == REG_EXT) && acc.wdata[EXT_ENABLE] && (!test_mode_i || busy);
  assign refused = acc.refused || (acc.write && (busy_refused || ext_refused));
  assign write_ok = exec && acc.write && !refused;
  assign write_kind = write_ok ? acc.kind : REG_NONE;

  // Configuration
  lbist_cfg_t                  cfg_q;
  logic       [REG_DATA_W-1:0] cfg_word;
  logic       [REG_DATA_W-1:0] range_word;
  logic       [REG_DATA_W-1:0] cfg_merged;
  logic       [REG_DATA_W-1:0] range_merged;
  logic       [REG_DATA_W-1:0] iso_merged;
  logic       [REG_DATA_W-1:0] rst_merged;

  always_comb begin
    cfg_word = '0;
    cfg_word[CFG_LENGTH+:LENGTH_W] = cfg_q.length;
    cfg_word[CFG_PULSES+:PULSES_W] = cfg_q.pulses;
    cfg_word[CFG_SETTLE+:SETTLE_W] = cfg_q.settle;
    cfg_word[CFG_DIVIDE+:DIVIDE_W] = cfg_q.divide;

    range_word = '0;
    range_word[RANGE_FIRST+:INTERVAL_W] = cfg_q.first;
    range_word[RANGE_LAST+:INTERVAL_W] = cfg_q.last;
  end

  assign cfg_merged   = merge_bytes(cfg_word, acc.wdata, acc.strb);
  assign range_merged = merge_bytes(range_word, acc.wdata, acc.strb);
  assign iso_merged   = merge_bytes(REG_DATA_W'(cfg_q.iso_timeout), acc.wdata, acc.strb);
  assign rst_merged   = merge_bytes(REG_DATA_W'(cfg_q.rst_timeout), acc.wdata, acc.strb);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q.length <= LENGTH_RESET;
      cfg_q.pulses <= PULSES_RESET;
      cfg_q.settle <= SETTLE_RESET;
      cfg_q.divide <= DIVIDE_RESET;
      cfg_q.first <= '0;
      cfg_q.last <= '0;
      cfg_q.iso_timeout <= TIMEOUT_RESET;
      cfg_q.rst_timeout <= TIMEOUT_RESET;
    end else begin
      if (write_kind == REG_CFG) begin
        cfg_q.length <= cfg_merged[CFG_LENGTH+:LENGTH_W];
        cfg_q.pulses <= cfg_merged[CFG_PULSES+:PULSES_W];
        cfg_q.settle <= cfg_merged[CFG_SETTLE+:SETTLE_W];
        cfg_q.divide <= cfg_merged[CFG_DIVIDE+:DIVIDE_W];
      end
      if (write_kind == REG_RANGE) begin
        cfg_q.first <= range_merged[RANGE_FIRST+:INTERVAL_W];
        cfg_q.last  <= range_merged[RANGE_LAST+:INTERVAL_W];
      end
      if (write_kind == REG_ISO_TIMEOUT) begin
        cfg_q.iso_timeout <= iso_merged[TIMEOUT_W-1:0];
      end
      if (write_kind == REG_RST_TIMEOUT) begin
        cfg_q.rst_timeout <= rst_merged[TIMEOUT_W-1:0];
      end
    end
  end

  assign cfg_o = cfg_q;

  // Static mask, one word per 32 chains of the build
  logic [MASK_SLOTS-1:0][REG_DATA_W-1:0] mask_words;
  logic [MASK_IDX_W-1:0]                 mask_index;
  logic [REG_DATA_W-1:0]                 mask_merged;

  assign mask_index  = acc.index[MASK_IDX_W-1:0];
  assign mask_merged = merge_bytes(mask_words[mask_index], acc.wdata, acc.strb);

  for (genvar word = 0; word < MASK_SLOTS; word++) begin : g_mask
    if (word < MASK_WORDS) begin : g_used
      logic [REG_DATA_W-1:0] word_q;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          word_q <= '0;
        end else if (write_kind == REG_MASK && mask_index == MASK_IDX_W'(word)) begin
          word_q <= mask_merged;
        end
      end

      assign mask_words[word] = word_q;
    end else begin : g_absent
      assign mask_words[word] = '0;
    end
  end

  assign mask_o = mask_words[MASK_WORDS-1:0];

  // Interval table
  interval_t                  table_q         [INTERVALS];
  logic      [    MISR_W-1:0] actual_q        [INTERVALS];
  interval_t                  entry;
  logic      [REG_DATA_W-1:0] seed_merged;
  logic      [REG_DATA_W-1:0] count_merged;
  logic      [REG_DATA_W-1:0] expected_merged;

  assign entry = table_q[acc.index];
  assign seed_merged = merge_bytes(entry.seed, acc.wdata, acc.strb);
  assign count_merged = merge_bytes(REG_DATA_W'(entry.count), acc.wdata, acc.strb);
  assign expected_merged = merge_bytes(entry.expected, acc.wdata, acc.strb);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned interval = 0; interval < INTERVALS; interval++) begin
        table_q[interval]  <= '0;
        actual_q[interval] <= '0;
      end
    end else begin
      for (int unsigned interval = 0; interval < INTERVALS; interval++) begin
        if (acc.index == INTERVAL_W'(interval)) begin
          if (write_kind == REG_SEED) begin
            table_q[interval].seed <= seed_merged;
          end
          if (write_kind == REG_COUNT) begin
            table_q[interval].count <= count_merged[COUNT_W-1:0];
          end
          if (write_kind == REG_EXPECTED) begin
            table_q[interval].expected <= expected_merged;
          end
        end
        if (sig_write_i.write && sig_write_i.interval == INTERVAL_W'(interval)) begin
          actual_q[interval] <= sig_write_i.signature;
        end
      end
    end
  end

  assign table_entry_o = table_q[table_index_i];

  // START check, lowest code first
  logic                     ctrl_write;
  logic                     start_write;
  logic                     abort_write;
  logic     [INTERVALS-1:0] in_range;
  logic     [INTERVALS-1:0] count_zero;
  logic     [INTERVALS-1:0] seed_zero;
  refusal_e                 refusal;

  assign ctrl_write  = (write_kind == REG_CTRL);
  assign start_write = ctrl_write && acc.wdata[CTRL_START];
  assign abort_write = ctrl_write && acc.wdata[CTRL_ABORT];

  always_comb begin
    in_range = ({INTERVALS{1'b1}} << cfg_q.first) &
        ({INTERVALS{1'b1}} >> (INTERVAL_W'(INTERVALS - 1) - cfg_q.last));
    for (int unsigned interval = 0; interval < INTERVALS; interval++) begin
      count_zero[interval] = (table_q[interval].count == '0);
      seed_zero[interval]  = (table_q[interval].seed == '0);
    end

    if (busy) begin
      refusal = REFUSE_BUSY;
    end else if (ext_enable_q || ext_active_i) begin
      refusal = REFUSE_EXT;
    end else if (pending_i) begin
      refusal = REFUSE_PENDING;
    end else if (acc.wdata[CTRL_ABORT]) begin
      refusal = REFUSE_ABORT;
    end else if (cfg_q.length == '0 || cfg_q.length > LENGTH_W'(MAX_LENGTH)) begin
      refusal = REFUSE_LENGTH;
    end else if (cfg_q.pulses == '0 || cfg_q.pulses > PULSES_W'(MAX_PULSES)) begin
      refusal = REFUSE_PULSES;
    end else if (cfg_q.settle == '0) begin
      refusal = REFUSE_SETTLE;
    end else if (!divide_legal(cfg_q.divide)) begin
      refusal = REFUSE_DIVIDE;
    end else if (cfg_q.first > cfg_q.last) begin
      refusal = REFUSE_RANGE;
    end else if ((in_range & count_zero) != '0) begin
      refusal = REFUSE_COUNT;
    end else if ((in_range & seed_zero) != '0) begin
      refusal = REFUSE_SEED;
    end else begin
      refusal = REFUSE_NONE;
    end
  end

  // Commands
  // An ABORT in the cycle after another one adds nothing, so it gives no pulse and abort_o
  // stays a one-cycle pulse.
  logic start_accept;
  logic abort_q;

  assign start_accept = start_write && (refusal == REFUSE_NONE);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_q <= 1'b0;
      abort_q <= 1'b0;
    end else begin
      start_q <= start_accept;
      abort_q <= abort_write && !abort_q;
    end
  end

  assign start_o = start_q;
  assign abort_o = abort_q;

  // Run status
  // A done pulse with no verdict closes a reset sequence or an external-mode entry that went
  // well, which neither changes STATUS nor raises done.
  typedef struct packed {
    verdict_e              verdict;
    logic                  fail_valid;
    logic [INTERVAL_W-1:0] fail_interval;
    refusal_e              refusal;
    logic                  iso_timeout;
    logic                  rst_timeout;
  } status_t;

  status_t status_q;
  logic    done_event;
  logic    fail_event;

  assign done_event = result_i.done && (result_i.verdict != VERDICT_NONE);
  assign fail_event = done_event && (result_i.verdict inside {VERDICT_FAIL, VERDICT_TIMEOUT});

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      status_q <= '0;
    end else begin
      if (start_write) begin
        status_q.refusal <= refusal;
      end
      if (start_accept) begin
        status_q.verdict <= VERDICT_NONE;
        status_q.fail_valid <= 1'b0;
        status_q.fail_interval <= '0;
        status_q.iso_timeout <= 1'b0;
        status_q.rst_timeout <= 1'b0;
      end
      if (done_event) begin
        status_q.verdict <= result_i.verdict;
        status_q.fail_valid <= result_i.fail_valid;
        status_q.fail_interval <= result_i.fail_interval;
        status_q.iso_timeout <= result_i.iso_timeout;
        status_q.rst_timeout <= result_i.rst_timeout;
      end
    end
  end

  // External mode control
  logic ext_write;
  logic entry_timeout;
  logic proto_err_q;

  assign ext_write = (write_kind == REG_EXT);
  assign entry_timeout = result_i.done && result_i.iso_timeout && ext_enable_q && !busy_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ext_enable_q <= 1'b0;
      proto_err_q  <= 1'b0;
    end else begin
      // The strap falling ends external mode, so the request goes with it
      if (entry_timeout || !test_mode_i) begin
        ext_enable_q <= 1'b0;
      end else if (ext_write) begin
        ext_enable_q <= acc.wdata[EXT_ENABLE];
      end
      proto_err_q <= proto_err_i || (proto_err_q && !(ext_write && acc.wdata[EXT_PROTO_ERR]));
    end
  end

  assign ext_enable_o = ext_enable_q;

  // Interrupts, events win over a clear in the same cycle
  logic [IRQ_W-1:0] irq_status_q;
  logic [IRQ_W-1:0] irq_status_d;
  logic [IRQ_W-1:0] irq_enable_q;
  logic [IRQ_W-1:0] irq_enable_d;
  logic [IRQ_W-1:0] irq_q;

  always_comb begin
    irq_status_d = irq_status_q;
    irq_enable_d = irq_enable_q;
    if (write_kind == REG_IRQ_STATUS && acc.strb[0]) begin
      irq_status_d &= ~acc.wdata[IRQ_W-1:0];
    end
    if (write_kind == REG_IRQ_ENABLE && acc.strb[0]) begin
      irq_enable_d = acc.wdata[IRQ_W-1:0];
    end
    irq_status_d[IRQ_DONE] |= done_event;
    irq_status_d[IRQ_FAIL] |= fail_event;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q <= '0;
      irq_enable_q <= '0;
      irq_q <= '0;
    end else begin
      irq_status_q <= irq_status_d;
      irq_enable_q <= irq_enable_d;
      irq_q <= irq_status_d & irq_enable_d;
    end
  end

  assign irq_done_o = irq_q[IRQ_DONE];
  assign irq_fail_o = irq_q[IRQ_FAIL];

  // Read words
  logic [REG_DATA_W-1:0] status_word;
  logic [REG_DATA_W-1:0] ext_word;
  logic [REG_DATA_W-1:0] read_word;

  always_comb begin
    status_word = '0;
    status_word[STATUS_BUSY] = busy;
    status_word[STATUS_PENDING] = pending_i;
    status_word[STATUS_VERDICT+:$bits(verdict_e)] = status_q.verdict;
    status_word[STATUS_FAIL_VALID] = status_q.fail_valid;
    status_word[STATUS_FAIL_INTERVAL+:INTERVAL_W] = status_q.fail_interval;
    status_word[STATUS_REFUSAL+:$bits(refusal_e)] = status_q.refusal;
    status_word[STATUS_ISO_TIMEOUT] = status_q.iso_timeout;
    status_word[STATUS_RST_TIMEOUT] = status_q.rst_timeout;

    ext_word = '0;
    ext_word[EXT_ENABLE] = ext_enable_q;
    ext_word[EXT_ACTIVE] = ext_active_i;
    ext_word[EXT_PROTO_ERR] = proto_err_q;
    ext_word[EXT_TEST_MODE] = test_mode_i;
  end

  always_comb begin
    unique case (acc.kind)
      REG_ID:          read_word = LBIST_ID;
      REG_STATUS:      read_word = status_word;
      REG_IRQ_STATUS:  read_word = REG_DATA_W'(irq_status_q);
      REG_IRQ_ENABLE:  read_word = REG_DATA_W'(irq_enable_q);
      REG_EXT:         read_word = ext_word;
      REG_CFG:         read_word = cfg_word;
      REG_RANGE:       read_word = range_word;
      REG_ISO_TIMEOUT: read_word = REG_DATA_W'(cfg_q.iso_timeout);
      REG_RST_TIMEOUT: read_word = REG_DATA_W'(cfg_q.rst_timeout);
      REG_MASK:        read_word = mask_words[mask_index];
      REG_SEED:        read_word = entry.seed;
      REG_COUNT:       read_word = REG_DATA_W'(entry.count);
      REG_EXPECTED:    read_word = entry.expected;
      REG_ACTUAL:      read_word = actual_q[acc.index];
      default:         read_word = '0;
    endcase
  end

  // Responses
  host_rsp_t tap_rsp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tap_rsp_q <= '0;
    end else begin
      tap_rsp_q.done  <= tap_exec;
      tap_rsp_q.err   <= tap_exec && refused;
      tap_rsp_q.rdata <= (tap_exec && !acc.write && !refused) ? read_word : '0;
    end
  end

  assign tap_rsp_o = tap_rsp_q;
  assign pready_o  = rst_ni;
  assign prdata_o  = (apb_exec && !acc.write && !refused) ? read_word : '0;
  assign pslverr_o = apb_exec && refused;

  // PPROT is ignored, and the unused bits of a merged word belong to no field
  logic unused_bits;
  assign unused_bits = ^{pprot_i, acc.valid, acc.from_tap, cfg_merged, range_merged, iso_merged,
                         rst_merged, count_merged};

  // APB protocol as seen from the slave
  `OL_ASSERT(a_setup_then_access, apb_setup |=> apb_access, clk_i, rst_ni)
  `OL_ASSERT(a_access_stable, apb_setup |=> $stable({pwrite_i, paddr_i, pwdata_i, pstrb_i}), clk_i,
             rst_ni)
  `OL_ASSERT(a_access_decoded, apb_access && !apb_late |-> $past(apb_setup), clk_i, rst_ni)

  // TAP requests
  `OL_ASSERT(a_tap_wait_bound, tap_waiting |-> ##[1:2] tap_exec, clk_i, rst_ni)
  `OL_ASSERT(a_tap_exec_once, tap_exec |=> !tap_exec && tap_rsp_o.done, clk_i, rst_ni)
  `OL_ASSERT(a_tap_done_pulse, tap_rsp_o.done |=> !tap_rsp_o.done, clk_i, rst_ni)
  `OL_ASSERT(a_tap_done_valid, tap_rsp_o.done |-> tap_req_i.valid && tap_taken_q, clk_i, rst_ni)
  `OL_ASSERT(a_one_source, !(apb_exec && tap_exec), clk_i, rst_ni)

  // Commands
  `OL_ASSERT(a_start_pulse, start_o |=> !start_o, clk_i, rst_ni)
  `OL_ASSERT(a_abort_pulse, abort_o |=> !abort_o, clk_i, rst_ni)
  `OL_ASSERT(a_start_idle, start_o |-> !busy_i && !ext_enable_o, clk_i, rst_ni)
  `OL_ASSERT(a_busy_after_start, start_o |=> busy_i, clk_i, rst_ni)
  `OL_ASSERT(a_start_no_result, start_accept |-> !result_i.done, clk_i, rst_ni)
  `OL_ASSERT(a_ext_enable_rise, $rose(ext_enable_o) |-> $past(ext_write && test_mode_i && !busy),
             clk_i, rst_ni)

  // Configuration and table hold while a run is busy
  `OL_ASSERT(a_no_busy_write, held_while_busy(write_kind) |-> !busy_i && !start_q, clk_i, rst_ni)
  `OL_ASSERT(a_cfg_stable_busy, busy_i && $past(busy_i) |-> $stable(cfg_o) && $stable(mask_o),
             clk_i, rst_ni)
  `OL_ASSERT(a_sig_write_busy, sig_write_i.write |-> busy_i, clk_i, rst_ni)
  `OL_ASSERT(a_run_verdict, result_i.done && busy_i |-> result_i.verdict != VERDICT_NONE, clk_i,
             rst_ni)

  // Sticky bits and interrupts
  `OL_ASSERT(a_irq_outputs, {irq_fail_o, irq_done_o} == (irq_status_q & irq_enable_q), clk_i,
             rst_ni)
  `OL_ASSERT(a_done_wins, $past(done_event) |-> irq_status_q[IRQ_DONE], clk_i, rst_ni)
  `OL_ASSERT(a_proto_err_wins, $past(proto_err_i) |-> proto_err_q, clk_i, rst_ni)
  `OL_ASSERT_KNOWN(a_outputs_known, {pready_o, pslverr_o, start_o, abort_o, ext_enable_o,
                                     irq_done_o, irq_fail_o, tap_rsp_o.done}, clk_i, rst_ni)

  // Every refusal code, and both sources in one cycle
  for (genvar code = 1; code <= int'(REFUSE_SEED); code++) begin : g_refusal_cover
    `OL_COVER(c_refusal, start_write && refusal == refusal_e'(code), clk_i, rst_ni)
  end

  `OL_COVER(c_start_accepted, start_accept, clk_i, rst_ni)
  `OL_COVER(c_apb_and_tap, apb_setup && tap_waiting, clk_i, rst_ni)
  `OL_COVER(c_tap_after_access, tap_exec && $past(apb_exec), clk_i, rst_ni)
  `OL_COVER(c_late_access, apb_late, clk_i, rst_ni)
  `OL_COVER(c_done_meets_clear, done_event && write_kind == REG_IRQ_STATUS && acc.wdata[IRQ_DONE],
            clk_i, rst_ni)
  `OL_COVER(c_proto_err_meets_clear, proto_err_i && ext_write && acc.wdata[EXT_PROTO_ERR], clk_i,
            rst_ni)
  `OL_COVER(c_entry_timeout, entry_timeout, clk_i, rst_ni)

endmodule
