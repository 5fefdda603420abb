# One unit synthesized alone. Times in picoseconds.
# Most unit inputs and outputs are flops of the neighbouring unit, so they get a 300 ps budget
# for the wire and the other side's logic, which is tighter than the block's I/O budget.
set clock_period 2600
set io_max 300
set io_min 50

create_clock -name core_clk -period $clock_period [get_ports clk_i]
set_clock_uncertainty 50 [get_clocks core_clk]

# DATA PORTS
set data_inputs [all_inputs -no_clocks]
set_input_delay -clock core_clk -max $io_max $data_inputs
set_input_delay -clock core_clk -min $io_min $data_inputs
set_output_delay -clock core_clk -max $io_max [all_outputs]
set_output_delay -clock core_clk -min $io_min [all_outputs]

set_false_path -from [get_ports rst_ni]
