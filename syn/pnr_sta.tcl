# Signoff checks of a routed unit in OpenROAD: timing at both corners with the extracted
# parasitics, routing completeness, cells and area.
# Environment: BMB_WC_LIBS, BMB_BC_LIBS, BMB_ODB, BMB_SDC, BMB_SPEF, BMB_OUT.
set out $::env(BMB_OUT)

# The ASAP7 SIMPLE libraries carry timing groups on output pins, which OpenSTA ignores with
# message 1212 on every read
suppress_msg 1212

# Cell libraries ahead of the macros in each corner, so the SDC is read in ps and fF
set corners {WC BC}
define_corners {*}$corners
foreach corner $corners {
  foreach lib $::env(BMB_${corner}_LIBS) {
    read_liberty -corner $corner $lib
  }
}
read_db $::env(BMB_ODB)
read_sdc $::env(BMB_SDC)
set_propagated_clock [all_clocks]
read_spef $::env(BMB_SPEF)

# Constraints: unclocked flops, unconstrained endpoints, loops, and every port's delays
check_setup -verbose > $out/pnr_check.txt
write_sdc -no_timestamp $out/pnr_constraints.sdc
set file [open $out/pnr_ports.txt w]
foreach port [all_inputs] {
  puts $file "input [get_full_name $port]"
}
foreach port [all_outputs] {
  puts $file "output [get_full_name $port]"
}
close $file
report_clock_properties > $out/pnr_clock.txt

# Worst path to every endpoint, setup and hold, at each corner
foreach corner $corners {
  foreach {check delay} {setup max hold min} {
    set scene [sta::find_scene $corner]
    # Totals in ps to six decimals, because a slack of -0.04 ps printed to one decimal reads
    # as -0.0. printf keeps the sign of a negative value that rounds to zero.
    set worst [sta::time_sta_ui [sta::worst_slack_scene $scene $delay]]
    set tns [sta::time_sta_ui [sta::total_negative_slack_scene_cmd $scene $delay]]
    set file [open $out/pnr_${corner}_${check}_totals.txt w]
    puts $file [format "worst %.6f" $worst]
    puts $file [format "tns %.6f" $tns]
    close $file
    report_checks -scenes $corner -path_delay $delay -group_path_count 1000000 \
      -endpoint_path_count 1 -format summary -digits 3 > $out/pnr_${corner}_${check}_summary.txt
    report_checks -scenes $corner -path_delay $delay -group_path_count 5 \
      -endpoint_path_count 1 -fields {fanout capacitance slew} -digits 1 \
      > $out/pnr_${corner}_${check}_worst5.txt
  }
}

# Routing: a signal net with two or more pins and no wire is unrouted
set block [ord::get_db_block]
set signal_nets 0
set unrouted {}
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    lappend unrouted [$net getName]
  }
}
set file [open $out/pnr_route.txt w]
puts $file "signal_nets $signal_nets"
puts $file "unrouted [llength $unrouted]"
foreach name [lrange $unrouted 0 19] {
  puts $file "unrouted_net $name"
}
close $file

# Parasitics. The SPEF must cover every net that the routing check counts as a signal net.
# A driver that the SPEF leaves out is accepted only if its net has fewer than two pins, is
# a supply net or is missing, and every other driver listed is a failure.
report_parasitic_annotation -report_unannotated > $out/pnr_parasitics.txt

proc driver_class {block name} {
  set pin [sta::find_pin $name]
  if {$pin ne "NULL" && ![$pin is_top_level_port]} {
    set sta_net [$pin net]
    if {$sta_net eq "NULL"} {
      return [list none -]
    }
    set net [sta::sta_to_db_net $sta_net]
  } else {
    set bterm [$block findBTerm $name]
    if {$bterm eq "NULL"} {
      return [list unresolved -]
    }
    set net [$bterm getNet]
    if {$net eq "NULL"} {
      return [list none -]
    }
  }
  if {[$net getSigType] in {POWER GROUND}
      || [llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    return [list none [$net getName]]
  }
  return [list needed [$net getName]]
}

set file [open $out/pnr_parasitics.txt]
set lines [split [read $file] "\n"]
close $file
set file [open $out/pnr_annotation.txt w]
foreach line $lines {
  # Drivers are indented by one space, the loads of a partly annotated driver by two
  if {[regexp {^ (\S+)$} $line -> name]} {
    lassign [driver_class $block $name] class net
    puts $file "$class $name $net"
  }
}
close $file

# Cells and area. Fillers, decaps and taps have only supply pins and count separately.
set dbu [expr {double([$block getDbUnitsPerMicron])}]
array set count {logic 0 macro 0 physical 0}
array set area {logic 0.0 macro 0.0 physical 0.0}
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set kind physical
  if {[$master isBlock]} {
    set kind macro
  } else {
    foreach mterm [$master getMTerms] {
      if {[$mterm getSigType] ni {POWER GROUND}} {
        set kind logic
        break
      }
    }
  }
  incr count($kind)
  set area($kind) [expr {$area($kind) + [$master getWidth] * [$master getHeight] / $dbu / $dbu}]
}
set core [$block getCoreArea]
set die [$block getDieArea]
set file [open $out/pnr_cells.txt w]
foreach kind {logic macro physical} {
  puts $file [format "%s %d %.2f" $kind $count($kind) $area($kind)]
}
puts $file [format "core %.2f %.2f" [expr {[$core dx] / $dbu}] [expr {[$core dy] / $dbu}]]
puts $file [format "die %.2f %.2f" [expr {[$die dx] / $dbu}] [expr {[$die dy] / $dbu}]]
close $file

puts "pnr_sta: done"
