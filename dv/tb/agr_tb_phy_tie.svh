// receive side of a port with nothing behind it
class agr_tb_phy_tie;

  static function void loss_of_signal(virtual agr_tb_phy_if port);
    agr_phy_rsp_t response = '0;
    response.los = 1'b1;
    port.rx = response;
  endfunction

endclass
