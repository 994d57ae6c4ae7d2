module ol_sched
  import ol_pkg::*;
#(
  parameter int unsigned NUM_MEMS = MAX_MEMS,
  parameter geom_t [MAX_MEMS-1:0] GEOM = GEOM_MIXED
) (
  input  logic                        clk_i,
  input  logic                        rst_ni,
  input  logic                        mem_rst_ni,

  // Register file
  input  cfg_t                        cfg_i,
  output apply_t                      apply_o,
  input  apply_t                      pending_i,
  input  run_cmd_t                    cmd_i,
  input  logic                        abort_i,
  input  logic [MAX_MEMS-1:0]         release_i,
  output logic                        cmd_refused_o,
  output logic                        run_active_o,
  output run_e                        run_type_o,
  output logic [2:0]                  run_pending_o,
  output verdict_e [MAX_MEMS-1:0]     verdict_o,
  output mem_state_e [MAX_MEMS-1:0]   mem_state_o,
  output logic [MAX_MEMS-1:0]         func_refused_o,

  // Collars
  output collar_ctrl_t [MAX_MEMS-1:0] collar_ctrl_o,
  input  collar_stat_t [MAX_MEMS-1:0] collar_stat_i,
  output logic                        resync_o,

  // Engine
  output logic                        run_start_o,
  output logic [MAX_MEMS-1:0]         run_mask_o,
  output logic                        march_start_o,
  output march_run_t                  march_run_o,
  output logic                        march_abort_o,
  output logic                        march_hold_o,
  output logic                        march_mask_we_o,
  output logic [MAX_MEMS-1:0]         march_mask_o,
  input  logic                        march_busy_i,
  input  logic                        march_done_i,
  input  logic                        march_at_boundary_i,
  input  logic                        march_credits_home_i,
  input  logic [MAX_MEMS-1:0]         inflight_i,
  input  logic [MAX_MEMS-1:0]         resp_idle_i,
  input  first_fail_t [MAX_MEMS-1:0]  first_fail_i,
  input  logic [MAX_MEMS-1:0]         misr_match_i,

  // Boot
  output logic                        boot_req_o,
  input  logic                        boot_busy_i,
  input  logic                        boot_done_i,

  // Events
  output logic                        done_event_o,
  output logic                        fail_event_o
);
endmodule
