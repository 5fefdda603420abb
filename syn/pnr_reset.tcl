# Placement has buffered the reset by now, so its recovery and removal checks are timed
# from here on at the input delays of syn/chr_unit.sdc.
unset_path_exceptions -from [get_ports rst_ni]
