# The reset net was buffered by the placement's repair, so its recovery and
# removal checks count from here on.
unset_path_exceptions -from [get_ports rst_n]
