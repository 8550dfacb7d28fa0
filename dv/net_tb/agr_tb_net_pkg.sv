package agr_tb_net_pkg;
  timeunit 1ns; timeprecision 1ps;
  import agr_pkg::*;
  import agr_tb_pkg::*;

  `include "agr_tb_torus.svh"
  `include "agr_tb_flood.svh"
  `include "agr_tb_net_monitor.svh"
  `include "agr_tb_traffic.svh"
  `include "agr_tb_manager.svh"
  `include "agr_tb_net_ports.svh"

endpackage
