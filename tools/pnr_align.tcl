# Hook of the layout flow: the port clock of the SDC follows the clock tree's latency from here
# on, as the neighbours' registers sit on the same tree.
align_virtual_clocks -follow
