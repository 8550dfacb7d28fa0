class agr_tb_axis_source;

  virtual agr_tb_axis_if vif;
  string name;
  agr_tb_random random;
  int unsigned gap_percent = 20;
  int unsigned max_gap = 4;
  mailbox #(agr_tb_packet) pending;
  mailbox #(agr_tb_packet) accepted;
  mailbox #(agr_tb_packet) aborted;
  int unsigned sent_count;
  int unsigned busy;

  function new(virtual agr_tb_axis_if vif, string name);
    this.vif = vif;
    this.name = name;
    random = new({name, ".source"});
    pending = new();
    accepted = new();
    aborted = new();
  endfunction

  function void idle();
    agr_axis_req_t request = '0;
    vif.req = request;
  endfunction

  function void push(agr_tb_packet packet);
    void'(pending.try_put(packet));
  endfunction

  // packets not yet started are dropped
  function int unsigned flush();
    agr_tb_packet packet;
    int unsigned  count = 0;
    while (pending.try_get(packet) != 0) count++;
    return count;
  endfunction

  function bit quiet();
    return pending.num() == 0 && busy == 0;
  endfunction

  task run();
    agr_tb_packet packet;
    @(posedge vif.clk);
    forever begin
      if (pending.try_get(packet) == 0) begin
        pending.get(packet);
        @(posedge vif.clk);
      end
      busy = 1;
      send(packet);
      busy = 0;
    end
  endtask

  // wakes in the time step of the release edge, so a beat driven next is seen in the first
  // cycle after reset
  task wait_out_of_reset();
    if (vif.rst_n !== 1'b1) @(posedge vif.rst_n);
  endtask

  task send(agr_tb_packet packet);
    agr_axis_req_t request;
    int unsigned   beat = 0;
    wait_out_of_reset();
    while (beat < packet.length) begin
      if (random.chance(gap_percent, 100)) begin
        request = '0;
        vif.req <= request;
        repeat (random.range(1, max_gap)) @(posedge vif.clk);
      end
      request.tvalid = 1'b1;
      request.tdata  = packet.beats[beat];
      request.tlast  = (beat == packet.length - 1);
      request.tdest  = packet.dst;
      vif.req <= request;
      forever begin
        @(posedge vif.clk);
        if (vif.rst_n !== 1'b1) break;
        if (vif.rsp.tready === 1'b1) break;
      end
      if (vif.rst_n !== 1'b1) begin
        request = '0;
        vif.req <= request;
        aborted.put(packet);
        return;
      end
      if (beat == 0) packet.first_accept_cycle = current_cycle - 1;
      beat++;
    end
    packet.last_accept_cycle = current_cycle - 1;
    request = '0;
    vif.req <= request;
    sent_count++;
    accepted.put(packet);
  endtask

endclass
