# The reset tree is built in placement, so its paths are timed from there on.
unset_path_exceptions -from [get_ports rst_n]
