// Configuration registers: shadow and active copies of each field group.
// Software writes the shadow copy. A commit marks every group whose shadow differs from its
// active copy as pending, and a pending group moves to the active copy in a cycle where the
// scheduler signals its boundary. Writes to the shadow of a pending group are refused by the
// register file, so the shadow stays frozen until the group has applied.

`include "ol_assert.svh"

module ol_apb_cfg
  import ol_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Accepted writes
    input logic                  budget_we_i,
    input logic                  alg_we_i,
    input logic                  mode_we_i,
    input logic                  soft_repair_we_i,
    input logic                  ret_delay_we_i,
    input logic                  mem_cfg_we_i,
    input logic [ MEM_IDX_W-1:0] mem_index_i,
    input logic [REG_DATA_W-1:0] wdata_i,
    input logic [REG_STRB_W-1:0] strb_i,

    // Commit and boundaries
    input  logic   commit_i,
    input  apply_t apply_i,
    output apply_t pending_o,

    // Copies
    output cfg_t shadow_o,
    output cfg_t active_o
);

  localparam logic [BUDGET_W-1:0] BUDGET_RESET = 8'hFF;

  cfg_t   shadow_q;
  cfg_t   active_q;
  apply_t pending_q;

  // Field groups
  typedef struct packed {
    logic [BUDGET_W-1:0]               budget;
    logic [MAX_MEMS-1:0][WEIGHT_W-1:0] weight;
    logic [MAX_MEMS-1:0][GROUP_W-1:0]  group;
  } power_fields_t;

  typedef struct packed {
    alg_sel_e alg;
    bg_e      background;
    logic     either_down;
  } alg_fields_t;

  typedef struct packed {
    addr_mode_e         addr_mode;
    logic [GROUP_W-1:0] infield_group;
    logic [31:0]        retention_delay;
  } run_fields_t;

  power_fields_t shadow_power;
  power_fields_t active_power;
  alg_fields_t   shadow_alg;
  alg_fields_t   active_alg;
  run_fields_t   shadow_run;
  run_fields_t   active_run;

  assign shadow_power = '{
          budget: shadow_q.budget,
          weight: shadow_q.weight,
          group: shadow_q.group
      };
  assign active_power = '{
          budget: active_q.budget,
          weight: active_q.weight,
          group: active_q.group
      };
  assign shadow_alg = '{
          alg: shadow_q.alg,
          background: shadow_q.background,
          either_down: shadow_q.either_down
      };
  assign active_alg = '{
          alg: active_q.alg,
          background: active_q.background,
          either_down: active_q.either_down
      };
  assign shadow_run = '{
          addr_mode: shadow_q.addr_mode,
          infield_group: shadow_q.infield_group,
          retention_delay: shadow_q.retention_delay
      };
  assign active_run = '{
          addr_mode: active_q.addr_mode,
          infield_group: active_q.infield_group,
          retention_delay: active_q.retention_delay
      };

  apply_t differs;

  assign differs.power = shadow_power != active_power;
  assign differs.alg = shadow_alg != active_alg;
  assign differs.run = shadow_run != active_run;
  assign differs.window = shadow_q.soft_repair != active_q.soft_repair;

  // Shadow copy
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_q <= '0;
      shadow_q.budget <= BUDGET_RESET;
    end else begin
      if (budget_we_i && strb_i[0]) begin
        shadow_q.budget <= wdata_i[BUDGET_W-1:0];
      end

      if (mem_cfg_we_i) begin
        if (strb_i[0]) begin
          shadow_q.weight[mem_index_i] <= wdata_i[WEIGHT_W-1:0];
        end
        if (strb_i[1]) begin
          shadow_q.group[mem_index_i] <= wdata_i[8+:GROUP_W];
        end
      end

      if (alg_we_i && strb_i[0]) begin
        shadow_q.alg <= alg_sel_e'(wdata_i[1:0]);
        shadow_q.background <= bg_e'(wdata_i[3:2]);
        shadow_q.either_down <= wdata_i[4];
      end

      if (mode_we_i && strb_i[0]) begin
        shadow_q.addr_mode <= addr_mode_e'(wdata_i[0]);
        shadow_q.infield_group <= wdata_i[4+:GROUP_W];
      end

      if (soft_repair_we_i && strb_i[0]) begin
        shadow_q.soft_repair <= wdata_i[0];
      end

      if (ret_delay_we_i) begin
        for (int unsigned lane = 0; lane < REG_STRB_W; lane++) begin
          if (strb_i[lane]) begin
            shadow_q.retention_delay[8*lane+:8] <= wdata_i[8*lane+:8];
          end
        end
      end
    end
  end

  // Pending groups and the move to the active copy
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= '0;
      active_q.budget <= BUDGET_RESET;
      pending_q <= '0;
    end else begin
      if (pending_q.power && apply_i.power) begin
        active_q.budget <= shadow_q.budget;
        active_q.weight <= shadow_q.weight;
        active_q.group  <= shadow_q.group;
        pending_q.power <= 1'b0;
      end else if (commit_i && differs.power) begin
        pending_q.power <= 1'b1;
      end

      if (pending_q.alg && apply_i.alg) begin
        active_q.alg <= shadow_q.alg;
        active_q.background <= shadow_q.background;
        active_q.either_down <= shadow_q.either_down;
        pending_q.alg <= 1'b0;
      end else if (commit_i && differs.alg) begin
        pending_q.alg <= 1'b1;
      end

      if (pending_q.run && apply_i.run) begin
        active_q.addr_mode <= shadow_q.addr_mode;
        active_q.infield_group <= shadow_q.infield_group;
        active_q.retention_delay <= shadow_q.retention_delay;
        pending_q.run <= 1'b0;
      end else if (commit_i && differs.run) begin
        pending_q.run <= 1'b1;
      end

      if (pending_q.window && apply_i.window) begin
        active_q.soft_repair <= shadow_q.soft_repair;
        pending_q.window <= 1'b0;
      end else if (commit_i && differs.window) begin
        pending_q.window <= 1'b1;
      end
    end
  end

  assign shadow_o  = shadow_q;
  assign active_o  = active_q;
  assign pending_o = pending_q;

  // Pending groups are frozen and differ from their active copy
  `OL_ASSERT(a_pending_power_differs, !pending_q.power || differs.power, clk_i, rst_ni)
  `OL_ASSERT(a_pending_alg_differs, !pending_q.alg || differs.alg, clk_i, rst_ni)
  `OL_ASSERT(a_pending_run_differs, !pending_q.run || differs.run, clk_i, rst_ni)
  `OL_ASSERT(a_pending_window_differs, !pending_q.window || differs.window, clk_i, rst_ni)
  `OL_ASSERT(a_power_frozen, pending_q.power |=> $stable(shadow_power), clk_i, rst_ni)
  `OL_ASSERT(a_alg_frozen, pending_q.alg |=> $stable(shadow_alg), clk_i, rst_ni)
  `OL_ASSERT(a_run_frozen, pending_q.run |=> $stable(shadow_run), clk_i, rst_ni)
  `OL_ASSERT(a_window_frozen, pending_q.window |=> $stable(shadow_q.soft_repair), clk_i, rst_ni)

  // Active copies change only at their boundary
  `OL_ASSERT(a_power_boundary, !(pending_q.power && apply_i.power) |=> $stable(active_power),
             clk_i, rst_ni)
  `OL_ASSERT(a_alg_boundary, !(pending_q.alg && apply_i.alg) |=> $stable(active_alg), clk_i, rst_ni)
  `OL_ASSERT(a_run_boundary, !(pending_q.run && apply_i.run) |=> $stable(active_run), clk_i, rst_ni)
  `OL_ASSERT(a_window_boundary, !(pending_q.window && apply_i.window) |=> $stable
                                (active_q.soft_repair), clk_i, rst_ni)
  `OL_ASSERT(a_one_write, $onehot0({budget_we_i, alg_we_i, mode_we_i, soft_repair_we_i,
                                    ret_delay_we_i, mem_cfg_we_i, commit_i}), clk_i, rst_ni)
  `OL_COVER(c_commit_apply_same_cycle, commit_i && |(pending_q & apply_i), clk_i, rst_ni)

endmodule
