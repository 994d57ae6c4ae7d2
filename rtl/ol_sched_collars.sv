// Collar side of the scheduler: the collars' status as the scheduler sees it, the
// resynchronization after either core reset, the readiness to start, the memory state shown to
// software, and the registered controls toward the collars.
// Status reaches us through each memory's status stages into a view register, so a control we
// send shows there only R+S+4 cycles later. Until then the mode implied by the last control
// stands in for the view's mode, and the view's owned flag reads as 0.

`include "ol_assert.svh"

module ol_sched_collars
  import ol_pkg::*;
#(
    parameter int unsigned NUM_MEMS = MAX_MEMS,
    parameter geom_t [MAX_MEMS-1:0] GEOM = GEOM_MIXED
) (
    input logic clk_i,
    input logic rst_ni,
    input logic mem_rst_ni,
    input logic mem_iso_i,

    // Collars
    input  collar_stat_t [MAX_MEMS-1:0] collar_stat_i,
    output collar_ctrl_t [MAX_MEMS-1:0] collar_ctrl_o,

    // Scheduler
    input  logic       [MAX_MEMS-1:0] claim_i,
    input  logic       [MAX_MEMS-1:0] claim_next_i,
    input  logic       [MAX_MEMS-1:0] finish_i,
    input  logic       [MAX_MEMS-1:0] bypass_i,
    input  logic       [MAX_MEMS-1:0] batch_i,
    input  logic       [MAX_MEMS-1:0] release_i,
    input  logic       [MAX_MEMS-1:0] infield_mem_i,
    output logic       [MAX_MEMS-1:0] mode_claimed_o,
    output logic       [MAX_MEMS-1:0] refused_o,
    output logic       [MAX_MEMS-1:0] in_service_o,
    output logic       [MAX_MEMS-1:0] offline_o,
    output logic       [MAX_MEMS-1:0] loaded_o,
    output logic                      view_valid_o,
    output logic                      resync_o,
    output logic                      resync_last_o,
    output logic                      ready_o,
    output logic                      need_boot_o,
    output logic                      boot_want_o,
    output mem_state_e [MAX_MEMS-1:0] mem_state_o
);

  localparam logic [MAX_MEMS-1:0] MEMS_USED = {MAX_MEMS{1'b1}} >> (MAX_MEMS - NUM_MEMS);
  localparam int unsigned RESYNC_W = $clog2(RESYNC_CYCLES + 1);
  localparam int unsigned VIEW_W = $clog2(VIEW_FILL + 1);
  localparam int unsigned SETTLE_W = $clog2(2 * MAX_STAGES + 4);

  // Cycles after the one a control is sent in, until the view shows its effect
  function automatic logic [SETTLE_W-1:0] settle_cycles(input int unsigned mem);
    return SETTLE_W'(int'(GEOM[mem].req_stages) + int'(GEOM[mem].rsp_stages) + 3);
  endfunction

  // Status view
  // The flags clear while the collars are isolated, and a refused pulse already on its way is
  // kept, because REFUSED belongs to the controller.
  collar_stat_t [MAX_MEMS-1:0] view_q;
  logic         [  VIEW_W-1:0] view_wait_q;
  logic                        view_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      view_q <= {MAX_MEMS{COLLAR_STAT_RESET}};
      view_wait_q <= VIEW_W'(VIEW_FILL);
    end else begin
      for (int unsigned mem = 0; mem < MAX_MEMS; mem++) begin
        view_q[mem] <= collar_stat_i[mem];
        if (mem_iso_i) begin
          view_q[mem] <= '0;
          view_q[mem].refused <= collar_stat_i[mem].refused;
        end
      end
      if (view_wait_q != '0) begin
        view_wait_q <= view_wait_q - 1'b1;
      end
    end
  end

  assign view_valid = (view_wait_q == '0);

  // Release of dirty memories outside the batch
  // A release written before the view is valid waits for it. A collar claimed through a
  // controller reset moves to dirty only at the end of the resynchronization, so a release for
  // such a collar waits for that move, whether it was written before the view was valid or after.
  // A batch or a collar reset drops a waiting release.
  logic [MAX_MEMS-1:0] release_d;
  logic [MAX_MEMS-1:0] release_q;
  logic [MAX_MEMS-1:0] release_wait_d;
  logic [MAX_MEMS-1:0] release_wait_q;
  logic [MAX_MEMS-1:0] release_req;

  assign release_req = view_valid ? release_i | release_wait_q : '0;

  // Sent mode and settle counts
  logic         [MAX_MEMS-1:0]               sent;
  collar_mode_e [MAX_MEMS-1:0]               sent_mode;
  collar_mode_e [MAX_MEMS-1:0]               sent_mode_q;
  logic         [MAX_MEMS-1:0][SETTLE_W-1:0] settle_q;
  logic         [MAX_MEMS-1:0]               settling;
  collar_mode_e [MAX_MEMS-1:0]               mode;

  always_comb begin
    for (int unsigned mem = 0; mem < MAX_MEMS; mem++) begin
      sent[mem] = claim_i[mem] | finish_i[mem] | release_q[mem];
      sent_mode[mem] = sent_mode_q[mem];
      if (claim_i[mem]) begin
        sent_mode[mem] = CM_CLAIMED;
      end else if (finish_i[mem]) begin
        sent_mode[mem] = CM_DIRTY;
      end else if (release_q[mem]) begin
        sent_mode[mem] = CM_SERVICE;
      end
      settling[mem] = ~mem_iso_i & (sent[mem] | (settle_q[mem] != '0));
      mode[mem] = settling[mem] ? sent_mode[mem] : view_q[mem].mode;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sent_mode_q <= {MAX_MEMS{CM_SERVICE}};
      settle_q <= '0;
    end else begin
      for (int unsigned mem = 0; mem < MAX_MEMS; mem++) begin
        sent_mode_q[mem] <= sent_mode[mem];
        if (mem_iso_i) begin
          settle_q[mem] <= '0;
        end else if (sent[mem]) begin
          settle_q[mem] <= settle_cycles(mem);
        end else if (settle_q[mem] != '0) begin
          settle_q[mem] <= settle_q[mem] - 1'b1;
        end
      end
    end
  end

  // Collar view as the users take it
  logic [MAX_MEMS-1:0] mode_claimed;
  logic [MAX_MEMS-1:0] mode_dirty;
  logic [MAX_MEMS-1:0] owned;
  logic [MAX_MEMS-1:0] test_idle;
  logic [MAX_MEMS-1:0] loaded;

  always_comb begin
    for (int unsigned mem = 0; mem < MAX_MEMS; mem++) begin
      mode_claimed[mem] = MEMS_USED[mem] & (mode[mem] == CM_CLAIMED);
      mode_dirty[mem] = MEMS_USED[mem] & (mode[mem] == CM_DIRTY);
      owned[mem] = ~settling[mem] & mode_claimed[mem] & view_q[mem].owned;
      test_idle[mem] = view_q[mem].test_idle | ~MEMS_USED[mem];
      loaded[mem] = view_q[mem].repair_loaded | ~MEMS_USED[mem];
      refused_o[mem] = MEMS_USED[mem] & view_q[mem].refused;
      in_service_o[mem] = MEMS_USED[mem] & (mode[mem] == CM_SERVICE);
      offline_o[mem] = MEMS_USED[mem] & (mode[mem] != CM_SERVICE);
    end
  end

  assign mode_claimed_o = mode_claimed;
  assign loaded_o = loaded;
  assign view_valid_o = view_valid;

  // Resynchronization after either reset
  // After a collar reset the count starts one cycle after the release. An op issued in the last
  // cycle before the reset is still on the test bus in the cycle after it, and the comparators
  // must not see it during the resynchronization. The level leaves a register, because it also
  // travels to the collars.
  logic [RESYNC_W-1:0] resync_cnt_q;
  logic [RESYNC_W-1:0] resync_cnt_d;
  logic                resync_q;
  logic                ready_q;
  logic                boot_want_q;

  always_comb begin
    resync_cnt_d = resync_cnt_q;
    if (!mem_rst_ni) begin
      resync_cnt_d = RESYNC_W'(RESYNC_CYCLES);
    end else if (resync_q) begin
      resync_cnt_d = resync_cnt_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resync_cnt_q <= RESYNC_W'(RESYNC_CYCLES);
      resync_q <= 1'b1;
      ready_q <= 1'b0;
      boot_want_q <= 1'b0;
    end else begin
      resync_cnt_q <= resync_cnt_d;
      resync_q <= mem_rst_ni && resync_cnt_d != '0;
      // Drop out of ready in the same cycle the view's flags clear. A boot started from the
      // cleared flags while the collars are still isolated would be cancelled, but its fuse reads
      // and rotation would still run ahead of the real load.
      if (mem_iso_i || !mem_rst_ni || resync_cnt_q != '0) begin
        ready_q <= 1'b0;
      end else if (&test_idle && mode_claimed == '0) begin
        ready_q <= 1'b1;
      end
      boot_want_q <= need_boot_o;
    end
  end

  assign resync_o = resync_q;
  assign resync_last_o = resync_q && resync_cnt_q == RESYNC_W'(1);
  assign ready_o = ready_q;
  assign need_boot_o = view_valid && (~loaded & MEMS_USED) != '0;
  assign boot_want_o = boot_want_q;

  assign release_d = release_req & mode_dirty & ~batch_i & ~claim_next_i;
  assign release_wait_d = !view_valid ? release_wait_q | release_i :
      release_req & mode_claimed & ~batch_i & {MAX_MEMS{~mem_iso_i}};

  // Memory state
  mem_state_e [MAX_MEMS-1:0] mem_state_d;
  mem_state_e [MAX_MEMS-1:0] mem_state_q;

  always_comb begin
    for (int unsigned mem = 0; mem < MAX_MEMS; mem++) begin
      if (!MEMS_USED[mem]) begin
        mem_state_d[mem] = MS_SERVICE;
      end else if (!view_valid) begin
        mem_state_d[mem] = mem_state_q[mem];
      end else if (finish_i[mem]) begin
        mem_state_d[mem] = MS_DIRTY;
      end else if (batch_i[mem]) begin
        mem_state_d[mem] = owned[mem] ? MS_OFFLINE : MS_CLAIMED;
      end else if (infield_mem_i[mem]) begin
        mem_state_d[mem] = MS_WINDOW;
      end else if (mode_claimed[mem]) begin
        mem_state_d[mem] = MS_CLAIMED;
      end else if (mode_dirty[mem]) begin
        mem_state_d[mem] = MS_DIRTY;
      end else if (!loaded[mem]) begin
        mem_state_d[mem] = MS_REPAIRING;
      end else begin
        mem_state_d[mem] = MS_SERVICE;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_q <= '0;
      release_wait_q <= '0;
      mem_state_q <= {MAX_MEMS{MS_SERVICE}};
    end else begin
      release_q <= release_d;
      release_wait_q <= release_wait_d;
      mem_state_q <= mem_state_d;
    end
  end

  assign mem_state_o = mem_state_q;

  // Collar controls, each straight from its sending flop
  always_comb begin
    for (int unsigned mem = 0; mem < MAX_MEMS; mem++) begin
      collar_ctrl_o[mem].claim = claim_i[mem];
      collar_ctrl_o[mem].finish = finish_i[mem];
      collar_ctrl_o[mem].release_svc = release_q[mem];
      collar_ctrl_o[mem].resync = resync_q & MEMS_USED[mem];
      collar_ctrl_o[mem].repair_bypass = bypass_i[mem];
    end
  end

  // Assertions
  // A control is checked against the mode as it stood in the cycle it was decided in.
  logic [MAX_MEMS-1:0] claim_vec;
  logic [MAX_MEMS-1:0] finish_vec;
  logic [MAX_MEMS-1:0] release_vec;
  logic [MAX_MEMS-1:0] settle_end;
  logic [MAX_MEMS-1:0] settle_end_q;
  logic [MAX_MEMS-1:0] view_behind;

  always_comb begin
    for (int unsigned mem = 0; mem < MAX_MEMS; mem++) begin
      claim_vec[mem]   = collar_ctrl_o[mem].claim;
      finish_vec[mem]  = collar_ctrl_o[mem].finish;
      release_vec[mem] = collar_ctrl_o[mem].release_svc;
      settle_end[mem]  = MEMS_USED[mem] & ~mem_iso_i & ~sent[mem] & (settle_q[mem] == SETTLE_W'(1));
      view_behind[mem] = settle_end_q[mem] & (view_q[mem].mode != sent_mode_q[mem]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settle_end_q <= '0;
    end else begin
      settle_end_q <= settle_end;
    end
  end

  `OL_ASSERT(a_claim_mode, (claim_vec & $past(mode_claimed | ~MEMS_USED)) == '0, clk_i, rst_ni)
  `OL_ASSERT(a_finish_not_dirty, (finish_vec & ($past(mode_dirty) | ~MEMS_USED)) == '0, clk_i,
             rst_ni)
  `OL_ASSERT(a_release_dirty, (release_vec & ~$past(mode_dirty)
             ) == '0 && (release_vec & batch_i) == '0, clk_i, rst_ni)
  `OL_ASSERT(
      a_one_control,
      (claim_vec & finish_vec) == '0 && (claim_vec & release_vec) == '0 && (finish_vec & release_vec) == '0,
      clk_i, rst_ni)
  `OL_ASSERT(a_view_follows_sent, view_behind == '0, clk_i, rst_ni)
  `OL_ASSERT(a_release_after_valid, release_q != '0 |-> $past(view_valid), clk_i, rst_ni)
  `OL_ASSERT(a_ready_resync, ready_o |-> !resync_o, clk_i, rst_ni)
  `OL_ASSERT(a_ready_view_valid, ready_o |-> view_valid, clk_i, rst_ni)
  `OL_ASSERT(a_ready_not_isolated, ready_o |-> !$past(mem_iso_i), clk_i, rst_ni)
  `OL_ASSERT_KNOWN(a_known_ctrl, collar_ctrl_o, clk_i, rst_ni)

  // Waiting release
  // Once the view is valid a release waits only for a collar claimed outside a batch, and the
  // collar's move to dirty takes it. It never meets a batch and never outlives that move or a
  // collar reset.
  logic [MAX_MEMS-1:0] wait_ends;

  assign wait_ends = finish_i | {MAX_MEMS{mem_iso_i}};

  `OL_ASSERT(a_release_wait_outside_batch,
             (release_wait_q & (batch_i | claim_i | claim_next_i)) == '0, clk_i, rst_ni)
  `OL_ASSERT(a_release_wait_claimed, !$past(view_valid)
             || (release_wait_q & ~(mode_claimed | finish_i)) == '0, clk_i, rst_ni)
  `OL_ASSERT(a_release_wait_taken,
             view_valid && !mem_iso_i |-> (release_wait_q & finish_i & ~release_d) == '0, clk_i,
             rst_ni)
  `OL_ASSERT(a_release_wait_once, !$past(view_valid) || (release_wait_q & $past(wait_ends)) == '0,
             clk_i, rst_ni)
  `OL_COVER(c_release_wait_taken, (release_wait_q & finish_i & release_d) != '0, clk_i, rst_ni)

endmodule
