module agr_router
  import agr_pkg::*;
#(
    parameter agr_cfg_t Cfg = AgrDefaultCfg,
    parameter type phy_req_t = agr_phy_req_t,
    parameter type phy_rsp_t = agr_phy_rsp_t,
    parameter type axis_req_t = agr_axis_req_t,
    parameter type axis_rsp_t = agr_axis_rsp_t,
    parameter type axi_req_t = agr_axi_req_t,
    parameter type axi_rsp_t = agr_axi_rsp_t,
    parameter type apb_req_t = agr_apb_req_t,
    parameter type apb_rsp_t = agr_apb_rsp_t
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    output phy_req_t  [NumTorusPorts-1:0] phy_tx_o,
    input  phy_rsp_t  [NumTorusPorts-1:0] phy_rx_i,
    input  axis_req_t                     inject_req_i,
    output axis_rsp_t                     inject_rsp_o,
    output axis_req_t                     eject_req_o,
    input  axis_rsp_t                     eject_rsp_i,
    output axi_req_t                      ring_req_o,
    input  axi_rsp_t                      ring_rsp_i,
    input  apb_req_t                      apb_req_i,
    output apb_rsp_t                      apb_rsp_o,
    output logic                          irq_o
);

endmodule
