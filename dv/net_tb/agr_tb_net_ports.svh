// The bench keeps the virtual interfaces of its nodes here rather than in module arrays,
// because the C++ that Verilator writes for a module built apart from its parent leaves the
// interface classes of such arrays undeclared.
class agr_tb_net_ports #(
    int unsigned Nodes = 32
);
  virtual agr_tb_reset_if reset_vif[Nodes];
  virtual agr_tb_apb_if apb_vif[Nodes];
  virtual agr_tb_axis_if inject_vif[Nodes];
  virtual agr_tb_axis_if eject_vif[Nodes];
  virtual agr_tb_axi_if ring_vif[Nodes];
  virtual agr_tb_phy_if phy_vif[Nodes][NumTorusPorts];
endclass
