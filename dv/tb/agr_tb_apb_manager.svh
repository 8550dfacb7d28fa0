class agr_tb_apb_manager;

  virtual agr_tb_apb_if vif;
  string name;
  agr_tb_random random;
  int unsigned max_idle = 2;
  int unsigned timeout_cycles = 2000;
  int unsigned last_wait_states;
  local realtime completed_at = -1.0;
  local semaphore bus;

  function new(virtual agr_tb_apb_if vif, string name);
    this.vif = vif;
    this.name = name;
    random = new({name, ".apb"});
    bus = new(1);
  endfunction

  function void idle();
    agr_apb_req_t request = '0;
    vif.req = request;
  endfunction

  // one transfer, returns pslverr; idle cycles before it are drawn from [0, max_idle], and a
  // caller that is at a rising edge already can start the setup phase there with aligned set
  task transfer(input bit write, input logic [ApbAddrWidth-1:0] address,
                input logic [ApbDataWidth-1:0] wdata, output logic [ApbDataWidth-1:0] rdata,
                output bit error, input logic [ApbDataWidth/8-1:0] strobe = '1,
                input bit aligned = 1'b0);
    agr_apb_req_t request;
    int unsigned  waited;
    realtime      setup_at;
    bus.get();
    if (!aligned) begin
      int unsigned idle_cycles = random.range(0, max_idle);
      // with no idle cycle the setup phase follows the previous completion on the same edge
      if (idle_cycles != 0 || $realtime != completed_at) begin
        repeat (idle_cycles) @(posedge vif.clk);
        @(posedge vif.clk);
      end
    end

    // setup
    request = '0;
    request.psel = 1'b1;
    request.pwrite = write;
    request.paddr = address;
    request.pwdata = write ? wdata : ApbDataWidth'(random.word());
    request.pstrb = write ? strobe : '0;
    request.pprot = 3'(random.range(0, 7));
    vif.req <= request;
    setup_at = $realtime;

    // The access phase waits for an edge later than the setup. A caller that resumed on another
    // name of the same clock can still see this interface's edge of that time step, and an access
    // driven there would overwrite the setup phase.
    request.penable = 1'b1;
    do @(posedge vif.clk); while ($realtime == setup_at);
    vif.req <= request;
    waited = 0;
    forever begin
      @(posedge vif.clk);
      if (vif.rsp.pready === 1'b1) break;
      waited++;
      if (waited >= timeout_cycles) begin
        $fatal(1, "[%0d] %s: no pready within %0d cycles at 0x%04h", current_cycle, name,
               timeout_cycles, address);
      end
    end
    last_wait_states = waited;
    rdata = vif.rsp.prdata;
    error = vif.rsp.pslverr;
    request = '0;
    vif.req <= request;
    completed_at = $realtime;
    bus.put();
  endtask

  task write(logic [ApbAddrWidth-1:0] address, logic [ApbDataWidth-1:0] data);
    logic [ApbDataWidth-1:0] unused;
    bit error;
    transfer(1'b1, address, data, unused, error);
    if (error)
      fail_at_cycle($sformatf("%s: write 0x%04h = 0x%08h got pslverr", name, address, data));
  endtask

  task read(input logic [ApbAddrWidth-1:0] address, output logic [ApbDataWidth-1:0] data);
    bit error;
    transfer(1'b0, address, '0, data, error);
    if (error) fail_at_cycle($sformatf("%s: read 0x%04h got pslverr", name, address));
  endtask

  task read_expect(logic [ApbAddrWidth-1:0] address, logic [ApbDataWidth-1:0] expected,
                   logic [ApbDataWidth-1:0] mask = '1);
    logic [ApbDataWidth-1:0] data;
    read(address, data);
    if ((data & mask) !== (expected & mask)) begin
      fail_at_cycle($sformatf(
                    "%s: read 0x%04h = 0x%08h, expected 0x%08h under mask 0x%08h",

                    name,
                    address,
                    data,
                    expected,
                    mask
                    ));
    end
  endtask

  task write_expect_error(logic [ApbAddrWidth-1:0] address, logic [ApbDataWidth-1:0] data,
                          logic [ApbDataWidth/8-1:0] strobe = '1);
    logic [ApbDataWidth-1:0] unused;
    bit error;
    transfer(1'b1, address, data, unused, error, strobe);
    if (!error) fail_at_cycle($sformatf("%s: write 0x%04h expected pslverr", name, address));
  endtask

  task read_expect_error(logic [ApbAddrWidth-1:0] address);
    logic [ApbDataWidth-1:0] unused;
    bit error;
    transfer(1'b0, address, '0, unused, error);
    if (!error) fail_at_cycle($sformatf("%s: read 0x%04h expected pslverr", name, address));
  endtask

endclass
