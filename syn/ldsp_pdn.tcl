source $::env(PLATFORM_DIR)/pdn.tcl

# SRAM SUPPLIES
# VDDARRAY! is the bit-cell supply and goes to the core supply with VDD!.
add_global_connection -net {VDD} -pin_pattern {^VDD!$} -power
add_global_connection -net {VDD} -pin_pattern {^VDDARRAY!$} -power
add_global_connection -net {VSS} -pin_pattern {^VSS!$} -ground
global_connect

# SRAM GRID
# The macro supply pins are Metal4 columns, joined by Metal5 stripes that reach
# the TopMetal1 stripes of the core grid. The core grid is cut at the macro
# edge without a halo. A halo ended the Metal1 rails under a TopMetal1 stripe
# that runs beside a macro, where the Metal1-to-TopMetal1 via no longer fits.
define_pdn_grid -macro -name {sram} -voltage_domains {CORE} \
  -cells {RM_IHPSG13_1P_1024x64_c2_bm_bist RM_IHPSG13_1P_1024x16_c2_bm_bist
          RM_IHPSG13_1P_1024x32_c2_bm_bist RM_IHPSG13_1P_1024x8_c2_bm_bist} \
  -halo {0.0 0.0} -grid_over_boundary
add_pdn_stripe -grid {sram} -layer {Metal5} -width {2.2} -pitch {12.0} -offset {4.0}
add_pdn_connect -grid {sram} -layers {Metal4 Metal5}
add_pdn_connect -grid {sram} -layers {Metal5 TopMetal1}
