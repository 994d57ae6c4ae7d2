# Olivenite lockstep timing constraints

# clock
create_clock -name clk_i -period 15.625 [get_ports clk_i]

# port groups
# Both cores run on clk_i beside the block. Everything else faces the SoC: the reset, both SoC
# ports, the interrupt lines, the APB slave, irq_o and the alarms.
set core_inputs [get_ports {p_*_i s_*_i}]
set core_outputs [get_ports {p_*_o s_*_o p_rst_no s_rst_no}]
set soc_inputs [delete_from_list [all_inputs -no_clocks] $core_inputs]
set soc_outputs [delete_from_list [all_outputs] $core_outputs]

# port delays
# As for the other blocks, the max delays give the logic outside the block 30% of the period
# and leave 70% to ours. The min delays are 0, as if the outside register sat right at the port,
# so hold is checked against the shortest outside path.
set_input_delay -max 4.6875 -clock clk_i $core_inputs
set_input_delay -min 0 -clock clk_i $core_inputs
set_output_delay -max 4.6875 -clock clk_i $core_outputs
set_output_delay -min 0 -clock clk_i $core_outputs

# rst_ni only reaches the clears of the reset synchronizer. We time its release like any other
# SoC input rather than cut it, which is stricter than the synchronizer needs.
set_input_delay -max 4.6875 -clock clk_i $soc_inputs
set_input_delay -min 0 -clock clk_i $soc_inputs
set_output_delay -max 4.6875 -clock clk_i $soc_outputs
set_output_delay -min 0 -clock clk_i $soc_outputs
