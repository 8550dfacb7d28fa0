module agr_gate_reset_tb;
  timeunit 1ns; timeprecision 1ps;
  import agr_pkg::*;

  localparam realtime Period = 2.5;
  localparam int unsigned PowerOnCycles = 4;
  localparam int unsigned ResetCycles = 16;
  localparam int unsigned CheckFromResetCycle = 3;
  localparam int unsigned CheckCycles = 400;
  localparam logic [ApbDataWidth-1:0] IdValue = 32'h4147_5231;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  agr_phy_req_t [NumTorusPorts-1:0] phy_tx;
  agr_phy_rsp_t [NumTorusPorts-1:0] phy_rx;
  agr_axis_req_t inject_req;
  agr_axis_rsp_t inject_rsp;
  agr_axis_req_t eject_req;
  agr_axis_rsp_t eject_rsp;
  agr_axi_req_t ring_req;
  agr_axi_rsp_t ring_rsp;
  agr_apb_req_t apb_req;
  agr_apb_rsp_t apb_rsp;
  logic irq;

  agr_router dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .phy_tx_o    (phy_tx),
      .phy_rx_i    (phy_rx),
      .inject_req_i(inject_req),
      .inject_rsp_o(inject_rsp),
      .eject_req_o (eject_req),
      .eject_rsp_i (eject_rsp),
      .ring_req_o  (ring_req),
      .ring_rsp_i  (ring_rsp),
      .apb_req_i   (apb_req),
      .apb_rsp_o   (apb_rsp),
      .irq_o       (irq)
  );

  always #(Period / 2.0) clk = !clk;

  // quiet neighbours and host
  initial begin
    phy_rx = '0;
    inject_req = '0;
    eject_rsp = '{tready: 1'b1};
    ring_rsp = '0;
    apb_req = '0;
  end

  int unsigned cycle;
  bit checking;
  bit released;
  int unsigned failures;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void expect_known(string name, logic [1023:0] value, int unsigned width);
    for (int bit_index = 0; bit_index < width; bit_index++) begin
      if ($isunknown(value[bit_index])) begin
        failures++;
        $error("[%0d] %s is unknown (%0s reset)", cycle, name, released ? "after" : "in");
        return;
      end
    end
  endfunction

  // every control output of the router, sampled half a cycle after each rising edge
  always @(negedge clk) begin
    if (checking) begin
      for (int p = 0; p < NumTorusPorts; p++) begin
        expect_known($sformatf("phy_tx_o[%0d].word.valid", p), phy_tx[p].word.valid, 1);
        if (phy_tx[p].word.valid === 1'b1)
          expect_known($sformatf("phy_tx_o[%0d].word.ctrl", p), phy_tx[p].word.ctrl,
                       $bits(agr_link_ctrl_t));
      end
      expect_known("inject_rsp_o.tready", inject_rsp.tready, 1);
      expect_known("eject_req_o.tvalid", eject_req.tvalid, 1);
      if (eject_req.tvalid === 1'b1)
        expect_known("eject_req_o.tlast and tdest", {eject_req.tlast, eject_req.tdest},
                     1 + NodeWidth);
      expect_known("ring_req_o.aw_valid", ring_req.aw_valid, 1);
      expect_known("ring_req_o.w_valid", ring_req.w_valid, 1);
      expect_known("ring_req_o.b_ready", ring_req.b_ready, 1);
      expect_known("ring_req_o.ar_valid", ring_req.ar_valid, 1);
      expect_known("ring_req_o.r_ready", ring_req.r_ready, 1);
      if (ring_req.aw_valid === 1'b1)
        expect_known("ring_req_o.aw", ring_req.aw, $bits(agr_axi_addr_t));
      if (ring_req.w_valid === 1'b1) expect_known("ring_req_o.w.last", ring_req.w.last, 1);
      if (ring_req.ar_valid === 1'b1)
        expect_known("ring_req_o.ar", ring_req.ar, $bits(agr_axi_addr_t));
      expect_known("apb_rsp_o.pready", apb_rsp.pready, 1);
      expect_known("apb_rsp_o.pslverr", apb_rsp.pslverr, 1);
      expect_known("irq_o", irq, 1);

      // nothing is offered or accepted in reset
      if (!released && (inject_rsp.tready !== 1'b0 || eject_req.tvalid !== 1'b0 ||
                        apb_rsp.pready !== 1'b0 || ring_req.aw_valid !== 1'b0 ||
                        ring_req.ar_valid !== 1'b0 || ring_req.w_valid !== 1'b0)) begin
        failures++;
        $error("[%0d] a port offers or accepts a transfer in reset", cycle);
      end
    end
  end

  task automatic apb_read(logic [ApbAddrWidth-1:0] address, output logic [ApbDataWidth-1:0] data,
                          output logic error);
    @(posedge clk);
    apb_req <= '{paddr: address, psel: 1'b1, pstrb: '0, default: '0};
    @(posedge clk);
    apb_req.penable <= 1'b1;
    do @(posedge clk); while (apb_rsp.pready !== 1'b1);
    data = apb_rsp.prdata;
    error = apb_rsp.pslverr;
    apb_req <= '0;
  endtask

  initial begin
    logic [ApbDataWidth-1:0] data;
    logic error;

    // clock running before reset, so that the registers are seen to start unknown
    repeat (PowerOnCycles) @(posedge clk);
    #(Period / 4.0);
    if (!$isunknown({phy_tx[0].word.valid, inject_rsp.tready, eject_req.tvalid, irq})) begin
      failures++;
      $error("[%0d] control outputs are known before reset, so the run did not start unknown",
             cycle);
    end
    rst_n = 1'b0;
    $display("[%0d] reset asserted", cycle);

    repeat (CheckFromResetCycle) @(posedge clk);
    checking = 1'b1;
    repeat (ResetCycles - CheckFromResetCycle) @(posedge clk);
    rst_n <= 1'b1;
    released = 1'b1;
    $display("[%0d] reset released", cycle);
    repeat (CheckCycles / 2) @(posedge clk);

    // one register access, so that pready and pslverr are seen high as well
    apb_read(RegId, data, error);
    if (error !== 1'b0 || data !== IdValue) begin
      failures++;
      $error("[%0d] ID register read gave error %b data %h", cycle, error, data);
    end
    apb_read(16'hfff0, data, error);
    if (error !== 1'b1) begin
      failures++;
      $error("[%0d] unmapped read gave error %b", cycle, error);
    end
    repeat (CheckCycles / 2) @(posedge clk);

    if (failures == 0) $display("TEST PASSED reset_known");
    else $display("TEST FAILED reset_known: %0d checks failed", failures);
    $finish;
  end

endmodule
