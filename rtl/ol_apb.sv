// APB4 slave and the register file that it shares with the TAP.
// Every access is decoded into the access register one cycle before it executes: an APB transfer
// in its setup phase, a TAP request in any cycle that is not an APB setup phase. The access then
// executes in the APB access phase, or in the next cycle for the TAP, against the current state,
// so one access runs per cycle, the APB never waits and a TAP request waits at most one cycle.

`include "ol_assert.svh"

module ol_apb
  import ol_pkg::*;
(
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

    // Configuration and commands
    output cfg_t                      cfg_o,
    input  apply_t                    apply_i,
    output apply_t                    pending_o,
    output run_cmd_t                  cmd_o,
    output logic                      abort_o,
    output logic       [MAX_MEMS-1:0] release_o,
    input  logic                      cmd_refused_i,
    input  logic                      run_active_i,
    input  run_e                      run_type_i,
    input  logic       [         2:0] run_pending_i,
    input  verdict_e   [MAX_MEMS-1:0] verdict_i,
    input  mem_state_e [MAX_MEMS-1:0] mem_state_i,
    input  logic       [MAX_MEMS-1:0] func_refused_i,

    // Microcode RAM
    output logic                ucode_we_o,
    output logic                ucode_bank_o,
    output logic   [ELEM_W-1:0] ucode_addr_o,
    output ucode_t              ucode_wdata_o,
    input  ucode_t              ucode_rdata_i,

    // Diagnosis
    input  first_fail_t [  MAX_MEMS-1:0]                 first_fail_i,
    input  logic                                         first_mem_valid_i,
    input  logic        [ MEM_IDX_W-1:0]                 first_mem_i,
    input  fifo_entry_t                                  fifo_head_i,
    input  logic                                         fifo_empty_i,
    input  logic        [FIFO_CNT_W-1:0]                 fifo_count_i,
    output logic                                         fifo_pop_o,
    input  logic        [  MAX_MEMS-1:0][MAX_DATA_W-1:0] misr_i,
    input  logic        [  MAX_MEMS-1:0]                 misr_match_i,
    output logic        [  MAX_MEMS-1:0][MAX_DATA_W-1:0] misr_expected_o,

    // Repair
    output sw_repair_t                 sw_repair_o,
    input  rep_status_e                sw_repair_status_i,
    input  repair_t     [MAX_MEMS-1:0] repair_image_i,
    input  logic        [MAX_MEMS-1:0] fuse_error_i,
    input  bira_stat_t  [MAX_MEMS-1:0] bira_status_i,
    input  logic        [MAX_MEMS-1:0] soft_repaired_i,
    input  logic        [MAX_MEMS-1:0] soft_exhausted_i,

    // Interrupts
    input  logic done_event_i,
    input  logic fail_event_i,
    input  logic repair_event_i,
    output logic irq_done_o,
    output logic irq_fail_o,
    output logic irq_repair_o
);

  localparam logic [REG_DATA_W-1:0] ID_VALUE = 32'h4F4C_0100;
  localparam int unsigned IRQ_W = 3;
  localparam int unsigned DATA_HALF = REG_DATA_W;

  // Registers
  typedef enum logic [5:0] {
    REG_NONE,
    REG_ID,
    REG_CMD,
    REG_STATUS,
    REG_IRQ_STATUS,
    REG_IRQ_ENABLE,
    REG_BUDGET,
    REG_ALG,
    REG_MODE,
    REG_SOFT_REPAIR,
    REG_RET_DELAY,
    REG_MEM_SEL,
    REG_RELEASE,
    REG_REFUSED,
    REG_VERDICT_LO,
    REG_VERDICT_HI,
    REG_FIFO_POP,
    REG_FIFO_MASK_LO,
    REG_FIFO_MASK_HI,
    REG_FUSE_ERR,
    REG_SW_REPAIR,
    REG_MEM_CFG,
    REG_MEM_STATUS,
    REG_FF_INFO,
    REG_FF_EXP_LO,
    REG_FF_EXP_HI,
    REG_FF_ACT_LO,
    REG_FF_ACT_HI,
    REG_MISR_LO,
    REG_MISR_HI,
    REG_MISR_EXP_LO,
    REG_MISR_EXP_HI,
    REG_REPAIR_W0,
    REG_REPAIR_W1,
    REG_UCODE
  } reg_e;

  // Decoded access, one cycle ahead of its execution
  typedef struct packed {
    logic                  valid;
    logic                  from_tap;
    logic                  write;
    reg_e                  kind;
    logic [MEM_IDX_W-1:0]  index;
    logic                  bank;
    logic [REG_DATA_W-1:0] wdata;
    logic [REG_STRB_W-1:0] strb;
    logic                  refused;
  } access_t;

  function automatic reg_e decode_kind(input logic [REG_ADDR_W-1:0] addr);
    reg_e kind;
    kind = REG_NONE;
    if (addr[1:0] != 2'b00) begin
      kind = REG_NONE;
    end else if (addr[11:7] == 5'h00) begin
      unique case (addr[6:2])
        5'd0:    kind = REG_ID;
        5'd1:    kind = REG_CMD;
        5'd2:    kind = REG_STATUS;
        5'd3:    kind = REG_IRQ_STATUS;
        5'd4:    kind = REG_IRQ_ENABLE;
        5'd5:    kind = REG_BUDGET;
        5'd6:    kind = REG_ALG;
        5'd7:    kind = REG_MODE;
        5'd8:    kind = REG_SOFT_REPAIR;
        5'd9:    kind = REG_RET_DELAY;
        5'd10:   kind = REG_MEM_SEL;
        5'd11:   kind = REG_RELEASE;
        5'd12:   kind = REG_REFUSED;
        5'd13:   kind = REG_VERDICT_LO;
        5'd14:   kind = REG_VERDICT_HI;
        5'd15:   kind = REG_FIFO_POP;
        5'd16:   kind = REG_FIFO_MASK_LO;
        5'd17:   kind = REG_FIFO_MASK_HI;
        5'd18:   kind = REG_FUSE_ERR;
        5'd19:   kind = REG_SW_REPAIR;
        default: kind = REG_NONE;
      endcase
    end else if (addr[11:6] == 6'h02) begin
      kind = REG_MEM_CFG;
    end else if (addr[11:6] == 6'h04) begin
      unique case (addr[5:2])
        4'd0:    kind = REG_MEM_STATUS;
        4'd1:    kind = REG_FF_INFO;
        4'd2:    kind = REG_FF_EXP_LO;
        4'd3:    kind = REG_FF_EXP_HI;
        4'd4:    kind = REG_FF_ACT_LO;
        4'd5:    kind = REG_FF_ACT_HI;
        4'd6:    kind = REG_MISR_LO;
        4'd7:    kind = REG_MISR_HI;
        4'd8:    kind = REG_MISR_EXP_LO;
        4'd9:    kind = REG_MISR_EXP_HI;
        4'd10:   kind = REG_REPAIR_W0;
        4'd11:   kind = REG_REPAIR_W1;
        default: kind = REG_NONE;
      endcase
    end else if (addr[11:7] == 5'h04) begin
      kind = REG_UCODE;
    end
    return kind;
  endfunction

  function automatic logic read_only(input reg_e kind);
    return kind inside {REG_ID, REG_STATUS, REG_VERDICT_LO, REG_VERDICT_HI, REG_FIFO_POP,
                        REG_FIFO_MASK_LO, REG_FIFO_MASK_HI, REG_FUSE_ERR, REG_MEM_STATUS,
                        REG_FF_INFO, REG_FF_EXP_LO, REG_FF_EXP_HI, REG_FF_ACT_LO, REG_FF_ACT_HI,
                        REG_MISR_LO, REG_MISR_HI, REG_REPAIR_W0, REG_REPAIR_W1};
  endfunction

  function automatic logic full_word_only(input reg_e kind);
    return kind inside {REG_CMD, REG_RELEASE, REG_SW_REPAIR, REG_UCODE};
  endfunction

  // Source of the next access
  logic    apb_setup;
  logic    apb_access;
  logic    apb_held;
  logic    apb_late;
  logic    tap_held;
  logic    tap_taken_q;
  logic    tap_waiting;
  logic    load_apb;
  logic    load_tap;
  access_t acc_q;
  access_t acc_d;

  assign apb_setup = psel_i && !penable_i;
  assign apb_access = psel_i && penable_i;
  assign apb_held = acc_q.valid && !acc_q.from_tap;
  assign tap_held = acc_q.valid && acc_q.from_tap;
  assign tap_waiting = tap_req_i.valid && !tap_taken_q;

  // An access phase whose setup phase fell into the reset waits one cycle to be decoded.
  assign apb_late = apb_access && !apb_held;
  assign load_apb = apb_setup || apb_late;
  assign load_tap = !load_apb && tap_waiting;

  always_comb begin
    logic [REG_ADDR_W-1:0] addr;
    logic                  write;
    logic [REG_STRB_W-1:0] strb;

    addr = load_apb ? paddr_i : tap_req_i.addr;
    write = load_apb ? pwrite_i : tap_req_i.write;
    strb = load_apb ? pstrb_i : tap_req_i.strb;

    acc_d.valid = load_apb || load_tap;
    acc_d.from_tap = !load_apb;
    acc_d.write = write;
    acc_d.kind = decode_kind(addr);
    acc_d.index = addr[2+:MEM_IDX_W];
    acc_d.bank = addr[6];
    acc_d.wdata = load_apb ? pwdata_i : tap_req_i.wdata;
    acc_d.strb = strb;
    acc_d.refused = (acc_d.kind == REG_NONE) || (write && read_only(acc_d.kind)) ||
        (write && full_word_only(acc_d.kind) && (strb != '1));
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

  // Execution
  logic apb_exec;
  logic tap_exec;
  logic exec;

  assign apb_exec = apb_held && apb_access;
  assign tap_exec = tap_held;
  assign exec = apb_exec || tap_exec;

  // Refusals that depend on the current state
  cfg_t             shadow;
  apply_t           pending;
  run_cmd_t         cmd_q;
  sw_repair_t       sw_repair_q;
  logic       [1:0] cmd_run;
  logic             cmd_start;
  logic             cmd_abort;
  logic             cmd_commit;
  logic             type_pending;
  logic             start_refused;
  logic             group_refused;
  logic             ucode_refused;
  logic             repair_refused;
  logic             refused;
  logic             write_ok;
  logic             active_bank;
  logic             bank_in_use;

  assign cmd_run = acc_q.wdata[1:0];
  assign cmd_start = cmd_run != 2'd0;
  assign cmd_abort = acc_q.wdata[16];
  assign cmd_commit = acc_q.wdata[24];

  // A start still on its way to the scheduler counts as pending. An abort in the same write
  // clears pending requests first when no run is active.
  always_comb begin
    unique case (cmd_run)
      RUN_PROD:    type_pending = run_pending_i[1];
      RUN_INFIELD: type_pending = run_pending_i[2];
      default:     type_pending = 1'b0;
    endcase
    if (cmd_q.start && (cmd_q.run == run_e'(cmd_run))) begin
      type_pending = 1'b1;
    end
    start_refused = cmd_start &&
        ((cmd_run == 2'd3) || (type_pending && !(cmd_abort && !run_active_i)));
  end

  assign active_bank = (cfg_o.alg == ALG_RAM1);

  always_comb begin
    unique case (acc_q.kind)
      REG_BUDGET, REG_MEM_CFG: group_refused = pending.power;
      REG_ALG:                 group_refused = pending.alg;
      REG_MODE, REG_RET_DELAY: group_refused = pending.run;
      REG_SOFT_REPAIR:         group_refused = pending.window;
      default:                 group_refused = 1'b0;
    endcase
  end

  assign bank_in_use = run_active_i && (cfg_o.alg inside {ALG_RAM0, ALG_RAM1}) &&
      (acc_q.bank == active_bank);
  assign ucode_refused = (acc_q.kind == REG_UCODE) && (pending.alg || bank_in_use);
  assign repair_refused = (acc_q.kind == REG_SW_REPAIR) &&
      ((sw_repair_status_i == REP_ST_BUSY) || sw_repair_q.valid);

  // A dirty memory must not return to service while its software repair is busy, because the
  // remap would then change rows that functional reads already reach.
  logic [MEM_IDX_W-1:0] repair_mem_q;
  logic [MEM_IDX_W-1:0] repair_mem;
  logic [ MAX_MEMS-1:0] release_mask;
  logic                 release_refused;

  assign repair_mem = sw_repair_q.valid ? sw_repair_q.mem : repair_mem_q;
  assign release_mask = acc_q.wdata[MAX_MEMS-1:0];
  assign release_refused = (acc_q.kind == REG_RELEASE) && release_mask[repair_mem] &&
      ((sw_repair_status_i == REP_ST_BUSY) || sw_repair_q.valid);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      repair_mem_q <= '0;
    end else begin
      repair_mem_q <= repair_mem;
    end
  end

  assign refused = acc_q.refused || (acc_q.write && (group_refused || ucode_refused ||
      repair_refused || release_refused || ((acc_q.kind == REG_CMD) && start_refused)));
  assign write_ok = exec && acc_q.write && !refused;

  // Register written by the executing access, if any
  reg_e write_kind;

  assign write_kind = write_ok ? acc_q.kind : REG_NONE;

  // Configuration copies
  ol_apb_cfg u_cfg (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .budget_we_i     (write_kind == REG_BUDGET),
      .alg_we_i        (write_kind == REG_ALG),
      .mode_we_i       (write_kind == REG_MODE),
      .soft_repair_we_i(write_kind == REG_SOFT_REPAIR),
      .ret_delay_we_i  (write_kind == REG_RET_DELAY),
      .mem_cfg_we_i    (write_kind == REG_MEM_CFG),
      .mem_index_i     (acc_q.index),
      .wdata_i         (acc_q.wdata),
      .strb_i          (acc_q.strb),
      .commit_i        (write_kind == REG_CMD && cmd_commit),
      .apply_i         (apply_i),
      .pending_o       (pending),
      .shadow_o        (shadow),
      .active_o        (cfg_o)
  );

  assign pending_o = pending;

  // Commands and pulses
  logic abort_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_q <= '0;
      abort_q <= 1'b0;
      sw_repair_q <= '0;
    end else begin
      cmd_q <= '0;
      if (write_kind == REG_CMD && cmd_start) begin
        cmd_q.start <= 1'b1;
        cmd_q.run <= run_e'(cmd_run);
        cmd_q.group <= acc_q.wdata[4+:GROUP_W];
        cmd_q.opt.bira <= acc_q.wdata[8];
        cmd_q.opt.log <= acc_q.wdata[9];
        cmd_q.opt.retention <= acc_q.wdata[10];
        cmd_q.opt.misr <= acc_q.wdata[11];
        cmd_q.opt.misr_check <= acc_q.wdata[12];
        cmd_q.opt.soft_repair <= cfg_o.soft_repair;
      end

      abort_q <= (write_kind == REG_CMD) && cmd_abort;

      sw_repair_q <= '0;
      if (write_kind == REG_SW_REPAIR) begin
        sw_repair_q.valid <= 1'b1;
        sw_repair_q.mem <= acc_q.wdata[MEM_IDX_W-1:0];
        sw_repair_q.target <= rep_target_e'(acc_q.wdata[5:4]);
        sw_repair_q.enable <= acc_q.wdata[6];
        sw_repair_q.value <= acc_q.wdata[8+:MAX_ROW_W];
      end
    end
  end

  assign cmd_o = cmd_q;
  assign abort_o = abort_q;
  // A release leaves in the access cycle, so the scheduler's register is its only flop before the
  // collar. One that completes just before rst_ni falls still reaches the collar.
  assign release_o = (write_kind == REG_RELEASE) ? acc_q.wdata[MAX_MEMS-1:0] : '0;
  assign sw_repair_o = sw_repair_q;

  // Status, interrupts and sticky bits
  logic [ MEM_IDX_W-1:0] mem_sel_q;
  logic [     IRQ_W-1:0] irq_status_q;
  logic [     IRQ_W-1:0] irq_status_d;
  logic [     IRQ_W-1:0] irq_enable_q;
  logic [     IRQ_W-1:0] irq_enable_d;
  logic [     IRQ_W-1:0] irq_q;
  logic [  MAX_MEMS-1:0] refused_q;
  logic [  MAX_MEMS-1:0] refused_d;
  logic [MAX_DATA_W-1:0] fifo_mask_q;

  always_comb begin
    irq_status_d = irq_status_q;
    irq_enable_d = irq_enable_q;
    refused_d = refused_q;

    if (write_kind == REG_IRQ_STATUS && acc_q.strb[0]) begin
      irq_status_d &= ~acc_q.wdata[IRQ_W-1:0];
    end
    if (write_kind == REG_IRQ_ENABLE && acc_q.strb[0]) begin
      irq_enable_d = acc_q.wdata[IRQ_W-1:0];
    end
    if (write_kind == REG_REFUSED) begin
      for (int unsigned lane = 0; lane < MAX_MEMS / 8; lane++) begin
        if (acc_q.strb[lane]) begin
          refused_d[8*lane+:8] &= ~acc_q.wdata[8*lane+:8];
        end
      end
    end

    // Events win over a clear in the same cycle
    irq_status_d |= {repair_event_i, fail_event_i, done_event_i};
    refused_d |= func_refused_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mem_sel_q <= '0;
      irq_status_q <= '0;
      irq_enable_q <= '0;
      irq_q <= '0;
      refused_q <= '0;
      fifo_mask_q <= '0;
    end else begin
      if (write_kind == REG_MEM_SEL && acc_q.strb[0]) begin
        mem_sel_q <= acc_q.wdata[MEM_IDX_W-1:0];
      end
      irq_status_q <= irq_status_d;
      irq_enable_q <= irq_enable_d;
      irq_q <= irq_status_d & irq_enable_d;
      refused_q <= refused_d;
      if (fifo_pop_o) begin
        fifo_mask_q <= fifo_head_i.mask;
      end
    end
  end

  assign irq_done_o = irq_q[0];
  assign irq_fail_o = irq_q[1];
  assign irq_repair_o = irq_q[2];

  // Fail FIFO pops with the read that returns its head
  assign fifo_pop_o = exec && !acc_q.write && (acc_q.kind == REG_FIFO_POP) && !fifo_empty_i;

  // Microcode RAM port follows the access register
  assign ucode_we_o = (write_kind == REG_UCODE);
  assign ucode_bank_o = acc_q.bank;
  assign ucode_addr_o = acc_q.index;
  assign ucode_wdata_o = ucode_t'(acc_q.wdata[UCODE_W-1:0]);

  // Per-memory view
  logic [REG_DATA_W-1:0] mem_status_word;
  logic [REG_DATA_W-1:0] ff_info_word;
  logic [MAX_DATA_W-1:0] ff_expected;
  logic [MAX_DATA_W-1:0] ff_actual;
  logic [MAX_DATA_W-1:0] misr_selected;
  logic [MAX_DATA_W-1:0] misr_exp_selected;
  logic [REG_DATA_W-1:0] repair_w0;
  logic [REG_DATA_W-1:0] repair_w1;

  ol_apb_view u_view (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .mem_sel_i       (mem_sel_q),
      .misr_exp_lo_we_i(write_kind == REG_MISR_EXP_LO),
      .misr_exp_hi_we_i(write_kind == REG_MISR_EXP_HI),
      .wdata_i         (acc_q.wdata),
      .strb_i          (acc_q.strb),
      .misr_expected_o (misr_expected_o),
      .verdict_i       (verdict_i),
      .mem_state_i     (mem_state_i),
      .fuse_error_i    (fuse_error_i),
      .misr_match_i    (misr_match_i),
      .first_fail_i    (first_fail_i),
      .misr_i          (misr_i),
      .repair_image_i  (repair_image_i),
      .bira_status_i   (bira_status_i),
      .soft_repaired_i (soft_repaired_i),
      .soft_exhausted_i(soft_exhausted_i),
      .mem_status_o    (mem_status_word),
      .ff_info_o       (ff_info_word),
      .ff_expected_o   (ff_expected),
      .ff_actual_o     (ff_actual),
      .misr_o          (misr_selected),
      .misr_exp_o      (misr_exp_selected),
      .repair_w0_o     (repair_w0),
      .repair_w1_o     (repair_w1)
  );

  // Read words
  logic [REG_DATA_W-1:0] status_word;
  logic [REG_DATA_W-1:0] fifo_word;
  logic [REG_DATA_W-1:0] verdict_lo_word;
  logic [REG_DATA_W-1:0] verdict_hi_word;
  logic [REG_DATA_W-1:0] read_word;

  always_comb begin
    status_word = '0;
    status_word[0] = run_active_i;
    status_word[2:1] = run_type_i;
    status_word[5:3] = run_pending_i;
    status_word[8] = pending.power;
    status_word[9] = pending.alg;
    status_word[10] = pending.run;
    status_word[11] = pending.window;
    status_word[13:12] = sw_repair_status_i;
    status_word[16] = fifo_empty_i;
    status_word[17+:FIFO_CNT_W] = fifo_count_i;
    status_word[24] = first_mem_valid_i;
    status_word[28+:MEM_IDX_W] = first_mem_i;

    fifo_word = '0;
    fifo_word[MAX_ADDR_W-1:0] = fifo_head_i.addr;
    fifo_word[13+:ELEM_W] = fifo_head_i.element;
    fifo_word[17+:STEP_W] = fifo_head_i.step;
    fifo_word[19] = fifo_head_i.retention;
    fifo_word[20+:MEM_IDX_W] = fifo_head_i.mem;
    fifo_word[31] = 1'b1;
    if (fifo_empty_i) begin
      fifo_word = '0;
    end

    verdict_lo_word = '0;
    verdict_hi_word = '0;
    for (int unsigned mem = 0; mem < MAX_MEMS / 2; mem++) begin
      verdict_lo_word[4*mem+:3] = verdict_i[mem];
      verdict_hi_word[4*mem+:3] = verdict_i[mem+MAX_MEMS/2];
    end
  end

  always_comb begin
    unique case (acc_q.kind)
      REG_ID: read_word = ID_VALUE;
      REG_STATUS: read_word = status_word;
      REG_IRQ_STATUS: read_word = REG_DATA_W'(irq_status_q);
      REG_IRQ_ENABLE: read_word = REG_DATA_W'(irq_enable_q);
      REG_BUDGET: read_word = REG_DATA_W'(shadow.budget);
      REG_ALG: read_word = REG_DATA_W'({shadow.either_down, shadow.background, shadow.alg});
      REG_MODE: read_word = REG_DATA_W'({shadow.infield_group, 3'b000, shadow.addr_mode});
      REG_SOFT_REPAIR: read_word = REG_DATA_W'(shadow.soft_repair);
      REG_RET_DELAY: read_word = shadow.retention_delay;
      REG_MEM_SEL: read_word = REG_DATA_W'(mem_sel_q);
      REG_REFUSED: read_word = REG_DATA_W'(refused_q);
      REG_VERDICT_LO: read_word = verdict_lo_word;
      REG_VERDICT_HI: read_word = verdict_hi_word;
      REG_FIFO_POP: read_word = fifo_word;
      REG_FIFO_MASK_LO: read_word = fifo_mask_q[DATA_HALF-1:0];
      REG_FIFO_MASK_HI: read_word = fifo_mask_q[MAX_DATA_W-1:DATA_HALF];
      REG_FUSE_ERR: read_word = REG_DATA_W'(fuse_error_i);
      REG_MEM_CFG: begin
        read_word = '0;
        read_word[WEIGHT_W-1:0] = shadow.weight[acc_q.index];
        read_word[8+:GROUP_W] = shadow.group[acc_q.index];
      end
      REG_MEM_STATUS: read_word = mem_status_word;
      REG_FF_INFO: read_word = ff_info_word;
      REG_FF_EXP_LO: read_word = ff_expected[DATA_HALF-1:0];
      REG_FF_EXP_HI: read_word = ff_expected[MAX_DATA_W-1:DATA_HALF];
      REG_FF_ACT_LO: read_word = ff_actual[DATA_HALF-1:0];
      REG_FF_ACT_HI: read_word = ff_actual[MAX_DATA_W-1:DATA_HALF];
      REG_MISR_LO: read_word = misr_selected[DATA_HALF-1:0];
      REG_MISR_HI: read_word = misr_selected[MAX_DATA_W-1:DATA_HALF];
      REG_MISR_EXP_LO: read_word = misr_exp_selected[DATA_HALF-1:0];
      REG_MISR_EXP_HI: read_word = misr_exp_selected[MAX_DATA_W-1:DATA_HALF];
      REG_REPAIR_W0: read_word = repair_w0;
      REG_REPAIR_W1: read_word = repair_w1;
      REG_UCODE: read_word = REG_DATA_W'(ucode_rdata_i);
      default: read_word = '0;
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
      tap_rsp_q.rdata <= (tap_exec && !acc_q.write && !refused) ? read_word : '0;
    end
  end

  assign tap_rsp_o = tap_rsp_q;
  assign pready_o  = rst_ni && !apb_late;
  assign prdata_o  = (apb_exec && !acc_q.write && !refused) ? read_word : '0;
  assign pslverr_o = apb_exec && refused;

  // The scheduler's own refusal is not reported on the bus, and PPROT is ignored.
  logic unused_inputs;
  assign unused_inputs = ^{cmd_refused_i, pprot_i};

  // APB protocol as seen from the slave
  `OL_ASSERT(a_setup_then_access, apb_setup |=> apb_access, clk_i, rst_ni)
  `OL_ASSERT(a_wait_holds, apb_access && !pready_o |=> apb_access && $stable(paddr_i), clk_i,
             rst_ni)
  `OL_ASSERT(a_wait_only_late, !pready_o |-> apb_late || !rst_ni, clk_i, rst_ni)
  `OL_ASSERT(a_exec_decoded, apb_exec |-> $past(load_apb), clk_i, rst_ni)

  // TAP requests
  `OL_ASSERT(a_tap_wait_bound, tap_waiting |=> tap_exec || load_tap, clk_i, rst_ni)
  `OL_ASSERT(a_tap_exec_once, tap_exec |=> !tap_exec && tap_rsp_o.done, clk_i, rst_ni)
  `OL_ASSERT(a_tap_done_pulse, tap_rsp_o.done |=> !tap_rsp_o.done, clk_i, rst_ni)
  `OL_ASSERT(a_tap_done_valid, tap_rsp_o.done |-> tap_req_i.valid && tap_taken_q, clk_i, rst_ni)
  `OL_ASSERT(a_one_source, !(apb_exec && tap_exec), clk_i, rst_ni)

  // Side effects
  `OL_ASSERT(a_pop_nonempty, fifo_pop_o |-> !fifo_empty_i, clk_i, rst_ni)
  `OL_ASSERT(a_pop_every_read,
             exec && !acc_q.write && (acc_q.kind == REG_FIFO_POP) && !fifo_empty_i |-> fifo_pop_o,
             clk_i, rst_ni)
  `OL_ASSERT(a_ucode_free_bank, ucode_we_o |-> !pending.alg && !bank_in_use, clk_i, rst_ni)
  `OL_ASSERT(a_cmd_run_legal, cmd_o.start |-> cmd_o.run inside {RUN_PROD, RUN_INFIELD}, clk_i,
             rst_ni)
  `OL_ASSERT(a_irq_outputs, {irq_repair_o, irq_fail_o, irq_done_o} == (irq_status_q & irq_enable_q),
             clk_i, rst_ni)
  `OL_ASSERT_KNOWN(a_pready_known, pready_o, clk_i, rst_ni)
  `OL_ASSERT_KNOWN(a_pop_known, fifo_pop_o, clk_i, rst_ni)
  `OL_COVER(c_tap_after_access, tap_exec && $past(apb_exec), clk_i, rst_ni)
  `OL_COVER(c_tap_in_setup, tap_exec && apb_setup, clk_i, rst_ni)
  `OL_COVER(c_late_access, apb_late, clk_i, rst_ni)

endmodule
