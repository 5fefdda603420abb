# Times in picoseconds, the unit of the ASAP7 libraries.
set clock_period 2600
set io_max [expr {0.4 * $clock_period}]
set io_min 50

create_clock -name core_clk -period $clock_period [get_ports clk_i]
set_clock_uncertainty 50 [get_clocks core_clk]

# DATA PORTS
set data_inputs [all_inputs -no_clocks]
set_input_delay -clock core_clk -max $io_max $data_inputs
set_input_delay -clock core_clk -min $io_min $data_inputs
set_output_delay -clock core_clk -max $io_max [all_outputs]
set_output_delay -clock core_clk -min $io_min [all_outputs]

# The reset input only feeds the reset synchronizer's asynchronous pins.
set_false_path -from [get_ports rst_ni]
