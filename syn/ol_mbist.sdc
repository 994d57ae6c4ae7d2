# Olivenite-MBIST timing constraints

# clocks
create_clock -name clk_i -period 15.625 [get_ports clk_i]
create_clock -name tck_i -period 62.5 [get_ports tck_i]

# TCK comes from the tester or the JTAG host with no phase relation to the
# core clock, and the TAP crosses into the core through synchronizers only.
set_clock_groups -asynchronous -group [get_clocks clk_i] -group [get_clocks tck_i]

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
