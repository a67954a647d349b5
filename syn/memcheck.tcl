# RAM size check ahead of the flow: any written array over 4,096 bits must be a
# macro. It also counts the macros of each shape.
yosys -import

# Elaborate as the flow does
foreach lib $::env(LIB_FILES) {
  read_liberty -lib $lib
}

set top_params {}
if {[info exists ::env(VERILOG_TOP_PARAMS)]} {
  dict for {key value} $::env(VERILOG_TOP_PARAMS) {
    lappend top_params -G "$key=$value"
  }
}
read_slang {*}$::env(VERILOG_DEFINES) --compat=vcs --ignore-assertions \
  --top $::env(DESIGN_NAME) {*}$top_params {*}$::env(VERILOG_FILES) $::env(CLKGATE_MAP_FILE)
hierarchy -top $::env(DESIGN_NAME)
yosys proc
opt_clean
memory_collect

# Written arrays over the limit
set max_bits 4096
set largest_rom 0
set failed 0
foreach path [tee -q -s result.string select -list t:\$mem_v2] {
  set slash [string first "/" $path]
  set module [string range $path 0 [expr {$slash - 1}]]
  set cell [string range $path [expr {$slash + 1}] end]
  set bits [expr {[rtlil::get_param -uint $module $cell SIZE] * [rtlil::get_param -uint $module $cell WIDTH]}]
  if {[rtlil::get_param -uint $module $cell WR_PORTS] == 0} {
    set largest_rom [expr {max($largest_rom, $bits)}]
  } elseif {$bits > $max_bits} {
    puts "memcheck: $module $cell has $bits bits and is not a macro"
    incr failed
  }
}

# Macros by shape
set macros 0
foreach lib $::env(ADDITIONAL_LIBS) {
  set cell [file rootname [file tail $lib]]
  set found [string trim [tee -q -s result.string select -list t:$cell]]
  set count [expr {($found eq "") ? 0 : [llength [split $found "\n"]]}]
  if {$count} {
    puts "memcheck: $count $cell"
  }
  incr macros $count
}
puts "memcheck: $macros RAM macros"

puts "memcheck: largest constant table $largest_rom bits"
if {$failed} {
  error "memcheck: $failed RAMs over $max_bits bits"
}
puts "memcheck: no RAM over $max_bits bits outside the macros"
