# =============================================================================
# vd_soft.sdc : soft scheduler on its own at 400 MHz
# =============================================================================

# Times in ps
set period 2500

create_clock -name clk -period $period [get_ports clk_i]
set_clock_uncertainty 50 [get_clocks clk]

# Lines, configuration, the issue register copy and RMW completions come from
# registers in the maps, the register file, the arbiter and the data path,
# each with its wire across the die. The candidates feed the arbiter's slot
# registers and the ready lines feed the maps.
set_input_delay  200 -clock clk [delete_from_list [all_inputs] [get_ports {clk_i rst_ni}]]
set_output_delay 400 -clock clk [all_outputs]

set_false_path -from [get_ports rst_ni]
