// Types and helpers shared across the Olivenite-MBIST units

package ol_pkg;

  // Instance limits
  localparam int unsigned MAX_MEMS = 16;
  localparam int unsigned MEM_IDX_W = 4;
  localparam int unsigned MAX_ADDR_W = 13;
  localparam int unsigned MIN_ADDR_W = 8;
  localparam int unsigned MAX_DATA_W = 64;
  localparam int unsigned MIN_DATA_W = 8;
  localparam int unsigned MAX_ROW_W = MAX_ADDR_W - 1;
  localparam int unsigned IO_IDX_W = 6;

  // Engine limits
  localparam int unsigned NUM_ELEMS = 16;
  localparam int unsigned ELEM_W = 4;
  localparam int unsigned MAX_OPS = 4;
  localparam int unsigned STEP_W = 2;
  localparam int unsigned QUEUE_DEPTH = 8;
  localparam int unsigned CREDIT_W = 4;
  localparam int unsigned FIFO_DEPTH = 16;
  localparam int unsigned FIFO_CNT_W = 5;

  // Scheduling
  localparam int unsigned WEIGHT_W = 4;
  localparam int unsigned BUDGET_W = 8;
  localparam int unsigned GROUP_W = 4;

  // In-field window
  localparam int unsigned WIN_WORDS = 8;
  localparam int unsigned WIN_SLIDE = 4;
  localparam int unsigned WIN_IDX_W = 3;

  // Repair
  localparam int unsigned SPARE_ROWS = 2;
  localparam int unsigned REPAIR_SEG_W = 2 * (MAX_ROW_W + 1) + IO_IDX_W + 1;
  localparam int unsigned FUSE_ADDR_W = MEM_IDX_W + 1;
  localparam int unsigned FUSE_DATA_W = 32;

  // Host access
  localparam int unsigned REG_ADDR_W = 12;
  localparam int unsigned REG_DATA_W = 32;
  localparam int unsigned REG_STRB_W = REG_DATA_W / 8;

  // JTAG
  localparam int unsigned IR_W = 4;
  localparam int unsigned ACCESS_DR_W = 2 + REG_ADDR_W + REG_DATA_W;
  localparam logic [IR_W-1:0] IR_IDCODE = 4'h1;
  localparam logic [IR_W-1:0] IR_ACCESS = 4'h8;
  localparam logic [IR_W-1:0] IR_BYPASS = 4'hF;
  localparam logic [10:0] JEDEC_MANUF = 11'h000;
  localparam logic [11:0] IDCODE_PART = 12'hB15;
  localparam logic [3:0] IDCODE_VERSION = 4'h1;

  // Resynchronization after a core reset
  localparam int unsigned RESYNC_CYCLES = 8;

  // Registered collar interface
  localparam int unsigned MAX_STAGES = 2;
  localparam int unsigned CHAIN_STAGES = 2;
  localparam int unsigned REPAIR_SETTLE = CHAIN_STAGES + MAX_STAGES + 2;
  localparam int unsigned VIEW_FILL = MAX_STAGES + 2;

  // Per-memory geometry, one entry per collar
  typedef struct packed {
    logic [3:0] addr_bits;
    logic [6:0] data_width;
    logic [1:0] col_bits;
    logic [1:0] req_stages;
    logic [1:0] rsp_stages;
  } geom_t;

  function automatic geom_t geom(input int unsigned addr_bits, input int unsigned data_width,
                                 input int unsigned col_bits, input int unsigned req_stages,
                                 input int unsigned rsp_stages);
    geom = '{
        addr_bits: 4'(addr_bits),
        data_width: 7'(data_width),
        col_bits: 2'(col_bits),
        req_stages: 2'(req_stages),
        rsp_stages: 2'(rsp_stages)
    };
  endfunction

  // Geometry of memory mem in a build of num_mems memories, zero for a memory the build lacks
  function automatic geom_t ol_geom(input geom_t [MAX_MEMS-1:0] geom_table,
                                    input int unsigned num_mems, input logic [MEM_IDX_W-1:0] mem);
    return int'(mem) < num_mems ? geom_table[mem] : '0;
  endfunction

  // Row bits of a memory's address, zero for a zero geometry
  function automatic logic [MAX_ROW_W-1:0] ol_row_mask(input geom_t mem_geom);
    return {MAX_ROW_W{1'b1}} >> (MAX_ROW_W + int'(mem_geom.col_bits) - int'(mem_geom.addr_bits));
  endfunction

  // Sixteen memories of mixed geometry, the default build
  // Memory 15 comes first, because a concatenation fills from the top index. An indexed
  // assignment pattern would read better, but tools disagree on how it maps a packed array.
  localparam geom_t [MAX_MEMS-1:0] GEOM_MIXED = {
    geom(11, 40, 2, 2, 1),  // memory 15
    geom(9, 16, 1, 1, 2),  // memory 14
    geom(12, 8, 2, 0, 0),  // memory 13
    geom(10, 64, 2, 2, 2),  // memory 12
    geom(8, 24, 2, 1, 1),  // memory 11
    geom(9, 64, 1, 0, 0),  // memory 10
    geom(11, 8, 1, 2, 2),  // memory 9
    geom(10, 32, 2, 1, 2),  // memory 8
    geom(8, 48, 2, 2, 1),  // memory 7
    geom(12, 16, 1, 0, 1),  // memory 6
    geom(9, 32, 2, 1, 0),  // memory 5
    geom(11, 64, 2, 0, 2),  // memory 4
    geom(10, 16, 1, 2, 0),  // memory 3
    geom(13, 64, 2, 1, 1),  // memory 2
    geom(8, 8, 1, 0, 0),  // memory 1
    geom(12, 32, 2, 2, 2)  // memory 0
  };

  // Addressing and data backgrounds
  typedef enum logic {
    ADDR_COL_FAST = 1'b0,
    ADDR_ROW_FAST = 1'b1
  } addr_mode_e;

  typedef enum logic [1:0] {
    BG_SOLID = 2'd0,
    BG_CHECKER = 2'd1,
    BG_ROW_STRIPE = 2'd2,
    BG_COL_STRIPE = 2'd3
  } bg_e;

  // Microcode
  typedef enum logic [1:0] {
    ORD_UP = 2'd0,
    ORD_DOWN = 2'd1,
    ORD_EITHER = 2'd2
  } order_e;

  typedef enum logic {
    UOP_WRITE = 1'b0,
    UOP_READ  = 1'b1
  } uop_kind_e;

  typedef struct packed {
    logic polarity;
    uop_kind_e kind;
  } uop_t;

  typedef struct packed {
    uop_t [MAX_OPS-1:0] ops;
    logic last;
    logic [STEP_W-1:0] count_m1;
    order_e order;
  } ucode_t;

  localparam int unsigned UCODE_W = $bits(ucode_t);

  typedef enum logic [1:0] {
    ALG_ROM = 2'd0,
    ALG_RAM0 = 2'd1,
    ALG_RAM1 = 2'd2,
    ALG_RETENTION = 2'd3
  } alg_sel_e;

  localparam uop_t W0 = '{polarity: 1'b0, kind: UOP_WRITE};
  localparam uop_t W1 = '{polarity: 1'b1, kind: UOP_WRITE};
  localparam uop_t R0 = '{polarity: 1'b0, kind: UOP_READ};
  localparam uop_t R1 = '{polarity: 1'b1, kind: UOP_READ};

  // March C- as the March algorithm article gives it in its Section 3
  localparam int unsigned MARCH_CM_ELEMS = 6;
  localparam ucode_t [MARCH_CM_ELEMS-1:0] MARCH_CM = '{
      5: '{ops: '{W0, W0, W0, R0}, last: 1'b1, count_m1: 2'd0, order: ORD_EITHER},
      4: '{ops: '{W0, W0, W0, R1}, last: 1'b0, count_m1: 2'd1, order: ORD_DOWN},
      3: '{ops: '{W0, W0, W1, R0}, last: 1'b0, count_m1: 2'd1, order: ORD_DOWN},
      2: '{ops: '{W0, W0, W0, R1}, last: 1'b0, count_m1: 2'd1, order: ORD_UP},
      1: '{ops: '{W0, W0, W1, R0}, last: 1'b0, count_m1: 2'd1, order: ORD_UP},
      0: '{ops: '{W0, W0, W0, W0}, last: 1'b0, count_m1: 2'd0, order: ORD_EITHER}
  };

  // Retention pass: write, pause, read, for each polarity
  localparam int unsigned RETENTION_ELEMS = 4;
  localparam ucode_t [RETENTION_ELEMS-1:0] RETENTION_PASS = '{
      3: '{ops: '{W0, W0, W0, R1}, last: 1'b1, count_m1: 2'd0, order: ORD_EITHER},
      2: '{ops: '{W0, W0, W0, W1}, last: 1'b0, count_m1: 2'd0, order: ORD_EITHER},
      1: '{ops: '{W0, W0, W0, R0}, last: 1'b0, count_m1: 2'd0, order: ORD_EITHER},
      0: '{ops: '{W0, W0, W0, W0}, last: 1'b0, count_m1: 2'd0, order: ORD_EITHER}
  };

  // Test bus
  typedef enum logic [2:0] {
    OP_WRITE = 3'd0,
    OP_READ = 3'd1,
    OP_READ_RAW = 3'd2,
    OP_WIN_OPEN = 3'd3,
    OP_WIN_SLIDE = 3'd4,
    OP_WIN_CLOSE = 3'd5,
    OP_FENCE = 3'd6,
    OP_ROW_OPEN = 3'd7
  } op_kind_e;

  typedef struct packed {
    logic valid;
    op_kind_e kind;
    logic [MAX_ADDR_W-1:0] index;
    addr_mode_e addr_mode;
    bg_e background;
    logic polarity;
    logic [ELEM_W-1:0] element;
    logic [STEP_W-1:0] step;
    logic retention;
    logic [MAX_MEMS-1:0] mask;
  } test_op_t;

  // Collar to controller, through the return stages
  typedef struct packed {
    logic credit;
    logic valid;
    logic fence;
    logic [MAX_DATA_W-1:0] data;
  } collar_ret_t;

  // Controller to collar, level and pulse controls
  typedef struct packed {
    logic claim;
    logic finish;
    logic release_svc;
    logic resync;
    logic repair_bypass;
  } collar_ctrl_t;

  // Request stage payload: an op and the collar controls that leave with it
  typedef struct packed {
    test_op_t     op;
    collar_ctrl_t ctrl;
  } collar_req_t;

  typedef enum logic [1:0] {
    CM_SERVICE = 2'd0,
    CM_CLAIMED = 2'd1,
    CM_DIRTY   = 2'd2
  } collar_mode_e;

  typedef struct packed {
    collar_mode_e mode;
    logic owned;
    logic test_idle;
    logic window_open;
    logic repair_loaded;
    logic refused;
  } collar_stat_t;

  // Status of a collar just out of reset, also the scheduler's view before it has heard one
  localparam collar_stat_t COLLAR_STAT_RESET = '{mode: CM_SERVICE, test_idle: 1'b1, default: '0};

  // Repair register image, also one chain segment
  typedef struct packed {
    logic io_en;
    logic [IO_IDX_W-1:0] io_idx;
    logic row1_en;
    logic [MAX_ROW_W-1:0] row1;
    logic row0_en;
    logic [MAX_ROW_W-1:0] row0;
  } repair_t;

  typedef struct packed {
    logic shift;
    logic capture;
    logic data;
  } chain_ctrl_t;

  // Response analysis
  typedef struct packed {
    logic valid;
    logic fail;
    logic [MAX_ADDR_W-1:0] addr;
    logic [ELEM_W-1:0] element;
    logic [STEP_W-1:0] step;
    logic retention;
    logic [MAX_DATA_W-1:0] expected;
    logic [MAX_DATA_W-1:0] actual;
  } cmp_t;

  typedef struct packed {
    logic valid;
    logic [ELEM_W-1:0] element;
    logic [STEP_W-1:0] step;
    logic retention;
    logic [MAX_ADDR_W-1:0] addr;
    logic [MAX_DATA_W-1:0] expected;
    logic [MAX_DATA_W-1:0] actual;
  } first_fail_t;

  typedef struct packed {
    logic [MEM_IDX_W-1:0] mem;
    logic [MAX_ADDR_W-1:0] addr;
    logic [ELEM_W-1:0] element;
    logic [STEP_W-1:0] step;
    logic retention;
    logic [MAX_DATA_W-1:0] mask;
  } fifo_entry_t;

  // Runs and verdicts
  typedef enum logic [1:0] {
    RUN_NONE = 2'd0,
    RUN_PROD = 2'd1,
    RUN_INFIELD = 2'd2,
    RUN_BOOT = 2'd3
  } run_e;

  typedef enum logic [2:0] {
    VERDICT_NONE = 3'd0,
    VERDICT_PASS = 3'd1,
    VERDICT_FAIL = 3'd2,
    VERDICT_SKIPPED = 3'd3,
    VERDICT_CANCELLED = 3'd4,
    VERDICT_ABORTED = 3'd5
  } verdict_e;

  typedef enum logic [2:0] {
    MS_SERVICE = 3'd0,
    MS_CLAIMED = 3'd1,
    MS_OFFLINE = 3'd2,
    MS_WINDOW = 3'd3,
    MS_REPAIRING = 3'd4,
    MS_DIRTY = 3'd5
  } mem_state_e;

  typedef struct packed {
    logic bira;
    logic log;
    logic retention;
    logic misr;
    logic misr_check;
    logic soft_repair;
  } run_opt_t;

  // Software command to the scheduler
  typedef struct packed {
    logic start;
    run_e run;
    logic [GROUP_W-1:0] group;
    run_opt_t opt;
  } run_cmd_t;

  // Engine run parameters, fixed for one batch or window
  typedef struct packed {
    logic [MAX_MEMS-1:0] mask;
    logic [MAX_ADDR_W-1:0] last_index;
    logic [MAX_ADDR_W-1:0] base_index;
    alg_sel_e alg;
    bg_e background;
    logic either_down;
    addr_mode_e addr_mode;
    logic misr;
    logic log;
  } march_run_t;

  // Active configuration
  typedef struct packed {
    logic [BUDGET_W-1:0] budget;
    logic [MAX_MEMS-1:0][WEIGHT_W-1:0] weight;
    logic [MAX_MEMS-1:0][GROUP_W-1:0] group;
    alg_sel_e alg;
    bg_e background;
    logic either_down;
    addr_mode_e addr_mode;
    logic [GROUP_W-1:0] infield_group;
    logic soft_repair;
    logic [31:0] retention_delay;
  } cfg_t;

  // Boundaries at which pending fields may move to the active copy
  typedef struct packed {
    logic power;
    logic alg;
    logic run;
    logic window;
  } apply_t;

  // Register file access, shared by APB and the TAP
  typedef struct packed {
    logic valid;
    logic write;
    logic [REG_ADDR_W-1:0] addr;
    logic [REG_DATA_W-1:0] wdata;
    logic [REG_STRB_W-1:0] strb;
  } host_req_t;

  typedef struct packed {
    logic done;
    logic err;
    logic [REG_DATA_W-1:0] rdata;
  } host_rsp_t;

  // Software repair request
  typedef enum logic [1:0] {
    REP_ROW0 = 2'd0,
    REP_ROW1 = 2'd1,
    REP_IO = 2'd2,
    REP_ROW_ANY = 2'd3
  } rep_target_e;

  typedef struct packed {
    logic valid;
    logic [MEM_IDX_W-1:0] mem;
    rep_target_e target;
    logic enable;
    logic [MAX_ROW_W-1:0] value;
  } sw_repair_t;

  typedef enum logic [1:0] {
    REP_ST_IDLE = 2'd0,
    REP_ST_BUSY = 2'd1,
    REP_ST_DONE = 2'd2,
    REP_ST_REFUSED = 2'd3
  } rep_status_e;

  // Row repair of a memory in service, through the chain while the row is redirected
  typedef enum logic [1:0] {
    ROW_TAKEN = 2'd0,
    ROW_NO_FREE = 2'd1,
    ROW_IN_SPARE = 2'd2,
    ROW_CANCELLED = 2'd3
  } row_result_e;

  typedef struct packed {
    logic valid;
    logic [MEM_IDX_W-1:0] mem;
    logic [MAX_ROW_W-1:0] row;
  } row_req_t;

  // Redundancy analysis of one memory in its last BIRA run
  typedef struct packed {
    logic overflow;
    logic repairable;
    logic analysed;
  } bira_stat_t;

  // Physical address of a linear index
  function automatic logic [MAX_ADDR_W-1:0] ol_map_addr(
      input logic [MAX_ADDR_W-1:0] index, input addr_mode_e mode, input int unsigned addr_bits,
      input int unsigned col_bits);
    logic [MAX_ADDR_W-1:0] addr;
    int unsigned row_bits;
    row_bits = addr_bits - col_bits;
    addr = '0;
    if (mode == ADDR_COL_FAST) begin
      addr = index;
    end else begin
      for (int unsigned bit_idx = 0; bit_idx < MAX_ADDR_W; bit_idx++) begin
        if (bit_idx < col_bits) begin
          addr[bit_idx] = index[row_bits+bit_idx];
        end else if (bit_idx < addr_bits) begin
          addr[bit_idx] = index[bit_idx-col_bits];
        end
      end
    end
    return addr;
  endfunction

  // Background word for a physical address, before the polarity
  function automatic logic [MAX_DATA_W-1:0] ol_background(
      input bg_e background, input logic [MAX_ADDR_W-1:0] addr, input int unsigned col_bits);
    logic [MAX_DATA_W-1:0] word;
    logic row0;
    logic col0;
    col0 = addr[0];
    row0 = addr[col_bits];
    for (int unsigned bit_idx = 0; bit_idx < MAX_DATA_W; bit_idx++) begin
      unique case (background)
        BG_SOLID: word[bit_idx] = 1'b0;
        BG_CHECKER: word[bit_idx] = row0 ^ col0 ^ bit_idx[0];
        BG_ROW_STRIPE: word[bit_idx] = row0;
        default: word[bit_idx] = col0 ^ bit_idx[0];
      endcase
    end
    return word;
  endfunction

  // Data written or expected by a test op, masked to the word width
  function automatic logic [MAX_DATA_W-1:0] ol_test_data(
      input bg_e background, input logic polarity, input logic [MAX_ADDR_W-1:0] addr,
      input int unsigned col_bits, input int unsigned data_width);
    logic [MAX_DATA_W-1:0] word;
    word = ol_background(background, addr, col_bits) ^ {MAX_DATA_W{polarity}};
    for (int unsigned bit_idx = 0; bit_idx < MAX_DATA_W; bit_idx++) begin
      if (bit_idx >= data_width) begin
        word[bit_idx] = 1'b0;
      end
    end
    return word;
  endfunction

  // Fuse record parity over the other seven bytes
  function automatic logic [7:0] ol_fuse_parity(input logic [FUSE_DATA_W-1:0] word0,
                                                input logic [FUSE_DATA_W-1:0] word1);
    return word0[7:0] ^ word0[15:8] ^ word0[23:16] ^ word0[31:24] ^
        word1[7:0] ^ word1[15:8] ^ word1[23:16];
  endfunction

endpackage
