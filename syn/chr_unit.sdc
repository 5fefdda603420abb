# One unit synthesized or laid out alone. Times in picoseconds.
# Most unit inputs and outputs are flops of the neighbouring unit, so they get a 300 ps budget
# for the wire and the other side's logic, which is tighter than the block's I/O budget.
set clock_period 2600
set io_max 300
set io_min 50

create_clock -name core_clk -period $clock_period [get_ports clk_i]

# The neighbours' flops sit on the same clock tree. Port delays are given against a virtual
# clock so that layout can give it the tree's latency once the tree is built.
create_clock -name core_io_clk -period $clock_period

# Jitter shifts one edge against the next and so counts for setup only. The hold figure is the
# skew reserve between registers of one edge.
set_clock_uncertainty -setup 50 [get_clocks {core_clk core_io_clk}]
set_clock_uncertainty -hold 20 [get_clocks {core_clk core_io_clk}]

# PORTS
set data_inputs [all_inputs -no_clocks]
set_input_delay -clock core_io_clk -max $io_max $data_inputs
set_input_delay -clock core_io_clk -min $io_min $data_inputs
set_output_delay -clock core_io_clk -max $io_max [all_outputs]
set_output_delay -clock core_io_clk -min $io_min [all_outputs]

# The reset reaches thousands of asynchronous pins and is buffered only by placement, so it is
# left untimed until then (syn/pnr_reset.tcl times it from the clock tree on).
set_false_path -from [get_ports rst_ni]
