source $::env(PLATFORM_DIR)/openRoad/pdn/BLOCK_grid_strategy.tcl

# fakeram power pins sit on M4 under the block's M5 straps
define_pdn_grid -name ram -voltage_domains {CORE} -macro -default -halo {2.0 2.0 2.0 2.0}
add_pdn_connect -grid ram -layers {M4 M5}
