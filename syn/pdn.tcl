# Uppsala-DTE power grid
source $::env(PLATFORM_DIR)/openRoad/pdn/grid_strategy-M1-M2-M5-M6.tcl

# Strap the macros on M5 at a finer pitch. The fakeram_512x8 is 4.18 um wide,
# narrower than the 5.4 um pitch of the core M5 stripes, so without these it
# can fall between two stripes and leave its M4 power pins unconnected.
add_pdn_stripe -grid {CORE_macro_grid_1} -layer {M5} -width {0.12} -spacing {0.072} \
  -pitch {1.2} -offset {0.3}
add_pdn_connect -grid {CORE_macro_grid_1} -layers {M5 M6}
