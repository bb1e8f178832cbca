// Large build parameters

package blh_build_pkg;

  localparam int unsigned NUM_PARTITIONS = 16;
  localparam int unsigned NUM_CHAINS = 256;
  localparam int unsigned MAX_CHAIN_LEN = 128;
  localparam int unsigned NUM_DOMAINS = 4;
  localparam int unsigned NUM_CHANNELS = 32;
  localparam int unsigned FABRIC_STAGES = 2;

endpackage
