// Formal checker of the register stages, with a harness of a collar behind two stages each way

module ol_stage_check #(
    parameter int unsigned WIDTH  = 1,
    parameter int unsigned STAGES = 0
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             clear_i,
    input logic [WIDTH-1:0] data_i,
    input logic [WIDTH-1:0] data_o
);

  if (STAGES == 0) begin : g_wire
    a_stage_wire: assert property (@(posedge clk_i) data_o == data_i);
  end else begin : g_pipe
    // Inputs of the last STAGES cycles, and whether a clear or reset came after each
    logic [STAGES-1:0][WIDTH-1:0] past_data_q;
    logic [STAGES-1:0]            past_void_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        past_data_q <= '0;
        past_void_q <= '1;
      end else begin
        past_data_q[0] <= data_i;
        past_void_q[0] <= clear_i;
        for (int unsigned stage = 1; stage < STAGES; stage++) begin
          past_data_q[stage] <= past_data_q[stage-1];
          past_void_q[stage] <= past_void_q[stage-1] || clear_i;
        end
      end
    end

    a_stage_delay: assert property (@(posedge clk_i) disable iff (!rst_ni)
        data_o == (past_void_q[STAGES-1] ? '0 : past_data_q[STAGES-1]));
  end

endmodule

module ol_stage_formal
  import ol_pkg::*;
(
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  resync_i,
    input test_op_t              op_i,
    input logic                  func_req_i,
    input logic                  func_we_i,
    input logic [MAX_ADDR_W-1:0] func_addr_i,
    input logic [MAX_DATA_W-1:0] func_wdata_i,
    input logic [MAX_DATA_W-1:0] func_bmask_i,
    input logic [MAX_DATA_W-1:0] mem_dout_i,
    input collar_ctrl_t          ctrl_free_i,
    input logic                  chain_update_i
);

  localparam int unsigned STAGES = 2;
  localparam int unsigned COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned OUT_W = COUNT_W + 1;
  localparam geom_t GEOM = '{
      addr_bits: 4'd8,
      data_width: 7'd8,
      col_bits: 2'd1,
      req_stages: 2'(STAGES),
      rsp_stages: 2'(STAGES)
  };

  collar_req_t  req_sent;
  collar_req_t  req_staged;
  collar_ret_t  ret_collar;
  collar_ret_t  ret_staged;
  collar_stat_t stat;
  logic         unused_outputs;

  // Resync travels to the collar beside the ops, as in the top, and clears the return stages at
  // once.
  always_comb begin
    req_sent.op = op_i;
    req_sent.ctrl = ctrl_free_i;
    req_sent.ctrl.resync = resync_i;
  end

  // Reset in the first cycle
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  m_reset_first: assume property (@(posedge clk_i) !init_q || !rst_ni);

  ol_stage #(
      .WIDTH ($bits(collar_req_t)),
      .STAGES(STAGES)
  ) u_req_stage (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(1'b0),
      .data_i (req_sent),
      .data_o (req_staged)
  );

  ol_collar #(
      .MEM_INDEX(0),
      .GEOM     (GEOM)
  ) u_collar (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .ctrl_reset_i  (1'b0),
      .func_req_i    (func_req_i),
      .func_we_i     (func_we_i),
      .func_addr_i   (func_addr_i),
      .func_wdata_i  (func_wdata_i),
      .func_bmask_i  (func_bmask_i),
      .func_ready_o  (),
      .func_rvalid_o (),
      .func_err_o    (),
      .func_rdata_o  (),
      .mem_men_o     (),
      .mem_wen_o     (),
      .mem_ren_o     (),
      .mem_addr_o    (),
      .mem_din_o     (),
      .mem_bm_o      (),
      .mem_dout_i    (mem_dout_i),
      .mem_repair_o  (),
      .op_i          (req_staged.op),
      .ret_o         (ret_collar),
      .ctrl_i        (req_staged.ctrl),
      .stat_o        (stat),
      .chain_i       ('0),
      .chain_data_i  (1'b0),
      .chain_data_o  (),
      .chain_update_i(chain_update_i)
  );

  ol_stage #(
      .WIDTH ($bits(collar_ret_t)),
      .STAGES(STAGES)
  ) u_rsp_stage (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(resync_i),
      .data_i (ret_collar),
      .data_o (ret_staged)
  );

  assign unused_outputs = ^{stat, ret_staged.valid, ret_staged.fence, ret_staged.data};

  ol_stage_check #(
      .WIDTH ($bits(collar_req_t)),
      .STAGES(STAGES)
  ) u_req_check (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(1'b0),
      .data_i (req_sent),
      .data_o (req_staged)
  );

  ol_stage_check #(
      .WIDTH ($bits(collar_ret_t)),
      .STAGES(STAGES)
  ) u_rsp_check (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(resync_i),
      .data_i (ret_collar),
      .data_o (ret_staged)
  );

  // Credit discipline of the engine, counted on its side of the stages
  logic               sent;
  logic [OUT_W-1:0]   outstanding_q;

  assign sent = op_i.valid && op_i.mask[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
    end else if (resync_i) begin
      outstanding_q <= '0;
    end else begin
      outstanding_q <= outstanding_q + OUT_W'(sent) - OUT_W'(ret_staged.credit);
    end
  end

  // A resync lasts RESYNC_CYCLES, and the engine's first op after it leaves two cycles after its
  // last cycle, as in the top.
  localparam int unsigned RUN_W = $clog2(RESYNC_CYCLES + 1);

  logic             resync_prev_q;
  logic [RUN_W-1:0] resync_run_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resync_prev_q <= 1'b0;
      resync_run_q  <= '0;
    end else begin
      resync_prev_q <= resync_i;
      if (!resync_i) begin
        resync_run_q <= '0;
      end else if (resync_run_q != RUN_W'(RESYNC_CYCLES)) begin
        resync_run_q <= resync_run_q + 1'b1;
      end
    end
  end

  m_resync_length: assume property (@(posedge clk_i) disable iff (!rst_ni)
      !(resync_prev_q && !resync_i) || resync_run_q == RUN_W'(RESYNC_CYCLES));
  m_op_credit: assume property (@(posedge clk_i) disable iff (!rst_ni)
      !sent || (outstanding_q < OUT_W'(QUEUE_DEPTH) && !resync_i && !resync_prev_q));
  m_op_kind: assume property (@(posedge clk_i) disable iff (!rst_ni)
      !sent || op_i.kind inside {OP_WRITE, OP_READ, OP_READ_RAW, OP_FENCE});

  a_staged_credit: assert property (@(posedge clk_i) disable iff (!rst_ni)
      !ret_staged.credit || resync_i || outstanding_q != '0);
  a_staged_queue: assert property (@(posedge clk_i) disable iff (!rst_ni)
      u_collar.count_q <= COUNT_W'(QUEUE_DEPTH));

  c_staged_full: cover property (@(posedge clk_i) disable iff (!rst_ni)
      u_collar.count_q == COUNT_W'(QUEUE_DEPTH));
  c_staged_busy: cover property (@(posedge clk_i) disable iff (!rst_ni)
      outstanding_q == OUT_W'(QUEUE_DEPTH) && ret_staged.credit);

endmodule
