// Formal build parameters

package blh_build_pkg;

  localparam int unsigned NUM_PARTITIONS = 2;
  localparam int unsigned NUM_CHAINS = 32;
  localparam int unsigned MAX_CHAIN_LEN = 4;
  localparam int unsigned NUM_DOMAINS = 2;
  localparam int unsigned NUM_CHANNELS = 8;
  // A task may set another reach stage count
`ifdef BLH_FABRIC_STAGES
  localparam int unsigned FABRIC_STAGES = `BLH_FABRIC_STAGES;
`else
  localparam int unsigned FABRIC_STAGES = 1;
`endif

endpackage
