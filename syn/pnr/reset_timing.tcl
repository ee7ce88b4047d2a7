# Reset timing after placement

# Give the reset the budget of the data inputs now that its tree is buffered. Datapath sub-units
# without a reset port skip this.
set reset_port [get_ports -quiet rst_n]
if {[llength $reset_port] > 0} {
  set_input_delay -clock clk -max 333 $reset_port
  set_input_delay -clock clk -min 33 $reset_port
  set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $reset_port
  puts "layout: reset timed from CTS on"
} else {
  puts "layout: no reset port"
}
