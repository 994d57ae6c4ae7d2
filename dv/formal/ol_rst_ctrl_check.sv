// Formal checker of reset sequencing and isolation, with a proof harness for asynchronous inputs

module ol_rst_ctrl_check (
    input logic clk_i,
    input logic rst_ni,
    input logic mem_rst_ni,
    input logic ctrl_rst_no,
    input logic mem_rst_no,
    input logic ctrl_iso_o,
    input logic mem_iso_o
);

  logic powerup_n;

  assign powerup_n = rst_ni || mem_rst_ni;

  // Both inputs low since the last edge, which resets everything at once
  logic powerup_seen_q;

  always_ff @(posedge clk_i or negedge powerup_n) begin
    if (!powerup_n) begin
      powerup_seen_q <= 1'b1;
    end else begin
      powerup_seen_q <= 1'b0;
    end
  end

  // Outputs at the previous edge
  logic started_q = 1'b0;
  logic ctrl_rst_q;
  logic mem_rst_q;
  logic ctrl_iso_q;
  logic mem_iso_q;

  always_ff @(posedge clk_i) begin
    started_q  <= 1'b1;
    ctrl_rst_q <= ctrl_rst_no;
    mem_rst_q  <= mem_rst_no;
    ctrl_iso_q <= ctrl_iso_o;
    mem_iso_q  <= mem_iso_o;
  end

  // Input levels, isolation and power-up at the last four edges, newest in bit 0
  logic [3:0] ctrl_level_q;
  logic [3:0] mem_level_q;
  logic [3:0] ctrl_iso_past_q;
  logic [3:0] mem_iso_past_q;
  logic [3:0] powerup_past_q;

  always_ff @(posedge clk_i) begin
    ctrl_level_q    <= {ctrl_level_q[2:0], rst_ni};
    mem_level_q     <= {mem_level_q[2:0], mem_rst_ni};
    ctrl_iso_past_q <= {ctrl_iso_past_q[2:0], ctrl_iso_o};
    mem_iso_past_q  <= {mem_iso_past_q[2:0], mem_iso_o};
    powerup_past_q  <= {powerup_past_q[2:0], powerup_seen_q || !started_q};
  end

  // Both internal resets at once when both inputs were low, even between two edges
  a_powerup_at_once: assert property (@(posedge clk_i)
      !started_q || !powerup_seen_q ||
      (!ctrl_rst_no && ctrl_iso_o && !mem_rst_no && mem_iso_o));

  // Release at the third edge after the input rises, never earlier. The release at edge k rests
  // on the level sampled at edge k-2, which is bit 2 of the history one edge later.
  a_ctrl_release_not_early: assert property (@(posedge clk_i)
      !started_q || ctrl_rst_q || !ctrl_rst_no || ctrl_level_q[2]);
  a_mem_release_not_early: assert property (@(posedge clk_i)
      !started_q || mem_rst_q || !mem_rst_no || mem_level_q[2]);
  a_ctrl_release_due: assert property (@(posedge clk_i)
      !started_q || ctrl_rst_q || !ctrl_level_q[2] || ctrl_level_q[3] || !ctrl_iso_past_q[2] ||
      powerup_past_q[2:0] != '0 || powerup_seen_q || ctrl_rst_no);
  a_mem_release_due: assert property (@(posedge clk_i)
      !started_q || mem_rst_q || !mem_level_q[2] || mem_level_q[3] || !mem_iso_past_q[2] ||
      powerup_past_q[2:0] != '0 || powerup_seen_q || mem_rst_no);

  // Isolation before reset
  a_ctrl_iso_first: assert property (@(posedge clk_i)
      !started_q || powerup_seen_q || !ctrl_rst_q || ctrl_rst_no || ctrl_iso_q);
  a_mem_iso_first: assert property (@(posedge clk_i)
      !started_q || powerup_seen_q || !mem_rst_q || mem_rst_no || mem_iso_q);
  a_ctrl_iso_in_reset: assert property (@(posedge clk_i) ctrl_rst_no || ctrl_iso_o);
  a_mem_iso_in_reset: assert property (@(posedge clk_i) mem_rst_no || mem_iso_o);

  // Release before isolation drops
  a_ctrl_release_first: assert property (@(posedge clk_i)
      !started_q || !ctrl_iso_q || ctrl_iso_o || (ctrl_rst_q && ctrl_rst_no));
  a_mem_release_first: assert property (@(posedge clk_i)
      !started_q || !mem_iso_q || mem_iso_o || (mem_rst_q && mem_rst_no));

  c_ctrl_alone: cover property (@(posedge clk_i)
      started_q && ctrl_rst_q && !ctrl_rst_no && mem_rst_no && !powerup_seen_q);
  c_mem_alone: cover property (@(posedge clk_i)
      started_q && mem_rst_q && !mem_rst_no && ctrl_rst_no && !powerup_seen_q);
  c_ctrl_released: cover property (@(posedge clk_i)
      started_q && ctrl_iso_q && !ctrl_iso_o && !mem_iso_o);
  c_powerup_mid_run: cover property (@(posedge clk_i)
      started_q && powerup_seen_q && !ctrl_iso_q && !mem_iso_q);

endmodule

module ol_rst_ctrl_formal (
    input logic clk_i,
    input logic rst_ni,
    input logic mem_rst_ni
);

  logic ctrl_rst_no;
  logic mem_rst_no;
  logic ctrl_iso_o;
  logic mem_iso_o;

  // Inputs that meet setup and hold: none changes in the step of a rising clock edge
  logic clk_last;
  logic rst_last;
  logic mem_rst_last;

  ol_formal_step u_clk_last (
      .d(clk_i),
      .q(clk_last)
  );

  ol_formal_step u_rst_last (
      .d(rst_ni),
      .q(rst_last)
  );

  ol_formal_step u_mem_rst_last (
      .d(mem_rst_ni),
      .q(mem_rst_last)
  );

  always_comb begin
    if (clk_i && !clk_last) begin
      m_inputs_apart: assume (rst_ni == rst_last && mem_rst_ni == mem_rst_last);
    end
  end

  // Power-up with both inputs low
  logic initial_q = 1'b1;

  always_ff @(posedge clk_i) begin
    initial_q <= 1'b0;
  end

  always_comb begin
    if (initial_q) begin
      m_powerup: assume (!rst_ni && !mem_rst_ni);
    end
  end

  ol_rst_ctrl u_rst_ctrl (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .mem_rst_ni (mem_rst_ni),
      .ctrl_rst_no(ctrl_rst_no),
      .mem_rst_no (mem_rst_no),
      .por_rst_no (),
      .ctrl_iso_o (ctrl_iso_o),
      .mem_iso_o  (mem_iso_o)
  );

  ol_rst_ctrl_check u_check (.*);

endmodule
