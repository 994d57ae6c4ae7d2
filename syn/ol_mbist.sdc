# Olivenite-MBIST timing constraints

# clocks
create_clock -name clk_i -period 15.625 [get_ports clk_i]
create_clock -name tck_i -period 62.5 [get_ports tck_i]

# TAP crossing
# The access word and the returned data cross without a synchronizer, because
# the handshake holds them steady until they are sampled.
# They are bounded to one clk_i period with clock latency left out. Any other
# path between the clocks is timed as if they were related, so it shows up in
# the reports.
set tap_access_cells [get_cells -hierarchical {*u_tap.write_q* *u_tap.addr_q* *u_tap.wdata_q*}]
set tap_request_cells [get_cells -hierarchical *u_tap.host_req_q*]
set tap_result_cells [get_cells -hierarchical {*u_tap.core_error_q* *u_tap.core_rdata_q*}]
set tap_status_cells [get_cells -hierarchical {*u_tap.error_q* *u_tap.rdata_q*}]

set_max_delay 15.625 -ignore_clock_latency -from $tap_access_cells -to $tap_request_cells
set_max_delay 15.625 -ignore_clock_latency -from $tap_result_cells -to $tap_status_cells

# TAP synchronizers
# The request and the acknowledge reach the D pin of their synchronizer's
# first flop at any point of the capturing clock's cycle, and the core reset
# is released at the reset pin of the first flop of the TCK reset synchronizer
# at any point of a TCK cycle. Only these pins are cut. The second flops, the
# path between the two flops and every other reset pin stay timed.
set tap_sync_data_pins [get_pins -hierarchical {*u_tap.u_req_sync.meta_q*/D *u_tap.u_ack_sync.meta_q*/D}]
set tap_sync_reset_pins [get_pins -hierarchical *u_tap.u_rst_sync.meta_q*/RESET_B]

set_false_path -to $tap_sync_data_pins
set_false_path -to $tap_sync_reset_pins

# port groups
set jtag_inputs [get_ports {tms_i tdi_i trst_ni}]
set jtag_outputs [get_ports {tdo_o tdo_en_o}]
set core_inputs [delete_from_list [all_inputs -no_clocks] $jtag_inputs]
set core_outputs [delete_from_list [all_outputs] $jtag_outputs]

# port delays
# The max delays give the logic outside the block 30% of each period and
# leave 70% to ours. The min delays are 0, as if the outside register sat
# right at the port, so hold is checked against the shortest outside path.
set_input_delay -max 4.6875 -clock clk_i $core_inputs
set_input_delay -min 0 -clock clk_i $core_inputs
set_output_delay -max 4.6875 -clock clk_i $core_outputs
set_output_delay -min 0 -clock clk_i $core_outputs

set_input_delay -max 18.75 -clock tck_i $jtag_inputs
set_input_delay -min 0 -clock tck_i $jtag_inputs
set_output_delay -max 18.75 -clock tck_i $jtag_outputs
set_output_delay -min 0 -clock tck_i $jtag_outputs
