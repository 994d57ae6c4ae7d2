// Data port of the lockstep block. Stores, device accesses and fences wait in an in-order queue
// until stage U has verified them (and, for a store, released it with its record), while memory
// loads go to the SoC at once unless an overlapping store, a device access or a fence is still
// queued, in which case they wait in a one-entry slot. A small FIFO of transaction kinds routes
// the in-order SoC responses, and the replay register keeps the last device load sent so that
// the re-execution after a rollback is answered without reading the device twice.

`include "ol_assert.svh"

module ol_ls_commit
  import ol_ls_pkg::*;
#(
    parameter int unsigned COMMIT_DEPTH = 8,
    parameter int unsigned OUTSTANDING  = 4
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  data_req_t               p_req_i,
    output logic                    p_ready_o,
    output rsp_t                    p_rsp_o,
    output soc_req_t                soc_req_o,
    input  logic                    soc_ready_i,
    input  rsp_t                    soc_rsp_i,
    input  region_t   [REGIONS-1:0] regions_i,
    input  logic                    core_live_i,
    input  sample_t                 stage_u_i,
    input  logic                    u_run_i,
    input  logic                    u_open_i,
    input  logic                    flush_i,
    input  logic                    clear_i,
    output logic                    replay_valid_o,
    output fatal_t                  fatal_o,
    output logic                    bus_error_o,
    output logic      [ ADDR_W-1:0] bus_error_addr_o,
    output logic                    busy_o
);

  localparam int unsigned PTR_W = $clog2(COMMIT_DEPTH);
  localparam int unsigned COUNT_W = PTR_W + 1;
  localparam int unsigned KIND_DEPTH = (OUTSTANDING <= 2) ? 2 : 2 ** $clog2(OUTSTANDING);
  localparam int unsigned KIND_COUNT_W = $clog2(KIND_DEPTH) + 1;

  typedef enum logic [1:0] {
    ENTRY_STORE = 2'd0,
    ENTRY_LOAD  = 2'd1,
    ENTRY_FENCE = 2'd2
  } entry_kind_e;

  // Held request, even parity over every field
  typedef struct packed {
    logic              device;
    entry_kind_e       kind;
    logic [ADDR_W-1:0] addr;
    logic [BE_W-1:0]   be;
    logic [DATA_W-1:0] wdata;
    logic              parity;
  } entry_t;

  typedef enum logic [1:0] {
    TXN_LOAD        = 2'd0,
    TXN_DEVICE_LOAD = 2'd1,
    TXN_STORE       = 2'd2
  } txn_kind_e;

  typedef struct packed {
    txn_kind_e         kind;
    logic [ADDR_W-1:0] addr;
  } txn_t;

  // Last device load sent, parity over address, byte enables, data and error
  typedef struct packed {
    logic              valid;
    logic              captured;
    logic [ADDR_W-1:0] addr;
    logic [BE_W-1:0]   be;
    logic [DATA_W-1:0] data;
    logic              err;
    logic              parity;
  } replay_t;

  // Queue state: verified and released entries are counted from the head, since both are
  // always a prefix of the queue
  entry_t                         queue_q       [COMMIT_DEPTH];
  logic        [       PTR_W-1:0] head_q;
  logic        [       PTR_W-1:0] tail_q;
  logic        [     COUNT_W-1:0] count_q;
  logic        [     COUNT_W-1:0] verified_q;
  logic        [     COUNT_W-1:0] released_q;
  logic        [     COUNT_W-1:0] barrier_q;
  logic        [COMMIT_DEPTH-1:0] occupied_q;
  logic                           poison_q;

  // Load slot, output register and kind FIFO
  logic                           slot_valid_q;
  logic        [      ADDR_W-1:0] slot_addr_q;
  logic        [        BE_W-1:0] slot_be_q;
  logic        [COMMIT_DEPTH-1:0] slot_block_q;
  soc_req_t                       out_q;
  txn_kind_e                      out_kind_q;
  txn_t                           txn_head;
  logic        [KIND_COUNT_W-1:0] kind_count;

  // Replay register and its flags
  replay_t                        replay_q;
  logic                           armed_q;
  logic                           answered_q;
  logic                           held_q;

  // Acceptance
  int unsigned                    owed;
  logic                           accept;
  logic                           req_device;
  logic                           req_queued;
  logic                           replay_bad;
  logic                           replay_same;
  logic                           replay_answer;
  logic                           replay_hold;
  logic                           push;
  logic                           load_new;
  entry_t                         new_entry;

  assign owed = 32'(kind_count) + 32'(out_q.valid);
  assign p_ready_o = core_live_i && (32'(count_q) < COMMIT_DEPTH) && !slot_valid_q &&
      !(armed_q && !replay_q.captured);
  assign accept = p_req_i.valid && p_ready_o;

  // An access is held as a device access when its region or its attribute says so, so that one
  // on which the two disagree never reaches the SoC before stage U finds the disagreement.
  assign req_device = in_region(regions_i, p_req_i.addr) || p_req_i.device;
  assign req_queued = (p_req_i.kind != KIND_LOAD) || req_device;

  assign replay_bad = ^{replay_q.addr, replay_q.be, replay_q.data, replay_q.err, replay_q.parity};
  assign replay_same = (p_req_i.kind == KIND_LOAD) && (p_req_i.addr == replay_q.addr) &&
      (p_req_i.be == replay_q.be);
  assign replay_answer = accept && armed_q && !replay_bad && replay_same;
  assign replay_hold = accept && armed_q && !replay_answer;

  assign push = accept && !armed_q && req_queued;
  assign load_new = accept && !armed_q && !req_queued;

  always_comb begin
    new_entry = '{
        device: req_device,
        kind: ENTRY_FENCE,
        addr: p_req_i.addr,
        be: p_req_i.be,
        wdata: '0,
        parity: 1'b0
    };
    if (p_req_i.kind == KIND_STORE) begin
      new_entry.kind  = ENTRY_STORE;
      new_entry.wdata = p_req_i.wdata;
    end else if (p_req_i.kind == KIND_LOAD) begin
      new_entry.kind = ENTRY_LOAD;
    end
    new_entry.parity = ^{
      new_entry.device, new_entry.kind, new_entry.addr, new_entry.be, new_entry.wdata
    };
  end

  // Overlap with queued stores: a load waits until every store to its word is sent
  logic [COMMIT_DEPTH-1:0] new_block;
  logic                    new_blocked;
  logic                    slot_blocked;

  always_comb begin
    for (int unsigned entry = 0; entry < COMMIT_DEPTH; entry++) begin
      new_block[entry] = occupied_q[entry] && (queue_q[entry].kind == ENTRY_STORE) &&
          (queue_q[entry].addr[ADDR_W-1:2] == p_req_i.addr[ADDR_W-1:2]) &&
          ((queue_q[entry].be & p_req_i.be) != '0);
    end
  end

  assign new_blocked  = (new_block != '0) || (barrier_q != '0);
  assign slot_blocked = ((slot_block_q & occupied_q) != '0) || (barrier_q != '0);

  // Queue head
  entry_t head;
  logic   head_bad;
  logic   head_eligible;
  logic   head_send;
  logic   fence_answer;
  logic   parity_hit;

  assign head = queue_q[head_q];
  assign head_bad = ^head;

  always_comb begin
    head_eligible = 1'b0;
    if (count_q != '0 && !poison_q && verified_q != '0) begin
      case (head.kind)
        ENTRY_STORE: head_eligible = released_q != '0;
        ENTRY_LOAD: head_eligible = !flush_i;
        default: head_eligible = (kind_count == '0) && !out_q.valid && core_live_i && !flush_i;
      endcase
    end
  end

  assign head_send    = head_eligible && !head_bad && (head.kind != ENTRY_FENCE);
  assign fence_answer = head_eligible && !head_bad && (head.kind == ENTRY_FENCE);
  assign parity_hit   = head_eligible && head_bad;

  // Output register: loads first, since they are what the core waits for, then the queue head
  localparam logic [2:0] HEAD_PATIENCE = 3'd4;

  logic       out_free;
  logic       port_free;
  logic [2:0] head_lost_q;
  logic       head_first;
  logic       load_go;
  logic       slot_go;
  logic       head_go;
  logic       pop;
  logic       pop_store;
  logic       pop_barrier;

  assign out_free   = !out_q.valid || soc_ready_i;
  assign port_free  = out_free && (owed < OUTSTANDING);
  assign head_first = head_send && (head_lost_q == HEAD_PATIENCE);
  assign load_go    = load_new && !new_blocked && port_free && !head_first;
  assign slot_go    = slot_valid_q && !slot_blocked && port_free && !flush_i && !head_first;
  assign head_go    = head_send && port_free && !load_go && !slot_go;

  // A queue head that loses the port to loads four cycles in a row goes first once, so that a
  // store behind a stream of loads is still sent
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_lost_q <= '0;
    end else if (clear_i || !head_send || head_go) begin
      head_lost_q <= '0;
    end else if (port_free && head_lost_q != HEAD_PATIENCE) begin
      head_lost_q <= head_lost_q + 1'b1;
    end
  end

  assign pop         = head_go || fence_answer;
  assign pop_store   = head_go && (head.kind == ENTRY_STORE);
  assign pop_barrier = pop && ((head.kind != ENTRY_STORE) || head.device);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_q      <= '0;
      out_kind_q <= TXN_LOAD;
    end else if (out_free) begin
      out_q <= '0;
      if (load_go) begin
        out_q      <= '{valid: 1'b1, write: 1'b0, addr: p_req_i.addr, be: p_req_i.be, wdata: '0};
        out_kind_q <= TXN_LOAD;
      end else if (slot_go) begin
        out_q      <= '{valid: 1'b1, write: 1'b0, addr: slot_addr_q, be: slot_be_q, wdata: '0};
        out_kind_q <= TXN_LOAD;
      end else if (head_go) begin
        out_q <= '{
            valid: 1'b1,
            write: head.kind == ENTRY_STORE,
            addr: head.addr,
            be: head.be,
            wdata: head.wdata
        };
        out_kind_q <= (head.kind == ENTRY_STORE) ? TXN_STORE : TXN_DEVICE_LOAD;
      end
    end
  end

  assign soc_req_o = out_q;

  // Load slot
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_valid_q <= 1'b0;
      slot_addr_q  <= '0;
      slot_be_q    <= '0;
      slot_block_q <= '0;
    end else if (clear_i || flush_i) begin
      slot_valid_q <= 1'b0;
    end else if (load_new && !load_go) begin
      slot_valid_q <= 1'b1;
      slot_addr_q  <= p_req_i.addr;
      slot_be_q    <= p_req_i.be;
      slot_block_q <= new_block;
    end else if (slot_go) begin
      slot_valid_q <= 1'b0;
    end
  end

  // Stage U: candidates from u_run, actions from u_open
  kind_e                      u_kind;
  logic          [ADDR_W-1:0] u_addr;
  retire_flags_t              u_flags;
  logic                       data_candidate;
  logic                       record_candidate;
  logic                       u_region;
  logic                       u_device;
  logic                       u_fence;
  logic                       verify_now;
  logic          [ PTR_W-1:0] target_index;
  logic                       target_store;
  logic                       target_verified;
  logic                       config_error;
  logic                       replay_mismatch;
  logic                       device_record;
  logic                       store_unpaired;
  logic                       verify;
  logic                       release_store;
  logic                       replay_retire;

  assign u_kind = stage_u_i.out.data.kind;
  assign u_addr = stage_u_i.out.data.addr;
  assign u_flags = stage_u_i.out.retire.flags;
  assign data_candidate = u_run_i && stage_u_i.out.data.valid && stage_u_i.data_ready;
  assign record_candidate = u_run_i && stage_u_i.out.retire.valid;
  assign u_region = in_region(regions_i, u_addr);
  assign u_device = u_region || stage_u_i.out.data.device;
  assign u_fence = (u_kind == KIND_FENCE) || (u_kind == KIND_RESERVED);
  assign verify_now = data_candidate && ((u_kind != KIND_LOAD) || u_device) && !answered_q &&
      !held_q;

  // The store a record releases must be next after the released ones and verified by now. A
  // device load or fence there means the record has no store of its own under the core contract.
  assign target_index = head_q + released_q[PTR_W-1:0];
  assign target_store = (released_q < count_q) && (queue_q[target_index].kind == ENTRY_STORE);
  assign target_verified = (released_q < verified_q) || ((released_q == verified_q) && verify_now);

  // A load answered from the replay register is not checked against the regions, which software
  // may have changed while the block was stopped
  assign config_error = data_candidate && !u_fence && !answered_q &&
      (stage_u_i.out.data.device != u_region);
  assign replay_mismatch = data_candidate && held_q;
  assign device_record = record_candidate && replay_q.valid && !(u_flags.device && u_flags.load);
  assign store_unpaired = record_candidate && u_flags.store && !(target_store && target_verified);

  assign verify = verify_now && u_open_i;
  assign release_store = record_candidate && u_flags.store && u_open_i;
  assign replay_retire = record_candidate && replay_q.valid && u_open_i;

  // Queue pointers and counts. A flush keeps the released stores, and the device stores among
  // them still hold back younger loads.
  logic [COMMIT_DEPTH-1:0] kept;
  logic [     COUNT_W-1:0] kept_device;

  always_comb begin
    kept_device = '0;
    for (int unsigned entry = 0; entry < COMMIT_DEPTH; entry++) begin
      kept[entry] = {1'b0, PTR_W'(PTR_W'(entry) - head_q)} < released_q;
      if (kept[entry] && queue_q[entry].device && !(pop && PTR_W'(entry) == head_q)) begin
        kept_device = kept_device + COUNT_W'(1);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q     <= '0;
      tail_q     <= '0;
      count_q    <= '0;
      verified_q <= '0;
      released_q <= '0;
      barrier_q  <= '0;
      occupied_q <= '0;
      poison_q   <= 1'b0;
    end else if (clear_i) begin
      head_q     <= '0;
      tail_q     <= '0;
      count_q    <= '0;
      verified_q <= '0;
      released_q <= '0;
      barrier_q  <= '0;
      occupied_q <= '0;
      poison_q   <= 1'b0;
    end else begin
      head_q     <= head_q + PTR_W'(pop);
      released_q <= released_q + COUNT_W'(release_store) - COUNT_W'(pop_store);
      if (parity_hit) begin
        poison_q <= 1'b1;
      end
      if (flush_i) begin
        // Released stores stay at the front and are still sent
        tail_q     <= head_q + released_q[PTR_W-1:0];
        count_q    <= released_q - COUNT_W'(pop_store);
        verified_q <= released_q - COUNT_W'(pop_store);
        barrier_q  <= kept_device;
        occupied_q <= kept & ~(COMMIT_DEPTH'(pop) << head_q);
      end else begin
        tail_q <= tail_q + PTR_W'(push);
        count_q <= count_q + COUNT_W'(push) - COUNT_W'(pop);
        verified_q <= verified_q + COUNT_W'(verify) - COUNT_W'(pop);
        barrier_q  <= barrier_q + COUNT_W'(push && (new_entry.kind != ENTRY_STORE || req_device)) -
            COUNT_W'(pop_barrier);
        occupied_q <= (occupied_q | (COMMIT_DEPTH'(push) << tail_q)) &
            ~(COMMIT_DEPTH'(pop) << head_q);
      end
    end
  end

  // Entries are written without a reset because occupied_q says which hold data
  always_ff @(posedge clk_i) begin
    if (push) begin
      queue_q[tail_q] <= new_entry;
    end
  end

  // Kind FIFO of the transactions the SoC owes, in the order it answers them. Entries are
  // written without a reset because the count says which hold data.
  localparam int unsigned KIND_PTR_W = $clog2(KIND_DEPTH);

  txn_t                    kind_q       [KIND_DEPTH];
  logic [  KIND_PTR_W-1:0] kind_wr_q;
  logic [  KIND_PTR_W-1:0] kind_rd_q;
  logic [KIND_COUNT_W-1:0] kind_count_q;
  logic                    kind_push;
  logic                    kind_pop;

  assign kind_push = out_q.valid && soc_ready_i;
  assign kind_pop  = soc_rsp_i.valid && (kind_count_q != '0);

  always_ff @(posedge clk_i) begin
    if (kind_push) begin
      kind_q[kind_wr_q] <= '{kind: out_kind_q, addr: out_q.addr};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kind_wr_q    <= '0;
      kind_rd_q    <= '0;
      kind_count_q <= '0;
    end else begin
      kind_wr_q    <= kind_wr_q + KIND_PTR_W'(kind_push);
      kind_rd_q    <= kind_rd_q + KIND_PTR_W'(kind_pop);
      kind_count_q <= kind_count_q + KIND_COUNT_W'(kind_push) - KIND_COUNT_W'(kind_pop);
    end
  end

  assign txn_head   = kind_q[kind_rd_q];
  assign kind_count = kind_count_q;

  // Response routing
  logic rsp_load;
  logic rsp_device;
  logic rsp_store;
  rsp_t rsp_q;
  logic bus_error_q;
  logic [ADDR_W-1:0] bus_error_addr_q;

  assign rsp_load   = kind_pop && (txn_head.kind != TXN_STORE);
  assign rsp_device = kind_pop && (txn_head.kind == TXN_DEVICE_LOAD);
  assign rsp_store  = kind_pop && (txn_head.kind == TXN_STORE);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_q            <= '0;
      bus_error_q      <= 1'b0;
      bus_error_addr_q <= '0;
    end else begin
      rsp_q <= '0;
      if (rsp_load && core_live_i) begin
        rsp_q <= soc_rsp_i;
      end else if (replay_answer) begin
        rsp_q <= '{valid: 1'b1, err: replay_q.err, data: replay_q.data};
      end else if (fence_answer) begin
        rsp_q <= '{valid: 1'b1, err: 1'b0, data: '0};
      end
      bus_error_q <= rsp_store && soc_rsp_i.err;
      if (rsp_store && soc_rsp_i.err) begin
        bus_error_addr_q <= txn_head.addr;
      end
    end
  end

  assign p_rsp_o = rsp_q;
  assign bus_error_o = bus_error_q;
  assign bus_error_addr_o = bus_error_addr_q;

  // Replay register. The parity is set from the address and byte enables at the send and then
  // toggled by the response, so that a flip planted before the response stays visible.
  logic device_sent;

  assign device_sent = head_go && (head.kind == ENTRY_LOAD);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      replay_q <= '0;
    end else if (clear_i) begin
      replay_q.valid    <= 1'b0;
      replay_q.captured <= 1'b0;
    end else if (device_sent) begin
      replay_q <= '{
          valid: 1'b1,
          captured: 1'b0,
          addr: head.addr,
          be: head.be,
          data: '0,
          err: 1'b0,
          parity: ^{head.addr, head.be}
      };
    end else begin
      if (rsp_device && replay_q.valid && !replay_q.captured) begin
        replay_q.captured <= 1'b1;
        replay_q.data     <= soc_rsp_i.data;
        replay_q.err      <= soc_rsp_i.err;
        replay_q.parity   <= replay_q.parity ^ (^{soc_rsp_i.data, soc_rsp_i.err});
      end
      if (replay_retire) begin
        replay_q.valid    <= 1'b0;
        replay_q.captured <= 1'b0;
      end
    end
  end

  // The first request after the core comes out of reset with the register valid is compared
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed_q    <= 1'b0;
      answered_q <= 1'b0;
      held_q     <= 1'b0;
    end else if (clear_i) begin
      armed_q    <= 1'b0;
      answered_q <= 1'b0;
      held_q     <= 1'b0;
    end else begin
      if (accept) begin
        armed_q <= 1'b0;
      end else if (!core_live_i && replay_q.valid) begin
        armed_q <= 1'b1;
      end
      if (flush_i) begin
        answered_q <= 1'b0;
        held_q     <= 1'b0;
      end else begin
        if (replay_answer) begin
          answered_q <= 1'b1;
        end else if (data_candidate && u_open_i) begin
          answered_q <= 1'b0;
        end
        if (replay_hold) begin
          held_q <= 1'b1;
        end
      end
    end
  end

  // Parity errors are raised one cycle after they are found
  logic queue_parity_q;
  logic replay_parity_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_parity_q  <= 1'b0;
      replay_parity_q <= 1'b0;
    end else begin
      queue_parity_q  <= parity_hit;
      replay_parity_q <= accept && armed_q && replay_bad;
    end
  end

  assign fatal_o = '{
          ckpt_parity: 1'b0,
          queue_parity: queue_parity_q,
          replay_parity: replay_parity_q,
          replay_mismatch: replay_mismatch,
          config_error: config_error,
          store_unpaired: store_unpaired,
          device_record: device_record
      };

  assign replay_valid_o = replay_q.valid;
  assign busy_o = (kind_count != '0) || out_q.valid || ((released_q != '0) && !poison_q);

  // Queue handshake and order
  `OL_ASSERT(a_no_overflow, push |-> 32'(count_q) < COMMIT_DEPTH, clk_i, rst_ni)
  `OL_ASSERT(a_no_underflow, pop |-> count_q != '0, clk_i, rst_ni)
  `OL_ASSERT(a_counts, released_q <= verified_q && verified_q <= count_q && barrier_q <= count_q,
             clk_i, rst_ni)
  `OL_ASSERT(a_occupied, $countones(occupied_q) == 32'(count_q), clk_i, rst_ni)
  `OL_ASSERT(a_store_sent_released,
             head_go && head.kind == ENTRY_STORE |-> released_q != '0 && verified_q != '0, clk_i,
             rst_ni)
  `OL_ASSERT(a_load_sent_verified, head_go |-> verified_q != '0, clk_i, rst_ni)
  `OL_ASSERT(a_fence_verified, fence_answer |-> verified_q != '0 && kind_count == '0, clk_i, rst_ni)
  `OL_ASSERT(a_verify_entry, verify |-> verified_q < count_q, clk_i, rst_ni)
  `OL_ASSERT(a_flush_sends_stores, flush_i && pop |-> pop_store, clk_i, rst_ni)
  `OL_ASSERT(a_flush_closed, flush_i |-> !u_open_i && !accept, clk_i, rst_ni)

  // Responses and the port
  `OL_ASSERT(a_one_response, $onehot0({rsp_load && core_live_i, replay_answer, fence_answer}),
             clk_i, rst_ni)
  `OL_ASSERT(a_inflight_bound, owed <= OUTSTANDING, clk_i, rst_ni)
  `OL_ASSERT(a_soc_req_held, out_q.valid && !soc_ready_i |=> $stable(out_q), clk_i, rst_ni)
  `OL_ASSERT(a_one_device_load, device_sent |-> !replay_q.valid, clk_i, rst_ni)
  `OL_ASSERT(a_device_capture, rsp_device |-> replay_q.valid && !replay_q.captured, clk_i, rst_ni)
  `OL_ASSERT_KNOWN(a_ready_known, p_ready_o, clk_i, rst_ni)
  `OL_ASSERT_KNOWN(a_soc_req_known, soc_req_o.valid, clk_i, rst_ni)
  `OL_ASSERT_KNOWN(a_rsp_known, p_rsp_o.valid, clk_i, rst_ni)
  `OL_ASSERT_KNOWN(a_fatal_known, fatal_o, clk_i, rst_ni)
  `OL_ASSERT_KNOWN(a_busy_known, busy_o, clk_i, rst_ni)

  `OL_COVER(c_queue_full, 32'(count_q) == COMMIT_DEPTH, clk_i, rst_ni)
  `OL_COVER(c_load_waits_on_store, slot_valid_q && ((slot_block_q & occupied_q) != '0), clk_i,
            rst_ni)
  `OL_COVER(c_load_beside_held_store, load_go && (count_q != released_q), clk_i, rst_ni)
  `OL_COVER(c_fence_answered, fence_answer, clk_i, rst_ni)
  `OL_COVER(c_replay_answer, replay_answer, clk_i, rst_ni)
  `OL_COVER(c_replay_held, replay_hold, clk_i, rst_ni)
  `OL_COVER(c_device_capture_in_flush, rsp_device && flush_i, clk_i, rst_ni)
  `OL_COVER(c_bus_error, bus_error_q, clk_i, rst_ni)
  `OL_COVER(c_stray_response, soc_rsp_i.valid && kind_count == '0, clk_i, rst_ni)
  `OL_COVER(c_queue_parity, parity_hit, clk_i, rst_ni)

endmodule
