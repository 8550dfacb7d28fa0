interface agr_tb_reset_if (
    input logic clk
);
  timeunit 1ns; timeprecision 1ps;

  logic rst_n = 1'b1;

endinterface
