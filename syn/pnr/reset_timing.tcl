# the reset tree exists from placement on, so its recovery and removal are timed again
unset_path_exceptions -from [get_ports rst_ni]
