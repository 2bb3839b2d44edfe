# Power grid of a unit, with M7 straps over its blocks

# global connections
add_global_connection -net {VDD} -inst_pattern {.*} -pin_pattern {^VDD$} -power
add_global_connection -net {VDD} -inst_pattern {.*} -pin_pattern {^VDDPE$}
add_global_connection -net {VDD} -inst_pattern {.*} -pin_pattern {^VDDCE$}
add_global_connection -net {VSS} -inst_pattern {.*} -pin_pattern {^VSS$} -ground
add_global_connection -net {VSS} -inst_pattern {.*} -pin_pattern {^VSSE$}
global_connect

set_voltage_domain -name {CORE} -power {VDD} -ground {VSS}

# standard cell grid
# The platform grid gets M7 straps on top, which are also the unit's power
# pins.
define_pdn_grid -name {top} -voltage_domains {CORE} -pins {M7}
add_pdn_stripe -grid {top} -layer {M1} -width {0.018} -pitch {0.54} -offset {0} -followpins
add_pdn_stripe -grid {top} -layer {M2} -width {0.018} -pitch {0.54} -offset {0} -followpins
add_pdn_stripe -grid {top} -layer {M5} -width {0.12} -spacing {0.072} -pitch {5.4} -offset {0.300}
add_pdn_stripe -grid {top} -layer {M6} -width {0.288} -spacing {0.096} -pitch {5.4} -offset {0.513}
add_pdn_stripe -grid {top} -layer {M7} -width {0.288} -spacing {0.096} -pitch {10.8} -offset {2.0}
add_pdn_connect -grid {top} -layers {M1 M2}
add_pdn_connect -grid {top} -layers {M2 M5}
add_pdn_connect -grid {top} -layers {M5 M6}
add_pdn_connect -grid {top} -layers {M6 M7}

# laid-out blocks, named by SM_HARD_CELLS
# A block routes no higher than M6 and brings its M6 straps out as power
# pins, so the M7 straps cross it and drop vias onto them.
set blocks [env_var_or_empty SM_HARD_CELLS]
if { [llength $blocks] > 0 } {
  define_pdn_grid -name {blocks} -voltage_domains {CORE} -macro -cells $blocks \
    -halo {2.0 2.0 2.0 2.0}
  add_pdn_connect -grid {blocks} -layers {M6 M7}
}

# RAM macros, whose pins are on M4
define_pdn_grid -name {ram_r0} -voltage_domains {CORE} -macro \
  -orient {R0 R180 MX MY} -halo {2.0 2.0 2.0 2.0} -default
add_pdn_connect -grid {ram_r0} -layers {M4 M5}
define_pdn_grid -name {ram_r90} -voltage_domains {CORE} -macro \
  -orient {R90 R270 MXR90 MYR90} -halo {2.0 2.0 2.0 2.0} -default
add_pdn_connect -grid {ram_r90} -layers {M4 M5}
