`verilator_config
// Package constants are shared with the testbench and the register header, so
// not every build uses all of them.
lint_off -rule UNUSEDPARAM -file "*/lh_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/lh_aoa_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/lh_trk_pkg.sv"
// The behavioural clock gate holds its enable in a latch on the low phase.
lint_off -rule LATCH -file "*/lh_clock_gate.sv"
// The symbol tag field "abort" is only a C++ keyword clash warning. Verilator
// renames such symbols itself, and the name matches the ABORT register bit.
lint_off -rule SYMRSVDWORD -file "*/lh_pkg.sv" -match "*'abort'*"
