module agr_gate_x_check
  import agr_pkg::*;
#(
    parameter int unsigned CheckFromResetEdge = 3
) (
    input logic                              clk_i,
    input logic                              rst_ni,
    input agr_phy_req_t  [NumTorusPorts-1:0] phy_tx_o,
    input agr_axis_rsp_t                     inject_rsp_o,
    input agr_axis_req_t                     eject_req_o,
    input agr_axi_req_t                      ring_req_o,
    input agr_apb_rsp_t                      apb_rsp_o,
    input logic                              irq_o
);
  timeunit 1ns; timeprecision 1ps;

  localparam int unsigned CtrlWidth = $bits(agr_link_ctrl_t);

  int unsigned reset_edges;
  longint unsigned cycles_checked;
  longint unsigned unknowns;

  // armed from the third rising edge after the first reset began, for the rest of the run,
  // because a reset of two cycles is released before its third edge
  always @(posedge clk_i) begin
    if ((rst_ni === 1'b0 || reset_edges > 0) && reset_edges < CheckFromResetEdge)
      reset_edges <= reset_edges + 1;
  end

  function automatic void expect_known(string name, logic [1023:0] value, int unsigned width);
    for (int bit_index = 0; bit_index < width; bit_index++) begin
      if ($isunknown(value[bit_index])) begin
        unknowns++;
        if (unknowns <= 20)
          agr_tb_pkg::fail($sformatf("%m: %s unknown at %0t, reset %b", name, $realtime, rst_ni));
        return;
      end
    end
  endfunction

  // every control output, half a cycle after each rising edge
  always @(negedge clk_i) begin
    if (reset_edges >= CheckFromResetEdge) begin
      cycles_checked++;
      for (int p = 0; p < NumTorusPorts; p++) begin
        expect_known($sformatf("phy_tx_o[%0d].word.valid", p), phy_tx_o[p].word.valid, 1);
        if (phy_tx_o[p].word.valid === 1'b1)
          expect_known($sformatf("phy_tx_o[%0d].word.ctrl", p), phy_tx_o[p].word.ctrl, CtrlWidth);
      end
      expect_known("inject_rsp_o.tready", inject_rsp_o.tready, 1);
      expect_known("eject_req_o.tvalid", eject_req_o.tvalid, 1);
      if (eject_req_o.tvalid === 1'b1)
        expect_known("eject_req_o.tlast and tdest", {eject_req_o.tlast, eject_req_o.tdest},
                     1 + NodeWidth);
      expect_known("ring_req_o.aw_valid", ring_req_o.aw_valid, 1);
      expect_known("ring_req_o.w_valid", ring_req_o.w_valid, 1);
      expect_known("ring_req_o.b_ready", ring_req_o.b_ready, 1);
      expect_known("ring_req_o.ar_valid", ring_req_o.ar_valid, 1);
      expect_known("ring_req_o.r_ready", ring_req_o.r_ready, 1);
      if (ring_req_o.aw_valid === 1'b1)
        expect_known("ring_req_o.aw", ring_req_o.aw, $bits(agr_axi_addr_t));
      if (ring_req_o.w_valid === 1'b1) expect_known("ring_req_o.w.last", ring_req_o.w.last, 1);
      if (ring_req_o.ar_valid === 1'b1)
        expect_known("ring_req_o.ar", ring_req_o.ar, $bits(agr_axi_addr_t));
      expect_known("apb_rsp_o.pready", apb_rsp_o.pready, 1);
      expect_known("apb_rsp_o.pslverr", apb_rsp_o.pslverr, 1);
      expect_known("irq_o", irq_o, 1);
    end
  end

  // a run in which the check never armed fails
  final begin
    $display("%m: %0d cycles checked, %0d unknown control outputs", cycles_checked, unknowns);
    if (cycles_checked == 0) agr_tb_pkg::fail($sformatf("%m: control outputs never checked"));
  end

endmodule

// every router of a gate-level build carries the check
bind agr_router agr_gate_x_check u_gate_x_check (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .phy_tx_o    (phy_tx_o),
    .inject_rsp_o(inject_rsp_o),
    .eject_req_o (eject_req_o),
    .ring_req_o  (ring_req_o),
    .apb_rsp_o   (apb_rsp_o),
    .irq_o       (irq_o)
);
