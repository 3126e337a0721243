# ============================================================================
# pdn.tcl : power grid of the cells and SRAM macros
# ============================================================================

# Global connections
add_global_connection -net {VDD} -pin_pattern {^VDD$} -power
add_global_connection -net {VDD} -pin_pattern {^VDD!$}
add_global_connection -net {VDD} -pin_pattern {^VDDARRAY!$}
add_global_connection -net {VSS} -pin_pattern {^VSS$} -ground
add_global_connection -net {VSS} -pin_pattern {^VSS!$}
global_connect

set_voltage_domain -name {CORE} -power {VDD} -ground {VSS}

# ============================================================================
# Standard-cell grid
# ============================================================================
define_pdn_grid -name {core} -voltage_domains {CORE} -pins {TopMetal1 TopMetal2}
add_pdn_ring -grid {core} -layers {TopMetal1 TopMetal2} -widths {5.0} -spacings {2.0} \
  -core_offsets {4.5}
add_pdn_stripe -grid {core} -layer {Metal1} -width {0.44} -offset {0} -followpins \
  -extend_to_core_ring
add_pdn_stripe -grid {core} -layer {TopMetal1} -width {2.200} -pitch {75.6} -offset {13.600} \
  -extend_to_core_ring
add_pdn_stripe -grid {core} -layer {TopMetal2} -width {2.200} -pitch {75.6} -offset {13.600} \
  -extend_to_core_ring
add_pdn_connect -grid {core} -layers {Metal1 TopMetal1}
add_pdn_connect -grid {core} -layers {TopMetal1 TopMetal2}

# ============================================================================
# SRAM macros
# ============================================================================
# The supply pins of the macros are vertical Metal4 bars, with VDD! in the
# periphery and VDDARRAY! over the array. Horizontal Metal5 stripes at a
# pitch well under the height of either region cross every bar, and the
# TopMetal1 stripes of the core grid pick them up from above.
set macro_masters {}
foreach master [[ord::get_db] getLibs] {
  foreach cell [$master getMasters] {
    if { [$cell isBlock] && [string match RM_IHPSG13_* [$cell getName]] } {
      lappend macro_masters [$cell getName]
    }
  }
}

if { [llength $macro_masters] > 0 } {
  define_pdn_grid -macro -name {sram} -cells $macro_masters -voltage_domains {CORE} \
    -halo {2.0 2.0} -grid_over_boundary
  add_pdn_stripe -grid {sram} -layer {Metal5} -width {2.200} -spacing {2.800} \
    -pitch {10.0} -offset {3.0}
  add_pdn_connect -grid {sram} -layers {Metal4 Metal5}
  add_pdn_connect -grid {sram} -layers {Metal5 TopMetal1}
}
