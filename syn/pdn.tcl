# Power grid: the platform's core grid, with macro grids of our own

# Supply nets
add_global_connection -net {VDD} -inst_pattern {.*} -pin_pattern {^VDD$} -power
add_global_connection -net {VDD} -inst_pattern {.*} -pin_pattern {^VDDPE$}
add_global_connection -net {VDD} -inst_pattern {.*} -pin_pattern {^VDDCE$}
add_global_connection -net {VSS} -inst_pattern {.*} -pin_pattern {^VSS$} -ground
add_global_connection -net {VSS} -inst_pattern {.*} -pin_pattern {^VSSE$}
global_connect
set_voltage_domain -name {CORE} -power {VDD} -ground {VSS}

# Core: M1 and M2 rails, M5 and M6 straps
define_pdn_grid -name {top} -voltage_domains {CORE} -pins {M6}
add_pdn_stripe -grid {top} -layer {M1} -width {0.018} -pitch {0.54} -offset {0} -followpins
add_pdn_stripe -grid {top} -layer {M2} -width {0.018} -pitch {0.54} -offset {0} -followpins
add_pdn_stripe -grid {top} -layer {M5} -width {0.12} -spacing {0.072} -pitch {5.4} -offset {0.300}
add_pdn_stripe -grid {top} -layer {M6} -width {0.288} -spacing {0.096} -pitch {5.4} -offset {0.513}
add_pdn_connect -grid {top} -layers {M1 M2}
add_pdn_connect -grid {top} -layers {M2 M5}
add_pdn_connect -grid {top} -layers {M5 M6}

# Macros. The grid region of a macro reaches 1 um beyond it, while rows stop
# 2 um from it (MACRO_ROWS_HALO), so the rail of every row lies under the core
# straps. With both at 2 um, a row that began just outside the region had no
# strap to reach (PSM-0069 in lh_ingest).
#
# The platform's M5 straps have a pitch of 5.4 um, and a macro whose M4 supply
# bars are shorter than that can fall between two of them. Our straps are
# placed from the left edge of each macro instead, so they cross the bars of
# every shape wherever it is placed, and reach the core grid through its M6
# straps.
foreach {grid orientations} {1 {R0 R180 MX MY} 2 {R90 R270 MXR90 MYR90}} {
  define_pdn_grid -name "CORE_macro_grid_$grid" -voltage_domains {CORE} -macro \
    -orient $orientations -halo {1.0 1.0 1.0 1.0} -default
  add_pdn_stripe -grid "CORE_macro_grid_$grid" -layer {M5} -width {0.12} -spacing {0.072} \
    -pitch {5.4} -offset {1.0}
  add_pdn_connect -grid "CORE_macro_grid_$grid" -layers {M4 M5}
  add_pdn_connect -grid "CORE_macro_grid_$grid" -layers {M5 M6}
}
