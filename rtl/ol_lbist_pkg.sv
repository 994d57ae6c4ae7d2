// Types and limits shared across the logic BIST units

package ol_lbist_pkg;

  // Datapath widths
  localparam int unsigned RING_W = 32;
  localparam int unsigned MISR_W = 32;
  localparam int unsigned LANES = 32;
  localparam int unsigned MAX_CHAINS = 128;

  // Response pipeline from chain output to MISR: chain-output and lane registers
  localparam int unsigned FLUSH_EDGES = 2;

  // Run limits
  localparam int unsigned INTERVALS = 16;
  localparam int unsigned INTERVAL_W = 4;
  localparam int unsigned MAX_LENGTH = 4096;
  localparam int unsigned LENGTH_W = 13;
  localparam int unsigned COUNT_W = 16;
  localparam int unsigned PULSES_W = 3;
  localparam int unsigned MAX_PULSES = 4;
  localparam int unsigned SETTLE_W = 3;
  localparam int unsigned DIVIDE_W = 4;
  localparam int unsigned TIMEOUT_W = 24;

  // Identification
  localparam logic [31:0] LBIST_ID = 32'h4C42_0101;
  localparam logic [11:0] LBIST_IDCODE_PART = 12'hB16;
  localparam logic [3:0] LBIST_IDCODE_VERSION = 4'h1;

  // Register offsets
  localparam logic [11:0] LB_ID = 12'h000;
  localparam logic [11:0] LB_CTRL = 12'h004;
  localparam logic [11:0] LB_STATUS = 12'h008;
  localparam logic [11:0] LB_IRQ_STATUS = 12'h00C;
  localparam logic [11:0] LB_IRQ_ENABLE = 12'h010;
  localparam logic [11:0] LB_EXT = 12'h014;
  localparam logic [11:0] LB_CFG = 12'h018;
  localparam logic [11:0] LB_RANGE = 12'h01C;
  localparam logic [11:0] LB_ISO_TIMEOUT = 12'h020;
  localparam logic [11:0] LB_RST_TIMEOUT = 12'h024;
  localparam logic [11:0] LB_MASK0 = 12'h030;
  localparam logic [11:0] LB_TABLE = 12'h100;

  // Reset values of the configuration
  localparam logic [LENGTH_W-1:0] LENGTH_RESET = 13'd128;
  localparam logic [PULSES_W-1:0] PULSES_RESET = 3'd2;
  localparam logic [SETTLE_W-1:0] SETTLE_RESET = 3'd2;
  localparam logic [DIVIDE_W-1:0] DIVIDE_RESET = 4'd1;
  localparam logic [TIMEOUT_W-1:0] TIMEOUT_RESET = 24'h01_0000;

  // Verdicts
  typedef enum logic [2:0] {
    VERDICT_NONE    = 3'd0,
    VERDICT_PASS    = 3'd1,
    VERDICT_FAIL    = 3'd2,
    VERDICT_ABORTED = 3'd3,
    VERDICT_TIMEOUT = 3'd4
  } verdict_e;

  // START refusals, the lowest code that applies is reported
  typedef enum logic [3:0] {
    REFUSE_NONE    = 4'd0,
    REFUSE_BUSY    = 4'd1,
    REFUSE_EXT     = 4'd2,
    REFUSE_PENDING = 4'd3,
    REFUSE_ABORT   = 4'd4,
    REFUSE_LENGTH  = 4'd5,
    REFUSE_PULSES  = 4'd6,
    REFUSE_SETTLE  = 4'd7,
    REFUSE_DIVIDE  = 4'd8,
    REFUSE_RANGE   = 4'd9,
    REFUSE_COUNT   = 4'd10,
    REFUSE_SEED    = 4'd11
  } refusal_e;

  // Run configuration, held steady while a run is busy
  typedef struct packed {
    logic [LENGTH_W-1:0]   length;
    logic [PULSES_W-1:0]   pulses;
    logic [SETTLE_W-1:0]   settle;
    logic [DIVIDE_W-1:0]   divide;
    logic [INTERVAL_W-1:0] first;
    logic [INTERVAL_W-1:0] last;
    logic [TIMEOUT_W-1:0]  iso_timeout;
    logic [TIMEOUT_W-1:0]  rst_timeout;
  } lbist_cfg_t;

  // One interval of the table as the sequencer reads it
  typedef struct packed {
    logic [RING_W-1:0]  seed;
    logic [COUNT_W-1:0] count;
    logic [MISR_W-1:0]  expected;
  } interval_t;

  // Result of a run, with the done pulse that carries it
  typedef struct packed {
    logic                  done;
    verdict_e              verdict;
    logic                  iso_timeout;
    logic                  rst_timeout;
    logic                  fail_valid;
    logic [INTERVAL_W-1:0] fail_interval;
  } run_result_t;

  // Signature of one interval, written back into the table
  typedef struct packed {
    logic                  write;
    logic [INTERVAL_W-1:0] interval;
    logic [MISR_W-1:0]     signature;
  } sig_write_t;

  // Clock controller commands from the sequencer
  typedef enum logic [2:0] {
    OCC_STOP      = 3'd0,
    OCC_RESUME    = 3'd1,
    OCC_LOAD      = 3'd2,
    OCC_CAPTURE   = 3'd3,
    OCC_FLUSH     = 3'd4,
    OCC_EXT_ENTER = 3'd5,
    OCC_EXT_EXIT  = 3'd6
  } occ_op_e;

  // A load carries what its unload means to the response side: seed, compacted, last of interval
  typedef struct packed {
    logic    valid;
    occ_op_e op;
    logic    seed;
    logic    compact;
    logic    last;
  } occ_cmd_t;

  // Self-test datapath controls for the cycle that ends in a datapath edge
  typedef struct packed {
    logic active;
    logic clear;
    logic seed;
    logic shift;
    logic valid;
    logic last;
  } dp_ctrl_t;

  // Response of one shift cycle on its way to the MISR
  typedef struct packed {
    logic             valid;
    logic             last;
    logic [LANES-1:0] lanes;
  } lane_word_t;

  // Shift divide is one of 1, 2, 4 or 8
  function automatic logic divide_legal(input logic [DIVIDE_W-1:0] divide);
    return divide == 4'd1 || divide == 4'd2 || divide == 4'd4 || divide == 4'd8;
  endfunction

endpackage
