# Pre-placement setup timing of the synthesized netlist at the slow corner

source $::env(PLATFORM_TCL)
foreach lib $::env(WC_LIB_FILES) {
  read_liberty $lib
}
read_db $::env(RESULTS_DIR)/1_synth.odb
read_sdc $::env(SDC_FILE)

# The reset net has no buffer tree until placement, so its paths are left out
# here and timed in layout.
set_false_path -from [get_ports i_rst_n]

set reports $::env(REPORTS_DIR)/timing
file mkdir $reports

# Units and blocks are read from the flattened register names. A register
# that lost its name in mapping is charged to the unit of its start point.
proc instance_of {name} {
  set slash [string last "/" $name]
  if {$slash < 0} {
    return "(port)"
  }
  set instance [string range $name 0 [expr {$slash - 1}]]
  if {[string first "." $instance] < 0} {
    return "(unnamed)"
  }
  return $instance
}

proc scope_of {end_pin start_pin depth} {
  set instance [instance_of $end_pin]
  if {$instance eq "(unnamed)"} {
    set instance [instance_of $start_pin]
  }
  set parts [split $instance "."]
  if {[llength $parts] < 2} {
    return $instance
  }
  if {$depth == 0} {
    return [join [lrange $parts 0 end-1] "."]
  }
  return [join [lrange $parts 0 [expr {min($depth, [llength $parts] - 1) - 1}]] "."]
}

# Totals
report_tns > $reports/tns.txt
report_wns > $reports/wns.txt
report_worst_slack -max > $reports/worst_slack.txt
report_checks -path_delay max -fields {fanout cap slew} -digits 1 > $reports/worst_path.txt
check_setup -verbose > $reports/check_setup.txt

# Worst endpoint per unit, block and instance
set paths [find_timing_paths -path_delay max -group_path_count 1000000 \
  -endpoint_path_count 1 -sort_by_slack]
set endpoint_count 0
foreach path $paths {
  set slack [get_property $path slack]
  set end_pin [get_full_name [get_property $path endpoint]]
  set start_pin [get_full_name [get_property $path startpoint]]
  incr endpoint_count
  foreach {table depth} {unit 1 block 2 instance 0} {
    set key [scope_of $end_pin $start_pin $depth]
    if {![info exists worst($table,$key)]} {
      set worst($table,$key) [list $slack $start_pin $end_pin]
      set failing($table,$key) 0
      set ends($table,$key) 0
    }
    incr ends($table,$key)
    if {$slack < 0} {
      incr failing($table,$key)
    }
  }
}

foreach table {unit block instance} {
  set summary [open $reports/slack_by_$table.txt w]
  puts $summary "endpoints timed: $endpoint_count"
  puts $summary ""
  puts $summary [format "%-40s %10s %9s %9s  %s" $table "worst(ps)" failing endpoints "start -> end"]
  set rows {}
  foreach name [array names worst "$table,*"] {
    lappend rows [list [lindex $worst($name) 0] [lindex [split $name ","] 1] $name]
  }
  foreach row [lsort -real -index 0 $rows] {
    lassign $row slack key name
    lassign $worst($name) slack start_pin end_pin
    puts $summary [format "%-40s %10.1f %9d %9d  %s -> %s" $key $slack \
      $failing($name) $ends($name) $start_pin $end_pin]
  }
  close $summary
}

# Full path to the worst endpoint of each unit
set detail [open $reports/worst_path_by_unit.txt w]
close $detail
foreach name [lsort [array names worst "unit,*"]] {
  set end_pin [lindex $worst($name) 2]
  set pin [get_pins -quiet $end_pin]
  if {[llength $pin] == 0} {
    set pin [get_ports $end_pin]
  }
  set detail [open $reports/worst_path_by_unit.txt a]
  puts $detail "\n==== [lindex [split $name ","] 1]"
  close $detail
  report_checks -path_delay max -to $pin -fields {fanout cap slew} -digits 1 \
    >> $reports/worst_path_by_unit.txt
}

puts [exec cat $reports/wns.txt $reports/tns.txt $reports/slack_by_unit.txt]
