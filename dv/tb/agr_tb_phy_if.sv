interface agr_tb_phy_if (
    input logic clk
);
  timeunit 1ns; timeprecision 1ps;
  import agr_pkg::*;

  agr_phy_req_t tx;
  agr_phy_rsp_t rx;

endinterface
