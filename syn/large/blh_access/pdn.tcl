# Power grid, large Access block

source $::env(PLATFORM_DIR)/openRoad/pdn/BLOCK_grid_strategy.tcl

# Connect the RAM macros' M4 power pins to the block's M5 stripes. The block
# grid alone leaves every macro unpowered.
define_pdn_grid -name {macro} -voltage_domains {CORE} -macro \
  -orient {R0 R180 MX MY} -halo {2.0 2.0 2.0 2.0} -default
add_pdn_connect -grid {macro} -layers {M4 M5}
