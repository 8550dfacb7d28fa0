class agr_tb_reset;

  virtual agr_tb_reset_if vif;
  string name;
  agr_tb_random random;
  realtime period;
  int unsigned min_cycles = 2;
  int unsigned max_cycles = 24;
  bit in_reset = 1'b1;
  local bit applied;
  longint unsigned release_cycle;
  event asserted;
  event released;
  event last_cycle;
  event edge_before_first_cycle;

  function new(virtual agr_tb_reset_if vif, string name, realtime period = 2.5);
    this.vif = vif;
    this.name = name;
    this.period = period;
    random = new({name, ".reset"});
  endfunction

  // assertion lands anywhere inside a cycle and release right after a rising edge; a router
  // behind a two-stage synchronizer leaves reset two rising edges after release_cycle
  task apply(int unsigned cycles = 0);
    realtime offset;
    if (cycles == 0) cycles = random.range(min_cycles, max_cycles);
    if (cycles < 2) cycles = 2;
    // The first assertion comes at once, before the first rising clock edge, so that registers of
    // a random initial state are reset too. A router whose synchronized reset starts low sees no
    // falling edge and resets its registers at that first rising edge instead.
    offset  = applied ? period * real'(random.range(5, 95)) / 100.0 : 0.001;
    applied = 1'b1;
    #(offset);
    vif.rst_n = 1'b0;
    in_reset  = 1'b1;
    ->asserted;
    $display("[%0d] %s: reset asserted for %0d cycles", current_cycle, name, cycles);
    repeat (cycles - 1) @(posedge vif.clk);
    ->last_cycle;
    @(posedge vif.clk);
    vif.rst_n <= 1'b1;
    release_cycle = current_cycle;
    in_reset = 1'b0;
    ->released;

    // a waiter on this event starts a transfer at once, so that its first cycle is the first
    // cycle after reset; waiting for a clock edge after released instead resumes in the release
    // time step in some simulators
    @(posedge vif.clk);
    ->edge_before_first_cycle;
  endtask

  task wait_released();
    if (in_reset) @released;
  endtask

endclass
