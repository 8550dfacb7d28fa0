class agr_tb_axi_memory;

  localparam longint unsigned BeatBytes = 64'(AxiDataWidth / 8);

  virtual agr_tb_axi_if vif;
  string name;
  agr_tb_random random;
  int unsigned ready_percent = 70;
  int unsigned min_response_delay = 0;
  int unsigned max_response_delay = 8;
  logic [AxiDataWidth-1:0] memory[longint unsigned];
  logic [AxiAddrWidth-1:0] error_addresses[$];
  int unsigned write_bursts;
  int unsigned read_bursts;

  local agr_axi_addr_t write_addresses[$];
  local agr_axi_addr_t read_addresses[$];
  local agr_axi_b_t responses[$];
  local longint unsigned response_due[$];

  function new(virtual agr_tb_axi_if vif, string name);
    this.vif = vif;
    this.name = name;
    random = new({name, ".axi"});
  endfunction

  function void idle();
    agr_axi_rsp_t response = '0;
    vif.rsp = response;
  endfunction

  function bit is_error(logic [AxiAddrWidth-1:0] address);
    foreach (error_addresses[i]) if (error_addresses[i] == address) return 1'b1;
    return 1'b0;
  endfunction

  function void reset_state();
    write_addresses.delete();
    read_addresses.delete();
    responses.delete();
    response_due.delete();
  endfunction

  // write address, write data and read address are accepted at random, one read burst streams
  // at a time, responses leave after a random delay
  task run();
    agr_axi_rsp_t response = '0;
    agr_axi_addr_t read_burst;
    int unsigned write_beat = 0;
    int unsigned read_beat = 0;
    bit write_error = 1'b0;
    bit reading = 1'b0;
    forever begin
      @(posedge vif.clk);
      if (vif.rst_n !== 1'b1) begin
        reset_state();
        write_beat = 0;
        read_beat = 0;
        reading = 1'b0;
        response = '0;
        vif.rsp <= response;
        continue;
      end

      // handshakes of the cycle just sampled
      if (vif.req.aw_valid && response.aw_ready) write_addresses.push_back(vif.req.aw);
      if (vif.req.w_valid && response.w_ready) begin
        agr_axi_addr_t   burst = write_addresses[0];
        longint unsigned address = longint'(burst.addr) + longint'(write_beat) * BeatBytes;
        if (vif.req.w.strb != '1) fail_at_cycle($sformatf("%s: partial write strobe", name));
        if (burst.burst != 2'b01 || burst.size != 3'd5) begin
          fail_at_cycle($sformatf("%s: burst type %0d size %0d", name, burst.burst, burst.size));
        end
        write_error |= is_error(burst.addr);
        memory[address/BeatBytes] = vif.req.w.data;
        if (vif.req.w.last != (write_beat == 32'(burst.len))) begin
          fail_at_cycle($sformatf("%s: wlast on beat %0d of %0d", name, write_beat, burst.len + 1));
        end
        write_beat++;
        if (vif.req.w.last) begin
          agr_axi_b_t b;
          b.id   = burst.id;
          b.resp = write_error ? 2'b10 : 2'b00;
          responses.push_back(b);
          response_due.push_back(current_cycle + 64'(random.range(min_response_delay, max_response_delay)));
          void'(write_addresses.pop_front());
          write_beat  = 0;
          write_error = 1'b0;
          write_bursts++;
        end
      end
      if (response.b_valid && vif.req.b_ready) begin
        void'(responses.pop_front());
        void'(response_due.pop_front());
      end
      if (vif.req.ar_valid && response.ar_ready) read_addresses.push_back(vif.req.ar);
      if (response.r_valid && vif.req.r_ready) begin
        read_beat++;
        if (response.r.last) begin
          reading   = 1'b0;
          read_beat = 0;
          read_bursts++;
        end
      end

      // drive the next cycle
      response.aw_ready = random.chance(ready_percent, 100);
      response.w_ready  = write_addresses.size() > 0 && random.chance(ready_percent, 100);
      response.ar_ready = random.chance(ready_percent, 100);
      if (!response.b_valid) begin
        response.b_valid = responses.size() > 0 && current_cycle >= response_due[0];
        if (response.b_valid) response.b = responses[0];
      end else if (vif.req.b_ready) begin
        response.b_valid = 1'b0;
      end
      if (!reading && read_addresses.size() > 0) begin
        read_burst = read_addresses.pop_front();
        reading = 1'b1;
      end
      if (!response.r_valid || vif.req.r_ready) begin
        response.r_valid = reading && random.chance(ready_percent, 100);
        if (response.r_valid) begin
          longint unsigned address = longint'(read_burst.addr) + longint'(read_beat) * BeatBytes;
          response.r.id   = read_burst.id;
          response.r.data = memory.exists(address / BeatBytes) ? memory[address/BeatBytes] : 'x;
          response.r.resp = is_error(read_burst.addr) ? 2'b10 : 2'b00;
          response.r.last = (read_beat == 32'(read_burst.len));
        end
      end
      vif.rsp <= response;
    end
  endtask

endclass
