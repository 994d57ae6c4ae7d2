// Proof harness of the repair image in the system, at two memories
//
// The repair controller and two collars are wired as in the top, chain stages and the
// scheduler's view of the collars included, with the resets and isolation levels driven as the
// reset sequencer drives them. Beside the image we keep a reference image
// by the rule the controller had before, which wrote the chain's bits into every slot except the
// new field of the target during a soft or row repair. The proof shows that both rules give the
// same image of every collar with its repair loaded, and the same image wherever the controller
// chooses a spare-row entry. The l_* properties are the invariants that carry the induction.

module ol_repair_image_formal
  import ol_pkg::*;
(
    input logic clk_i,
    input logic ctrl_rst_ni,
    input logic mem_rst_ni,
    input logic ctrl_iso_i,
    input logic mem_iso_i,

    input logic                    fuse_ack_i,
    input logic [ FUSE_DATA_W-1:0] fuse_data_i,
    input logic                    boot_req_i,
    input logic                    bira_load_i,
    input logic [    MAX_MEMS-1:0] bira_mask_i,
    input repair_t [MAX_MEMS-1:0]  bira_result_i,
    input row_req_t                row_req_i,
    input logic                    row_svc_i,
    input logic                    svc_done_i,
    input sw_repair_t              sw_repair_i,
    input logic [    MAX_MEMS-1:0] mem_busy_i,
    input logic [    MAX_MEMS-1:0] mem_offline_i,
    input logic [    MAX_MEMS-1:0] over_budget_i,
    input logic                    svc_active_i
);

  localparam int unsigned NUM_MEMS = 2;
  localparam int unsigned SEG_W = REPAIR_SEG_W;
  localparam int unsigned CHAIN_W = NUM_MEMS * SEG_W;
  // The loop holds every segment, each collar's chain input flop and our own output flop
  localparam int unsigned LOOP_W = NUM_MEMS * (SEG_W + 1) + 1;
  localparam int unsigned SHIFT_W = $clog2(LOOP_W + 1);
  localparam int unsigned SPAN = 2 ** $clog2(REPAIR_SEG_W + 2);
  localparam int unsigned VIEW_W = $clog2(VIEW_FILL + 1);
  localparam int unsigned DELAY = CHAIN_STAGES + 1;
  localparam geom_t SMALL = '{
      addr_bits: 4'd8,
      data_width: 7'd8,
      col_bits: 2'd1,
      req_stages: 2'd0,
      rsp_stages: 2'd0
  };
  localparam geom_t [MAX_MEMS-1:0] GEOM = {MAX_MEMS{SMALL}};

  // Codes of ol_repair's states and operations
  localparam logic [2:0] ST_IDLE = 3'd0;
  localparam logic [2:0] ST_FUSE_REQ = 3'd1;
  localparam logic [2:0] ST_FUSE_GAP = 3'd2;
  localparam logic [2:0] ST_CAPTURE = 3'd3;
  localparam logic [2:0] ST_SHIFT = 3'd4;
  localparam logic [2:0] ST_UPDATE = 3'd5;
  localparam logic [2:0] ST_SETTLE = 3'd6;
  localparam logic [2:0] ST_FINISH = 3'd7;
  localparam logic [2:0] OP_BOOT = 3'd0;
  localparam logic [2:0] OP_SOFT = 3'd1;
  localparam logic [2:0] OP_SCAN = 3'd2;
  localparam logic [2:0] OP_BIRA = 3'd3;
  localparam logic [2:0] OP_ROW = 3'd4;

  // Collars with their functional and test sides idle, behind their chain stages
  chain_ctrl_t                   chain;
  logic         [  NUM_MEMS:0]   chain_link;
  logic         [MAX_MEMS-1:0]   chain_update;
  logic         [MAX_MEMS-1:0]   loaded;
  logic                          view_valid;
  logic         [NUM_MEMS-1:0]   held;
  logic         [NUM_MEMS-1:0]   captured;
  collar_stat_t [NUM_MEMS-1:0]   stat;
  repair_t      [NUM_MEMS-1:0]   collar_repair;
  repair_t      [NUM_MEMS-1:0]   collar_segment;
  logic         [NUM_MEMS-1:0]   collar_in;
  logic [NUM_MEMS-1:0][DELAY-1:0][2:0] strobe_path;
  logic [NUM_MEMS-1:0][2:0]            strobe_first;

  for (genvar mem = 0; mem < NUM_MEMS; mem++) begin : g_collar
    logic [2:0]            strobe_sent;
    logic [2:0]            strobe_staged;
    chain_ctrl_t           chain_collar;
    logic                  func_ready;
    logic                  func_rvalid;
    logic                  func_err;
    logic [MAX_DATA_W-1:0] func_rdata;
    logic                  macro_men;
    logic                  macro_wen;
    logic                  macro_ren;
    logic [MAX_ADDR_W-1:0] macro_addr;
    logic [MAX_DATA_W-1:0] macro_din;
    logic [MAX_DATA_W-1:0] macro_bm;
    repair_t               macro_repair;
    collar_ret_t           ret;

    assign strobe_sent = {chain.capture, chain.shift, chain_update[mem]};

    ol_stage #(
        .WIDTH (3),
        .STAGES(CHAIN_STAGES)
    ) u_chain_stage (
        .clk_i  (clk_i),
        .rst_ni (ctrl_rst_ni),
        .clear_i(mem_iso_i),
        .data_i (strobe_sent),
        .data_o (strobe_staged)
    );

    always_comb begin
      chain_collar = '0;
      chain_collar.capture = strobe_staged[2];
      chain_collar.shift = strobe_staged[1];
    end

    ol_collar #(
        .MEM_INDEX(mem),
        .GEOM     (SMALL)
    ) u_collar (
        .clk_i         (clk_i),
        .rst_ni        (mem_rst_ni),
        .ctrl_reset_i  (ctrl_iso_i),
        .func_req_i    (1'b0),
        .func_we_i     (1'b0),
        .func_addr_i   ('0),
        .func_wdata_i  ('0),
        .func_bmask_i  ('0),
        .func_ready_o  (func_ready),
        .func_rvalid_o (func_rvalid),
        .func_err_o    (func_err),
        .func_rdata_o  (func_rdata),
        .mem_men_o     (macro_men),
        .mem_wen_o     (macro_wen),
        .mem_ren_o     (macro_ren),
        .mem_addr_o    (macro_addr),
        .mem_din_o     (macro_din),
        .mem_bm_o      (macro_bm),
        .mem_dout_i    ('0),
        .mem_repair_o  (macro_repair),
        .op_i          ('0),
        .ret_o         (ret),
        .ctrl_i        ('0),
        .stat_o        (stat[mem]),
        .chain_i       (chain_collar),
        .chain_data_i  (chain_link[mem]),
        .chain_data_o  (chain_link[mem+1]),
        .chain_update_i(strobe_staged[0])
    );

    assign collar_repair[mem] = u_collar.repair_q;
    assign collar_segment[mem] = u_collar.segment_q;
    assign collar_in[mem] = u_collar.chain_in_q;
    assign held[mem] = u_collar.repair_loaded_q;
    assign captured[mem] = strobe_staged[2] && !ctrl_iso_i;
    assign strobe_path[mem] = {u_chain_stage.g_pipe.pipe_q, strobe_first[mem]};
  end

  // The scheduler's view of the collars
  // The top shows no collar status while the collars are isolated, and the view clears its flags
  // then too.
  logic [NUM_MEMS-1:0] view_loaded_q;
  logic [  VIEW_W-1:0] view_wait_q;

  always_ff @(posedge clk_i or negedge ctrl_rst_ni) begin
    if (!ctrl_rst_ni) begin
      view_loaded_q <= '0;
      view_wait_q   <= VIEW_W'(VIEW_FILL);
    end else begin
      for (int unsigned mem = 0; mem < NUM_MEMS; mem++) begin
        view_loaded_q[mem] <= stat[mem].repair_loaded && !mem_iso_i;
      end
      if (view_wait_q != '0) begin
        view_wait_q <= view_wait_q - 1'b1;
      end
    end
  end

  always_comb begin
    loaded = '1;
    loaded[NUM_MEMS-1:0] = view_loaded_q;
  end

  assign view_valid = view_wait_q == '0;

  // Repair controller
  logic                          fuse_req;
  logic        [FUSE_ADDR_W-1:0] fuse_addr;
  logic                          boot_busy;
  logic                          boot_done;
  logic                          bira_done;
  logic                          row_done;
  row_result_e                   row_result;
  row_req_t                      svc_req;
  logic        [   MAX_MEMS-1:0] fuse_error;
  repair_t     [   MAX_MEMS-1:0] image;
  logic                          image_valid;
  rep_status_e                   sw_status;
  logic                          repair_event;

  ol_repair #(
      .NUM_MEMS(NUM_MEMS),
      .GEOM    (GEOM)
  ) u_repair (
      .clk_i         (clk_i),
      .rst_ni        (ctrl_rst_ni),
      .por_rst_ni    (ctrl_rst_ni | mem_rst_ni),
      .mem_iso_i     (mem_iso_i),
      .fuse_req_o    (fuse_req),
      .fuse_addr_o   (fuse_addr),
      .fuse_ack_i    (fuse_ack_i),
      .fuse_data_i   (fuse_data_i),
      .boot_req_i    (boot_req_i),
      .loaded_i      (loaded),
      .boot_busy_o   (boot_busy),
      .boot_done_o   (boot_done),
      .bira_load_i   (bira_load_i),
      .bira_mask_i   (bira_mask_i),
      .bira_result_i (bira_result_i),
      .bira_done_o   (bira_done),
      .row_req_i     (row_req_i),
      .row_svc_i     (row_svc_i),
      .row_done_o    (row_done),
      .row_result_o  (row_result),
      .svc_req_o     (svc_req),
      .svc_done_i    (svc_done_i),
      .chain_o       (chain),
      .chain_data_i  (chain_link[NUM_MEMS]),
      .chain_update_o(chain_update),
      .fuse_error_o  (fuse_error),
      .image_o       (image),
      .image_valid_o (image_valid),
      .sw_repair_i   (sw_repair_i),
      .sw_status_o   (sw_status),
      .view_valid_i  (view_valid),
      .mem_busy_i    (mem_busy_i),
      .mem_offline_i (mem_offline_i),
      .over_budget_i (over_budget_i),
      .svc_active_i  (svc_active_i),
      .repair_event_o(repair_event)
  );

  assign chain_link[0] = chain.data;

  logic [2:0] state;
  logic [2:0] op;
  logic       soft_or_row;

  assign state = u_repair.state_q;
  assign op = u_repair.op_q;
  assign soft_or_row = op == OP_SOFT || op == OP_ROW;

  // The sequencer in collar time
  // The chain strobes reach the collars DELAY cycles after the state that sends them, as do the
  // step, slot and bit on which the controller's data side works.
  logic [DELAY-1:0][2:0] state_seen_q;
  logic [2:0]            state_seen;
  logic                  step_shift;
  logic                  step_update;
  logic [MEM_IDX_W-1:0]  step_slot;
  logic [SHIFT_W-1:0]    step_bit;
  logic                  step_pad;

  always_ff @(posedge clk_i or negedge ctrl_rst_ni) begin
    if (!ctrl_rst_ni) begin
      state_seen_q <= '0;
    end else begin
      state_seen_q <= {state_seen_q[DELAY-2:0], state};
    end
  end

  assign state_seen = state_seen_q[DELAY-1];

  // Chain strobes on their way to the collars, starting at our own registers
  always_comb begin
    for (int unsigned mem = 0; mem < NUM_MEMS; mem++) begin
      strobe_first[mem] = {u_repair.capture_q, u_repair.shift_q, u_repair.update_q[mem]};
    end
  end
  assign step_shift = u_repair.step.shift;
  assign step_update = u_repair.step.update;
  assign step_slot = u_repair.step.slot;
  assign step_bit = SHIFT_W'(u_repair.step.bit_idx);
  assign step_pad = u_repair.pad;

  // Reference image
  function automatic repair_t fuse_record(input logic [FUSE_DATA_W-1:0] word0,
                                          input logic [FUSE_DATA_W-1:0] word1);
    repair_t repair;
    repair = '0;
    if (word1[31:24] == ol_fuse_parity(word0, word1) && word1[23:1] == '0) begin
      repair.row0 = word0[11:0];
      repair.row0_en = word0[12];
      repair.row1 = word0[24:13];
      repair.row1_en = word0[25];
      repair.io_idx = word0[31:26];
      repair.io_en = word1[0];
    end
    return repair;
  endfunction

  logic                   hold_before;
  repair_t [NUM_MEMS-1:0] reference_q;
  repair_t                reference_soft;
  logic    [    SPAN-1:0] reference_span;

  assign hold_before = step_pad ||
      (soft_or_row && u_repair.slot_target && u_repair.field_span[step_bit]) ||
      (op == OP_BIRA && u_repair.slot_target);
  assign reference_soft = (reference_q[u_repair.soft_mem_q] & ~u_repair.sw_field_q) |
      (u_repair.sw_bits_q & u_repair.sw_field_q);

  always_comb begin
    reference_span = SPAN'(reference_q[step_slot]);
    reference_span[step_bit] = u_repair.chain_bit;
  end

  always_ff @(posedge clk_i or negedge ctrl_rst_ni) begin
    if (!ctrl_rst_ni) begin
      reference_q <= '0;
    end else if (state == ST_FUSE_REQ && fuse_ack_i && u_repair.fuse_word_q) begin
      reference_q[u_repair.fuse_mem_q] <= fuse_record(u_repair.word0_q, fuse_data_i);
    end else if (step_shift && !hold_before) begin
      reference_q[step_slot] <= repair_t'(reference_span);
    end else if (step_update && soft_or_row && u_repair.target_q != '0) begin
      reference_q[u_repair.soft_mem_q] <= reference_soft;
    end else if (step_update && op == OP_BIRA) begin
      for (int unsigned mem = 0; mem < NUM_MEMS; mem++) begin
        if (u_repair.target_q[mem]) begin
          reference_q[mem] <= bira_result_i[mem];
        end
      end
    end
  end

  // Environment
  logic                   init_q = 1'b1;
  logic                   ctrl_rst_n_q = 1'b0;
  logic                   ctrl_rst_n_qq = 1'b0;
  logic                   mem_rst_n_q = 1'b0;
  logic                   mem_rst_n_qq = 1'b0;
  logic                   ctrl_iso_q = 1'b1;
  logic                   mem_iso_q = 1'b1;
  logic                   held_q;
  repair_t [NUM_MEMS-1:0] bira_result_q;
  logic                   boot_req_q;
  logic                   boot_wanted_q;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
    ctrl_rst_n_q <= ctrl_rst_ni;
    ctrl_rst_n_qq <= ctrl_rst_n_q;
    mem_rst_n_q <= mem_rst_ni;
    mem_rst_n_qq <= mem_rst_n_q;
    ctrl_iso_q <= ctrl_iso_i;
    mem_iso_q <= mem_iso_i;
    held_q <= held[0];
    bira_result_q <= bira_result_i[NUM_MEMS-1:0];
  end

  // The scheduler's boot request and what it saw, reset with the controller as the scheduler is
  always_ff @(posedge clk_i or negedge ctrl_rst_ni) begin
    if (!ctrl_rst_ni) begin
      boot_req_q    <= 1'b0;
      boot_wanted_q <= 1'b0;
    end else begin
      boot_req_q    <= boot_req_i;
      boot_wanted_q <= view_valid && loaded[NUM_MEMS-1:0] != '1;
    end
  end

  // Both resets at power-up
  m_power_up: assume property (@(posedge clk_i) !init_q || (!ctrl_rst_ni && !mem_rst_ni));

  // The reset sequencer
  // Isolation covers each reset. A reset that asserts alone follows a cycle of isolation, and
  // isolation that rises with no reset is followed by the reset in the next cycle. Isolation
  // drops a cycle after the release. A collar reset lasts at least two cycles.
  m_ctrl_iso: assume property (@(posedge clk_i) ctrl_rst_ni || ctrl_iso_i);
  m_mem_iso: assume property (@(posedge clk_i) mem_rst_ni || mem_iso_i);
  m_ctrl_iso_first: assume property (@(posedge clk_i) ctrl_rst_ni || !ctrl_rst_n_q ||
                                     ctrl_iso_q || !mem_rst_ni);
  m_mem_iso_first: assume property (@(posedge clk_i) mem_rst_ni || !mem_rst_n_q ||
                                    mem_iso_q || !ctrl_rst_ni);
  m_ctrl_iso_edges: assume property (@(posedge clk_i) !ctrl_iso_i || !ctrl_rst_ni ||
                                     !ctrl_rst_n_q || !ctrl_iso_q);
  m_mem_iso_edges: assume property (@(posedge clk_i) !mem_iso_i || !mem_rst_ni ||
                                    !mem_rst_n_q || !mem_iso_q);
  m_ctrl_iso_reset: assume property (@(posedge clk_i) !ctrl_iso_q || !ctrl_rst_n_q ||
                                     !ctrl_rst_n_qq || !ctrl_rst_ni);
  m_mem_iso_reset: assume property (@(posedge clk_i) !mem_iso_q || !mem_rst_n_q ||
                                    !mem_rst_n_qq || !mem_rst_ni);
  m_mem_reset_long: assume property (@(posedge clk_i) !mem_rst_ni || mem_rst_n_q ||
                                     !mem_rst_n_qq);

  // The scheduler raises a boot request only in the cycle after its view, once valid, shows a
  // collar without its repair, and drops it in the cycle after a collar reset. Nothing asks for a
  // BIRA load or a row repair before the view is valid, because both follow a run or a walk that
  // waits for it. BIRA loads and row repairs name memories of the build. BIRA results stand still while their load runs. A row
  // repair names a memory with a valid image and its repair loaded. The walk holds a request
  // through the isolation before a collar reset and drops it after the first cycle of the reset.
  m_boot_reset: assume property (@(posedge clk_i) init_q || !boot_req_i || mem_rst_n_q);
  m_boot_view: assume property (@(posedge clk_i) init_q || !boot_req_i || boot_req_q ||
                                boot_wanted_q);
  m_view_first: assume property (@(posedge clk_i) view_valid || (!bira_load_i && !row_req_i.valid));
  m_bira_mask: assume property (@(posedge clk_i) bira_mask_i[MAX_MEMS-1:NUM_MEMS] == '0);
  m_row_mem: assume property (@(posedge clk_i) !row_req_i.valid || row_req_i.mem < NUM_MEMS);
  m_bira_stable: assume property (@(posedge clk_i) init_q || op != OP_BIRA || state == ST_IDLE ||
                                  bira_result_i[NUM_MEMS-1:0] == bira_result_q);
  m_row_image: assume property (@(posedge clk_i) !row_req_i.valid || image_valid);
  m_row_loaded: assume property (@(posedge clk_i) init_q || !row_req_i.valid ||
                                 loaded[row_req_i.mem] || held[0] ||
                                 (!mem_rst_ni && mem_rst_n_q && held_q));

  // Chain contents
  // A rotation that started with a capture and met no reset or isolation holds the captured
  // registers still to come below the new bits already shifted in. Positions count from the end
  // that the controller reads, so a position is also the rotation step that reads it. The pads
  // captured nothing, and the controller shifts zero into them.
  logic                intact_q;
  logic                intact;
  logic [SHIFT_W-1:0]  shifted;
  logic [ LOOP_W-1:0]  loop_bits;
  logic [ LOOP_W-1:0]  register_bits;
  logic [ LOOP_W-1:0]  image_bits;
  logic [ LOOP_W-1:0]  new_bits;
  logic [ LOOP_W-1:0]  pad_bits;
  logic [ LOOP_W-1:0]  rotation;
  logic [ LOOP_W-1:0]  written;
  logic [ LOOP_W-1:0]  unknown;

  always_ff @(posedge clk_i) begin
    if (captured[0] && mem_rst_ni) begin
      intact_q <= 1'b1;
    end else if (!mem_rst_ni || ctrl_iso_i) begin
      intact_q <= 1'b0;
    end
  end

  assign intact = intact_q && mem_rst_ni;

  function automatic logic [SHIFT_W-1:0] position(input logic [MEM_IDX_W-1:0] slot,
                                                 input logic [SHIFT_W-1:0] bit_idx);
    return SHIFT_W'((NUM_MEMS - 1 - int'(slot)) * (SEG_W + 1) + int'(bit_idx));
  endfunction

  // Cycles since the capture, over the rotation, the update and the settling
  function automatic int progress(input logic [2:0] seq_state, input logic [MEM_IDX_W-1:0] slot,
                                  input logic [SHIFT_W-1:0] bit_idx);
    unique case (seq_state)
      ST_CAPTURE: return -1;
      ST_SHIFT: return int'(position(slot, bit_idx));
      ST_UPDATE: return LOOP_W;
      ST_SETTLE: return LOOP_W + 1 + int'(bit_idx);
      default: return -2;
    endcase
  endfunction

  always_comb begin
    loop_bits = '0;
    register_bits = '0;
    image_bits = '0;
    new_bits = '0;
    pad_bits = '0;
    loop_bits[LOOP_W-1] = u_repair.chain_out_q;
    pad_bits[LOOP_W-1] = 1'b1;
    for (int unsigned mem = 0; mem < NUM_MEMS; mem++) begin
      loop_bits[(NUM_MEMS-1-mem)*(SEG_W+1)+:SEG_W+1] = {collar_in[mem], collar_segment[mem]};
      register_bits[(NUM_MEMS-1-mem)*(SEG_W+1)+:SEG_W] = collar_repair[mem];
      image_bits[(NUM_MEMS-1-mem)*(SEG_W+1)+:SEG_W] = u_repair.image_q[mem];
      new_bits[(NUM_MEMS-1-mem)*(SEG_W+1)+:SEG_W] = collar_repair[mem];
      pad_bits[(NUM_MEMS-1-mem)*(SEG_W+1)+SEG_W] = 1'b1;
      if (u_repair.target_q[mem]) begin
        if (soft_or_row) begin
          new_bits[(NUM_MEMS-1-mem)*(SEG_W+1)+:SEG_W] =
              (collar_repair[mem] & ~u_repair.sw_field_q) | (u_repair.sw_bits_q & u_repair.sw_field_q);
        end else if (op == OP_BIRA) begin
          new_bits[(NUM_MEMS-1-mem)*(SEG_W+1)+:SEG_W] = bira_result_i[mem];
        end else begin
          new_bits[(NUM_MEMS-1-mem)*(SEG_W+1)+:SEG_W] = u_repair.image_q[mem];
        end
      end
    end
    if (state_seen == ST_SHIFT) begin
      shifted = position(step_slot, step_bit);
    end else begin
      shifted = SHIFT_W'(LOOP_W);
    end
    rotation = LOOP_W'((register_bits >> shifted) | (new_bits << (LOOP_W - int'(shifted))));
    written = ~({LOOP_W{1'b1}} << shifted);
    unknown = pad_bits >> shifted;
  end

  logic [NUM_MEMS-1:0] same;
  logic                row_pick;
  logic                rotating;
  logic                rotated;

  always_comb begin
    for (int unsigned mem = 0; mem < NUM_MEMS; mem++) begin
      same[mem] = reference_q[mem] == u_repair.image_q[mem];
    end
  end

  assign rotating = state_seen inside {ST_SHIFT, ST_UPDATE};
  assign rotated = rotating || (state_seen == ST_SETTLE &&
                                (state == ST_SETTLE ||
                                 (state == ST_FINISH && state_seen_q[0] == ST_SETTLE)));

  // Every strobe in flight comes from the state that sent it. None is lost while a rotation is
  // intact or the collars hold their repair, since the isolation that clears the stages comes
  // with a collar reset.
  logic strobes_sent;
  logic strobes_kept;
  logic steps_ok;
  logic history_ok;
  logic updates_sent;

  always_comb begin
    strobes_sent = 1'b1;
    strobes_kept = 1'b1;
    steps_ok = 1'b1;
    history_ok = 1'b1;
    updates_sent = 1'b0;
    for (int unsigned stage = 0; stage < DELAY; stage++) begin
      logic [2:0] sent;
      if (u_repair.step_q[stage].shift != (state_seen_q[stage] == ST_SHIFT) ||
          (u_repair.step_q[stage].update && state_seen_q[stage] != ST_UPDATE) ||
          (!u_repair.step_q[stage].update && state_seen_q[stage] == ST_UPDATE &&
           !u_repair.cancel_q)) begin
        steps_ok = 1'b0;
      end
      if (state_seen_q[stage] inside {ST_CAPTURE, ST_SHIFT, ST_UPDATE} &&
          progress(state, u_repair.slot_q, SHIFT_W'(u_repair.bit_q)) !=
          progress(state_seen_q[stage], u_repair.step_q[stage].slot,
                   SHIFT_W'(u_repair.step_q[stage].bit_idx)) + stage + 1) begin
        history_ok = 1'b0;
      end
      if (progress(state, u_repair.slot_q, SHIFT_W'(u_repair.bit_q)) >= int'(stage) &&
          progress(state_seen_q[stage], u_repair.step_q[stage].slot,
                   SHIFT_W'(u_repair.step_q[stage].bit_idx)) + stage + 1 !=
          progress(state, u_repair.slot_q, SHIFT_W'(u_repair.bit_q))) begin
        history_ok = 1'b0;
      end
      for (int unsigned mem = 0; mem < NUM_MEMS; mem++) begin
        sent = {state_seen_q[stage] == ST_CAPTURE, state_seen_q[stage] == ST_SHIFT,
                u_repair.step_q[stage].update && u_repair.target_q[mem]};
        if (strobe_path[mem][stage][0]) begin
          updates_sent = 1'b1;
        end
        if ((strobe_path[mem][stage] & ~sent) != '0) begin
          strobes_sent = 1'b0;
        end
        if (strobe_path[mem][stage] != sent) begin
          strobes_kept = 1'b0;
        end
      end
    end
  end

  // Invariants of the induction
  l_held_equal: assert property (@(posedge clk_i) init_q || held[0] == held[1]);
  l_held_reset: assert property (@(posedge clk_i) init_q || mem_rst_n_q || !held[0]);
  l_stat: assert property (@(posedge clk_i) init_q ||
                          ((stat[0].repair_loaded -> held[0]) && (stat[1].repair_loaded -> held[1])));
  l_released: assert property (@(posedge clk_i) init_q || ctrl_rst_n_q || !ctrl_rst_ni ||
                               (state == ST_IDLE && state_seen_q == '0 &&
                                view_wait_q == VIEW_W'(VIEW_FILL)));
  l_steps: assert property (@(posedge clk_i) disable iff (!ctrl_rst_ni) steps_ok && history_ok);
  l_settle: assert property (@(posedge clk_i) disable iff (!ctrl_rst_ni)
                             state != ST_SETTLE || 32'(u_repair.bit_q) < REPAIR_SETTLE);
  // A repair-loaded flag takes a cycle to reach the collar's status and one more to reach the
  // view, both while the controller settles.
  l_shown: assert property (@(posedge clk_i) disable iff (!ctrl_rst_ni)
                            (!held[0] || stat[0].repair_loaded ||
                             (state == ST_SETTLE && u_repair.bit_q == 3)) &&
                            (!stat[0].repair_loaded || view_loaded_q[0] || !view_valid ||
                             (state == ST_SETTLE && u_repair.bit_q == 4)));
  l_strobes: assert property (@(posedge clk_i) disable iff (!ctrl_rst_ni)
                              strobes_sent && (!(intact || held[0]) || strobes_kept));
  l_view: assert property (@(posedge clk_i) init_q ||
                          (view_loaded_q[0] == view_loaded_q[1] && (!view_loaded_q[0] || held[0])));
  l_encoding: assert property (@(posedge clk_i) disable iff (!ctrl_rst_ni)
                               op <= OP_ROW &&
                               (op == OP_BOOT || !(state inside {ST_FUSE_REQ, ST_FUSE_GAP})));
  l_counters: assert property (@(posedge clk_i) disable iff (!ctrl_rst_ni)
                               state != ST_SHIFT ||
                               (u_repair.slot_q < NUM_MEMS &&
                                32'(u_repair.bit_q) <= SEG_W + 32'(u_repair.slot_q == '0)));
  l_step: assert property (@(posedge clk_i) disable iff (!ctrl_rst_ni)
                           step_shift == (state_seen == ST_SHIFT) &&
                           (!step_shift || (step_slot < NUM_MEMS &&
                                            32'(step_bit) <= SEG_W + 32'(step_slot == '0))));
  l_targets: assert property (@(posedge clk_i) disable iff (!ctrl_rst_ni)
                              state == ST_IDLE || u_repair.target_q[MAX_MEMS-1:NUM_MEMS] == '0);
  l_soft_target: assert property (@(posedge clk_i) disable iff (!ctrl_rst_ni)
                                  state == ST_IDLE || !soft_or_row ||
                                  (u_repair.soft_mem_q < NUM_MEMS &&
                                   (u_repair.target_q & ~(MAX_MEMS'(1) << u_repair.soft_mem_q)) == '0));
  l_boot_target: assert property (@(posedge clk_i) disable iff (!ctrl_rst_ni)
                                  state == ST_IDLE || op != OP_BOOT ||
                                  u_repair.target_q[NUM_MEMS-1:0] == '1);
  l_scan_target: assert property (@(posedge clk_i) disable iff (!ctrl_rst_ni)
                                  state == ST_IDLE || op != OP_SCAN || u_repair.target_q == '0);
  l_update_loaded: assert property (@(posedge clk_i) disable iff (!ctrl_rst_ni)
                                    !(state inside {ST_SHIFT, ST_UPDATE}) || op == OP_BOOT ||
                                    u_repair.target_q == '0 || u_repair.cancel_q || held[0] ||
                                    !mem_rst_ni);
  l_update_sent: assert property (@(posedge clk_i) disable iff (!ctrl_rst_ni)
                                  !updates_sent || op == OP_BOOT || held[0]);
  l_update_intact: assert property (@(posedge clk_i) disable iff (!ctrl_rst_ni)
                                    !updates_sent || op != OP_BOOT || intact);
  l_chain: assert property (@(posedge clk_i) disable iff (!ctrl_rst_ni)
                            !rotating || !intact || ((loop_bits ^ rotation) & ~unknown) == '0);
  l_intact: assert property (@(posedge clk_i) disable iff (!ctrl_rst_ni)
                             !rotated || op == OP_BOOT || intact || !held[0]);
  l_boot_intact: assert property (@(posedge clk_i) disable iff (!ctrl_rst_ni)
                                  !rotating || op != OP_BOOT || u_repair.cancel_q || intact ||
                                  !mem_rst_ni);
  l_soft_valid: assert property (@(posedge clk_i) disable iff (!ctrl_rst_ni)
                                 !soft_or_row || state == ST_IDLE || u_repair.image_valid_q);
  l_bira_valid: assert property (@(posedge clk_i) disable iff (!ctrl_rst_ni)
                                 op != OP_BIRA || state == ST_IDLE || u_repair.image_valid_q ||
                                 (u_repair.target_q == '0 && (state == ST_CAPTURE || !held[0])));
  l_scan: assert property (@(posedge clk_i) disable iff (!ctrl_rst_ni)
                           !rotated || op != OP_SCAN || !intact ||
                           ((image_bits ^ register_bits) & written & ~pad_bits) == '0);
  l_boot_unloaded: assert property (@(posedge clk_i) disable iff (!ctrl_rst_ni)
                                    op != OP_BOOT || state inside {ST_IDLE, ST_FINISH} ||
                                    (state == ST_SETTLE && u_repair.bit_q >= 3) || !held[0]);
  l_boot_fuse: assert property (@(posedge clk_i) disable iff (!ctrl_rst_ni)
                                state == ST_IDLE || op != OP_BOOT ||
                                (same | u_repair.fuse_left_q[NUM_MEMS-1:0]) == '1 &&
                                (u_repair.fuse_left_q == '0 || state inside {ST_FUSE_REQ, ST_FUSE_GAP}));
  l_image_register: assert property (@(posedge clk_i) disable iff (!ctrl_rst_ni)
                                     !held[0] || !u_repair.image_valid_q ||
                                     (op inside {OP_BOOT, OP_SCAN} &&
                                      !(state inside {ST_IDLE, ST_FINISH})) ||
                                     image_bits == register_bits);

  // Both rules give the same image
  assign row_pick = state == ST_IDLE && row_req_i.valid && !row_done;

  a_image_same: assert property (@(posedge clk_i) disable iff (!ctrl_rst_ni)
                                 !held[0] || same == '1);
  a_row_pick_same: assert property (@(posedge clk_i) disable iff (!ctrl_rst_ni)
                                    !row_pick || same[row_req_i.mem[0]]);

endmodule
