class agr_tb_clock;

  virtual agr_tb_clock_if vif;
  realtime period;
  local bit running;

  function new(virtual agr_tb_clock_if vif, realtime period = 2.5);
    this.vif = vif;
    this.period = period;
  endfunction

  task start();
    if (running) return;
    running = 1'b1;
    fork
      forever begin
        #(period / 2.0);
        current_cycle++;
        vif.clk = 1'b1;
        #(period / 2.0);
        vif.clk = 1'b0;
      end
    join_none
  endtask

  task wait_cycles(int unsigned cycles);
    repeat (cycles) @(posedge vif.clk);
  endtask

endclass
