# Olivenite logic BIST timing constraints

# clocks
create_clock -name clk_i -period 15.625 [get_ports clk_i]
create_clock -name scan_clk_i -period 31.25 [get_ports scan_clk_i]
create_clock -name tck_i -period 62.5 [get_ports tck_i]

# test clock
# The multiplexer passes either clk_i, through the fast gate, or scan_clk_i, so its output
# carries one generated clock of each. Only one of them is ever on the net, because a single
# cell drives it, so the two are physically exclusive and no path between them is timed.
set test_mux_out [get_pins u_occ.u_test_mux.u_cell/X]
create_generated_clock -name test_clk_fast -source [get_ports clk_i] -master_clock clk_i \
  -divide_by 1 $test_mux_out
create_generated_clock -name test_clk_scan -source [get_ports scan_clk_i] \
  -master_clock scan_clk_i -divide_by 1 -add $test_mux_out
set_clock_groups -physically_exclusive -group test_clk_fast -group test_clk_scan

# The CUT gate and the datapath gate only pass or stop pulses of the test clock, without a
# change of period or phase. We let both test clocks propagate through them to cut_clk_o and
# the datapath registers rather than declare the same clocks again at their outputs.

# synchronizers
# test_mode_i and the two acknowledges, and scan_en_i with the scan_clk_i edge toggle, reach
# clk_i only through two-flop synchronizers, so the D pins of their first flops are not timed.
# Their reset pins and the path to the second flops are.
set_false_path -to [get_pins -hierarchical {u_in_sync.meta_q*/D u_occ.u_sync.meta_q*/D}]

# TAP crossing
# As in ol_mbist, the access word and the returned data cross without a synchronizer, because
# the handshake holds them steady until they are sampled. They are bounded to one clk_i period
# with clock latency left out.
set tap_access_cells [get_cells -hierarchical {*u_tap.write_q* *u_tap.addr_q* *u_tap.wdata_q*}]
set tap_request_cells [get_cells -hierarchical *u_tap.host_req_q*]
set tap_result_cells [get_cells -hierarchical {*u_tap.core_error_q* *u_tap.core_rdata_q*}]
set tap_status_cells [get_cells -hierarchical {*u_tap.error_q* *u_tap.rdata_q*}]

set_max_delay 15.625 -ignore_clock_latency -from $tap_access_cells -to $tap_request_cells
set_max_delay 15.625 -ignore_clock_latency -from $tap_result_cells -to $tap_status_cells

# The request and the acknowledge reach the D pin of their synchronizer's first flop at any
# point of the capturing clock's cycle, and the core reset is released at the reset pin of the
# first flop of the TCK reset synchronizer at any point of a TCK cycle. Only these pins are cut,
# as in ol_mbist.
set tap_sync_data_pins [get_pins -hierarchical {*u_tap.u_req_sync.meta_q*/D *u_tap.u_ack_sync.meta_q*/D}]
set tap_sync_reset_pins [get_pins -hierarchical *u_tap.u_rst_sync.meta_q*/RESET_B]

set_false_path -to $tap_sync_data_pins
set_false_path -to $tap_sync_reset_pins

# external mode crossings
# Each bound below is one clk_i period with clock latency left out, like the TAP rule, so the
# paths stay checked in synthesis and layout. The protocol leaves them far more time.
set load_toggle_cells [get_cells -hierarchical u_occ.toggle_q*]
set datapath_setup_cells [get_cells -hierarchical {u_regs.g_mask* u_regs.cfg_q* u_seq.seed_q* \
  u_occ.edge_q* u_occ.ext_active_q*}]

# The load toggle changes when a capture window opens, and the datapath reads it at the first
# scan_clk_i edge after the tester raises scan_en_i again, at least 12 periods of scan_clk_i
# after the fall that opened the window.
set_max_delay 15.625 -ignore_clock_latency -from $load_toggle_cells -to [get_clocks test_clk_scan]

# The mask, the chain length, the mode bit and the self-test controls (dp_ctrl_o at zero, the
# seed) hold still while the tester shifts. The tester writes the mask and the configuration
# only with scan_clk_i stopped, and the mode changes only with scan_en_i low, before the tester
# sees EXT.ACTIVE over the TAP.
set_max_delay 15.625 -ignore_clock_latency -from $datapath_setup_cells \
  -to [get_clocks test_clk_scan]

# The gates take scan_en_i only while the multiplexer selects scan_clk_i, and the tester holds
# it low for every capture window, which is when test_clk_fast reaches the gates and the CUT in
# external mode. Outside external mode the tester pins are ignored.
set_max_delay 15.625 -ignore_clock_latency -from [get_ports scan_en_i] \
  -to [get_clocks test_clk_fast]
# For the same reason no capture on test_clk_fast can see scan_en_i change, so the hold check
# of this pair, which sets the fall of scan_clk_i against the rise of clk_i, holds nothing.
set_false_path -hold -from [get_ports scan_en_i] -to [get_clocks test_clk_fast]

# The MISR steps only in self-test mode, where the lane register runs on test_clk_fast, a gated
# clk_i. In external mode the lane register runs on test_clk_scan and the MISR holds, so that
# crossing carries nothing and is not timed.
set_false_path -from [get_clocks test_clk_scan] -to [get_cells -hierarchical u_misr.*_q*]

# port groups
set jtag_inputs [get_ports {tms_i tdi_i trst_ni}]
set jtag_outputs [get_ports {tdo_o tdo_en_o}]
set tester_inputs [get_ports channel_in_i]
set tester_outputs [get_ports channel_out_o]
set cut_inputs [get_ports chain_so_i]
set cut_outputs [get_ports {chain_si_o cut_scan_en_o}]
set core_inputs [delete_from_list [all_inputs -no_clocks] \
  [concat $jtag_inputs $tester_inputs $cut_inputs [get_ports scan_en_i]]]
set core_outputs [delete_from_list [all_outputs] \
  [concat $jtag_outputs $tester_outputs $cut_outputs [get_ports cut_clk_o]]]

# port delays
# The max delays give the logic outside the block 30% of each period and leave 70% to ours.
# The min delays are 0, as if the outside register sat right at the port.
set_input_delay -max 4.6875 -clock clk_i $core_inputs
set_input_delay -min 0 -clock clk_i $core_inputs
set_output_delay -max 4.6875 -clock clk_i $core_outputs
set_output_delay -min 0 -clock clk_i $core_outputs

set_input_delay -max 18.75 -clock tck_i $jtag_inputs
set_input_delay -min 0 -clock tck_i $jtag_inputs
set_output_delay -max 18.75 -clock tck_i $jtag_outputs
set_output_delay -min 0 -clock tck_i $jtag_outputs

# tester
# scan_en_i changes only while scan_clk_i is low, so it is launched by the falling edge and
# the outside takes 30% of that low phase.
set_input_delay -max 9.375 -clock scan_clk_i $tester_inputs
set_input_delay -min 0 -clock scan_clk_i $tester_inputs
set_output_delay -max 9.375 -clock scan_clk_i $tester_outputs
set_output_delay -min 0 -clock scan_clk_i $tester_outputs
set_input_delay -max 4.6875 -clock scan_clk_i -clock_fall [get_ports scan_en_i]
set_input_delay -min 0 -clock scan_clk_i -clock_fall [get_ports scan_en_i]

# CUT
# The CUT's chains run on cut_clk_o, so their ports are timed on both test clocks.
set_input_delay -max 4.6875 -clock test_clk_fast $cut_inputs
set_input_delay -min 0 -clock test_clk_fast $cut_inputs
set_input_delay -max 9.375 -clock test_clk_scan -add_delay $cut_inputs
set_input_delay -min 0 -clock test_clk_scan -add_delay $cut_inputs
set_output_delay -max 4.6875 -clock test_clk_fast $cut_outputs
set_output_delay -min 0 -clock test_clk_fast $cut_outputs
set_output_delay -max 9.375 -clock test_clk_scan -add_delay $cut_outputs
set_output_delay -min 0 -clock test_clk_scan -add_delay $cut_outputs
