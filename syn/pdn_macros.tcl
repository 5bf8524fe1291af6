add_global_connection -net {VDD} -inst_pattern {.*} -pin_pattern {^VDD$} -power
add_global_connection -net {VDD} -inst_pattern {.*} -pin_pattern {^VDDPE$}
add_global_connection -net {VDD} -inst_pattern {.*} -pin_pattern {^VDDCE$}
add_global_connection -net {VSS} -inst_pattern {.*} -pin_pattern {^VSS$} -ground
add_global_connection -net {VSS} -inst_pattern {.*} -pin_pattern {^VSSE$}
global_connect

set_voltage_domain -name {CORE} -power {VDD} -ground {VSS}

# The platform grid reaches macros through M4 and M5, which fits the register-file macros only. The
# abstract of a layout run has its power pins on its top stripe layer and blocks every layer up to
# it, so each such macro is reached from stripes one layer higher, and this run puts its own pins on
# its top stripe layer for the run that takes it in turn.
set ram_cells {}
set block_cells [dict create]
set masters [dict create]
foreach inst [[ord::get_db_block] getInsts] {
  dict set masters [[$inst getMaster] getName] [$inst getMaster]
}
dict for {name master} $masters {
  if {![$master isBlock]} {
    continue
  }
  if {[string match fakeregfile_* $name]} {
    lappend ram_cells $name
    continue
  }
  set layer {}
  foreach mterm [$master getMTerms] {
    if {[$mterm getSigType] eq "POWER"} {
      foreach mpin [$mterm getMPins] {
        foreach box [$mpin getGeometry] {
          set layer [[$box getTechLayer] getName]
        }
      }
    }
  }
  if {$layer ni {M6 M7}} {
    error "no power pin on M6 or M7 in the macro $name"
  }
  dict lappend block_cells $layer $name
}

set top_layer M7
if {[dict exists $block_cells M7]} {
  set top_layer M8
}

# cell rows and stripes
define_pdn_grid -name {top} -voltage_domains {CORE} -pins $top_layer
add_pdn_stripe -grid {top} -layer {M1} -width {0.018} -pitch {0.54} -offset {0} -followpins
add_pdn_stripe -grid {top} -layer {M2} -width {0.018} -pitch {0.54} -offset {0} -followpins
add_pdn_stripe -grid {top} -layer {M5} -width {0.12} -spacing {0.072} -pitch {5.4} -offset {0.300}
add_pdn_stripe -grid {top} -layer {M6} -width {0.288} -spacing {0.096} -pitch {5.4} -offset {0.513}
add_pdn_stripe -grid {top} -layer {M7} -width {0.288} -spacing {0.096} -pitch {5.4} -offset {0.513}
add_pdn_connect -grid {top} -layers {M1 M2}
add_pdn_connect -grid {top} -layers {M2 M5}
add_pdn_connect -grid {top} -layers {M5 M6}
add_pdn_connect -grid {top} -layers {M6 M7}
if {$top_layer eq "M8"} {
  add_pdn_stripe -grid {top} -layer {M8} -width {0.32} -spacing {0.08} -pitch {5.4} -offset {0.513}
  add_pdn_connect -grid {top} -layers {M7 M8}
}

# register-file macros
if {[llength $ram_cells] > 0} {
  define_pdn_grid -name {ram} -voltage_domains {CORE} -macro -cells $ram_cells \
    -halo {2.0 2.0 2.0 2.0}
  add_pdn_connect -grid {ram} -layers {M4 M5}
}

# macro runs
dict for {layer cells} $block_cells {
  set above [expr {$layer eq "M6" ? "M7" : "M8"}]
  define_pdn_grid -name "block_$layer" -voltage_domains {CORE} -macro -cells $cells \
    -halo {2.0 2.0 2.0 2.0}
  add_pdn_connect -grid "block_$layer" -layers [list $layer $above]
}
