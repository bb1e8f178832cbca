// TAP interface

interface blh_tap_if;

  // Agent side, used while remote_bitbang is off
  logic tck_run;
  logic tck_gen;
  logic agent_tms;
  logic agent_tdi;
  logic agent_trst_n;

  // remote_bitbang side
  logic remote;
  logic remote_tck;
  logic remote_tms;
  logic remote_tdi;
  logic remote_trst_n;

  // Pins
  logic tck;
  logic tms;
  logic tdi;
  logic tdo;
  logic tdo_en;
  logic trst_n;

  assign tck = remote ? remote_tck : tck_gen;
  assign tms = remote ? remote_tms : agent_tms;
  assign tdi = remote ? remote_tdi : agent_tdi;
  assign trst_n = remote ? remote_trst_n : agent_trst_n;

endinterface
