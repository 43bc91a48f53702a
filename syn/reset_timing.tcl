# rst_n gets the data inputs' budget once placement has buffered its tree, so the recovery and removal checks
# see a real tree rather than one unbuffered net of every register
set ::sta_recovery_removal_checks_enabled 1
set reset_port [get_ports -quiet rst_n]
if {[llength $reset_port] == 0} {
  error "reset_timing: no rst_n port"
}
set_input_delay -clock clk -max 375 $reset_port
set_input_delay -clock clk -min 20 $reset_port
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $reset_port
