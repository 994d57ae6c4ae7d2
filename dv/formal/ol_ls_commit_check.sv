// Formal checker of the lockstep data port, with a proof harness of the top's stage U and a SoC

module ol_ls_commit_check
  import ol_ls_pkg::*;
#(
    parameter int unsigned COMMIT_DEPTH = 8,
    parameter int unsigned OUTSTANDING  = 4
) (
    input logic                    clk_i,
    input logic                    rst_ni,
    input data_req_t               p_req_i,
    input logic                    p_ready_o,
    input rsp_t                    p_rsp_o,
    input soc_req_t                soc_req_o,
    input logic                    soc_ready_i,
    input rsp_t                    soc_rsp_i,
    input region_t   [REGIONS-1:0] regions_i,
    input logic                    core_live_i,
    input sample_t                 stage_u_i,
    input logic                    u_run_i,
    input logic                    u_open_i,
    input logic                    flush_i,
    input logic                    clear_i,
    input logic                    replay_valid_o,
    input fatal_t                  fatal_o,
    input logic                    bus_error_o,
    input logic      [ ADDR_W-1:0] bus_error_addr_o,
    input logic                    busy_o
);

  localparam int unsigned HELD_W = $clog2(COMMIT_DEPTH + 1);
  localparam int unsigned OWED_DEPTH = OUTSTANDING + 1;
  localparam int unsigned OWED_W = $clog2(OWED_DEPTH + 1);
  localparam int unsigned LOADS = 2;

  typedef enum logic [1:0] {
    HELD_STORE  = 2'd0,
    HELD_DEVICE = 2'd1,
    HELD_FENCE  = 2'd2
  } held_kind_e;

  typedef enum logic [1:0] {
    OWED_LOAD   = 2'd0,
    OWED_DEVICE = 2'd1,
    OWED_STORE  = 2'd2
  } owed_kind_e;

  // A held request in program order, as the specification keeps it
  typedef struct packed {
    logic              device;
    held_kind_e        kind;
    logic [ADDR_W-1:0] addr;
    logic [BE_W-1:0]   be;
    logic [DATA_W-1:0] wdata;
    logic              verified;
    logic              released;
  } held_t;

  typedef struct packed {
    logic [ADDR_W-1:0] addr;
    logic [BE_W-1:0]   be;
  } load_t;

  typedef struct packed {
    owed_kind_e        kind;
    logic [ADDR_W-1:0] addr;
  } owed_t;

  // Requests accepted from the primary. A load or store is a device access when its address is
  // in a region or the core marks it as one. The first request after a release with the replay
  // register valid is compared with it instead.
  logic accept;
  logic req_device;
  logic req_fence;
  logic req_held;
  logic armed_q;
  logic compared;

  assign accept     = p_req_i.valid && p_ready_o;
  assign req_device = in_region(regions_i, p_req_i.addr) || p_req_i.device;
  assign req_fence  = p_req_i.kind == KIND_FENCE || p_req_i.kind == KIND_RESERVED;
  assign req_held   = p_req_i.kind != KIND_LOAD || req_device;
  assign compared   = accept && armed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed_q <= 1'b0;
    end else if (clear_i || accept) begin
      armed_q <= 1'b0;
    end else if (!core_live_i && replay_valid_o) begin
      armed_q <= 1'b1;
    end
  end

  // Stage U: the sample of the compared request verifies nothing
  logic u_candidate;
  logic u_held;
  logic verify;
  logic release_store;
  logic skip_q;

  assign u_candidate = u_run_i && stage_u_i.out.data.valid && stage_u_i.data_ready;
  assign u_held = stage_u_i.out.data.kind != KIND_LOAD ||
      in_region(regions_i, stage_u_i.out.data.addr) || stage_u_i.out.data.device;
  assign verify = u_open_i && u_candidate && u_held && !skip_q;
  assign release_store = u_open_i && stage_u_i.out.retire.valid && stage_u_i.out.retire.flags.store;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      skip_q <= 1'b0;
    end else if (clear_i || flush_i || u_candidate) begin
      skip_q <= compared;
    end else if (compared) begin
      skip_q <= 1'b1;
    end
  end

  // Transactions entering the SoC request register, owed until their response
  logic     soc_valid_q;
  logic     soc_taken_q;
  logic     enter;
  soc_req_t soc_req_q;

  assign enter = soc_req_o.valid && (!soc_valid_q || soc_taken_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      soc_valid_q <= 1'b0;
      soc_taken_q <= 1'b0;
      soc_req_q   <= '0;
    end else begin
      soc_valid_q <= soc_req_o.valid;
      soc_taken_q <= soc_req_o.valid && soc_ready_i;
      soc_req_q   <= soc_req_o;
    end
  end

  // Model state
  held_t [COMMIT_DEPTH-1:0] held_q;
  logic  [      HELD_W-1:0] held_count_q;
  load_t [       LOADS-1:0] loads_q;
  logic  [             1:0] load_count_q;
  owed_t [  OWED_DEPTH-1:0] owed_q;
  logic  [      OWED_W-1:0] owed_count_q;

  // What the model holds now
  logic               device_held;
  logic               barrier_held;
  logic               store_overlap;
  logic               released_held;
  logic               store_owed;
  logic [OWED_W-1:0]  owed_now;
  logic [OWED_W-1:0]  accepted_owed;
  held_t              head;

  assign head = held_q[0];

  always_comb begin
    device_held   = 1'b0;
    barrier_held  = 1'b0;
    store_overlap = 1'b0;
    released_held = 1'b0;
    for (int unsigned entry = 0; entry < COMMIT_DEPTH; entry++) begin
      if (HELD_W'(entry) < held_count_q) begin
        if (held_q[entry].kind == HELD_DEVICE) begin
          device_held = 1'b1;
        end
        if (held_q[entry].kind == HELD_FENCE || held_q[entry].device) begin
          barrier_held = 1'b1;
        end
        if (held_q[entry].kind == HELD_STORE &&
            held_q[entry].addr[ADDR_W-1:2] == soc_req_o.addr[ADDR_W-1:2] &&
            (held_q[entry].be & soc_req_o.be) != '0) begin
          store_overlap = 1'b1;
        end
        if (held_q[entry].released) begin
          released_held = 1'b1;
        end
      end
    end
    store_owed = 1'b0;
    for (int unsigned entry = 0; entry < OWED_DEPTH; entry++) begin
      if (OWED_W'(entry) < owed_count_q && owed_q[entry].kind == OWED_STORE) begin
        store_owed = 1'b1;
      end
    end
  end

  assign owed_now = owed_count_q + OWED_W'(enter);
  assign accepted_owed = owed_now - OWED_W'(soc_req_o.valid);

  // Classes of a new SoC transaction
  logic enter_store;
  logic enter_device;
  logic enter_load;

  assign enter_store  = enter && soc_req_o.write;
  assign enter_device = enter && !soc_req_o.write && device_held;
  assign enter_load   = enter && !soc_req_o.write && !device_held;

  // SoC responses, routed to the oldest transaction the SoC has taken. One with nothing taken
  // is dropped.
  logic  response;
  owed_t owed_head;

  assign response  = soc_rsp_i.valid && accepted_owed != '0;
  assign owed_head = owed_q[0];

  // Responses to the primary of the last cycle: a SoC load response, the replay answer, or else
  // a fence answer
  logic load_rsp_q;
  rsp_t soc_rsp_q;
  logic compared_q;
  logic fence_ready_q;
  logic fence_answer;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_rsp_q    <= 1'b0;
      soc_rsp_q     <= '0;
      compared_q    <= 1'b0;
      fence_ready_q <= 1'b0;
    end else begin
      load_rsp_q    <= response && owed_head.kind != OWED_STORE && core_live_i;
      soc_rsp_q     <= soc_rsp_i;
      compared_q    <= compared;
      fence_ready_q <= held_count_q != '0 && head.kind == HELD_FENCE && head.verified &&
          !store_owed && !soc_req_o.valid && core_live_i && !flush_i;
    end
  end

  assign fence_answer = p_rsp_o.valid && !load_rsp_q && !compared_q;

  // Store acknowledges of the last cycle
  logic              store_ack_q;
  logic [ADDR_W-1:0] store_addr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      store_ack_q  <= 1'b0;
      store_addr_q <= '0;
    end else begin
      store_ack_q  <= response && owed_head.kind == OWED_STORE && soc_rsp_i.err;
      store_addr_q <= owed_head.addr;
    end
  end

  // Model update, in the order of the cycle: entries leave first (a send seen now, a fence
  // answer seen now), then a flush or clear, then the new request, verification and release
  held_t [COMMIT_DEPTH-1:0] held_d;
  logic  [      HELD_W-1:0] held_count_d;
  load_t [       LOADS-1:0] loads_d;
  logic  [             1:0] load_count_d;
  owed_t [  OWED_DEPTH-1:0] owed_d;
  logic  [      OWED_W-1:0] owed_count_d;
  logic                     verify_done;
  logic                     release_done;
  logic  [      HELD_W-1:0] kept;

  always_comb begin
    held_d       = held_q;
    held_count_d = held_count_q;
    loads_d      = loads_q;
    load_count_d = load_count_q;
    owed_d       = owed_q;
    owed_count_d = owed_count_q;
    verify_done  = 1'b0;
    release_done = 1'b0;
    kept         = '0;

    // Leave the queue
    if ((enter_store || enter_device || fence_answer) && held_count_d != '0) begin
      for (int unsigned entry = 0; entry + 1 < COMMIT_DEPTH; entry++) begin
        held_d[entry] = held_d[entry+1];
      end
      held_d[COMMIT_DEPTH-1] = '0;
      held_count_d = held_count_d - HELD_W'(1);
    end
    if (enter_load && load_count_d != '0) begin
      loads_d[0]   = loads_d[1];
      loads_d[1]   = '0;
      load_count_d = load_count_d - 2'd1;
    end

    // Owed transactions
    if (response) begin
      for (int unsigned entry = 0; entry + 1 < OWED_DEPTH; entry++) begin
        owed_d[entry] = owed_d[entry+1];
      end
      owed_d[OWED_DEPTH-1] = '0;
      owed_count_d = owed_count_d - OWED_W'(1);
    end
    if (enter && owed_count_d < OWED_W'(OWED_DEPTH)) begin
      owed_d[owed_count_d] = '{
          kind: enter_store ? OWED_STORE : (enter_device ? OWED_DEVICE : OWED_LOAD),
          addr: soc_req_o.addr
      };
      owed_count_d = owed_count_d + OWED_W'(1);
    end

    // A flush keeps the released stores, which are a prefix, and a clear or a queue parity error
    // drops everything
    if (clear_i || fatal_o.queue_parity) begin
      held_count_d = '0;
      load_count_d = '0;
    end else if (flush_i) begin
      load_count_d = '0;
      kept = '0;
      for (int unsigned entry = 0; entry < COMMIT_DEPTH; entry++) begin
        if (HELD_W'(entry) < held_count_d && held_d[entry].released && kept == HELD_W'(entry)) begin
          kept = kept + HELD_W'(1);
        end
      end
      held_count_d = kept;
    end

    // New requests
    if (accept && !armed_q) begin
      if (req_held && held_count_d < HELD_W'(COMMIT_DEPTH)) begin
        held_d[held_count_d] = '{
            device: req_device,
            kind: req_fence ? HELD_FENCE : (p_req_i.kind == KIND_STORE ? HELD_STORE : HELD_DEVICE),
            addr: p_req_i.addr,
            be: p_req_i.be,
            wdata: p_req_i.kind == KIND_STORE ? p_req_i.wdata : '0,
            verified: 1'b0,
            released: 1'b0
        };
        held_count_d = held_count_d + HELD_W'(1);
      end else if (!req_held && load_count_d < 2'(LOADS)) begin
        loads_d[load_count_d] = '{addr: p_req_i.addr, be: p_req_i.be};
        load_count_d = load_count_d + 2'd1;
      end
    end

    // Verification marks the oldest unverified entry, and a store record releases the oldest
    // unreleased store
    for (int unsigned entry = 0; entry < COMMIT_DEPTH; entry++) begin
      if (verify && !verify_done && HELD_W'(entry) < held_count_d && !held_d[entry].verified) begin
        held_d[entry].verified = 1'b1;
        verify_done = 1'b1;
      end
    end
    for (int unsigned entry = 0; entry < COMMIT_DEPTH; entry++) begin
      if (release_store && !release_done && HELD_W'(entry) < held_count_d &&
          held_d[entry].kind == HELD_STORE && !held_d[entry].released) begin
        held_d[entry].released = held_d[entry].verified;
        release_done = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q       <= '0;
      held_count_q <= '0;
      loads_q      <= '0;
      load_count_q <= '0;
      owed_q       <= '0;
      owed_count_q <= '0;
    end else begin
      held_q       <= held_d;
      held_count_q <= held_count_d;
      loads_q      <= loads_d;
      load_count_q <= load_count_d;
      owed_q       <= owed_d;
      owed_count_q <= owed_count_d;
    end
  end

  // Stores and device loads leave the queue in order, a store only once released and a device
  // load only once verified, each exactly once
  a_store_sent: assert property (@(posedge clk_i) disable iff (!rst_ni)
      !enter_store || (held_count_q != '0 && head.kind == HELD_STORE && head.released &&
                       head.verified && soc_req_o.addr == head.addr && soc_req_o.be == head.be &&
                       soc_req_o.wdata == head.wdata));
  a_device_sent: assert property (@(posedge clk_i) disable iff (!rst_ni)
      !enter_device || (head.kind == HELD_DEVICE && head.verified &&
                        soc_req_o.addr == head.addr && soc_req_o.be == head.be));

  // Memory loads go in program order, behind no held device access or fence and no held store
  // to the same word with a common byte. A held device load would make the read its own.
  a_load_sent: assert property (@(posedge clk_i) disable iff (!rst_ni)
      !enter_load || (load_count_q != '0 && soc_req_o.addr == loads_q[0].addr &&
                      soc_req_o.be == loads_q[0].be));
  a_load_barrier: assert property (@(posedge clk_i) disable iff (!rst_ni)
      !enter_load || (!barrier_held && !store_overlap));

  // Nothing is lost: every held request fits in the queue and every memory load is kept
  a_queue_room: assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(accept && !armed_q && req_held) ||
      held_count_q - HELD_W'(enter_store || enter_device || fence_answer) < HELD_W'(COMMIT_DEPTH));
  a_load_room: assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(accept && !armed_q && !req_held) || load_count_q - 2'(enter_load) < 2'(LOADS));

  // A fence is answered once it is the oldest held request, verified, with every store sent
  // before it acknowledged
  a_fence_answer: assert property (@(posedge clk_i) disable iff (!rst_ni)
      !fence_answer || (fence_ready_q && !p_rsp_o.err && p_rsp_o.data == '0));

  // Responses: a SoC load response goes to the primary in the next cycle unless it is in reset,
  // and a store acknowledge with an error is reported with the store's address
  a_load_response: assert property (@(posedge clk_i) disable iff (!rst_ni)
      !load_rsp_q || p_rsp_o == soc_rsp_q);
  a_bus_error: assert property (@(posedge clk_i) disable iff (!rst_ni)
      bus_error_o == store_ack_q && (!store_ack_q || bus_error_addr_o == store_addr_q));

  // The SoC never owes more than OUTSTANDING, and a request waits unchanged for its ready
  a_outstanding: assert property (@(posedge clk_i) disable iff (!rst_ni)
      owed_now <= OWED_W'(OUTSTANDING));
  a_soc_held: assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(soc_valid_q && !soc_taken_q) || soc_req_o == soc_req_q);

  // Busy while anything is owed or a released store is held, and ready only out of reset
  a_busy: assert property (@(posedge clk_i) disable iff (!rst_ni)
      busy_o == (owed_now != '0 || (released_held && !fatal_o.queue_parity)));
  a_ready_live: assert property (@(posedge clk_i) disable iff (!rst_ni)
      !p_ready_o || core_live_i);

  // The stage U sample that verifies an entry is that entry
  a_verify_entry: assert property (@(posedge clk_i) disable iff (!rst_ni)
      !verify || verify_done);

`ifndef OL_FORMAL
  // The same rules over the past edges, for the simulator
  a_store_sent_sva: assert property (@(posedge clk_i) disable iff (!rst_ni)
      enter && soc_req_o.write |-> held_count_q != '0 && head.kind == HELD_STORE &&
      head.released && {soc_req_o.addr, soc_req_o.be, soc_req_o.wdata} ==
      {head.addr, head.be, head.wdata});
  a_device_sent_sva: assert property (@(posedge clk_i) disable iff (!rst_ni)
      enter && !soc_req_o.write && device_held |-> head.kind == HELD_DEVICE && head.verified &&
      {soc_req_o.addr, soc_req_o.be} == {head.addr, head.be});
  a_load_sent_sva: assert property (@(posedge clk_i) disable iff (!rst_ni)
      enter && !soc_req_o.write && !device_held |-> load_count_q != '0 &&
      {soc_req_o.addr, soc_req_o.be} == loads_q[0] && !barrier_held && !store_overlap);
  a_fence_answer_sva: assert property (@(posedge clk_i) disable iff (!rst_ni)
      p_rsp_o.valid && !$past(response && owed_head.kind != OWED_STORE && core_live_i) &&
      !$past(compared) |-> $past(held_count_q != '0 && head.kind == HELD_FENCE &&
      head.verified && !store_owed && !soc_req_o.valid) && p_rsp_o.data == '0 && !p_rsp_o.err);
  a_load_response_sva: assert property (@(posedge clk_i) disable iff (!rst_ni)
      response && owed_head.kind != OWED_STORE && core_live_i |=> p_rsp_o == $past(soc_rsp_i));
  a_bus_error_sva: assert property (@(posedge clk_i) disable iff (!rst_ni)
      response && owed_head.kind == OWED_STORE && soc_rsp_i.err |=>
      bus_error_o && bus_error_addr_o == $past(owed_head.addr));
  a_no_bus_error_sva: assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(response && owed_head.kind == OWED_STORE && soc_rsp_i.err) |=> !bus_error_o);
  a_outstanding_sva: assert property (@(posedge clk_i) disable iff (!rst_ni)
      owed_count_q + OWED_W'(enter) <= OWED_W'(OUTSTANDING));
  a_soc_held_sva: assert property (@(posedge clk_i) disable iff (!rst_ni)
      soc_req_o.valid && !soc_ready_i |=> $stable(soc_req_o));
  a_busy_sva: assert property (@(posedge clk_i) disable iff (!rst_ni)
      busy_o == (owed_now != '0 || (released_held && !fatal_o.queue_parity)));
  a_room_sva: assert property (@(posedge clk_i) disable iff (!rst_ni)
      accept && !armed_q |-> (req_held ? held_count_q - HELD_W'(enter_store || enter_device ||
      fence_answer) < HELD_W'(COMMIT_DEPTH) : load_count_q - 2'(enter_load) < 2'(LOADS)));
`endif

endmodule

module ol_ls_commit_formal
  import ol_ls_pkg::*;
(
    input logic      clk_i,
    input logic      rst_ni,
    input data_req_t p_req_i,
    input logic      soc_ready_i,
    input rsp_t      soc_rsp_i,
    input retire_t   retire_i,
    input logic      run_i,
    input logic      down_i,
    input logic      up_i,
    input logic      clear_i
);

  localparam int unsigned COMMIT_DEPTH = 4;
  localparam int unsigned OUTSTANDING = 2;
  localparam int unsigned LAG = 3;

  // The job narrows addresses to four bits (four words) and data to 16 bits with two byte
  // enables
  if (ADDR_W != 4 || DATA_W != 16) begin : g_not_narrowed
    $error("ol_ls_commit_formal: the package was not narrowed");
  end

  // Reset in the first cycle
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  m_reset_first: assume property (@(posedge clk_i) !init_q || !rst_ni);

  // One region configuration for the whole trace. A register that only holds itself starts at
  // any value, which is how we get a free constant.
  region_t [REGIONS-1:0] regions_i;

  always_ff @(posedge clk_i) begin
    regions_i <= regions_i;
  end

  logic                    p_ready_o;
  rsp_t                    p_rsp_o;
  soc_req_t                soc_req_o;
  logic                    core_live_i;
  sample_t                 stage_u_i;
  logic                    u_run_i;
  logic                    u_open_i;
  logic                    flush_i;
  logic                    replay_valid_o;
  fatal_t                  fatal_o;
  logic                    bus_error_o;
  logic      [ADDR_W-1:0]  bus_error_addr_o;
  logic                    busy_o;

  ol_ls_commit #(
      .COMMIT_DEPTH(COMMIT_DEPTH),
      .OUTSTANDING (OUTSTANDING)
  ) u_commit (
      .*
  );

  ol_ls_commit_check #(
      .COMMIT_DEPTH(COMMIT_DEPTH),
      .OUTSTANDING (OUTSTANDING)
  ) u_check (
      .*
  );

  // Controller: the primary goes into reset at any time, and at once after a fatal condition in
  // stage U or a cycle with stage U closed in RUN (a flag or STOP). It leaves reset after two
  // cycles with nothing owed, and after a fatal condition only once START has cleared the port,
  // which it does with the primary in reset and nothing owed.
  logic       live_q;
  logic [1:0] down_q;
  logic [2:0] up_q;
  logic       fatal_q;
  logic       fatal_now;

  assign fatal_now = (u_run_i && fatal_o != '0) || fatal_o.queue_parity || fatal_o.replay_parity;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q  <= 1'b0;
      down_q  <= '0;
      up_q    <= '0;
      fatal_q <= 1'b0;
    end else begin
      if (live_q) begin
        live_q <= !down_i && !fatal_now && (run_i || up_q < 3'(LAG));
      end else begin
        live_q <= up_i && down_q != '0 && !busy_o && !fatal_q && !clear_i;
      end
      down_q  <= live_q ? '0 : (down_q == '1 ? down_q : down_q + 2'd1);
      up_q    <= !live_q ? '0 : (up_q == '1 ? up_q : up_q + 3'd1);
      fatal_q <= !clear_i && (fatal_q || fatal_now);
    end
  end

  assign core_live_i = live_q;
  assign flush_i = !live_q;

  m_clear_start: assume property (@(posedge clk_i) disable iff (!rst_ni)
      !clear_i || (!live_q && !busy_o));

  // Stage U: the primary's samples LAG cycles late, as with DELAY = 1, and open only once every
  // sample in the line was taken after the reset. RUN starts later than that in the block, but
  // the primary makes no request before it.
  data_req_t [LAG-1:0] req_line_q;
  logic      [LAG-1:0] ready_line_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_line_q   <= '0;
      ready_line_q <= '0;
    end else begin
      req_line_q   <= {req_line_q[LAG-2:0], p_req_i};
      ready_line_q <= {ready_line_q[LAG-2:0], p_ready_o};
    end
  end

  always_comb begin
    stage_u_i                = '0;
    stage_u_i.out.data       = req_line_q[LAG-1];
    stage_u_i.data_ready     = ready_line_q[LAG-1];
    stage_u_i.out.retire     = retire_i;
  end

  assign u_run_i  = run_i && live_q && up_q >= 3'(LAG) && !fatal_q;
  assign u_open_i = u_run_i && fatal_o == '0;

  // Primary: requests only out of reset and held until accepted. The first request after a
  // release with the replay register valid is that load again.
  data_req_t req_q;
  logic      waiting_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_q     <= '0;
      waiting_q <= 1'b0;
    end else begin
      req_q     <= p_req_i;
      waiting_q <= p_req_i.valid && !p_ready_o;
    end
  end

  m_request_live: assume property (@(posedge clk_i) disable iff (!rst_ni)
      !p_req_i.valid || live_q);
  m_request_held: assume property (@(posedge clk_i) disable iff (!rst_ni)
      !(waiting_q && live_q) || p_req_i == req_q);
  m_replay_same: assume property (@(posedge clk_i) disable iff (!rst_ni)
      !u_check.compared || (p_req_i.kind == KIND_LOAD && p_req_i.addr == u_commit.replay_q.addr &&
                            p_req_i.be == u_commit.replay_q.be));

  // Records: a store record finds its store verified by its own sample at the latest, and after
  // a device load's sample the next record is its own, with the device and load flags, at least
  // LAG cycles after the primary got the response. While the replay register is valid every
  // record is that load's.
  logic pair_ok;
  logic unverified_before;
  logic store_found;

  // Held stores have kind 0 and owed device loads kind 1 in the checker's model

  always_comb begin
    pair_ok           = 1'b0;
    unverified_before = 1'b0;
    store_found       = 1'b0;
    for (int unsigned entry = 0; entry < COMMIT_DEPTH; entry++) begin
      if (3'(entry) < u_check.held_count_q && !store_found) begin
        if (u_check.held_q[entry].kind == 2'd0 && !u_check.held_q[entry].released) begin
          store_found = 1'b1;
          pair_ok = u_check.held_q[entry].verified || (u_check.verify && !unverified_before);
        end
        if (!u_check.held_q[entry].verified) begin
          unverified_before = 1'b1;
        end
      end
    end
  end

  logic       device_wait_q;
  logic       device_answer_q;
  logic [2:0] answer_age_q;
  logic       record;
  logic       device_sample;

  assign record = u_run_i && retire_i.valid;
  assign device_sample = u_run_i && stage_u_i.out.data.valid && stage_u_i.data_ready &&
      stage_u_i.out.data.kind == KIND_LOAD && u_check.u_held;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      device_wait_q   <= 1'b0;
      device_answer_q <= 1'b0;
      answer_age_q    <= '0;
    end else if (flush_i || clear_i) begin
      device_wait_q   <= 1'b0;
      device_answer_q <= 1'b0;
      answer_age_q    <= '0;
    end else begin
      if (device_sample) begin
        device_wait_q <= 1'b1;
      end else if (record) begin
        device_wait_q <= 1'b0;
      end
      if ((u_check.response && u_check.owed_head.kind == 2'd1) ||
          u_check.compared) begin
        device_answer_q <= 1'b1;
        answer_age_q    <= '0;
      end else if (answer_age_q != '1) begin
        answer_age_q <= answer_age_q + 3'd1;
      end
    end
  end

  m_store_record: assume property (@(posedge clk_i) disable iff (!rst_ni)
      !(record && retire_i.flags.store) || pair_ok);
  m_device_record: assume property (@(posedge clk_i) disable iff (!rst_ni)
      !(record && (device_wait_q || replay_valid_o)) ||
      (device_wait_q && !device_sample && retire_i.flags.device && retire_i.flags.load &&
       !retire_i.flags.store && device_answer_q && answer_age_q >= 3'(LAG)));

  // Stores, device loads and fences leave the queue, a load passes a held store, the SoC owes
  // OUTSTANDING, a flush keeps a released store, and a replayed load is answered
  c_store_sent: cover property (@(posedge clk_i) disable iff (!rst_ni) u_check.enter_store);
  c_device_sent: cover property (@(posedge clk_i) disable iff (!rst_ni) u_check.enter_device);
  c_fence_answer: cover property (@(posedge clk_i) disable iff (!rst_ni) u_check.fence_answer);
  c_load_passes: cover property (@(posedge clk_i) disable iff (!rst_ni)
      u_check.enter_load && u_check.held_count_q != '0 && !u_check.held_q[0].released);
  c_owed_full: cover property (@(posedge clk_i) disable iff (!rst_ni)
      u_check.owed_now == 3'(OUTSTANDING));
  c_flush_keeps: cover property (@(posedge clk_i) disable iff (!rst_ni)
      flush_i && u_check.released_held && u_check.owed_now == '0);
  c_replay_answer: cover property (@(posedge clk_i) disable iff (!rst_ni)
      u_check.compared_q && p_rsp_o.valid);

  // Invariants for the induction. In a cycle that sees a store or device load enter the SoC
  // register, or a fence answer, the model's head is the entry the port removed the cycle before.
  localparam int unsigned PTR_W = 2;
  localparam int unsigned COUNT_W = 3;

  logic               lag;
  logic               queue_match;
  logic               slot_match;
  logic [COUNT_W-1:0] barriers;
  logic [COUNT_W-1:0] unverified;
  logic [LAG-1:0]     pushed_line_q;
  logic [LAG-1:0]     compared_line_q;
  logic               pushed;
  logic               line_match;
  logic               compared_in_line;

  assign lag = u_check.enter_store || u_check.enter_device || u_check.fence_answer;
  assign pushed = u_check.accept && !u_check.armed_q && u_check.req_held;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pushed_line_q   <= '0;
      compared_line_q <= '0;
    end else begin
      pushed_line_q   <= {pushed_line_q[LAG-2:0], pushed};
      compared_line_q <= {compared_line_q[LAG-2:0], u_check.compared};
    end
  end

  // Entries as the port's queue and the checker's model hold them
  typedef struct packed {
    logic              device;
    logic [1:0]        kind;
    logic [ADDR_W-1:0] addr;
    logic [BE_W-1:0]   be;
    logic [DATA_W-1:0] wdata;
    logic              parity;
  } port_entry_t;

  typedef struct packed {
    logic              device;
    logic [1:0]        kind;
    logic [ADDR_W-1:0] addr;
    logic [BE_W-1:0]   be;
    logic [DATA_W-1:0] wdata;
    logic              verified;
    logic              released;
  } model_entry_t;

  logic [ADDR_W+1:0] txn_first;
  logic [ADDR_W+1:0] txn_second;
  port_entry_t       port_entry;
  port_entry_t       slot_entry;
  model_entry_t      model_entry;

  always_comb begin
    txn_first   = u_commit.kind_q[u_commit.kind_rd_q];
    txn_second  = u_commit.kind_q[!u_commit.kind_rd_q];
    queue_match = 1'b1;
    slot_match  = 1'b1;
    barriers    = '0;
    unverified  = '0;
    for (int unsigned index = 0; index < COMMIT_DEPTH; index++) begin
      port_entry  = u_commit.queue_q[PTR_W'(u_commit.head_q + PTR_W'(index))];
      slot_entry  = u_commit.queue_q[index];
      model_entry = u_check.held_q[index+32'(lag)];
      if (COUNT_W'(index) < u_commit.count_q) begin
        if ({model_entry.device, model_entry.kind, model_entry.addr, model_entry.be,
             model_entry.wdata} !=
            {port_entry.device, port_entry.kind, port_entry.addr, port_entry.be,
             port_entry.wdata} ||
            model_entry.verified != (COUNT_W'(index) < u_commit.verified_q) ||
            model_entry.released != (COUNT_W'(index) < u_commit.released_q) ||
            model_entry.kind == 2'd3 || (model_entry.released && model_entry.kind != 2'd0)) begin
          queue_match = 1'b0;
        end
        if (port_entry.kind != 2'd0 || port_entry.device) begin
          barriers = barriers + COUNT_W'(1);
        end
      end
      if (u_commit.occupied_q[index] !=
          (PTR_W'(PTR_W'(index) - u_commit.head_q) < u_commit.count_q)) begin
        queue_match = 1'b0;
      end
      if (u_commit.occupied_q[index] && (^slot_entry) != 1'b0) begin
        queue_match = 1'b0;
      end
      if (u_commit.slot_valid_q && u_commit.occupied_q[index] && slot_entry.kind == 2'd0 &&
          slot_entry.addr[ADDR_W-1:2] == u_commit.slot_addr_q[ADDR_W-1:2] &&
          (slot_entry.be & u_commit.slot_be_q) != '0 && !u_commit.slot_block_q[index]) begin
        slot_match = 1'b0;
      end
    end
    line_match       = 1'b1;
    compared_in_line = 1'b0;
    for (int unsigned stage = 0; stage < LAG; stage++) begin
      if (up_q >= 3'(stage + 1)) begin
        if (pushed_line_q[stage]) begin
          unverified = unverified + COUNT_W'(1);
        end
        if (compared_line_q[stage]) begin
          compared_in_line = 1'b1;
        end
        if (pushed_line_q[stage] != (ready_line_q[stage] && req_line_q[stage].valid &&
                                     !compared_line_q[stage] &&
                                     (req_line_q[stage].kind != KIND_LOAD ||
                                      req_line_q[stage].device ||
                                      in_region(regions_i, req_line_q[stage].addr)))) begin
          line_match = 1'b0;
        end
        if (compared_line_q[stage] && !(ready_line_q[stage] && req_line_q[stage].valid)) begin
          line_match = 1'b0;
        end
      end
    end
  end

  l_queue: assert property (@(posedge clk_i) disable iff (!rst_ni)
      queue_match && u_check.held_count_q == u_commit.count_q + 3'(lag) &&
      u_commit.tail_q == PTR_W'(u_commit.head_q + u_commit.count_q[PTR_W-1:0]) &&
      u_commit.barrier_q == barriers && u_commit.released_q <= u_commit.verified_q &&
      u_commit.verified_q <= u_commit.count_q && u_commit.count_q <= COUNT_W'(COMMIT_DEPTH));
  l_healthy: assert property (@(posedge clk_i) disable iff (!rst_ni)
      !u_commit.poison_q && !u_commit.queue_parity_q && !u_commit.replay_parity_q &&
      !u_commit.replay_bad && !u_commit.held_q &&
      (!u_commit.replay_q.captured || u_commit.replay_q.valid) &&
      (!u_commit.replay_q.valid || u_commit.replay_q.captured ||
       (u_commit.replay_q.data == '0 && !u_commit.replay_q.err)));
  l_loads: assert property (@(posedge clk_i) disable iff (!rst_ni)
      u_check.load_count_q <= 2'd1 && u_check.owed_count_q <= 3'(OUTSTANDING) &&
      u_commit.kind_count_q <= 2'(OUTSTANDING));
  l_slot: assert property (@(posedge clk_i) disable iff (!rst_ni)
      slot_match && u_check.load_count_q == 2'(u_commit.slot_valid_q) + 2'(u_check.enter_load) &&
      (!u_commit.slot_valid_q || (u_check.loads_q[0].addr == u_commit.slot_addr_q &&
                                  u_check.loads_q[0].be == u_commit.slot_be_q)));
  l_owed: assert property (@(posedge clk_i) disable iff (!rst_ni)
      u_check.owed_now == 3'(u_commit.kind_count_q) + 3'(u_commit.out_q.valid) &&
      u_commit.kind_wr_q == 1'(u_commit.kind_rd_q + u_commit.kind_count_q[0]) &&
      (u_commit.kind_count_q == '0 || u_check.owed_q[0] == txn_first) &&
      (u_commit.kind_count_q < 2'd2 || u_check.owed_q[1] == txn_second) &&
      (!u_commit.out_q.valid || u_check.enter ||
       (u_check.owed_q[u_commit.kind_count_q].kind == u_commit.out_kind_q &&
        u_check.owed_q[u_commit.kind_count_q].addr == u_commit.out_q.addr)));
  l_replay: assert property (@(posedge clk_i) disable iff (!rst_ni)
      u_check.armed_q == u_commit.armed_q &&
      (fatal_q || u_check.skip_q == u_commit.answered_q) &&
      (!live_q || fatal_q || (line_match && u_check.skip_q == compared_in_line)));
  l_armed: assert property (@(posedge clk_i) disable iff (!rst_ni)
      !u_commit.armed_q || (u_commit.count_q == u_commit.released_q && !u_commit.slot_valid_q));
  l_fatal_down: assert property (@(posedge clk_i) disable iff (!rst_ni)
      !fatal_q || !live_q);
  l_unverified: assert property (@(posedge clk_i) disable iff (!rst_ni)
      !live_q || fatal_q || u_commit.count_q - u_commit.verified_q == unverified);



endmodule
