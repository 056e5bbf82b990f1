# Timing constraints of bmb_tcspc and of each of its units laid out on its own. Times are
# in ps and loads in fF, the units of the ASAP7 cell libraries, which are read ahead of the
# SRAM macro libraries.

# Clock, 450 MHz
set clk_period 2222
create_clock -name clk_i -period $clk_period [get_ports clk_i]

# Every synchronous port gets 30% of the period outside the block at most and 5% at least
set io_max [expr {0.30 * $clk_period}]
set io_min [expr {0.05 * $clk_period}]

# Inputs: TDC event lanes, shot markers, AXI4 write responses and the APB4 slave at the
# top, the neighbouring units' outputs in a unit. The minimum is the earliest change after
# the edge.
set rst_port [get_ports rst_ni]
set sync_inputs {}
foreach port [all_inputs -no_clocks] {
  if {[get_full_name $port] ne "rst_ni"} {
    lappend sync_inputs $port
  }
}
set_input_delay -clock clk_i -max $io_max $sync_inputs
set_input_delay -clock clk_i -min $io_min $sync_inputs

# Outputs: AXI4 write master, APB4 read data and response, interrupt at the top. The
# minimum is negative because it stands for the receiver's hold time of 5% of the period.
set sync_outputs [all_outputs]
set_output_delay -clock clk_i -max $io_max $sync_outputs
set_output_delay -clock clk_i -min [expr {-$io_min}] $sync_outputs

# Port drive and load
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [concat $sync_inputs $rst_port]
set_load 4.0 $sync_outputs

# Reset

# At the top, rst_ni is asynchronous to clk_i and only reaches the two flops of
# bmb_rst_sync. It gets an input delay only so that every input counts as constrained. In
# a unit, rst_ni is the output of that synchronizer, so it is timed like any other input,
# and recovery and removal into the unit's flops are checked.
if {[current_design] eq "bmb_tcspc"} {
  set_input_delay -clock clk_i 0 $rst_port
  set_false_path -from $rst_port
} else {
  set_input_delay -clock clk_i -max $io_max $rst_port
  set_input_delay -clock clk_i -min $io_min $rst_port
}
