# Power grid

# Connect cell and macro supplies
add_global_connection -net VDD -pin_pattern {^VDD$} -power
add_global_connection -net VDD -pin_pattern {^VDD!$}
add_global_connection -net VDD -pin_pattern {^VDDARRAY!$}
add_global_connection -net VSS -pin_pattern {^VSS$} -ground
add_global_connection -net VSS -pin_pattern {^VSS!$}
global_connect

set_voltage_domain -name CORE -power VDD -ground VSS

# Build the core grid
define_pdn_grid -name core_grid -voltage_domains CORE -pins {TopMetal1 TopMetal2}
add_pdn_ring -grid core_grid -layers {TopMetal1 TopMetal2} -widths 5.0 -spacings 2.0 \
  -core_offsets 4.5 -connect_to_pads
add_pdn_stripe -grid core_grid -layer Metal1 -width 0.44 -followpins -extend_to_core_ring
set stripe_pitch $::env(POWER_STRIPE_PITCH)
set stripe_offset $::env(POWER_STRIPE_OFFSET)
add_pdn_stripe -grid core_grid -layer TopMetal1 -width 2.2 -pitch $stripe_pitch -offset $stripe_offset \
  -extend_to_core_ring
add_pdn_stripe -grid core_grid -layer TopMetal2 -width 2.2 -pitch $stripe_pitch -offset $stripe_offset \
  -extend_to_core_ring
add_pdn_connect -grid core_grid -layers {Metal1 TopMetal1}
add_pdn_connect -grid core_grid -layers {TopMetal1 TopMetal2}

# Build the SRAM grid
# The macros bring VDD!, VDDARRAY! and VSS! out as vertical Metal4 straps.
# Horizontal Metal5 stripes cross them and rise to the TopMetal1 stripes of
# the core grid above the macro.
set sram_masters {}
foreach lib [[ord::get_db] getLibs] {
  foreach master [$lib getMasters] {
    if {[string match RM_IHPSG13_* [$master getName]]} {
      lappend sram_masters [$master getName]
    }
  }
}
if {[llength $sram_masters] > 0} {
  define_pdn_grid -macro -name sram_grid -voltage_domains CORE -cells $sram_masters \
    -halo {2 2 2 2} -grid_over_boundary
  add_pdn_stripe -grid sram_grid -layer Metal5 -width 2.2 -pitch 20.0 -offset 5.0
  add_pdn_connect -grid sram_grid -layers {Metal4 Metal5}
  add_pdn_connect -grid sram_grid -layers {Metal5 TopMetal1}
}
