# Setup analysis of the synthesized netlist at the slow corner (OpenSTA).
# Environment: BMB_LIBS, BMB_NETLIST, BMB_SDC, BMB_OUT.
set out $::env(BMB_OUT)

# The ASAP7 SIMPLE libraries carry timing groups on output pins, which OpenSTA ignores with
# message 1212 on every read
suppress_msg 1212

# Cell libraries first, so the SDC is read in their units (ps, fF)
foreach lib $::env(BMB_LIBS) {
  read_liberty $lib
}
read_verilog $::env(BMB_NETLIST)
link_design bmb_tcspc
read_sdc $::env(BMB_SDC)

# Recovery and removal checks on the asynchronous reset pins are left out before placement.
# The synchronized reset is one unbuffered net into every flop until placement builds its
# buffer tree, so any delay computed for it now is meaningless.
set_false_path -to [all_registers -async_pins]

# Constraint sanity: unclocked flops, unconstrained endpoints, loops
check_setup -verbose > $out/sta_check.txt

# Clock as constrained, and totals
report_clock_properties > $out/sta_clock.txt
report_worst_slack -max -digits 1 > $out/sta_wns.txt
report_tns -max -digits 1 > $out/sta_tns.txt

# Worst path to every endpoint, one line each with its start point
report_checks -path_delay max -group_path_count 1000000 -endpoint_path_count 1 \
  -format summary -digits 1 > $out/sta_summary.txt

# The ten worst in full, for reading
report_checks -path_delay max -group_path_count 10 -endpoint_path_count 1 \
  -fields {fanout capacitance slew} -digits 1 > $out/sta_worst10.txt

puts "sta: done"
