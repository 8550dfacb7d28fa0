class agr_tb_watchdog;

  string name;
  longint unsigned cycle_limit;
  longint unsigned age_limit = 4000;
  int unsigned check_interval = 64;
  local longint unsigned born[int unsigned];
  local string what[int unsigned];

  function new(string name, longint unsigned cycle_limit = 200000);
    this.name = name;
    this.cycle_limit = cycle_limit;
  endfunction

  function void packet_started(agr_tb_packet packet);
    born[packet.id] = current_cycle;
    what[packet.id] = packet.describe();
  endfunction

  function void packet_finished(int unsigned id);
    if (born.exists(id)) begin
      born.delete(id);
      what.delete(id);
    end
  endfunction

  // packets that a reset or a cut may have taken are no longer watched
  function void forget_all();
    born.delete();
    what.delete();
  endfunction

  function int unsigned outstanding();
    return born.num();
  endfunction

  task run(virtual agr_tb_clock_if clock);
    forever begin
      repeat (check_interval) @(posedge clock.clk);
      if (current_cycle >= cycle_limit) begin
        $fatal(1, "[%0d] %s: cycle limit of %0d reached", current_cycle, name, cycle_limit);
      end
      foreach (born[id]) begin
        if (current_cycle - born[id] > age_limit) begin
          $fatal(1, "[%0d] %s: %s older than %0d cycles", current_cycle, name, what[id], age_limit);
        end
      end
    end
  endtask

endclass
