interface agr_tb_axis_if (
    input logic clk,
    input logic rst_n
);
  timeunit 1ns; timeprecision 1ps;
  import agr_pkg::*;

  agr_axis_req_t req;
  agr_axis_rsp_t rsp;

  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      req.tvalid
  ) && !$isunknown(
      rsp.tready
  ))
  else agr_tb_pkg::fail_at_cycle("axis: tvalid or tready unknown");
  assert property (@(posedge clk) disable iff (!rst_n) req.tvalid && !rsp.tready |=> req.tvalid && $stable(
      req
  ))
  else agr_tb_pkg::fail_at_cycle("axis: beat withdrawn or changed before tready");
  assert property (@(posedge clk) disable iff (!rst_n) req.tvalid |-> !$isunknown(
      {req.tlast, req.tdest}
  ))
  else agr_tb_pkg::fail_at_cycle("axis: tlast or tdest unknown with tvalid");

endinterface
