// Collar side of the scheduler: the collars' status as the scheduler sees it, the
// resynchronization after either core reset, the readiness to start, the memory state shown to
// software, and the registered controls toward the collars.

`include "ol_assert.svh"

module ol_sched_collars
  import ol_pkg::*;
#(
    parameter int unsigned NUM_MEMS = MAX_MEMS
) (
    input logic clk_i,
    input logic rst_ni,
    input logic mem_rst_ni,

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
    output logic       [MAX_MEMS-1:0] owned_o,
    output logic       [MAX_MEMS-1:0] refused_o,
    output logic                      resync_o,
    output logic                      resync_last_o,
    output logic                      ready_o,
    output logic                      need_boot_o,
    output logic                      boot_want_o,
    output mem_state_e [MAX_MEMS-1:0] mem_state_o
);

  localparam logic [MAX_MEMS-1:0] MEMS_USED = {MAX_MEMS{1'b1}} >> (MAX_MEMS - NUM_MEMS);
  localparam int unsigned RESYNC_W = $clog2(RESYNC_CYCLES + 1);

  // Collar view
  logic [MAX_MEMS-1:0] mode_claimed;
  logic [MAX_MEMS-1:0] mode_dirty;
  logic [MAX_MEMS-1:0] owned;
  logic [MAX_MEMS-1:0] test_idle;
  logic [MAX_MEMS-1:0] loaded;

  always_comb begin
    for (int unsigned mem = 0; mem < MAX_MEMS; mem++) begin
      mode_claimed[mem] = MEMS_USED[mem] & (collar_stat_i[mem].mode == CM_CLAIMED);
      mode_dirty[mem] = MEMS_USED[mem] & (collar_stat_i[mem].mode == CM_DIRTY);
      owned[mem] = mode_claimed[mem] & collar_stat_i[mem].owned;
      test_idle[mem] = collar_stat_i[mem].test_idle | ~MEMS_USED[mem];
      loaded[mem] = collar_stat_i[mem].repair_loaded | ~MEMS_USED[mem];
      refused_o[mem] = MEMS_USED[mem] & collar_stat_i[mem].refused;
    end
  end

  assign mode_claimed_o = mode_claimed;
  assign owned_o = owned;

  // Resynchronization after either reset
  // After a collar reset the count starts one cycle after the release. An op issued in the last
  // cycle before the reset is still on the test bus in the cycle after it, and the comparators
  // must not see it during the resynchronization.
  logic [RESYNC_W-1:0] resync_cnt_q;
  logic                mem_up_q;
  logic                ready_q;
  logic                boot_want_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resync_cnt_q <= RESYNC_W'(RESYNC_CYCLES);
      mem_up_q <= 1'b1;
      ready_q <= 1'b0;
      boot_want_q <= 1'b0;
    end else begin
      mem_up_q <= mem_rst_ni;
      if (!mem_rst_ni) begin
        resync_cnt_q <= RESYNC_W'(RESYNC_CYCLES);
      end else if (resync_o) begin
        resync_cnt_q <= resync_cnt_q - 1'b1;
      end
      if (!mem_rst_ni || resync_cnt_q != '0) begin
        ready_q <= 1'b0;
      end else if (&test_idle && mode_claimed == '0) begin
        ready_q <= 1'b1;
      end
      boot_want_q <= need_boot_o;
    end
  end

  assign resync_o = mem_up_q && resync_cnt_q != '0;
  assign resync_last_o = resync_o && resync_cnt_q == RESYNC_W'(1);
  assign ready_o = ready_q;
  assign need_boot_o = (~loaded & MEMS_USED) != '0;
  assign boot_want_o = boot_want_q;

  // Release of dirty memories outside the batch
  logic [MAX_MEMS-1:0] release_d, release_q;

  assign release_d = release_i & mode_dirty & ~batch_i & ~claim_next_i;

  // Memory state
  mem_state_e [MAX_MEMS-1:0] mem_state_d, mem_state_q;

  always_comb begin
    for (int unsigned mem = 0; mem < MAX_MEMS; mem++) begin
      if (!MEMS_USED[mem]) begin
        mem_state_d[mem] = MS_SERVICE;
      end else if (finish_i[mem]) begin
        mem_state_d[mem] = MS_DIRTY;
      end else if (batch_i[mem]) begin
        mem_state_d[mem] = owned[mem] ? MS_OFFLINE : MS_CLAIMED;
      end else if (infield_mem_i[mem]) begin
        mem_state_d[mem] = MS_WINDOW;
      end else if (mode_claimed[mem]) begin
        mem_state_d[mem] = MS_CLAIMED;
      end else if (mode_dirty[mem] && !release_q[mem]) begin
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
      mem_state_q <= {MAX_MEMS{MS_SERVICE}};
    end else begin
      release_q <= release_d;
      mem_state_q <= mem_state_d;
    end
  end

  assign mem_state_o = mem_state_q;

  // Collar controls
  always_comb begin
    for (int unsigned mem = 0; mem < MAX_MEMS; mem++) begin
      collar_ctrl_o[mem].claim = claim_i[mem];
      collar_ctrl_o[mem].finish = finish_i[mem];
      collar_ctrl_o[mem].release_svc = release_q[mem];
      collar_ctrl_o[mem].resync = resync_o & MEMS_USED[mem];
      collar_ctrl_o[mem].repair_bypass = bypass_i[mem];
    end
  end

  // Assertions
  logic [MAX_MEMS-1:0] claim_vec;
  logic [MAX_MEMS-1:0] finish_vec;
  logic [MAX_MEMS-1:0] release_vec;

  always_comb begin
    for (int unsigned mem = 0; mem < MAX_MEMS; mem++) begin
      claim_vec[mem]   = collar_ctrl_o[mem].claim;
      finish_vec[mem]  = collar_ctrl_o[mem].finish;
      release_vec[mem] = collar_ctrl_o[mem].release_svc;
    end
  end

  `OL_ASSERT(a_claim_mode, (claim_vec & (mode_claimed | ~MEMS_USED)) == '0, clk_i, rst_ni)
  `OL_ASSERT(a_finish_not_dirty, (finish_vec & (mode_dirty | ~MEMS_USED)) == '0, clk_i, rst_ni)
  `OL_ASSERT(a_release_dirty, (release_vec & ~mode_dirty) == '0 && (release_vec & batch_i) == '0,
             clk_i, rst_ni)
  `OL_ASSERT(a_ready_resync, ready_o |-> !resync_o, clk_i, rst_ni)
  `OL_ASSERT_KNOWN(a_known_ctrl, collar_ctrl_o, clk_i, rst_ni)

endmodule
