# Power grid, small build top

source $::env(PLATFORM_DIR)/openRoad/pdn/BLOCKS_grid_strategy.tcl

# Connect the table RAMs' M4 power pins to the top's M5 stripes. The
# platform's macro grid joins only M5 to M6, which powers the slices through
# their M5 pins and leaves both RAMs unpowered.
add_pdn_connect -grid {ElementGrid} -layers {M4 M5}
