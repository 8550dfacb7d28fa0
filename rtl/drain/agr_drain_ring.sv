module agr_drain_ring
  import agr_pkg::*;
#(
    parameter type axi_req_t = agr_axi_req_t,
    parameter type axi_rsp_t = agr_axi_rsp_t,
    localparam int unsigned RingPtrWidth = 16,
    localparam int unsigned BeatWidth = $clog2(MaxPacketFlits)
) (
    input  logic                         clk_i,
    // verilator lint_off SYNCASYNCNET
    // the reset also disables the assertions, which Verilator counts as a synchronous use
    input  logic                         rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic [     AxiAddrWidth-1:0] ring_base_i,
    input  logic [     RingPtrWidth-1:0] ring_slots_i,
    output logic [     RingPtrWidth-1:0] write_ptr_o,
    output logic [     RingPtrWidth-1:0] read_ptr_o,
    output logic                         full_o,
    // spill, one burst at a time
    output logic                         spill_ready_o,
    input  logic                         spill_start_i,
    input  logic [      LengthWidth-1:0] spill_length_i,
    input  logic                         spill_beat_i,
    input  logic [        FlitWidth-1:0] spill_data_i,
    output logic                         spill_done_o,
    output logic [                  1:0] spill_resp_o,
    // read-back, one burst at a time
    output logic                         fetch_ready_o,
    input  logic                         fetch_start_i,
    output logic                         fetch_beat_o,
    output logic [        FlitWidth-1:0] fetch_data_o,
    output logic [                  1:0] fetch_resp_o,
    output logic                         fetch_last_o,
    // axi4 manager
    output axi_req_t                     req_o,
    input  axi_rsp_t                     rsp_i
);

  localparam int unsigned SlotShift = 9;
  localparam int unsigned CountWidth = RingPtrWidth + 1;
  localparam logic [2:0] BeatSize = 3'($clog2(AxiDataWidth / 8));
  localparam logic [1:0] BurstIncr = 2'b01;

  function automatic logic [RingPtrWidth-1:0] next_slot(logic [RingPtrWidth-1:0] slot,
                                                       logic [RingPtrWidth-1:0] slots);
    return (slot + 1'b1 == slots) ? '0 : slot + 1'b1;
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
  assign full_o = count_q >= CountWidth'(ring_slots_i);

  // write address and response
  logic spill_busy_q;
  logic aw_valid_q;
  agr_axi_addr_t aw_q;
  logic [BeatWidth-1:0] w_last_beat_q;
  logic b_take;

  assign spill_ready_o = !spill_busy_q && !full_o;
  assign b_take = spill_busy_q && rsp_i.b_valid;
  assign spill_done_o = b_take;
  assign spill_resp_o = rsp_i.b.resp;
  assign spill_ok = b_take && rsp_i.b.resp == 2'b00;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      spill_busy_q <= 1'b0;
      aw_valid_q <= 1'b0;
      aw_q <= '0;
      w_last_beat_q <= '0;
    end else begin
      if (spill_start_i) begin
        spill_busy_q <= 1'b1;
        aw_valid_q <= 1'b1;
        aw_q <= '{
            id: '0,
            addr: slot_addr(ring_base_i, write_ptr_q),
            len: 8'(spill_length_i) - 8'd1,
            size: BeatSize,
            burst: BurstIncr,
            cache: '0,
            prot: '0
        };
        w_last_beat_q <= spill_length_i - 1'b1;
      end else begin
        if (aw_valid_q && rsp_i.aw_ready) begin
          aw_valid_q <= 1'b0;
        end
        if (b_take) begin
          spill_busy_q <= 1'b0;
        end
      end
    end
  end

  // write data, the whole packet fits so reads of it never wait
  logic [MaxPacketFlits-1:0][FlitWidth-1:0] w_data_q;
  logic [BeatWidth-1:0] w_fill_q;
  logic [BeatWidth-1:0] w_sent_q;
  logic w_take;
  logic w_pending;

  assign w_pending = w_sent_q != w_fill_q;
  assign w_take = w_pending && rsp_i.w_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_fill_q <= '0;
      w_sent_q <= '0;
    end else if (spill_start_i) begin
      w_fill_q <= '0;
      w_sent_q <= '0;
    end else begin
      if (spill_beat_i) begin
        w_fill_q <= w_fill_q + 1'b1;
      end
      if (w_take) begin
        w_sent_q <= w_sent_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (spill_beat_i) begin
      w_data_q[w_fill_q] <= spill_data_i;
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
    req_o.w.data = w_data_q[w_sent_q];
    req_o.w.strb = '1;
    req_o.w.last = w_sent_q == w_last_beat_q;
    req_o.b_ready = spill_busy_q;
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

  assert property (fetch_start_i |-> fetch_ready_o)
  else $error("agr_drain_ring: read-back started while busy or empty");

  assert property (spill_beat_i |-> spill_busy_q && !spill_start_i &&
                   w_fill_q <= w_last_beat_q)
  else $error("agr_drain_ring: more write data than the burst holds");

  assert property (b_take |-> !w_pending && !aw_valid_q)
  else $error("agr_drain_ring: write response before the burst was sent");

  assert property (count_q <= CountWidth'(ring_slots_i) || $changed(ring_slots_i))
  else $error("agr_drain_ring: more packets than slots");

  assert property (rsp_i.r_valid && fetch_busy_q |-> !ar_valid_q)
  else $error("agr_drain_ring: read data before the read address was taken");
`endif

endmodule
