# One unit synthesized or laid out alone. Times in picoseconds.
# Most unit inputs and outputs are flops of the neighbouring unit, so they get 300 ps for the
# wire and the other side's logic. Pins that are ports of the block keep the block's own budget
# of syn/chr_rbe.sdc instead (BLOCK PORTS below).
set clock_period 2600
set io_max 300
set io_min 50

# The block's ports take 0.4 of the period outside and a 50 ps minimum under 50 ps of hold
# uncertainty. The unit's hold uncertainty is 20 ps, so a 20 ps minimum asks the same hold.
set block_io_max [expr {0.4 * $clock_period}]
set block_io_min 20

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

# BLOCK PORTS
# chr_tex_unit is laid out as its three parts, so its request channel is timed at chr_tex_addr
# and its return channel at chr_tex_filter.
# The router gives current_design as a name, synthesis as a design object.
set design [current_design]
if {![string match chr_* $design]} {
  set design [get_name $design]
}
set block_ports {
  chr_regs       {s_axil_* irq_o}
  chr_mem_port   {m_axi_*}
  chr_dispatch   {disp_*}
  chr_order      {ret_*}
  chr_tex_unit   {req_* rsp_*}
  chr_tex_addr   {req_*}
  chr_tex_filter {rsp_*}
}
if {[dict exists $block_ports $design]} {
  foreach pattern [dict get $block_ports $design] {
    set ports [get_ports -quiet $pattern]
    if {[llength $ports] == 0} {
      error "$design has no port $pattern"
    }
    set block_inputs [all_inputs -no_clocks]
    foreach port $ports {
      if {[lsearch -exact $block_inputs $port] >= 0} {
        set_input_delay -clock core_io_clk -max $block_io_max $port
        set_input_delay -clock core_io_clk -min $block_io_min $port
      } else {
        set_output_delay -clock core_io_clk -max $block_io_max $port
        set_output_delay -clock core_io_clk -min $block_io_min $port
      }
    }
  }
}

# The reset reaches thousands of asynchronous pins and is buffered only by placement, so it is
# left untimed until then (syn/pnr_reset.tcl times it from the clock tree on).
set_false_path -from [get_ports rst_ni]
