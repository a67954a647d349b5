# Run top taken from inside a unit, with child instances cut out
set top $::env(DESIGN_NAME)
set list_file $::env(OBJECTS_DIR)/split.txt

proc read_lines {path} {
  set handle [open $path]
  set lines [split [string trim [read $handle]] "\n"]
  close $handle
  return $lines
}

# LH_KEEP is an instance path inside the unit. That instance, as elaborated
# there, becomes the top under the unit's name, so that a child is laid out
# with exactly the parameters its parent gives it.
if {[info exists ::env(LH_KEEP)] && $::env(LH_KEEP) ne ""} {
  yosys tee -q -o $list_file ls
  set suffix "\$$top.$::env(LH_KEEP)"
  set found {}
  foreach line [read_lines $list_file] {
    set module [string trim $line]
    set start [expr {[string length $module] - [string length $suffix]}]
    if {$start > 0 && [string range $module $start end] eq $suffix && [string first "\$" $module] == $start} {
      lappend found $module
    }
  }
  if {[llength $found] != 1} {
    error "split: [llength $found] modules for instance $::env(LH_KEEP) of $top"
  }
  yosys hierarchy -top [lindex $found 0]
  yosys rename [lindex $found 0] $top
}

# LH_CUT names child modules. Every instance of them is taken out of the top,
# and its pins become ports of the top, <instance>__<pin>, with the instance
# name reduced to letters, digits and underscores.
if {[info exists ::env(LH_CUT)] && $::env(LH_CUT) ne ""} {
  yosys tee -q -o $list_file select -list "$top/w:i_clk" {%co1:+[i_clk]}
  set on_main_clock [read_lines $list_file]
  set main_clock_ports {}

  foreach module $::env(LH_CUT) {
    yosys tee -q -o $list_file select -list "$top/t:$module" "$top/t:$module\$*"
    set cells [read_lines $list_file]
    if {[lindex $cells 0] eq ""} {
      error "split: $top has no instance of $module"
    }
    yosys cd $top
    foreach cell $cells {
      set name [string range $cell [string length "$top/"] end]
      set clean cut_[regsub -all {[^A-Za-z0-9_]+} $name _]
      yosys rename $name $clean
      if {$cell in $on_main_clock} {
        lappend main_clock_ports "$top/o:${clean}__i_clk"
      }
    }
    yosys cd ..
    yosys expose -evert -sep __ "$top/t:$module" "$top/t:$module\$*"
  }

  # A cut instance on the top's own clock leaves its clock pin behind, which
  # would only make i_clk drive an output. One on a gated clock keeps it as a
  # port, so that the clock gate stays in the run.
  foreach port $main_clock_ports {
    yosys delete -port $port
  }
  yosys hierarchy -top $top
}
