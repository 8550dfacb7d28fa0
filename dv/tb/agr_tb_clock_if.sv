interface agr_tb_clock_if;
  timeunit 1ns; timeprecision 1ps;

  logic clk = 1'b0;

endinterface
