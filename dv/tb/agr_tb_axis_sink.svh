class agr_tb_axis_sink;

  virtual agr_tb_axis_if vif;
  string name;
  agr_tb_random random;
  int unsigned ready_percent = 100;
  int unsigned max_stall = 12;
  mailbox #(agr_tb_packet) received;
  int unsigned received_count;
  int unsigned partial_count;

  function new(virtual agr_tb_axis_if vif, string name);
    this.vif = vif;
    this.name = name;
    random = new({name, ".sink"});
    received = new();
  endfunction

  function void idle();
    agr_axis_rsp_t response = '0;
    vif.rsp = response;
  endfunction

  // tready is drawn every cycle, but never held low past max_stall cycles, so the node always sinks
  task run();
    agr_axis_rsp_t response;
    agr_tb_packet frame;
    int unsigned stall = 0;
    bit ready = 1'b0;
    forever begin
      @(posedge vif.clk);
      if (vif.rst_n !== 1'b1) begin
        if (frame != null) partial_count++;
        frame = null;
      end else if (vif.req.tvalid === 1'b1) begin
        if (frame == null) begin
          frame = new();
          frame.eject_first_cycle = current_cycle - 1;
          frame.src = vif.req.tdest;
        end
        if (ready) begin
          frame.beats.push_back(vif.req.tdata);
          if (vif.req.tlast === 1'b1) begin
            frame.eject_last_cycle = current_cycle - 1;
            frame.length = frame.beats.size();
            frame.id = agr_tb_packet::id_of(frame.beats[0]);
            received_count++;
            received.put(frame);
            frame = null;
          end
        end
      end

      ready = (stall >= max_stall) || random.chance(ready_percent, 100);
      stall = ready ? 0 : stall + 1;
      response.tready = ready;
      vif.rsp <= response;
    end
  endtask

endclass
