// Types, limits and register map of the lockstep and rollback block

package ol_ls_pkg;

  // Bus widths
  localparam int unsigned ADDR_W = 32;
  localparam int unsigned DATA_W = 32;
  localparam int unsigned BE_W = DATA_W / 8;

  // Parameter limits
  localparam int unsigned MAX_DELAY = 4;
  localparam int unsigned MAX_STATE_WORDS = 64;
  localparam int unsigned INDEX_W = 6;
  localparam int unsigned MAX_OUTSTANDING = 8;
  localparam int unsigned MAX_IRQS = 32;
  localparam int unsigned REGIONS = 2;

  // APB
  localparam int unsigned LS_ADDR_W = 12;
  localparam int unsigned LS_DATA_W = 32;
  localparam int unsigned LS_STRB_W = LS_DATA_W / 8;

  // Identification: "LS", version 1.2
  localparam logic [31:0] LS_ID = 32'h4C53_0102;

  // Register offsets
  localparam logic [LS_ADDR_W-1:0] LS_REG_ID = 12'h000;
  localparam logic [LS_ADDR_W-1:0] LS_REG_CMD = 12'h004;
  localparam logic [LS_ADDR_W-1:0] LS_REG_STATUS = 12'h008;
  localparam logic [LS_ADDR_W-1:0] LS_REG_IRQ_STATUS = 12'h00C;
  localparam logic [LS_ADDR_W-1:0] LS_REG_IRQ_ENABLE = 12'h010;
  localparam logic [LS_ADDR_W-1:0] LS_REG_INJECT = 12'h014;
  localparam logic [LS_ADDR_W-1:0] LS_REG_BOOT_ADDR = 12'h020;
  localparam logic [LS_ADDR_W-1:0] LS_REG_RETRY = 12'h024;
  localparam logic [LS_ADDR_W-1:0] LS_REG_PROGRESS = 12'h028;
  localparam logic [LS_ADDR_W-1:0] LS_REG_DRAIN_TIMEOUT = 12'h02C;
  localparam logic [LS_ADDR_W-1:0] LS_REG_REGION_ENABLE = 12'h030;
  localparam logic [LS_ADDR_W-1:0] LS_REG_REGION0_BASE = 12'h038;
  localparam logic [LS_ADDR_W-1:0] LS_REG_REGION0_MASK = 12'h03C;
  localparam logic [LS_ADDR_W-1:0] LS_REG_REGION1_BASE = 12'h040;
  localparam logic [LS_ADDR_W-1:0] LS_REG_REGION1_MASK = 12'h044;
  localparam logic [LS_ADDR_W-1:0] LS_REG_MISMATCHES = 12'h050;
  localparam logic [LS_ADDR_W-1:0] LS_REG_ROLLBACKS = 12'h054;
  localparam logic [LS_ADDR_W-1:0] LS_REG_RECORDS = 12'h058;
  localparam logic [LS_ADDR_W-1:0] LS_REG_FIRST_MASK = 12'h060;
  localparam logic [LS_ADDR_W-1:0] LS_REG_FIRST_CYCLE = 12'h064;
  localparam logic [LS_ADDR_W-1:0] LS_REG_FIRST_PC = 12'h068;
  localparam logic [LS_ADDR_W-1:0] LS_REG_BUS_ERROR = 12'h070;
  localparam logic [LS_ADDR_W-1:0] LS_REG_BUS_ERROR_ADDR = 12'h074;
  localparam logic [LS_ADDR_W-1:0] LS_REG_CKPT_INDEX = 12'h078;
  localparam logic [LS_ADDR_W-1:0] LS_REG_CKPT_DATA = 12'h07C;

  // Configuration field widths and reset values
  localparam int unsigned RETRY_W = 4;
  localparam int unsigned PROGRESS_W = 16;
  localparam int unsigned TIMEOUT_W = 16;
  localparam int unsigned COUNTER_W = 32;
  localparam logic [ADDR_W-1:0] BOOT_ADDR_RESET = 32'h0000_0000;
  localparam logic [RETRY_W-1:0] RETRY_RESET = 4'd3;
  localparam logic [PROGRESS_W-1:0] PROGRESS_RESET = 16'd256;
  localparam logic [TIMEOUT_W-1:0] TIMEOUT_RESET = 16'd1024;

  // Index of the PC in the checkpoint read window and in restore writes
  localparam logic [INDEX_W:0] CKPT_PC_INDEX = 7'd64;

  // Cycles of core reset before the restore starts
  localparam int unsigned RESET_CYCLES = 2;

  // Cycles in STOPPED before an injection is taken
  localparam int unsigned STOP_SETTLE_W = 4;
  localparam logic [STOP_SETTLE_W-1:0] STOP_SETTLE = 4'd8;

  // Data request kinds; the reserved code is taken as a fence
  typedef enum logic [1:0] {
    KIND_LOAD     = 2'd0,
    KIND_STORE    = 2'd1,
    KIND_FENCE    = 2'd2,
    KIND_RESERVED = 2'd3
  } kind_e;

  // Core ports
  typedef struct packed {
    logic              valid;
    logic [ADDR_W-1:0] addr;
  } fetch_req_t;

  typedef struct packed {
    logic              valid;
    kind_e             kind;
    logic              device;
    logic [ADDR_W-1:0] addr;
    logic [BE_W-1:0]   be;
    logic [DATA_W-1:0] wdata;
  } data_req_t;

  // Response to a fetch, load or fence, or from the SoC
  typedef struct packed {
    logic              valid;
    logic              err;
    logic [DATA_W-1:0] data;
  } rsp_t;

  typedef struct packed {
    logic               valid;
    logic [INDEX_W-1:0] index;
    logic [DATA_W-1:0]  data;
  } state_write_t;

  typedef struct packed {
    logic store;
    logic load;
    logic device;
  } retire_flags_t;

  typedef struct packed {
    logic              valid;
    retire_flags_t     flags;
    logic [ADDR_W-1:0] next_pc;
    state_write_t      write0;
    state_write_t      write1;
  } retire_t;

  typedef struct packed {
    logic sleep;
    logic error;
  } core_status_t;

  // A restore write: a state word, or the PC when pc is set
  typedef struct packed {
    logic               valid;
    logic               pc;
    logic [INDEX_W-1:0] index;
    logic [DATA_W-1:0]  data;
  } restore_t;

  // Every core output, compared in four groups
  typedef struct packed {
    fetch_req_t   fetch;
    data_req_t    data;
    retire_t      retire;
    core_status_t status;
  } core_out_t;

  // Every core input but the interrupt lines, which have the width of IRQS
  typedef struct packed {
    logic     rst_n;
    logic     fetch_en;
    restore_t restore;
    logic     fetch_ready;
    rsp_t     fetch_rsp;
    logic     data_ready;
    rsp_t     data_rsp;
  } core_in_t;

  // The primary's outputs as sampled at the block's ports, with the readies the block gave in the
  // same cycle and whether the core had been in reset for an edge by then
  typedef struct packed {
    core_out_t out;
    logic      fetch_ready;
    logic      data_ready;
    logic      under_reset;
  } sample_t;

  // SoC data port
  typedef struct packed {
    logic              valid;
    logic              write;
    logic [ADDR_W-1:0] addr;
    logic [BE_W-1:0]   be;
    logic [DATA_W-1:0] wdata;
  } soc_req_t;

  // Compared groups
  localparam int unsigned GROUPS = 4;
  localparam int unsigned GROUP_FETCH = 0;
  localparam int unsigned GROUP_DATA = 1;
  localparam int unsigned GROUP_RETIRE = 2;
  localparam int unsigned GROUP_STATUS = 3;
  localparam int unsigned FETCH_BITS = $bits(fetch_req_t);
  localparam int unsigned DATA_BITS = $bits(data_req_t);
  localparam int unsigned RETIRE_BITS = $bits(retire_t);
  localparam int unsigned STATUS_BITS = $bits(core_status_t);
  localparam int unsigned BIT_INDEX_W = 7;

  typedef logic [GROUPS-1:0] group_mask_t;

  // Modes
  typedef enum logic [1:0] {
    MODE_STOPPED = 2'd0,
    MODE_RUN     = 2'd1,
    MODE_RECOVER = 2'd2,
    MODE_FATAL   = 2'd3
  } mode_e;

  // Fatal causes, the first one raised is kept
  typedef enum logic [3:0] {
    CAUSE_NONE            = 4'd0,
    CAUSE_RETRY           = 4'd1,
    CAUSE_CKPT_PARITY     = 4'd2,
    CAUSE_QUEUE_PARITY    = 4'd3,
    CAUSE_REPLAY_PARITY   = 4'd4,
    CAUSE_REPLAY_MISMATCH = 4'd5,
    CAUSE_CONFIG          = 4'd6,
    CAUSE_STORE_UNPAIRED  = 4'd7,
    CAUSE_DEVICE_RECORD   = 4'd8,
    CAUSE_DRAIN_TIMEOUT   = 4'd9
  } cause_e;

  // Fatal conditions raised by the units in one cycle
  typedef struct packed {
    logic ckpt_parity;
    logic queue_parity;
    logic replay_parity;
    logic replay_mismatch;
    logic config_error;
    logic store_unpaired;
    logic device_record;
  } fatal_t;

  // Refusals of a command or register write
  typedef enum logic [3:0] {
    REFUSE_NONE    = 4'd0,
    REFUSE_MODE    = 4'd1,
    REFUSE_BUSY    = 4'd2,
    REFUSE_COMMAND = 4'd3,
    REFUSE_CONFIG  = 4'd4,
    REFUSE_INDEX   = 4'd5,
    REFUSE_WINDOW  = 4'd6
  } refusal_e;

  // Commands, one per write to CMD
  typedef struct packed {
    logic clear;
    logic inject;
    logic resume;
    logic stop;
    logic start;
  } cmd_t;

  localparam int unsigned CMD_W = $bits(cmd_t);

  // Device region: matches an address when enabled and (addr & mask) == (base & mask)
  typedef struct packed {
    logic              enable;
    logic [ADDR_W-1:0] base;
    logic [ADDR_W-1:0] mask;
  } region_t;

  // Configuration, writable in STOPPED and FATAL only
  typedef struct packed {
    logic [ADDR_W-1:0]     boot_addr;
    logic [RETRY_W-1:0]    retry_limit;
    logic [PROGRESS_W-1:0] progress;
    logic [TIMEOUT_W-1:0]  drain_timeout;
    region_t [REGIONS-1:0] regions;
  } cfg_t;

  // Injection: one bit of one group on the shadow side for one compare cycle
  typedef struct packed {
    logic                   valid;
    logic [1:0]             group;
    logic [BIT_INDEX_W-1:0] bit_index;
  } inject_t;

  // Interrupt causes of irq_o
  typedef struct packed {
    logic inject_done;
    logic bus_error;
    logic fatal;
    logic rollback;
  } irq_t;

  localparam int unsigned IRQ_W = $bits(irq_t);

  // Events counted by the registers
  typedef struct packed {
    logic mismatch;
    logic rollback;
    logic record;
  } count_t;

  // Group width by group number
  function automatic int unsigned group_bits(input logic [1:0] group);
    case (group)
      2'd0:    return FETCH_BITS;
      2'd1:    return DATA_BITS;
      2'd2:    return RETIRE_BITS;
      default: return STATUS_BITS;
    endcase
  endfunction

  // Address inside an enabled device region
  function automatic logic in_region(input region_t [REGIONS-1:0] regions,
                                     input logic [ADDR_W-1:0] addr);
    logic hit;
    hit = 1'b0;
    for (int unsigned region = 0; region < REGIONS; region++) begin
      if (regions[region].enable &&
          ((addr & regions[region].mask) == (regions[region].base & regions[region].mask))) begin
        hit = 1'b1;
      end
    end
    return hit;
  endfunction

  // Even parity of a word
  function automatic logic parity32(input logic [DATA_W-1:0] word);
    return ^word;
  endfunction

endpackage
