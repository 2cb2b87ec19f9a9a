# Power grid

# Take the platform's core ring, rails and stripes
source $::env(PLATFORM_DIR)/pdn.tcl

# Join the supplies of the SRAM macros to the core nets
add_global_connection -net {VDD} -pin_pattern {^VDD!$} -power
add_global_connection -net {VDD} -pin_pattern {^VDDARRAY!$} -power
add_global_connection -net {VSS} -pin_pattern {^VSS!$} -ground
global_connect

# Reach the macros' Metal4 supply pins with Metal5 stripes, which meet the TopMetal1 stripes
if {[llength [get_cells -quiet -filter "ref_name =~ RM_IHPSG13_*" *]] > 0} {
  define_pdn_grid -name {sram} -voltage_domains {CORE} -macro -cells {RM_IHPSG13_.*} \
    -halo {2.0 2.0 2.0 2.0} -grid_over_boundary
  add_pdn_stripe -grid {sram} -layer {Metal5} -width {2.0} -pitch {20.0} -offset {5.0}
  add_pdn_connect -grid {sram} -layers {Metal4 Metal5}
  add_pdn_connect -grid {sram} -layers {Metal5 TopMetal1}
}
