// Top-level testbench of ol_lbist

module tb_lbist #(
  parameter int unsigned CHAINS = 64,
  parameter int unsigned CHANNELS = 4
);
  timeunit 1ns;
  timeprecision 1ps;

  localparam realtime CLK_PERIOD = 15.625ns;
  localparam realtime CLK_HIGH = 7.812ns;
  localparam realtime CLK_LOW = 7.813ns;
  localparam realtime TCK_PERIOD = 62.5ns;

  // Clocks and resets
  logic clk = 1'b0;
  logic rst_n;
  logic tck = 1'b0;
  logic trst_n;
  bit tck_running = 1'b0;
  realtime tck_period = TCK_PERIOD;

  // Both resets fall from X at time zero, so the asynchronous resets see an edge. A declaration
  // with an initial value gives none, and a random start state then survives the reset.
  initial begin
    rst_n  = 1'b0;
    trst_n = 1'b0;
  end

  initial forever begin
    #(CLK_LOW) clk = 1'b1;
    #(CLK_HIGH) clk = 1'b0;
  end

  initial begin
    wait (tck_running);
    #($urandom_range(0, 60_000) * 1ps);
    forever begin
      #(tck_period / 2) tck = 1'b1;
      #(tck_period / 2) tck = 1'b0;
    end
  end

  // DUT pins
  logic tms = 1'b1;
  logic tdi = 1'b0;
  logic tdo;
  logic tdo_en;
  logic [1:0] strap = 2'b00;

  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [11:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [3:0] pstrb = '0;
  logic [2:0] pprot = '0;
  logic pready;
  logic [31:0] prdata;
  logic pslverr;

  logic irq_done;
  logic irq_fail;

  logic test_mode;
  logic scan_clk;
  logic scan_en;
  logic [CHANNELS-1:0] channel_in;
  logic [CHANNELS-1:0] channel_out;

  logic cut_clk;
  logic cut_scan_en;
  logic [CHAINS-1:0] chain_si;
  logic [CHAINS-1:0] chain_so;

  logic iso_req;
  logic iso_ack;
  logic cut_rst_req;
  logic cut_rst_ack;
  logic cut_reset;

  // High while an external-mode session may hold the CUT, set by the tests that enter it
  logic cut_external = 1'b0;

  ol_lbist #(
    .CHAINS(CHAINS),
    .CHANNELS(CHANNELS)
  ) dut (
    .clk_i(clk),
    .rst_ni(rst_n),
    .tck_i(tck),
    .trst_ni(trst_n),
    .tms_i(tms),
    .tdi_i(tdi),
    .tdo_o(tdo),
    .tdo_en_o(tdo_en),
    .strap_i(strap),
    .psel_i(psel),
    .penable_i(penable),
    .pwrite_i(pwrite),
    .paddr_i(paddr),
    .pwdata_i(pwdata),
    .pstrb_i(pstrb),
    .pprot_i(pprot),
    .pready_o(pready),
    .prdata_o(prdata),
    .pslverr_o(pslverr),
    .irq_done_o(irq_done),
    .irq_fail_o(irq_fail),
    .test_mode_i(test_mode),
    .scan_clk_i(scan_clk),
    .scan_en_i(scan_en),
    .channel_in_i(channel_in),
    .channel_out_o(channel_out),
    .cut_clk_o(cut_clk),
    .cut_scan_en_o(cut_scan_en),
    .chain_si_o(chain_si),
    .chain_so_i(chain_so),
    .iso_req_o(iso_req),
    .iso_ack_i(iso_ack),
    .cut_rst_req_o(cut_rst_req),
    .cut_rst_ack_i(cut_rst_ack)
  );

  ol_lbist_cut_model #(
    .CHAINS(CHAINS)
  ) cut (
    .clk_i(clk),
    .rst_ni(rst_n),
    .cut_clk_i(cut_clk),
    .cut_scan_en_i(cut_scan_en),
    .chain_si_i(chain_si),
    .chain_so_o(chain_so),
    .iso_req_i(iso_req),
    .iso_ack_i(iso_ack),
    .cut_rst_req_i(cut_rst_req),
    .cut_rst_ack_i(cut_rst_ack),
    .cut_reset_i(cut_reset),
    .external_i(cut_external)
  );

  ol_lbist_soc_model soc (
    .clk_i(clk),
    .rst_ni(rst_n),
    .iso_req_i(iso_req),
    .iso_ack_o(iso_ack),
    .cut_rst_req_i(cut_rst_req),
    .cut_rst_ack_o(cut_rst_ack),
    .cut_reset_o(cut_reset)
  );

  ol_lbist_tester #(
    .CHANNELS(CHANNELS)
  ) tester (
    .test_mode_o(test_mode),
    .scan_clk_o(scan_clk),
    .scan_en_o(scan_en),
    .channel_in_o(channel_in),
    .channel_out_i(channel_out)
  );

  // Handshake waits and interrupt rises, for the run-time figure. Pins are read at the rising
  // edge before any register changes, so a request or irq_done_o read high at edge k first rose
  // at edge k-1, and an acknowledge read high at edge k is sampled there.
  longint iso_rise_edge = -1;
  longint rst_rise_edge = -1;
  longint handshake_wait = 0;
  longint done_rise_edge = -1;
  logic iso_req_before = 1'b0;
  logic rst_req_before = 1'b0;
  logic irq_done_before = 1'b0;

  always @(posedge clk) begin
    longint k;
    k = cycle_now();
    if (iso_req === 1'b1 && iso_req_before !== 1'b1) iso_rise_edge = k - 1;
    if (iso_rise_edge >= 0 && iso_ack === 1'b1) begin
      handshake_wait += k - iso_rise_edge;
      iso_rise_edge = -1;
    end
    if (cut_rst_req === 1'b1 && rst_req_before !== 1'b1) rst_rise_edge = k - 1;
    if (rst_rise_edge >= 0 && cut_rst_ack === 1'b1) begin
      handshake_wait += k - rst_rise_edge;
      rst_rise_edge = -1;
    end
    if (irq_done === 1'b1 && irq_done_before !== 1'b1) done_rise_edge = k - 1;
    iso_req_before = iso_req;
    rst_req_before = cut_rst_req;
    irq_done_before = irq_done;
  end

  // Registers, JTAG, resets and the reference model
  longint rst_release_cycle = 0;
  longint watchdog_limit = 400_000;
  int unsigned test_seed = 1;

  `include "ol_lbist_host.svh"
  `include "ol_lbist_selftest_tests.svh"
  `include "ol_lbist_control_tests.svh"
  `include "ol_lbist_ext_tests.svh"
  `include "ol_lbist_cov_tests.svh"

  // Watchdog
  initial forever begin
    #(CLK_PERIOD * 1000);
    if (cycle_now() > watchdog_limit) begin
      tb_fail($sformatf("watchdog: test still running after %0d cycles", watchdog_limit));
      $finish;
    end
  end

  // Test selection
  initial begin
    string test_name;
    bit found;

    if (!$value$plusargs("test=%s", test_name)) test_name = "st_smoke";
    if (!$value$plusargs("seed=%d", test_seed)) test_seed = 1;
    void'($urandom(test_seed));
    $display("test %s, seed %0d, CHAINS %0d, CHANNELS %0d", test_name, test_seed, CHAINS,
             CHANNELS);
    strap = 2'($urandom);
    tck_period = TCK_PERIOD + $urandom_range(0, 400) * 1ps;
    tck_running = 1'b1;

    #1ns;
    run_selftest_test(test_name, found);
    if (!found) run_control_test(test_name, found);
    if (!found) run_ext_test(test_name, found);
    if (!found) run_cov_test(test_name, found);
    if (!found) tb_fail($sformatf("unknown test %s", test_name));

    if (cut.errors != 0) tb_fail($sformatf("%0d CUT pin errors", cut.errors));
    if (jtag_bad_tdo_en != 0)
      tb_fail($sformatf("tdo_en_o low in %0d shift cycles", jtag_bad_tdo_en));
    if (fail_count == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d failures", fail_count);
    $finish;
  end

endmodule
