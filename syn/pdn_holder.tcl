# Power grid of a layout piece that holds hard blocks (PDN_TCL of such a piece in syn/Makefile).
#
# A hard block routes only up to the layer of its power pins, so nothing of it lies above them,
# and the piece that holds it reaches the pins with stripes one layer up. The CORDIC pipelines and
# the 4-context scheduler have the platform's block grid, pins on M5. The 4-context tap unit holds
# a register file and is a block of fw_qrarr, so its grid ends on M5, which are its pins.
# fw_qr_ctx is a block of fw_qrarr and a holder itself, so its grid ends on M6. The register file
# macros have their pins on M4. Each macro is connected by the layer of its own power pins, read
# from its abstract, and a pin layer without a grid layer above it stops the flow.
#
# FW_PDN_TOP is the top layer of the piece's grid and of its pins, M5, M6 or M7.

source $::env(SCRIPTS_DIR)/util.tcl

add_global_connection -net {VDD} -inst_pattern {.*} -pin_pattern {^VDD$} -power
add_global_connection -net {VSS} -inst_pattern {.*} -pin_pattern {^VSS$} -ground
global_connect

set_voltage_domain -name {CORE} -power {VDD} -ground {VSS}

set top $::env(FW_PDN_TOP)
if {$top ni {M5 M6 M7}} {
  error "pdn_holder: FW_PDN_TOP must be M5, M6 or M7, not '$top'"
}
set levels {M5 5 M6 6 M7 7}
set top_level [dict get $levels $top]

# standard cells: the platform's rails and stripes from M5 up to the top layer
define_pdn_grid -name {top} -voltage_domains {CORE} -pins $top
add_pdn_stripe -grid {top} -layer {M1} -width {0.018} -pitch {0.54} -offset {0} -followpins
add_pdn_stripe -grid {top} -layer {M2} -width {0.018} -pitch {0.54} -offset {0} -followpins
add_pdn_stripe -grid {top} -layer {M5} -width {0.12} -spacing {0.072} -pitch {5.4} -offset {0.300}
add_pdn_connect -grid {top} -layers {M1 M2}
add_pdn_connect -grid {top} -layers {M2 M5}
if {$top_level >= 6} {
  add_pdn_stripe -grid {top} -layer {M6} -width {0.288} -spacing {0.096} -pitch {5.4} \
    -offset {0.513}
  add_pdn_connect -grid {top} -layers {M5 M6}
}
if {$top_level >= 7} {
  add_pdn_stripe -grid {top} -layer {M7} -width {0.288} -spacing {0.096} -pitch {5.4} \
    -offset {0.513}
  add_pdn_connect -grid {top} -layers {M6 M7}
}

# the highest layer of a master's VDD pin
proc pin_layer {master} {
  set best ""
  set best_level 0
  set mterm [$master findMTerm VDD]
  if {$mterm eq "NULL"} {
    error "pdn_holder: macro [$master getName] has no VDD pin"
  }
  foreach mpin [$mterm getMPins] {
    foreach box [$mpin getGeometry] {
      set layer [$box getTechLayer]
      if {$layer ne "NULL" && [$layer getRoutingLevel] > $best_level} {
        set best_level [$layer getRoutingLevel]
        set best [$layer getName]
      }
    }
  }
  if {$best eq ""} {
    error "pdn_holder: macro [$master getName] has no VDD shape on a routing layer"
  }
  return $best
}

set above {M4 M5 M5 M6 M6 M7}
set by_layer [dict create]
foreach macro [find_macros] {
  set master [$macro getMaster]
  dict set by_layer [pin_layer $master] [$master getName] 1
}

foreach layer [dict keys $by_layer] {
  if {![dict exists $above $layer]} {
    error "pdn_holder: no grid layer above the $layer power pins of [dict keys [dict get $by_layer $layer]]"
  }
  set upper [dict get $above $layer]
  if {[dict get $levels $upper] > $top_level} {
    error "pdn_holder: macros with pins on $layer need FW_PDN_TOP $upper or above"
  }
  set cells [dict keys [dict get $by_layer $layer]]
  puts "pdn_holder: $layer power pins, joined from $upper: $cells"
  define_pdn_grid -macro -cells $cells -halo {2.0 2.0 2.0 2.0} -voltage_domains {CORE} \
    -name "pins_$layer"
  add_pdn_connect -grid "pins_$layer" -layers [list $layer $upper]
}
