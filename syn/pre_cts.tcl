# Time the reset once placement has buffered its tree
unset_path_exceptions -from [get_ports rst_n]
