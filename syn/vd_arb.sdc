# =============================================================================
# vd_arb.sdc : scheduling core on its own at 400 MHz
# =============================================================================

# Times in ps
set period 2500

create_clock -name clk -period $period [get_ports clk_i]
set_clock_uncertainty 50 [get_clocks clk]

# Candidates and configuration come from registers in the front ends and the
# register file. Every output is a register, the issue register copies and
# the counter copy, whose wires reach the consumers across the die.
set_input_delay  200 -clock clk [delete_from_list [all_inputs] [get_ports {clk_i rst_ni}]]
set_output_delay 400 -clock clk [all_outputs]

set_false_path -from [get_ports rst_ni]
