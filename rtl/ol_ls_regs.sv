// APB4 register file of the lockstep block.
// We decode each transfer in its setup phase and execute it in the access phase, where the
// refusal checks read the mode and port state as they stand. An access phase whose setup phase
// fell into the reset is decoded first and takes one wait state. Accepted commands leave as
// one-cycle pulses in the cycle after their access.

`include "ol_assert.svh"

module ol_ls_regs
  import ol_ls_pkg::*;
#(
    parameter int unsigned STATE_WORDS = 64
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        psel_i,
    input  logic                        penable_i,
    input  logic                        pwrite_i,
    input  logic        [LS_ADDR_W-1:0] paddr_i,
    input  logic        [LS_DATA_W-1:0] pwdata_i,
    input  logic        [LS_STRB_W-1:0] pstrb_i,
    input  logic        [          2:0] pprot_i,
    output logic                        pready_o,
    output logic        [LS_DATA_W-1:0] prdata_o,
    output logic                        pslverr_o,
    output cfg_t                        cfg_o,
    output cmd_t                        cmd_o,
    output inject_t                     inject_o,
    input  mode_e                       mode_i,
    input  cause_e                      cause_i,
    input  logic                        busy_i,
    input  logic                        replay_valid_i,
    input  count_t                      count_i,
    input  logic                        bus_error_i,
    input  logic        [   ADDR_W-1:0] bus_error_addr_i,
    input  logic                        inject_done_i,
    input  group_mask_t                 inject_mask_i,
    input  logic                        first_valid_i,
    input  group_mask_t                 first_mask_i,
    input  logic        [COUNTER_W-1:0] first_cycle_i,
    input  logic        [   ADDR_W-1:0] first_pc_i,
    output logic        [    INDEX_W:0] ckpt_index_o,
    input  logic        [   DATA_W-1:0] ckpt_data_i,
    output logic                        irq_o
);

  localparam int unsigned WORD_BYTES = LS_STRB_W;
  localparam int unsigned REGION_W = $clog2(REGIONS);
  localparam int unsigned ERROR_COUNT_W = 16;

  // Field positions
  localparam int unsigned STATUS_MODE = 0;
  localparam int unsigned STATUS_CAUSE = 4;
  localparam int unsigned STATUS_REFUSAL = 8;
  localparam int unsigned STATUS_REPLAY = 12;
  localparam int unsigned STATUS_BUSY = 13;
  localparam int unsigned STATUS_INJECT_DONE = 16;
  localparam int unsigned STATUS_INJECT_PASSED = 17;
  localparam int unsigned STATUS_INJECT_MASK = 20;

  localparam int unsigned INJECT_GROUP = 0;
  localparam int unsigned INJECT_BIT = 8;

  localparam int unsigned BOOT_ADDR_LOW = 2;
  localparam int unsigned RECORD_VALID = 31;

  // Registers
  typedef enum logic [4:0] {
    REG_NONE,
    REG_ID,
    REG_CMD,
    REG_STATUS,
    REG_IRQ_STATUS,
    REG_IRQ_ENABLE,
    REG_INJECT,
    REG_BOOT_ADDR,
    REG_RETRY,
    REG_PROGRESS,
    REG_DRAIN_TIMEOUT,
    REG_REGION_ENABLE,
    REG_REGION_BASE,
    REG_REGION_MASK,
    REG_MISMATCHES,
    REG_ROLLBACKS,
    REG_RECORDS,
    REG_FIRST_MASK,
    REG_FIRST_CYCLE,
    REG_FIRST_PC,
    REG_BUS_ERROR,
    REG_BUS_ERROR_ADDR,
    REG_CKPT_INDEX,
    REG_CKPT_DATA
  } reg_e;

  // Decoded access, one cycle ahead of its execution
  typedef struct packed {
    logic                 valid;
    logic                 write;
    reg_e                 kind;
    logic [REGION_W-1:0]  region;
    logic [LS_DATA_W-1:0] wdata;
    logic [LS_STRB_W-1:0] strb;
  } access_t;

  function automatic access_t decode(input logic write, input logic [LS_ADDR_W-1:0] addr,
                                     input logic [LS_DATA_W-1:0] wdata,
                                     input logic [LS_STRB_W-1:0] strb);
    access_t access;
    access.valid  = 1'b1;
    access.write  = write;
    access.region = '0;
    access.wdata  = wdata;
    access.strb   = strb;
    unique case (addr)
      LS_REG_ID:             access.kind = REG_ID;
      LS_REG_CMD:            access.kind = REG_CMD;
      LS_REG_STATUS:         access.kind = REG_STATUS;
      LS_REG_IRQ_STATUS:     access.kind = REG_IRQ_STATUS;
      LS_REG_IRQ_ENABLE:     access.kind = REG_IRQ_ENABLE;
      LS_REG_INJECT:         access.kind = REG_INJECT;
      LS_REG_BOOT_ADDR:      access.kind = REG_BOOT_ADDR;
      LS_REG_RETRY:          access.kind = REG_RETRY;
      LS_REG_PROGRESS:       access.kind = REG_PROGRESS;
      LS_REG_DRAIN_TIMEOUT:  access.kind = REG_DRAIN_TIMEOUT;
      LS_REG_REGION_ENABLE:  access.kind = REG_REGION_ENABLE;
      LS_REG_REGION0_BASE:   access.kind = REG_REGION_BASE;
      LS_REG_REGION0_MASK:   access.kind = REG_REGION_MASK;
      LS_REG_REGION1_BASE: begin
        access.kind   = REG_REGION_BASE;
        access.region = REGION_W'(1);
      end
      LS_REG_REGION1_MASK: begin
        access.kind   = REG_REGION_MASK;
        access.region = REGION_W'(1);
      end
      LS_REG_MISMATCHES:     access.kind = REG_MISMATCHES;
      LS_REG_ROLLBACKS:      access.kind = REG_ROLLBACKS;
      LS_REG_RECORDS:        access.kind = REG_RECORDS;
      LS_REG_FIRST_MASK:     access.kind = REG_FIRST_MASK;
      LS_REG_FIRST_CYCLE:    access.kind = REG_FIRST_CYCLE;
      LS_REG_FIRST_PC:       access.kind = REG_FIRST_PC;
      LS_REG_BUS_ERROR:      access.kind = REG_BUS_ERROR;
      LS_REG_BUS_ERROR_ADDR: access.kind = REG_BUS_ERROR_ADDR;
      LS_REG_CKPT_INDEX:     access.kind = REG_CKPT_INDEX;
      LS_REG_CKPT_DATA:      access.kind = REG_CKPT_DATA;
      default:               access.kind = REG_NONE;
    endcase
    return access;
  endfunction

  // Registers that only STOPPED and FATAL may write
  function automatic logic is_config(input reg_e kind);
    return kind inside {REG_BOOT_ADDR, REG_RETRY, REG_PROGRESS, REG_DRAIN_TIMEOUT,
                        REG_REGION_ENABLE, REG_REGION_BASE, REG_REGION_MASK};
  endfunction

  // Byte lanes of a read-write register
  function automatic logic [LS_DATA_W-1:0] merge_bytes(input logic [LS_DATA_W-1:0] old_word,
                                                       input logic [LS_DATA_W-1:0] wdata,
                                                       input logic [LS_STRB_W-1:0] strb);
    logic [LS_DATA_W-1:0] word;
    word = old_word;
    for (int unsigned lane = 0; lane < WORD_BYTES; lane++) begin
      if (strb[lane]) begin
        word[8*lane+:8] = wdata[8*lane+:8];
      end
    end
    return word;
  endfunction

  // Decode
  logic    apb_setup;
  logic    apb_access;
  access_t acc_q;
  access_t acc_d;

  assign apb_setup  = psel_i && !penable_i;
  assign apb_access = psel_i && penable_i;

  // An access phase without a decoded setup phase is decoded now and waits one cycle
  always_comb begin
    acc_d = decode(pwrite_i, paddr_i, pwdata_i, pstrb_i);
    acc_d.valid = apb_setup || (apb_access && !acc_q.valid);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_q <= '0;
    end else begin
      acc_q <= acc_d;
    end
  end

  logic exec;

  assign exec = apb_access && acc_q.valid;

  // State of the register file
  cfg_t                            cfg_q;
  logic        [        IRQ_W-1:0] irq_status_q;
  logic        [        IRQ_W-1:0] irq_enable_q;
  logic        [              1:0] inject_group_q;
  logic        [  BIT_INDEX_W-1:0] inject_bit_q;
  logic        [        INDEX_W:0] ckpt_index_q;
  refusal_e                        refusal_q;
  logic        [    COUNTER_W-1:0] mismatches_q;
  logic        [    COUNTER_W-1:0] rollbacks_q;
  logic        [    COUNTER_W-1:0] records_q;
  logic                            bus_error_valid_q;
  logic        [ERROR_COUNT_W-1:0] bus_errors_q;
  logic        [       ADDR_W-1:0] bus_error_addr_q;
  logic                            inject_done_q;
  logic                            inject_passed_q;
  group_mask_t                     inject_mask_q;

  // Refusals, in the order of their checks
  cmd_t                            command;
  logic                            command_write;
  logic                            window_read;
  logic                            stopped;
  logic                            live;
  logic                            inject_in_range;
  logic                            window_in_range;
  logic                            settled;
  refusal_e                        refusal;

  assign command = cmd_t'(acc_q.wdata[CMD_W-1:0] & {CMD_W{acc_q.strb[0]}});
  assign command_write = acc_q.write && (acc_q.kind == REG_CMD);
  assign window_read = !acc_q.write && (acc_q.kind == REG_CKPT_DATA);
  assign stopped = (mode_i == MODE_STOPPED);
  assign live = (mode_i == MODE_RUN) || (mode_i == MODE_RECOVER);
  assign inject_in_range = 32'(inject_bit_q) < group_bits(inject_group_q);
  assign window_in_range = (ckpt_index_q < (INDEX_W + 1)'(STATE_WORDS)) ||
      (ckpt_index_q == CKPT_PC_INDEX);

  // An injection waits until STOPPED has lasted long enough for both cores' reset outputs to
  // reach the compare at the largest DELAY, so that it cannot meet the tail of a mismatch.
  logic [STOP_SETTLE_W-1:0] stopped_cycles_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stopped_cycles_q <= '0;
    end else if (!stopped) begin
      stopped_cycles_q <= '0;
    end else if (!settled) begin
      stopped_cycles_q <= stopped_cycles_q + 1'b1;
    end
  end

  assign settled = stopped_cycles_q == STOP_SETTLE;

  always_comb begin
    if (command_write && !$onehot(command)) begin
      refusal = REFUSE_COMMAND;
    end else if (command_write && ((command.start && live) || (command.stop && !live) ||
                                   ((command.resume || command.inject) && !stopped))) begin
      refusal = REFUSE_MODE;
    end else if (command_write && (((command.start || command.resume) && busy_i) ||
                                   (command.inject && !settled))) begin
      refusal = REFUSE_BUSY;
    end else if ((command_write && command.inject && !inject_in_range) ||
                 (window_read && !window_in_range)) begin
      refusal = REFUSE_INDEX;
    end else if (acc_q.write && is_config(acc_q.kind) && live) begin
      refusal = REFUSE_CONFIG;
    end else if (window_read && live) begin
      refusal = REFUSE_WINDOW;
    end else begin
      refusal = REFUSE_NONE;
    end
  end

  logic refused;
  reg_e write_kind;

  assign refused = exec && (refusal != REFUSE_NONE);
  assign write_kind = (exec && acc_q.write && !refused) ? acc_q.kind : REG_NONE;

  // Commands
  cmd_t    cmd_q;
  inject_t inject_q;
  cmd_t    command_taken;

  assign command_taken = (write_kind == REG_CMD) ? command : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_q    <= '0;
      inject_q <= '0;
    end else begin
      cmd_q          <= command_taken;
      inject_q.valid <= command_taken.inject;
      if (command_taken.inject) begin
        inject_q.group     <= inject_group_q;
        inject_q.bit_index <= inject_bit_q;
      end
    end
  end

  assign cmd_o    = cmd_q;
  assign inject_o = inject_q;

  // Read words, also the old value of a write with some byte strobes low
  logic [LS_DATA_W-1:0] status_word;
  logic [LS_DATA_W-1:0] read_word;
  logic [LS_DATA_W-1:0] merged;

  always_comb begin
    status_word = '0;
    status_word[STATUS_MODE+:$bits(mode_e)] = mode_i;
    status_word[STATUS_CAUSE+:$bits(cause_e)] = cause_i;
    status_word[STATUS_REFUSAL+:$bits(refusal_e)] = refusal_q;
    status_word[STATUS_REPLAY] = replay_valid_i;
    status_word[STATUS_BUSY] = busy_i;
    status_word[STATUS_INJECT_DONE] = inject_done_q;
    status_word[STATUS_INJECT_PASSED] = inject_passed_q;
    status_word[STATUS_INJECT_MASK+:GROUPS] = inject_mask_q;
  end

  always_comb begin
    read_word = '0;
    unique case (acc_q.kind)
      REG_ID:             read_word = LS_ID;
      REG_STATUS:         read_word = status_word;
      REG_IRQ_STATUS:     read_word[IRQ_W-1:0] = irq_status_q;
      REG_IRQ_ENABLE:     read_word[IRQ_W-1:0] = irq_enable_q;
      REG_INJECT: begin
        read_word[INJECT_GROUP+:2] = inject_group_q;
        read_word[INJECT_BIT+:BIT_INDEX_W] = inject_bit_q;
      end
      REG_BOOT_ADDR:      read_word = cfg_q.boot_addr;
      REG_RETRY:          read_word[RETRY_W-1:0] = cfg_q.retry_limit;
      REG_PROGRESS:       read_word[PROGRESS_W-1:0] = cfg_q.progress;
      REG_DRAIN_TIMEOUT:  read_word[TIMEOUT_W-1:0] = cfg_q.drain_timeout;
      REG_REGION_ENABLE: begin
        for (int unsigned region = 0; region < REGIONS; region++) begin
          read_word[region] = cfg_q.regions[region].enable;
        end
      end
      REG_REGION_BASE:    read_word = cfg_q.regions[acc_q.region].base;
      REG_REGION_MASK:    read_word = cfg_q.regions[acc_q.region].mask;
      REG_MISMATCHES:     read_word = mismatches_q;
      REG_ROLLBACKS:      read_word = rollbacks_q;
      REG_RECORDS:        read_word = records_q;
      REG_FIRST_MASK: begin
        read_word[GROUPS-1:0]   = first_mask_i;
        read_word[RECORD_VALID] = first_valid_i;
      end
      REG_FIRST_CYCLE:    read_word = first_cycle_i;
      REG_FIRST_PC:       read_word = first_pc_i;
      REG_BUS_ERROR: begin
        read_word[ERROR_COUNT_W-1:0] = bus_errors_q;
        read_word[RECORD_VALID] = bus_error_valid_q;
      end
      REG_BUS_ERROR_ADDR: read_word = bus_error_addr_q;
      REG_CKPT_INDEX:     read_word[INDEX_W:0] = ckpt_index_q;
      REG_CKPT_DATA:      read_word = ckpt_data_i;
      default:            read_word = '0;
    endcase
  end

  assign merged = merge_bytes(read_word, acc_q.wdata, acc_q.strb);

  // Configuration
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q.boot_addr     <= BOOT_ADDR_RESET;
      cfg_q.retry_limit   <= RETRY_RESET;
      cfg_q.progress      <= PROGRESS_RESET;
      cfg_q.drain_timeout <= TIMEOUT_RESET;
      cfg_q.regions       <= '0;
    end else begin
      unique case (write_kind)
        REG_BOOT_ADDR:     cfg_q.boot_addr <= {merged[ADDR_W-1:BOOT_ADDR_LOW], BOOT_ADDR_LOW'(0)};
        REG_RETRY:         cfg_q.retry_limit <= merged[RETRY_W-1:0];
        REG_PROGRESS:      cfg_q.progress <= merged[PROGRESS_W-1:0];
        REG_DRAIN_TIMEOUT: cfg_q.drain_timeout <= merged[TIMEOUT_W-1:0];
        REG_REGION_ENABLE: begin
          for (int unsigned region = 0; region < REGIONS; region++) begin
            cfg_q.regions[region].enable <= merged[region];
          end
        end
        REG_REGION_BASE:   cfg_q.regions[acc_q.region].base <= merged;
        REG_REGION_MASK:   cfg_q.regions[acc_q.region].mask <= merged;
        default: begin
        end
      endcase
    end
  end

  assign cfg_o = cfg_q;

  // Injection setting, window index and last refusal
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inject_group_q <= '0;
      inject_bit_q   <= '0;
      ckpt_index_q   <= '0;
      refusal_q      <= REFUSE_NONE;
    end else begin
      if (write_kind == REG_INJECT) begin
        inject_group_q <= merged[INJECT_GROUP+:2];
        inject_bit_q   <= merged[INJECT_BIT+:BIT_INDEX_W];
      end
      if (write_kind == REG_CKPT_INDEX) begin
        ckpt_index_q <= merged[INDEX_W:0];
      end
      if (refused) begin
        refusal_q <= refusal;
      end
    end
  end

  assign ckpt_index_o = ckpt_index_q;

  // Injection result, held until the next injection is taken
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inject_done_q   <= 1'b0;
      inject_passed_q <= 1'b0;
      inject_mask_q   <= '0;
    end else if (cmd_q.inject) begin
      inject_done_q   <= 1'b0;
      inject_passed_q <= 1'b0;
      inject_mask_q   <= '0;
    end else if (inject_done_i) begin
      inject_done_q   <= 1'b1;
      inject_passed_q <= (inject_mask_i == group_mask_t'(1 << inject_q.group));
      inject_mask_q   <= inject_mask_i;
    end
  end

  // Counters, an event in the cycle of CLEAR counts after it
  function automatic logic [COUNTER_W-1:0] saturating_count(
      input logic [COUNTER_W-1:0] value, input logic clear, input logic event_seen);
    logic [COUNTER_W-1:0] base;
    base = clear ? '0 : value;
    return (event_seen && base != '1) ? base + 1'b1 : base;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mismatches_q <= '0;
      rollbacks_q  <= '0;
      records_q    <= '0;
    end else begin
      mismatches_q <= saturating_count(mismatches_q, cmd_q.clear, count_i.mismatch);
      rollbacks_q  <= saturating_count(rollbacks_q, cmd_q.clear, count_i.rollback);
      records_q    <= saturating_count(records_q, cmd_q.clear, count_i.record);
    end
  end

  // Store bus errors
  logic [ERROR_COUNT_W-1:0] bus_errors_base;

  assign bus_errors_base = cmd_q.clear ? '0 : bus_errors_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bus_error_valid_q <= 1'b0;
      bus_errors_q      <= '0;
      bus_error_addr_q  <= '0;
    end else if (bus_error_i) begin
      bus_error_valid_q <= 1'b1;
      bus_errors_q      <= bus_errors_base + ERROR_COUNT_W'(bus_errors_base != '1);
      bus_error_addr_q  <= bus_error_addr_i;
    end else if (cmd_q.clear) begin
      bus_error_valid_q <= 1'b0;
      bus_errors_q      <= '0;
    end
  end

  // Interrupts, events win over a clear in the same cycle
  mode_e             mode_q;
  irq_t              irq_events;
  logic  [IRQ_W-1:0] irq_cleared;
  logic  [IRQ_W-1:0] irq_status_d;
  logic  [IRQ_W-1:0] irq_enable_d;
  logic              irq_q;

  assign irq_events = '{
          inject_done: inject_done_i,
          bus_error: bus_error_i,
          fatal: (mode_i == MODE_FATAL) && (mode_q != MODE_FATAL),
          rollback: count_i.rollback
      };

  assign irq_cleared = acc_q.strb[0] ? acc_q.wdata[IRQ_W-1:0] : '0;

  always_comb begin
    irq_status_d = irq_status_q;
    irq_enable_d = irq_enable_q;
    if (write_kind == REG_IRQ_STATUS) begin
      irq_status_d &= ~irq_cleared;
    end
    if (write_kind == REG_IRQ_ENABLE) begin
      irq_enable_d = merged[IRQ_W-1:0];
    end
    irq_status_d |= irq_events;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mode_q       <= MODE_STOPPED;
      irq_status_q <= '0;
      irq_enable_q <= '0;
      irq_q        <= 1'b0;
    end else begin
      mode_q       <= mode_i;
      irq_status_q <= irq_status_d;
      irq_enable_q <= irq_enable_d;
      irq_q        <= |(irq_status_d & irq_enable_d);
    end
  end

  assign irq_o = irq_q;

  // Responses
  assign pready_o = rst_ni && !(apb_access && !acc_q.valid);
  assign prdata_o = (exec && !acc_q.write && !refused) ? read_word : '0;
  assign pslverr_o = refused;

  // PPROT is ignored, and the unused bits of a merged word belong to no field
  logic unused_bits;
  assign unused_bits = ^{pprot_i, merged};

  // Conditions of the checks below
  logic config_mode;
  logic inject_out_in_range;

  assign config_mode = (mode_i == MODE_STOPPED) || (mode_i == MODE_FATAL);
  assign inject_out_in_range = 32'(inject_o.bit_index) < group_bits(inject_o.group);

  // APB protocol as seen from the slave
  `OL_ASSERT(a_setup_then_access, apb_setup |=> apb_access, clk_i, rst_ni)
  `OL_ASSERT(a_access_stable, apb_setup |=> $stable({pwrite_i, paddr_i, pwdata_i, pstrb_i}), clk_i,
             rst_ni)
  // An access phase that began in reset is decoded in the first cycle after it, so the one wait
  // state is counted from the edge that ends reset
  logic out_of_reset_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_of_reset_q <= 1'b0;
    end else begin
      out_of_reset_q <= 1'b1;
    end
  end

  `OL_ASSERT(a_one_wait_state, out_of_reset_q && apb_access && !pready_o |=> exec, clk_i, rst_ni)
  `OL_ASSERT(a_response_in_access, pslverr_o || prdata_o != '0 |-> exec, clk_i, rst_ni)

  // Commands, and the mode that the next access will see
  `OL_ASSERT(a_command_pulse, cmd_o != '0 |=> cmd_o == '0, clk_i, rst_ni)
  `OL_ASSERT(a_one_command, $onehot0(cmd_o), clk_i, rst_ni)
  `OL_ASSERT(a_inject_with_command, inject_o.valid == cmd_o.inject, clk_i, rst_ni)
  `OL_ASSERT(a_inject_stopped, inject_o.valid |-> $past(mode_i) == MODE_STOPPED, clk_i, rst_ni)
  `OL_ASSERT(a_inject_index, inject_o.valid |-> inject_out_in_range, clk_i, rst_ni)
  `OL_ASSERT(a_boot_leaves_mode,
             cmd_o.start || cmd_o.resume |=> mode_i == MODE_RECOVER || mode_i == MODE_FATAL, clk_i,
             rst_ni)
  `OL_ASSERT(a_stop_leaves_run, cmd_o.stop |=> mode_i != MODE_RUN, clk_i, rst_ni)

  // Configuration changes only in STOPPED and FATAL
  `OL_ASSERT(a_config_stable, !$stable(cfg_o) |-> $past(config_mode), clk_i, rst_ni)
  `OL_ASSERT(a_boot_aligned, cfg_o.boot_addr[BOOT_ADDR_LOW-1:0] == '0, clk_i, rst_ni)

  // Interrupt
  `OL_ASSERT(a_irq_output, irq_o == |(irq_status_q & irq_enable_q), clk_i, rst_ni)
  `OL_ASSERT_KNOWN(a_outputs_known, {pready_o, pslverr_o, cmd_o, inject_o.valid, irq_o}, clk_i,
                   rst_ni)

  // Every refusal code and the corners of the access path
  for (genvar code = 1; code <= int'(REFUSE_WINDOW); code++) begin : g_refusal_cover
    `OL_COVER(c_refusal, refused && refusal == refusal_e'(code), clk_i, rst_ni)
  end

  `OL_COVER(c_late_access, apb_access && !acc_q.valid, clk_i, rst_ni)
  `OL_COVER(c_partial_config, write_kind == REG_BOOT_ADDR && acc_q.strb != '1, clk_i, rst_ni)
  `OL_COVER(c_clear_meets_count, cmd_q.clear && count_i != '0, clk_i, rst_ni)
  `OL_COVER(c_irq_clear_meets_event, write_kind == REG_IRQ_STATUS && irq_events != '0, clk_i,
            rst_ni)
  `OL_COVER(c_inject_passed, inject_done_q && inject_passed_q, clk_i, rst_ni)

endmodule
