# Clock port in the middle of the bottom edge
set die [ord::get_die_area]
set middle [expr {([lindex $die 0] + [lindex $die 2]) / 2.0}]
set_io_pin_constraint -pin_names {clk} -region "bottom:[expr {$middle - 4}]-[expr {$middle + 4}]"
