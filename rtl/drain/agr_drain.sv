module agr_drain
  import agr_pkg::*;
#(
    parameter agr_cfg_t Cfg = AgrDefaultCfg,
    parameter type axi_req_t = agr_axi_req_t,
    parameter type axi_rsp_t = agr_axi_rsp_t,
    localparam int unsigned RingPtrWidth = 16
) (
    input  logic                               clk_i,
    // verilator lint_off SYNCASYNCNET
    // the reset also disables the assertions, which Verilator counts as a synchronous use
    input  logic                               rst_ni,
    // verilator lint_on SYNCASYNCNET
    // verilator lint_off UNUSEDSIGNAL
    // only the high-water mark is used here
    input  agr_csr_cfg_t                       cfg_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                               valid_i,
    input  agr_flit_t                          flit_i,
    output logic                               credit_o,
    input  logic         [   AxiAddrWidth-1:0] ring_base_i,
    input  logic         [   RingPtrWidth-1:0] ring_slots_i,
    output logic         [   RingPtrWidth-1:0] ring_write_ptr_o,
    output logic         [   RingPtrWidth-1:0] ring_read_ptr_o,
    output logic                               reinject_valid_o,
    output agr_flit_t                          reinject_flit_o,
    input  logic                               reinject_ready_i,
    output logic         [   ApbDataWidth-1:0] status_o,
    output axi_req_t                           req_o,
    input  axi_rsp_t                           rsp_i,
    output agr_event_t                         event_o,
    input  logic                               event_ready_i,
    // events replaced while waiting for the log
    output logic         [                2:0] event_lost_o,
    output logic         [  NumEventKinds-1:0] event_due_o,
    output logic         [NumNodeCounters-1:0] count_o
);

  localparam int unsigned StageDepth = Cfg.EjectDepth;
  localparam int unsigned StageAddrWidth = $clog2(StageDepth);
  localparam int unsigned StageCountWidth = $clog2(StageDepth + 1);
  localparam int unsigned BufFlits = Cfg.DrainFlits;
  localparam int unsigned BufAddrWidth = $clog2(BufFlits);
  localparam int unsigned BufCountWidth = $clog2(BufFlits + 1);
  localparam int unsigned DescDepth = Cfg.DrainDepth;
  localparam int unsigned DescAddrWidth = $clog2(DescDepth);
  localparam int unsigned DescCountWidth = $clog2(DescDepth + 1);
  localparam int unsigned WindowDepth = 8;
  localparam int unsigned WriteDepth = 4;
  localparam int unsigned WriteAddrWidth = $clog2(WriteDepth);
  localparam int unsigned SpillDepth = 16;
  localparam int unsigned SpillCountWidth = $clog2(SpillDepth + 1);
  localparam int unsigned WindowAddrWidth = $clog2(WindowDepth);
  localparam int unsigned WindowCountWidth = $clog2(WindowDepth + 1);
  localparam int unsigned ReinjectDepth = 12;
  localparam int unsigned ReinjectCountWidth = $clog2(ReinjectDepth + 1);
  localparam logic [VcWidth-1:0] DrainedVc = 3'd0;

  typedef struct packed {
    logic                 poison;
    agr_flit_type_e       ftype;
    logic [FlitWidth-1:0] data;
  } stage_entry_t;

  typedef enum logic [1:0] {
    SlotSpill,
    SlotReinject,
    SlotKeep,
    SlotDone
  } slot_state_e;

  typedef struct packed {
    logic [BufAddrWidth-1:0] addr;
    logic [LengthWidth-1:0]  length;
    slot_state_e             state;
  } slot_t;

  function automatic logic [BufAddrWidth-1:0] buf_next(logic [BufAddrWidth-1:0] addr);
    return (addr == BufAddrWidth'(BufFlits - 1)) ? '0 : addr + 1'b1;
  endfunction

  function automatic logic [BufAddrWidth-1:0] buf_advance(logic [BufAddrWidth-1:0] addr,
                                                          logic [LengthWidth-1:0] length);
    logic [BufAddrWidth:0] sum;
    sum = {1'b0, addr} + (BufAddrWidth + 1)'(length);
    return (sum >= (BufAddrWidth + 1)'(BufFlits)) ?
        BufAddrWidth'(sum - (BufAddrWidth + 1)'(BufFlits)) : BufAddrWidth'(sum);
  endfunction

  // input staging, whose freed slots are the credit of output 7
  logic stage_push;
  logic stage_pop;
  logic [StageAddrWidth-1:0] stage_write_q;
  logic [StageAddrWidth-1:0] stage_read_q;
  logic [StageCountWidth-1:0] stage_ram_q;
  logic [StageCountWidth-1:0] stage_total_q;
  logic stage_fetch;
  logic stage_fetch_q;
  stage_entry_t stage_rdata;
  stage_entry_t [1:0] stage_out_q;
  logic [1:0] stage_out_count_q;
  logic [1:0] stage_out_after_pop;

  // discarded packets pass without a slot or a credit
  assign stage_push = valid_i && flit_i.vc == DrainedVc;

  agr_ram_1r1w #(
      .Depth(StageDepth),
      .Width($bits(stage_entry_t))
  ) u_stage (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (stage_push),
      .waddr_i(stage_write_q),
      .wdata_i({flit_i.poison, flit_i.ftype, flit_i.data}),
      .re_i   (stage_fetch),
      .raddr_i(stage_read_q),
      .rdata_o(stage_rdata)
  );

  assign stage_out_after_pop = stage_out_count_q - 2'(stage_pop);
  assign stage_fetch = stage_ram_q != '0 && (stage_out_after_pop + 2'(stage_fetch_q)) < 2'd2;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_write_q <= '0;
      stage_read_q <= '0;
      stage_ram_q <= '0;
      stage_total_q <= '0;
      stage_fetch_q <= 1'b0;
      stage_out_count_q <= '0;
    end else begin
      if (stage_push) begin
        stage_write_q <= stage_write_q + 1'b1;
      end
      if (stage_fetch) begin
        stage_read_q <= stage_read_q + 1'b1;
      end
      stage_ram_q <= stage_ram_q + StageCountWidth'(stage_push) - StageCountWidth'(stage_fetch);
      stage_total_q <= stage_total_q + StageCountWidth'(stage_push) - StageCountWidth'(stage_pop);
      stage_fetch_q <= stage_fetch;
      stage_out_count_q <= stage_out_after_pop + 2'(stage_fetch_q);
    end
  end

  always_ff @(posedge clk_i) begin
    if (stage_pop) begin
      stage_out_q[0] <= stage_out_q[1];
    end
    if (stage_fetch_q) begin
      stage_out_q[stage_out_after_pop[0]] <= stage_rdata;
    end
  end

  assign credit_o = stage_pop;

  // capture into the buffer
  stage_entry_t head;
  logic head_is_head;
  logic head_is_tail;
  logic poisoned_q;
  logic poisoned_now;
  logic drop;
  agr_route_word_t header_q;
  agr_route_word_t header_now;
  logic [BufAddrWidth-1:0] write_ptr_q;
  logic [BufAddrWidth-1:0] packet_start_q;
  logic [BufCountWidth-1:0] packet_flits_q;
  logic [BufCountWidth-1:0] flits_q;
  logic [DescCountWidth-1:0] desc_count_q;
  logic buffer_ready;
  logic buffer_room;
  logic [1:0] written_tails;
  logic buffer_write;

  assign head = stage_out_q[0];
  assign head_is_head = is_head(head.ftype);
  assign head_is_tail = is_tail(head.ftype);
  assign poisoned_now = head.poison || (!head_is_head && poisoned_q);
  assign header_now = head_is_head ? head.data[RouteWordWidth-1:0] : header_q;
  assign drop = head_is_tail && poisoned_now;
  assign buffer_room = flits_q < BufCountWidth'(BufFlits) &&
      (!head_is_tail || desc_count_q < DescCountWidth'(DescDepth));
  assign stage_pop = stage_out_count_q != '0 && (drop || (buffer_ready && buffer_room));
  assign buffer_write = stage_pop && !drop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      poisoned_q <= 1'b0;
      header_q <= '0;
      write_ptr_q <= '0;
      packet_start_q <= '0;
      packet_flits_q <= '0;
    end else if (stage_pop) begin
      header_q <= header_now;
      if (drop) begin
        poisoned_q <= 1'b0;
        write_ptr_q <= packet_start_q;
        packet_flits_q <= '0;
      end else if (head_is_tail) begin
        poisoned_q <= 1'b0;
        write_ptr_q <= buf_next(write_ptr_q);
        packet_start_q <= buf_next(write_ptr_q);
        packet_flits_q <= '0;
      end else begin
        poisoned_q <= poisoned_now;
        write_ptr_q <= buf_next(write_ptr_q);
        packet_flits_q <= packet_flits_q + 1'b1;
      end
    end
  end

  // read slot, shared by spill and reinjection
  logic read;
  logic [BufAddrWidth-1:0] read_addr;
  logic [FlitWidth-1:0] read_data;

  agr_drain_buffer #(
      .Cfg(Cfg)
  ) u_buffer (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .write_valid_i  (buffer_write),
      .write_ready_o  (buffer_ready),
      .write_addr_i   (write_ptr_q),
      .write_data_i   (head.data),
      .write_tail_i   (head_is_tail),
      .written_tails_o(written_tails),
      .read_i         (read),
      .read_addr_i    (read_addr),
      .read_data_o    (read_data)
  );

  // descriptor queue of whole packets not yet started
  logic [DescDepth-1:0][LengthWidth-1:0] desc_length_q;
  logic [DescAddrWidth-1:0] desc_write_q;
  logic [DescAddrWidth-1:0] desc_read_q;
  logic [DescCountWidth-1:0] ready_count_q;
  logic [LengthWidth-1:0] desc_head_length;
  logic [BufAddrWidth-1:0] next_start_q;
  logic desc_push;
  logic desc_pop;

  assign desc_push = buffer_write && head_is_tail;
  assign desc_head_length = desc_length_q[desc_read_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      desc_write_q  <= '0;
      desc_read_q   <= '0;
      desc_count_q  <= '0;
      ready_count_q <= '0;
      next_start_q  <= '0;
    end else begin
      if (desc_push) begin
        desc_write_q <= desc_write_q + 1'b1;
      end
      if (desc_pop) begin
        desc_read_q  <= desc_read_q + 1'b1;
        next_start_q <= buf_advance(next_start_q, desc_head_length);
      end
      desc_count_q  <= desc_count_q + DescCountWidth'(desc_push) - DescCountWidth'(desc_pop);
      // a packet is ready once its tail is in a bank, not while it waits in the skid
      ready_count_q <= ready_count_q + DescCountWidth'(written_tails) - DescCountWidth'(desc_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (desc_push) begin
      desc_length_q[desc_write_q] <= LengthWidth'(packet_flits_q + 1'b1);
    end
  end

  // started packets, freed in buffer order
  slot_t [WindowDepth-1:0] window_q;
  logic [WindowAddrWidth-1:0] window_head_q;
  logic [WindowAddrWidth-1:0] window_tail_q;
  logic [WindowCountWidth-1:0] window_count_q;
  logic window_free;
  logic [LengthWidth-1:0] freed_length;
  logic start_spill;
  logic start_buffer;
  logic keep_found;
  logic [WindowAddrWidth-1:0] keep_slot;
  logic keep_found_q;
  logic [WindowAddrWidth-1:0] keep_slot_q;
  logic keep_ready;

  assign desc_pop = start_spill || start_buffer;
  assign window_free = window_count_q != '0 && window_q[window_head_q].state == SlotDone;
  assign freed_length = window_free ? window_q[window_head_q].length : '0;

  // oldest packet kept after a write error
  always_comb begin
    keep_found = 1'b0;
    keep_slot  = '0;
    for (int unsigned k = 0; k < WindowDepth; k++) begin
      logic [WindowAddrWidth-1:0] slot;
      slot = window_head_q + WindowAddrWidth'(k);
      if (!keep_found && WindowCountWidth'(k) < window_count_q && window_q[slot].state == SlotKeep) begin
        keep_found = 1'b1;
        keep_slot  = slot;
      end
    end
  end

  // the search is registered for timing, and the state read again in case the slot was taken
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      keep_found_q <= 1'b0;
      keep_slot_q  <= '0;
    end else begin
      keep_found_q <= keep_found;
      keep_slot_q  <= keep_slot;
    end
  end

  assign keep_ready = keep_found_q && window_q[keep_slot_q].state == SlotKeep;

  // occupancy
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flits_q <= '0;
    end else begin
      flits_q <= flits_q + BufCountWidth'(buffer_write) - BufCountWidth'(freed_length) -
          (stage_pop && drop ? packet_flits_q : '0);
    end
  end

  // spill stream
  logic read_turn_q;
  logic read_spill;
  logic read_rein;
  logic ring_spill_ready;
  logic spill_done;
  logic spill_ok;
  logic spill_error;
  logic [1:0] spill_resp;
  logic [SpillCountWidth-1:0] spill_space;
  logic spill_active;
  logic spill_next;
  logic [BufAddrWidth-1:0] spill_addr_q;
  logic [LengthWidth-1:0] spill_left_q;
  logic [WindowAddrWidth-1:0] spill_slot_q;
  logic [WindowAddrWidth-1:0] read_spill_slot_q;
  agr_route_word_t [WindowDepth-1:0] spill_header_q;
  logic [WriteDepth-1:0][WindowAddrWidth-1:0] response_slot_q;
  logic [WriteAddrWidth-1:0] response_head_q;
  logic [WriteAddrWidth-1:0] response_tail_q;
  logic [WindowAddrWidth-1:0] response_slot;
  logic spill_want;
  logic above_high_water;
  logic spill_on;
  logic spill_episode_q;

  assign above_high_water = TimeoutWidth'(flits_q) > cfg_i.drain_high_water;
  // a full descriptor queue also spills, or short packets could fill it far below the mark
  assign spill_on = above_high_water || desc_count_q == DescCountWidth'(DescDepth);
  assign spill_active = spill_left_q != '0;
  assign spill_next = !spill_active || (spill_left_q == 4'd1 && read_spill);
  assign spill_want = spill_on && spill_next && ring_spill_ready && ready_count_q != '0 &&
      window_count_q < WindowCountWidth'(WindowDepth);
  assign response_slot = response_slot_q[response_head_q];

  // reinjection stream
  logic ring_fetch_ready;
  logic fetch_beat;
  logic [FlitWidth-1:0] fetch_data;
  logic [1:0] fetch_resp;
  logic fetch_last;
  logic fetch_active;
  logic start_keep;
  logic start_fetch;
  logic rein_claim;
  logic [ReinjectCountWidth:0] rein_future;
  logic buffer_want;
  logic queue_turn_q;
  logic [BufAddrWidth-1:0] rein_addr_q;
  logic [LengthWidth-1:0] rein_left_q;
  logic [LengthWidth-1:0] rein_length_q;
  logic [WindowAddrWidth-1:0] rein_slot_q;
  logic read_spill_q;
  logic read_spill_last_q;
  logic read_spill_head_q;
  logic read_rein_q;
  agr_flit_type_e read_ftype_q;
  logic [ReinjectCountWidth-1:0] rein_total_q;

  // the next packet is taken in the cycle of the last read, so packets follow without a gap
  assign rein_future = (ReinjectCountWidth + 1)'(rein_total_q) +
      (ReinjectCountWidth + 1)'(read_rein_q) + (ReinjectCountWidth + 1)'(rein_left_q);
  assign rein_claim = (rein_left_q == '0 || (rein_left_q == 4'd1 && read_rein)) &&
      !fetch_active && reinject_ready_i &&
      rein_future <= (ReinjectCountWidth + 1)'(ReinjectDepth - MaxPacketFlits);
  assign buffer_want = rein_claim && !keep_ready && ready_count_q != '0 &&
      window_count_q < WindowCountWidth'(WindowDepth);
  assign start_keep = rein_claim && keep_ready;

  // spill and reinjection take turns at the queue front
  always_comb begin
    start_spill  = 1'b0;
    start_buffer = 1'b0;
    if (spill_want && buffer_want) begin
      start_spill  = !queue_turn_q;
      start_buffer = queue_turn_q;
    end else begin
      start_spill  = spill_want;
      start_buffer = buffer_want;
    end
  end

  assign start_fetch = rein_claim && !keep_ready && !buffer_want && ring_fetch_ready;

  // read arbitration, round robin per flit

  assign read_spill = spill_active && (rein_left_q == '0 || !read_turn_q) &&
      spill_space > SpillCountWidth'(read_spill_q);
  assign read_rein = rein_left_q != '0 && !read_spill;
  assign read = read_spill || read_rein;
  assign read_addr = read_spill ? spill_addr_q : rein_addr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_turn_q <= 1'b0;
      read_turn_q <= 1'b0;
      spill_addr_q <= '0;
      spill_left_q <= '0;
      spill_slot_q <= '0;
      rein_addr_q <= '0;
      rein_left_q <= '0;
      rein_length_q <= '0;
      rein_slot_q <= '0;
      read_spill_q <= 1'b0;
      read_spill_last_q <= 1'b0;
      read_spill_slot_q <= '0;
      read_spill_head_q <= 1'b0;
      response_head_q <= '0;
      response_tail_q <= '0;
      read_rein_q <= 1'b0;
      read_ftype_q <= FlitBody;
      spill_episode_q <= 1'b0;
    end else begin
      if (spill_want && buffer_want) begin
        queue_turn_q <= !queue_turn_q;
      end
      if (spill_active && rein_left_q != '0) begin
        read_turn_q <= !read_turn_q;
      end

      if (start_spill) begin
        spill_addr_q <= next_start_q;
        spill_left_q <= desc_head_length;
        spill_slot_q <= window_tail_q;
      end else if (read_spill) begin
        spill_addr_q <= buf_next(spill_addr_q);
        spill_left_q <= spill_left_q - 1'b1;
      end

      if (start_buffer || start_keep) begin
        rein_addr_q   <= start_keep ? window_q[keep_slot_q].addr : next_start_q;
        rein_left_q   <= start_keep ? window_q[keep_slot_q].length : desc_head_length;
        rein_length_q <= start_keep ? window_q[keep_slot_q].length : desc_head_length;
        rein_slot_q   <= start_keep ? keep_slot_q : window_tail_q;
      end else if (read_rein) begin
        rein_addr_q <= buf_next(rein_addr_q);
        rein_left_q <= rein_left_q - 1'b1;
      end

      read_spill_q <= read_spill;
      read_spill_last_q <= read_spill && spill_left_q == 4'd1;
      read_spill_slot_q <= spill_slot_q;
      if (start_spill) begin
        response_tail_q <= response_tail_q + 1'b1;
      end
      if (spill_done) begin
        response_head_q <= response_head_q + 1'b1;
      end
      read_spill_head_q <= read_spill && spill_left_q == window_q[spill_slot_q].length;
      read_rein_q <= read_rein;
      read_ftype_q <= agr_flit_type_e'({rein_left_q == 4'd1, rein_left_q == rein_length_q});

      if (!spill_on) begin
        spill_episode_q <= 1'b0;
      end else if (start_spill) begin
        spill_episode_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_spill_head_q) begin
      spill_header_q[read_spill_slot_q] <= read_data[RouteWordWidth-1:0];
    end
    if (start_spill) begin
      response_slot_q[response_tail_q] <= window_tail_q;
    end
  end

  // window updates
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_q <= '0;
      window_head_q <= '0;
      window_tail_q <= '0;
      window_count_q <= '0;
    end else begin
      if (desc_pop) begin
        window_q[window_tail_q] <= '{
            addr: next_start_q,
            length: desc_head_length,
            state: start_spill ? SlotSpill : SlotReinject
        };
        window_tail_q <= window_tail_q + 1'b1;
      end
      if (start_keep) begin
        window_q[keep_slot_q].state <= SlotReinject;
      end
      if (read_rein && rein_left_q == 4'd1) begin
        window_q[rein_slot_q].state <= SlotDone;
      end
      if (spill_done) begin
        window_q[response_slot].state <= spill_ok ? SlotDone : SlotKeep;
      end
      if (window_free) begin
        window_head_q <= window_head_q + 1'b1;
      end
      window_count_q <= window_count_q + WindowCountWidth'(desc_pop) - WindowCountWidth'(window_free);
    end
  end

  // ring
  logic ring_full;

  agr_drain_ring #(
      .axi_req_t (axi_req_t),
      .axi_rsp_t (axi_rsp_t),
      .WriteDepth(WriteDepth),
      .DataDepth (SpillDepth)
  ) u_ring (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .ring_base_i   (ring_base_i),
      .ring_slots_i  (ring_slots_i),
      .write_ptr_o   (ring_write_ptr_o),
      .read_ptr_o    (ring_read_ptr_o),
      .full_o        (ring_full),
      .spill_ready_o (ring_spill_ready),
      .spill_start_i (start_spill),
      .spill_length_i(desc_head_length),
      .spill_space_o (spill_space),
      .spill_beat_i  (read_spill_q),
      .spill_last_i  (read_spill_last_q),
      .spill_data_i  (read_data),
      .spill_done_o  (spill_done),
      .spill_ok_o    (spill_ok),
      .spill_error_o (spill_error),
      .spill_resp_o  (spill_resp),
      .fetch_ready_o (ring_fetch_ready),
      .fetch_start_i (start_fetch),
      .fetch_beat_o  (fetch_beat),
      .fetch_data_o  (fetch_data),
      .fetch_resp_o  (fetch_resp),
      .fetch_last_o  (fetch_last),
      .req_o         (req_o),
      .rsp_i         (rsp_i)
  );

  // reinjection queue and read-back landing
  logic fetch_lost;
  logic [1:0] fetch_error;
  logic fetch_bad_length;
  agr_route_word_t fetch_header;

  agr_drain_reinject #(
      .Depth(ReinjectDepth)
  ) u_reinject (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .read_valid_i      (read_rein_q),
      .read_ftype_i      (read_ftype_q),
      .read_data_i       (read_data),
      .fetch_start_i     (start_fetch),
      .fetch_beat_i      (fetch_beat),
      .fetch_data_i      (fetch_data),
      .fetch_resp_i      (fetch_resp),
      .fetch_last_i      (fetch_last),
      .fetch_active_o    (fetch_active),
      .fetch_lost_o      (fetch_lost),
      .fetch_error_o     (fetch_error),
      .fetch_bad_length_o(fetch_bad_length),
      .fetch_header_o    (fetch_header),
      .total_o           (rein_total_q),
      .valid_o           (reinject_valid_o),
      .flit_o            (reinject_flit_o),
      .ready_i           (reinject_ready_i)
  );

  // status
  always_comb begin
    status_o = '0;
    status_o[11:0] = flits_q;
    status_o[21:12] = desc_count_q + DescCountWidth'(window_count_q);
    status_o[30] = ring_full;
    status_o[31] = spill_on;
  end

  // events and counters
  logic out_of_credit;
  logic out_of_credit_q;
  logic poison_drop;

  assign out_of_credit = stage_total_q == StageCountWidth'(StageDepth) && !buffer_room;
  assign poison_drop   = stage_pop && drop;

  agr_drain_log u_log (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .full_i           (out_of_credit && !out_of_credit_q),
      .spill_i          (start_spill && !spill_episode_q),
      .write_error_i    (spill_error),
      .write_resp_i     (spill_resp),
      .write_header_i   (spill_header_q[response_slot]),
      .read_error_i     (fetch_lost),
      .read_resp_i      (fetch_error),
      .read_bad_length_i(fetch_bad_length),
      .read_header_i    (fetch_header),
      .poison_i         (poison_drop),
      .poison_header_i  (header_now),
      .poison_flits_i   (LengthWidth'(packet_flits_q + 1'b1)),
      .event_o          (event_o),
      .event_ready_i    (event_ready_i),
      .lost_o           (event_lost_o),
      .due_o            (event_due_o)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_of_credit_q <= 1'b0;
      count_o <= '0;
    end else begin
      out_of_credit_q <= out_of_credit;
      count_o <= '0;
      count_o[NodeCountPoisonDrop] <= poison_drop;
      count_o[NodeCountRingLost] <= fetch_lost;
    end
  end

  // assertions
  initial begin
    assert (BufFlits <= (1 << 12) && DescDepth < (1 << 10))
    else $fatal(1, "agr_drain: the status register fields are too narrow for this size");
    assert (StageDepth >= 2)
    else $fatal(1, "agr_drain: staging queue too small");
    assert (StageDepth == (1 << StageAddrWidth) && DescDepth == (1 << DescAddrWidth))
    else $fatal(1, "agr_drain: staging and descriptor depths must be powers of two");
  end

`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  assert property (valid_i |-> flit_i.vc <= 3'd1)
  else $error("agr_drain: drain channel flit on a channel other than 0 or 1");

  assert property (stage_push |-> stage_total_q < StageCountWidth'(StageDepth) || stage_pop)
  else $error("agr_drain: drained flit arrived without credit");

  assert property (flits_q <= BufCountWidth'(BufFlits))
  else $error("agr_drain: buffer holds more flits than it has");

  assert property (ready_count_q <= desc_count_q)
  else $error("agr_drain: more ready packets than descriptors");

  assert property (window_count_q <= WindowCountWidth'(WindowDepth))
  else $error("agr_drain: started-packet window overflow");

  assert property (stage_pop && head_is_tail && !drop |->
                   header_now.length == LengthWidth'(packet_flits_q + 1'b1))
  else $error("agr_drain: packet length differs from its routing word");

  assert property (!(start_spill && start_buffer))
  else $error("agr_drain: two packets started from the queue in one cycle");

  assert property (spill_done |-> window_q[response_slot].state == SlotSpill)
  else $error("agr_drain: write response for a packet that was not spilled");

  // cover points
  cover_high_water :
  cover property (cfg_i.drain_high_water != '0 && TimeoutWidth'(flits_q) == cfg_i.drain_high_water);
  cover_drain_buffer_full :
  cover property (flits_q == BufCountWidth'(BufFlits));
  cover_discard_no_credit :
  cover property (valid_i && flit_i.vc != DrainedVc && out_of_credit);
`endif

endmodule
