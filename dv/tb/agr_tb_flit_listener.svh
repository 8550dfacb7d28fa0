// receives every new data flit a monitor sees leave a transmit interface, and link restarts
virtual class agr_tb_flit_listener;
  pure virtual function void flit_sent(agr_tb_flit_record_t flit);
  // the sender's link left the up state, which ends every worm open on it
  virtual function void link_restarted(int unsigned node, int unsigned port);
  endfunction
endclass
