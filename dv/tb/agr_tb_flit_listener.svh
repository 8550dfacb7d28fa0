// receives every new data flit a monitor sees leave a transmit interface
virtual class agr_tb_flit_listener;
  pure virtual function void flit_sent(agr_tb_flit_record_t flit);
endclass
