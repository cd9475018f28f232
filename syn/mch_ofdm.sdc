# Timing constraints of both builds (ASAP7, times in picoseconds)
set clk_period 2222
create_clock -name clk -period $clk_period [get_ports clk]
# Setup keeps 50 ps for the clock's period jitter and margin. A hold check launches and
# captures on the same edge, so jitter drops out of it, and after clock tree synthesis the
# timer sees the tree's own skew. The 20 ps left for hold cover the variation between the
# clock arrivals of two registers that the timer does not derate, several percent of the
# tree's insertion delay at the fast corner.
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold 20 [get_clocks clk]

# Ports are registered on both sides of the boundary, so each side may take 40 % of the period.
set io_max [expr {0.4 * $clk_period}]
set io_min 20
set inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -max $io_max -clock clk $inputs
set_input_delay -min $io_min -clock clk $inputs
set_output_delay -max $io_max -clock clk [all_outputs]
set_output_delay -min $io_min -clock clk [all_outputs]

# The top's rst_n is asynchronous and reaches only the two registers of the
# reset synchronizer, so that path is not timed. Everything behind the
# synchronizer is released on a clock edge. A unit's rst_n is that released
# reset, so it keeps the port delays above and is timed into every data pin
# and, as recovery and removal, into every asynchronous reset pin.
set reset_port [get_ports -quiet rst_n]
set reset_synchronizer [get_cells -quiet u_rst_sync.sync_q*]
if {[llength $reset_port] > 0 && [llength $reset_synchronizer] > 0} {
  set_false_path -from $reset_port -to $reset_synchronizer
}
