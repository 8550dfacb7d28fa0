// one router with the bus interfaces of its node and the router's side of every torus link
module agr_tb_node #(
    parameter agr_pkg::agr_cfg_t Cfg = agr_pkg::AgrDefaultCfg
) (
    input logic clk
);
  import agr_pkg::*;
  import agr_tb_pkg::*;

  agr_tb_reset_if reset_if (.clk(clk));
  agr_tb_apb_if apb_if (
      .clk  (clk),
      .rst_n(reset_if.rst_n)
  );
  agr_tb_axis_if inject_if (
      .clk  (clk),
      .rst_n(reset_if.rst_n)
  );
  agr_tb_axis_if eject_if (
      .clk  (clk),
      .rst_n(reset_if.rst_n)
  );
  agr_tb_axi_if ring_if (
      .clk  (clk),
      .rst_n(reset_if.rst_n)
  );

  agr_phy_req_t [NumTorusPorts-1:0] phy_tx;
  agr_phy_rsp_t [NumTorusPorts-1:0] phy_rx;
  logic irq;

  for (genvar p = 0; p < NumTorusPorts; p++) begin : g_port
    agr_tb_phy_if phy_if (.clk(clk));
    assign phy_if.tx = phy_tx[p];
    assign phy_rx[p] = phy_if.rx;
  end

  // the netlist is built at the default configuration and keeps no parameters
`ifdef AGR_GATE_LEVEL
  agr_router dut (
`else
  agr_router #(
      .Cfg(Cfg)
  ) dut (
`endif
      .clk_i       (clk),
      .rst_ni      (reset_if.rst_n),
      .phy_tx_o    (phy_tx),
      .phy_rx_i    (phy_rx),
      .inject_req_i(inject_if.req),
      .inject_rsp_o(inject_if.rsp),
      .eject_req_o (eject_if.req),
      .eject_rsp_i (eject_if.rsp),
      .ring_req_o  (ring_if.req),
      .ring_rsp_i  (ring_if.rsp),
      .apb_req_i   (apb_if.req),
      .apb_rsp_o   (apb_if.rsp),
      .irq_o       (irq)
  );

  // poisoned fragments that leave on outputs 6 and 7, once the bench names its tracker
  agr_tb_cut_tracker cut_tracker;
  int unsigned node_id;
`ifndef AGR_GATE_LEVEL
  // a netlist keeps no names of the outputs behind the crossbar
  // Outputs are read only out of reset. When the synchronizer starts at 0 the router's reset has
  // no falling edge, so its registers keep their random start values until the first clock edge.
  always @(posedge clk) begin
    if (cut_tracker != null && reset_if.rst_n === 1'b1) begin
      if (dut.eject_valid)
        cut_tracker.output_flit(node_id, PortNode, 0, dut.eject_flit.ftype, dut.eject_flit.poison,
                                dut.eject_flit.data);
      if (dut.drain_valid)
        cut_tracker.output_flit(node_id, PortService, dut.drain_flit.vc, dut.drain_flit.ftype,
                                dut.drain_flit.poison, dut.drain_flit.data);
    end
  end
`endif

endmodule
