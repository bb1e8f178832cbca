// Small build parameters

package blh_build_pkg;

  localparam int unsigned NUM_PARTITIONS = 4;
  localparam int unsigned NUM_CHAINS = 64;
  localparam int unsigned MAX_CHAIN_LEN = 64;
  localparam int unsigned NUM_DOMAINS = 2;
  localparam int unsigned NUM_CHANNELS = 8;
  // Reach stages each way between the fabric and every slice. A test build may set another
  // count of one or more.
`ifdef BLH_FABRIC_STAGES
  localparam int unsigned FABRIC_STAGES = `BLH_FABRIC_STAGES;
`else
  localparam int unsigned FABRIC_STAGES = 1;
`endif

endpackage
