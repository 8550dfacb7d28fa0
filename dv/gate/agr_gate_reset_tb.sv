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

  always @(posedge clk) cycle <= cycle + 1;

  // nothing is offered or accepted in reset, and the bound check covers every control output
  always @(negedge clk) begin
    if (checking && !released) begin
      for (int p = 0; p < NumTorusPorts; p++) begin
        if (phy_tx[p].word.valid !== 1'b0)
          agr_tb_pkg::fail($sformatf("[%0d] port %0d sends a word in reset", cycle, p));
      end
      if (inject_rsp.tready !== 1'b0 || eject_req.tvalid !== 1'b0 || apb_rsp.pready !== 1'b0 ||
          ring_req.aw_valid !== 1'b0 || ring_req.ar_valid !== 1'b0 ||
          ring_req.w_valid !== 1'b0 || irq !== 1'b0) begin
        agr_tb_pkg::fail($sformatf("[%0d] a handshake or the interrupt is high in reset", cycle));
      end
    end
  end

  task automatic apb_read(logic [ApbAddrWidth-1:0] address, output logic [ApbDataWidth-1:0] data,
                          output logic error);
    @(posedge clk);
    apb_req <= '{paddr: address, psel: 1'b1, pstrb: '0, default: '0};
    @(posedge clk);
    apb_req.penable <= 1'b1;
    for (int wait_cycles = 1; wait_cycles <= 16; wait_cycles++) begin
      @(posedge clk);
      if (apb_rsp.pready === 1'b1) break;
      if (wait_cycles == 16) agr_tb_pkg::fail($sformatf("[%0d] no pready for %h", cycle, address));
    end
    data  = apb_rsp.prdata;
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
      agr_tb_pkg::fail($sformatf("[%0d] outputs known before reset", cycle));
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
      agr_tb_pkg::fail($sformatf("[%0d] ID read: error %b data %h", cycle, error, data));
    end
    apb_read(16'hfff0, data, error);
    if (error !== 1'b1) begin
      agr_tb_pkg::fail($sformatf("[%0d] unmapped read gave error %b", cycle, error));
    end
    repeat (CheckCycles / 2) @(posedge clk);

    if (agr_tb_pkg::failures == 0) $display("TEST PASSED reset_known");
    else $display("TEST FAILED reset_known: %0d checks failed", agr_tb_pkg::failures);
    $finish;
  end

endmodule
