// ATE channel-group interface

interface blh_ate_if
  import blh_build_pkg::*;
  import blh_pkg::*;
(
    input logic clk
);

  logic [NUM_GROUPS-1:0] in_valid;
  logic [NUM_GROUPS-1:0] in_ready;
  logic [NUM_GROUPS-1:0][GROUP_W-1:0] in_data;
  logic [NUM_GROUPS-1:0] out_valid;
  logic [NUM_GROUPS-1:0] out_ready;
  logic [NUM_GROUPS-1:0][GROUP_W-1:0] out_data;

endinterface
