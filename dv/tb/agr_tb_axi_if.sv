interface agr_tb_axi_if (
    input logic clk,
    input logic rst_n
);
  timeunit 1ns; timeprecision 1ps;
  import agr_pkg::*;

  agr_axi_req_t req;
  agr_axi_rsp_t rsp;

  assert property (@(posedge clk) disable iff (!rst_n) req.aw_valid && !rsp.aw_ready |=> req.aw_valid && $stable(
      req.aw
  ))
  else agr_tb_pkg::fail_at_cycle("axi: aw withdrawn or changed before aw_ready");
  assert property (@(posedge clk) disable iff (!rst_n) req.w_valid && !rsp.w_ready |=> req.w_valid && $stable(
      req.w
  ))
  else agr_tb_pkg::fail_at_cycle("axi: w withdrawn or changed before w_ready");
  assert property (@(posedge clk) disable iff (!rst_n) req.ar_valid && !rsp.ar_ready |=> req.ar_valid && $stable(
      req.ar
  ))
  else agr_tb_pkg::fail_at_cycle("axi: ar withdrawn or changed before ar_ready");

endinterface
