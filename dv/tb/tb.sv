// Top-level testbench of ol_mbist

module tb #(
  parameter int unsigned NUM_MEMS = 16
);
  timeunit 1ns;
  timeprecision 1ps;

  import ol_tb_pkg::*;

  logic clk = 1'b0;

  initial forever begin
    #(CLK_LOW) clk = 1'b1;
    #(CLK_HIGH) clk = 1'b0;
  end

  // The instance drives its own JTAG pins, so its TAP outputs stay unconnected here
  ol_tb_node #(
    .NUM_MEMS(NUM_MEMS),
    .INDEX(0),
    .CHAINED(1'b0)
  ) node (
    .clk_i(clk),
    .tck_i(1'b0),
    .tms_i(1'b1),
    .tdi_i(1'b0),
    .tdo_o(),
    .tdo_en_o()
  );

  // Watchdog
  initial forever begin
    #(CLK_PERIOD * 1000);
    if (cycle_now() > node.watchdog_limit) begin
      tb_fail($sformatf("watchdog: test still running after %0d cycles", node.watchdog_limit));
      $finish;
    end
  end

  // Test selection
  initial begin
    string test_name;
    int unsigned seed;

    if (!$value$plusargs("test=%s", test_name)) test_name = "march_cm_basic";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    node.test_seed = seed;
    $display("test %s, seed %0d, NUM_MEMS %0d", test_name, seed, NUM_MEMS);

    #1ns;
    node.tb_setup();
    node.run_test(test_name);

    if (fail_count == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d failures", fail_count);
    $finish;
  end

endmodule
