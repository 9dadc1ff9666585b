source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
read_spef $::env(RESULTS_DIR)/6_final.spef

set report [open $::env(REPORTS_DIR)/corner_report.txt w]

# TIMING BY CORNER
foreach corner $::env(CORNERS) {
  set setup [worst_slack -max -corner $corner]
  set hold [worst_slack -min -corner $corner]
  puts $report [format "corner %s setup_wns %.2f hold_wns %.2f" $corner $setup $hold]
}

# ROUTING
set unrouted 0
set signal_nets 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $report "signal_nets $signal_nets unrouted $unrouted"

# PORT DELAYS
# Every data port must carry both a minimum and a maximum delay in the
# constraints the final timing was run on.
set limits [dict create]
set handle [open $::env(RESULTS_DIR)/6_final.sdc]
foreach line [split [read $handle] "\n"] {
  if {![regexp {^set_(input|output)_delay .* -(min|max) .*\[get_ports (.+)\]$} $line -> kind limit port]} {
    continue
  }
  set port [string trim $port "{}"]
  dict set limits $port $limit 1
}
close $handle

# Clock ports carry no port delay
set clock_ports {}
foreach clock [all_clocks] {
  foreach source [get_property $clock sources] {
    lappend clock_ports [get_full_name $source]
  }
}
set ports 0
set without_min 0
set without_max 0
foreach bterm [[ord::get_db_block] getBTerms] {
  set name [$bterm getName]
  if {$name in $clock_ports || [$bterm getSigType] in {POWER GROUND}} {
    continue
  }
  incr ports
  if {![dict exists $limits $name min]} {
    incr without_min
  }
  if {![dict exists $limits $name max]} {
    incr without_max
  }
}
puts $report "ports $ports without_min $without_min without_max $without_max"
close $report
