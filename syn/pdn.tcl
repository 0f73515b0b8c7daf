source $::env(PLATFORM_DIR)/openRoad/pdn/grid_strategy-M1-M2-M5-M6.tcl

# MACRO STRAPS
# The core M5 straps repeat every 5.4 um, wider than fakeram_512x8 (4.18 um),
# so such a macro can sit between two of them with its M4 rails left open.
# Every unrotated macro gets its own M5 straps every 2.16 um, tied to core M6.
add_pdn_stripe -grid {CORE_macro_grid_1} -layer M5 -width 0.12 -spacing 0.072 -pitch 2.16 \
  -offset 0.3
add_pdn_connect -grid {CORE_macro_grid_1} -layers {M5 M6}
