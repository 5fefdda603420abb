`verilator_config

// The synchronizer's last flop is the block's reset and also feeds its own assertions.
lint_off -rule SYNCASYNCNET -file "*/chr_rst_sync.sv"
