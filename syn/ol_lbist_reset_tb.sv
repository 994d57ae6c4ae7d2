// Reset from unknown state for the synthesized netlist of ol_lbist

module ol_lbist_reset_tb;
  import ol_pkg::*;

  localparam int unsigned CHAINS = `OL_GATE_CHAINS;
  localparam int unsigned CHANNELS = `OL_GATE_CHANNELS;
  localparam int unsigned RESET_CYCLES = 16;
  localparam int unsigned CHECK_CYCLES = 400;

  logic clk = 1'b0;
  logic scan_clk = 1'b0;
  logic tck = 1'b0;
  logic rst_n = 1'b0;
  logic trst_n = 1'b0;

  always #7.8125 clk = ~clk;
  always #15.625 scan_clk = ~scan_clk;
  always #31.25 tck = ~tck;

  // Outputs
  logic                  tdo;
  logic                  tdo_en;
  logic                  pready;
  logic [REG_DATA_W-1:0] prdata;
  logic                  pslverr;
  logic                  irq_done;
  logic                  irq_fail;
  logic [  CHANNELS-1:0] channel_out;
  logic                  cut_clk;
  logic                  cut_scan_en;
  logic [    CHAINS-1:0] chain_si;
  logic                  iso_req;
  logic                  cut_rst_req;

  // Handshakes
  // The acknowledges follow the requests one clock later, so the reset sequence that starts at
  // the release runs to its end within the check.
  logic iso_ack = 1'b0;
  logic cut_rst_ack = 1'b0;

  always @(posedge clk) begin
    iso_ack <= iso_req;
    cut_rst_ack <= cut_rst_req;
  end

  ol_lbist u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .tck_i        (tck),
      .trst_ni      (trst_n),
      .tms_i        (1'b1),
      .tdi_i        (1'b0),
      .tdo_o        (tdo),
      .tdo_en_o     (tdo_en),
      .strap_i      (2'b00),
      .psel_i       (1'b0),
      .penable_i    (1'b0),
      .pwrite_i     (1'b0),
      .paddr_i      ('0),
      .pwdata_i     ('0),
      .pstrb_i      ('0),
      .pprot_i      ('0),
      .pready_o     (pready),
      .prdata_o     (prdata),
      .pslverr_o    (pslverr),
      .irq_done_o   (irq_done),
      .irq_fail_o   (irq_fail),
      .test_mode_i  (1'b0),
      .scan_clk_i   (scan_clk),
      .scan_en_i    (1'b0),
      .channel_in_i ('0),
      .channel_out_o(channel_out),
      .cut_clk_o    (cut_clk),
      .cut_scan_en_o(cut_scan_en),
      .chain_si_o   (chain_si),
      .chain_so_i   ('0),
      .iso_req_o    (iso_req),
      .iso_ack_i    (iso_ack),
      .cut_rst_req_o(cut_rst_req),
      .cut_rst_ack_i(cut_rst_ack)
  );

  // Outputs under check
  // The interface gives every output but tdo_o a value in reset, so all of them are checked,
  // and cut_clk_o in both phases of clk_i.
  logic [8:0] controls;
  logic [REG_DATA_W+CHANNELS+CHAINS-1:0] data;

  assign controls = {
    tdo_en, pready, pslverr, irq_done, irq_fail, cut_clk, cut_scan_en, iso_req, cut_rst_req
  };
  assign data = {prdata, channel_out, chain_si};

  int unsigned errors = 0;

  task automatic check(int unsigned cycle, string phase);
    if ($isunknown(controls) || $isunknown(data)) begin
      errors++;
      $error("cycle %0d after reset, clock %s: unknown output, controls %b, data %h", cycle, phase,
             controls, data);
    end
  endtask

  bit sequence_done = 1'b0;

  initial begin
    repeat (RESET_CYCLES) @(posedge clk);
    for (int unsigned cycle = 0; cycle < CHECK_CYCLES; cycle++) begin
      @(negedge clk);
      if (cycle == 1) begin
        rst_n = 1'b1;
        trst_n = 1'b1;
      end
      check(cycle, "low");
      @(posedge clk);
      #1;
      check(cycle, "high");
      if (cycle > 1 && iso_req === 1'b0 && cut_rst_req === 1'b0) sequence_done = 1'b1;
    end

    // The reset sequence ends with both requests low.
    if (!sequence_done) begin
      errors++;
      $error("the reset sequence did not end within %0d cycles", CHECK_CYCLES);
    end
    if (errors == 0) begin
      $display("TEST PASSED: outputs known for %0d cycles from the end of reset", CHECK_CYCLES);
    end
    $finish;
  end

endmodule
