module agr_drain_ring
  import agr_pkg::*;
#(
    parameter type axi_req_t = agr_axi_req_t,
    parameter type axi_rsp_t = agr_axi_rsp_t,
    parameter int unsigned WriteDepth = 4,
    parameter int unsigned DataDepth = 16,
    localparam int unsigned RingPtrWidth = 16,
    localparam int unsigned DataCountWidth = $clog2(DataDepth + 1)
) (
    input  logic                          clk_i,
    // verilator lint_off SYNCASYNCNET
    // the reset also disables the assertions, which Verilator counts as a synchronous use
    input  logic                          rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic     [  AxiAddrWidth-1:0] ring_base_i,
    input  logic     [  RingPtrWidth-1:0] ring_slots_i,
    output logic     [  RingPtrWidth-1:0] write_ptr_o,
    output logic     [  RingPtrWidth-1:0] read_ptr_o,
    output logic                          full_o,
    // spill, up to WriteDepth bursts outstanding
    output logic                          spill_ready_o,
    input  logic                          spill_start_i,
    input  logic     [   LengthWidth-1:0] spill_length_i,
    output logic     [DataCountWidth-1:0] spill_space_o,
    input  logic                          spill_beat_i,
    input  logic                          spill_last_i,
    input  logic     [     FlitWidth-1:0] spill_data_i,
    output logic                          spill_done_o,
    output logic                          spill_ok_o,
    output logic                          spill_error_o,
    output logic     [               1:0] spill_resp_o,
    // read-back, one burst at a time
    output logic                          fetch_ready_o,
    input  logic                          fetch_start_i,
    output logic                          fetch_beat_o,
    output logic     [     FlitWidth-1:0] fetch_data_o,
    output logic     [               1:0] fetch_resp_o,
    output logic                          fetch_last_o,
    // axi4 manager
    output axi_req_t                      req_o,
    input  axi_rsp_t                      rsp_i
);

  localparam int unsigned SlotShift = 9;
  localparam int unsigned CountWidth = RingPtrWidth + 1;
  localparam int unsigned WriteCountWidth = $clog2(WriteDepth + 1);
  localparam int unsigned DataAddrWidth = $clog2(DataDepth);
  localparam logic [2:0] BeatSize = 3'($clog2(AxiDataWidth / 8));
  localparam logic [1:0] BurstIncr = 2'b01;

  function automatic logic [RingPtrWidth-1:0] next_slot(logic [RingPtrWidth-1:0] slot,
                                                        logic [RingPtrWidth-1:0] slots);
    return (slot + 1'b1 == slots) ? '0 : slot + 1'b1;
  endfunction

  function automatic logic [RingPtrWidth-1:0] prev_slot(logic [RingPtrWidth-1:0] slot,
                                                        logic [RingPtrWidth-1:0] slots);
    return (slot == '0) ? slots - 1'b1 : slot - 1'b1;
  endfunction

  function automatic logic [AxiAddrWidth-1:0] slot_addr(logic [AxiAddrWidth-1:0] base,
                                                        logic [RingPtrWidth-1:0] slot);
    return base + (AxiAddrWidth'(slot) << SlotShift);
  endfunction

  // slot pointers, a slot counts once its write response was okay
  logic [RingPtrWidth-1:0] write_ptr_q;
  logic [RingPtrWidth-1:0] read_ptr_q;
  logic [CountWidth-1:0] count_q;
  logic spill_ok;
  logic fetch_done;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      count_q <= '0;
    end else begin
      if (spill_ok) begin
        write_ptr_q <= next_slot(write_ptr_q, ring_slots_i);
      end
      if (fetch_done) begin
        read_ptr_q <= next_slot(read_ptr_q, ring_slots_i);
      end
      count_q <= count_q + CountWidth'(spill_ok) - CountWidth'(fetch_done);
    end
  end

  assign write_ptr_o = write_ptr_q;
  assign read_ptr_o = read_ptr_q;
  // a ring of no slots holds nothing, so it is never full
  assign full_o = ring_slots_i != '0 && count_q >= CountWidth'(ring_slots_i);

  // write address and response, in order on one id
  logic [RingPtrWidth-1:0] alloc_ptr_q;
  logic [WriteCountWidth-1:0] writes_q;
  logic flush_q;
  logic aw_valid_q;
  agr_axi_addr_t aw_q;
  logic b_take;
  logic b_error;
  logic b_kept;
  logic [WriteCountWidth-1:0] writes_after;
  logic room_q;

  // no burst starts in a cycle with a write response, so every burst that an error gives up
  // has raised AWVALID before the response was taken
  assign spill_ready_o = !aw_valid_q && !flush_q && !rsp_i.b_valid &&
      writes_q < WriteCountWidth'(WriteDepth) && room_q;
  assign b_take = writes_q != '0 && rsp_i.b_valid;
  assign b_error = rsp_i.b.resp != 2'b00;
  // after an error every younger burst in flight is given up too, so the slots stay in order
  assign b_kept = b_take && (b_error || flush_q);
  assign spill_ok = b_take && !b_kept;
  assign spill_done_o = b_take;
  assign spill_ok_o = spill_ok;
  assign spill_error_o = b_take && b_error && !flush_q;
  assign spill_resp_o = rsp_i.b.resp;
  assign writes_after = writes_q + WriteCountWidth'(spill_start_i) - WriteCountWidth'(b_take);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_ptr_q <= '0;
      writes_q <= '0;
      flush_q <= 1'b0;
      aw_valid_q <= 1'b0;
      aw_q <= '0;
      room_q <= 1'b0;
    end else begin
      // one cycle late, which is safe because a start holds AWVALID for at least a cycle
      room_q   <= count_q + CountWidth'(writes_q) < CountWidth'(ring_slots_i);
      writes_q <= writes_after;
      flush_q  <= (flush_q || (b_take && b_error)) && writes_after != '0;
      if (spill_start_i) begin
        alloc_ptr_q <= next_slot(alloc_ptr_q, ring_slots_i);
      end else if (b_kept) begin
        alloc_ptr_q <= prev_slot(alloc_ptr_q, ring_slots_i);
      end
      if (spill_start_i) begin
        aw_valid_q <= 1'b1;
        aw_q <= '{
            id: '0,
            addr: slot_addr(ring_base_i, alloc_ptr_q),
            len: 8'(spill_length_i) - 8'd1,
            size: BeatSize,
            burst: BurstIncr,
            cache: '0,
            prot: '0
        };
      end else if (aw_valid_q && rsp_i.aw_ready) begin
        aw_valid_q <= 1'b0;
      end
    end
  end

  // write data queue
  logic [DataDepth-1:0][FlitWidth-1:0] w_data_q;
  logic [DataDepth-1:0] w_last_q;
  logic [DataAddrWidth-1:0] w_fill_q;
  logic [DataAddrWidth-1:0] w_sent_q;
  logic [DataCountWidth-1:0] w_count_q;
  logic w_take;
  logic w_pending;

  assign w_pending = w_count_q != '0;
  assign w_take = w_pending && rsp_i.w_ready;
  assign spill_space_o = DataCountWidth'(DataDepth) - w_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_fill_q  <= '0;
      w_sent_q  <= '0;
      w_count_q <= '0;
    end else begin
      if (spill_beat_i) begin
        w_fill_q <= w_fill_q + 1'b1;
      end
      if (w_take) begin
        w_sent_q <= w_sent_q + 1'b1;
      end
      w_count_q <= w_count_q + DataCountWidth'(spill_beat_i) - DataCountWidth'(w_take);
    end
  end

  always_ff @(posedge clk_i) begin
    if (spill_beat_i) begin
      w_data_q[w_fill_q] <= spill_data_i;
      w_last_q[w_fill_q] <= spill_last_i;
    end
  end

  // read address and data
  logic fetch_busy_q;
  logic ar_valid_q;
  agr_axi_addr_t ar_q;

  assign fetch_ready_o = !fetch_busy_q && count_q != '0;
  assign fetch_beat_o = fetch_busy_q && rsp_i.r_valid;
  assign fetch_data_o = rsp_i.r.data;
  assign fetch_resp_o = rsp_i.r.resp;
  assign fetch_last_o = rsp_i.r.last;
  assign fetch_done = fetch_beat_o && rsp_i.r.last;

  // every read-back fetches a whole slot's packet room, the head flit gives the length
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_busy_q <= 1'b0;
      ar_valid_q <= 1'b0;
      ar_q <= '0;
    end else begin
      if (fetch_start_i) begin
        fetch_busy_q <= 1'b1;
        ar_valid_q <= 1'b1;
        ar_q <= '{
            id: '0,
            addr: slot_addr(ring_base_i, read_ptr_q),
            len: 8'(MaxPacketFlits - 1),
            size: BeatSize,
            burst: BurstIncr,
            cache: '0,
            prot: '0
        };
      end else begin
        if (ar_valid_q && rsp_i.ar_ready) begin
          ar_valid_q <= 1'b0;
        end
        if (fetch_done) begin
          fetch_busy_q <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    req_o = '0;
    req_o.aw_valid = aw_valid_q;
    req_o.aw = aw_q;
    req_o.w_valid = w_pending;
    if (w_pending) begin
      req_o.w.data = w_data_q[w_sent_q];
      req_o.w.strb = '1;
      req_o.w.last = w_last_q[w_sent_q];
    end
    req_o.b_ready = writes_q != '0;
    req_o.ar_valid = ar_valid_q;
    req_o.ar = ar_q;
    req_o.r_ready = fetch_busy_q;
  end

  // assertions
`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  assert property (req_o.aw_valid && !rsp_i.aw_ready |=> req_o.aw_valid && $stable(req_o.aw))
  else $error("agr_drain_ring: write address changed before it was taken");

  assert property (req_o.w_valid && !rsp_i.w_ready |=> req_o.w_valid && $stable(req_o.w))
  else $error("agr_drain_ring: write data changed before it was taken");

  assert property (req_o.ar_valid && !rsp_i.ar_ready |=> req_o.ar_valid && $stable(req_o.ar))
  else $error("agr_drain_ring: read address changed before it was taken");

  assert property (spill_start_i |-> spill_ready_o && spill_length_i != '0 &&
                   spill_length_i <= LengthWidth'(MaxPacketFlits))
  else $error("agr_drain_ring: spill started while busy or with a bad length");

  assert property (spill_beat_i |-> w_count_q < DataCountWidth'(DataDepth))
  else $error("agr_drain_ring: write data queue overflow");

  assert property (rsp_i.b_valid |-> writes_q != '0)
  else $error("agr_drain_ring: write response with no burst outstanding");

  assert property (!(spill_start_i && b_take))
  else $error("agr_drain_ring: burst started in the cycle of a write response");

  assert property (fetch_start_i |-> fetch_ready_o)
  else $error("agr_drain_ring: read-back started while busy or empty");

  assert property (count_q <= CountWidth'(ring_slots_i) || $changed(ring_slots_i))
  else $error("agr_drain_ring: more packets than slots");

  assert property (rsp_i.r_valid && fetch_busy_q |-> !ar_valid_q)
  else $error("agr_drain_ring: read data before the read address was taken");

  assert property (full_o |-> count_q != '0)
  else $error("agr_drain_ring: ring reported full with no packet in it");

  // cover points
  cover_spill_aw_stall :
  cover property (req_o.aw_valid && !rsp_i.aw_ready);
  cover_spill_w_stall :
  cover property (req_o.w_valid && !rsp_i.w_ready);
  cover_ring_wrap :
  cover property (fetch_done && next_slot(read_ptr_q, ring_slots_i) == '0);
  cover_ring_full :
  cover property (full_o && ring_slots_i != '0);
  cover_ring_write_error :
  cover property (spill_error_o);
  cover_ring_read_error :
  cover property (fetch_beat_o && fetch_resp_o != 2'b00);
`endif

endmodule
