interface agr_tb_apb_if (
    input logic clk,
    input logic rst_n
);
  timeunit 1ns; timeprecision 1ps;
  import agr_pkg::*;

  agr_apb_req_t req;
  agr_apb_rsp_t rsp;

  // manager side of the protocol
  assert property (@(posedge clk) disable iff (!rst_n) req.psel && !req.penable |=> req.psel && req.penable)
  else agr_tb_pkg::fail_at_cycle("apb: setup phase not followed by access phase");
  assert property (@(posedge clk) disable iff (!rst_n) req.psel && req.penable && !rsp.pready |=> $stable(
      req
  ))
  else agr_tb_pkg::fail_at_cycle("apb: request changed during wait states");

  // completer side
  assert property (@(posedge clk) disable iff (!rst_n) req.psel && req.penable && rsp.pready |-> !$isunknown(
      rsp.pslverr
  ))
  else agr_tb_pkg::fail_at_cycle("apb: pslverr unknown at completion");
  assert property (@(posedge clk) disable iff (!rst_n) req.psel && req.penable && rsp.pready && !req.pwrite && !rsp.pslverr |-> !$isunknown(
      rsp.prdata
  ))
  else agr_tb_pkg::fail_at_cycle("apb: read data unknown at completion");

endinterface
