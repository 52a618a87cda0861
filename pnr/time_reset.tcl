# Time the reset port from the resizer on, once its net is buffered
unset_path_exceptions -from [get_ports rst_n]
