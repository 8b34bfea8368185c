# Time the reset from here on. The resizer has buffered it, so its paths
# are real and the clock tree and hold repair must see them.
unset_path_exceptions -from [get_ports rst_n]
