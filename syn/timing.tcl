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

# Clock-gate enables. A late enable clips the gated clock, so every ICG enable
# pin must meet setup. Finding no ICG fails too, because the gates were then
# lost in mapping. The verdict comes last, after every other report is out.
set icg_cell ICGx1_ASAP7_75t_R
set icg_enable_pin ENA
set icg_count 0
set icg_failing 0
set icg_report [open $reports/icg_enable.txt w]
puts $icg_report [format "%-60s %10s  %s" "enable pin" "slack(ps)" "start point"]
foreach inst [get_cells -hierarchical *] {
  if {[get_property $inst ref_name] ne $icg_cell} {
    continue
  }
  incr icg_count
  foreach candidate [get_pins -of_objects $inst] {
    if {[get_property $candidate lib_pin_name] eq $icg_enable_pin} {
      set pin $candidate
    }
  }
  set icg_paths [find_timing_paths -to $pin -path_delay max]
  if {[llength $icg_paths] == 0} {
    incr icg_failing
    puts $icg_report [format "%-60s %10s" [get_full_name $pin] "unconstrained"]
    continue
  }
  set icg_path [lindex $icg_paths 0]
  set slack [get_property $icg_path slack]
  if {$slack < 0} {
    incr icg_failing
  }
  puts $icg_report [format "%-60s %10.1f  %s" [get_full_name $pin] $slack \
    [get_full_name [get_property $icg_path startpoint]]]
}
puts $icg_report "\n$icg_count clock gates, $icg_failing failing"
close $icg_report

puts [exec cat $reports/wns.txt $reports/tns.txt $reports/slack_by_unit.txt \
  $reports/icg_enable.txt]

# Each block has its clock gate at the top, and most units have none
set blocks {lh_isac lh_aoa lh_trk}
if {$icg_count == 0 && [lsearch -exact $blocks $::env(DESIGN_NAME)] >= 0} {
  error "timing: no $icg_cell in the netlist"
}
if {$icg_failing > 0} {
  error "timing: $icg_failing clock-gate enables fail setup, see $reports/icg_enable.txt"
}
