module agr_drain_formal
  import agr_pkg::*;
#(
    parameter int unsigned RingSlots = 0
) (
    input logic                    clk_i,
    input logic [TimeoutWidth-1:0] high_water_i,
    input logic                    send_i,
    input logic                    bad_i,
    input logic [             1:0] length_i,
    input logic                    poison_i,
    input logic                    reinject_ready_i,
    input agr_axi_rsp_t            rsp_i
);

  // eight buffer flits in two banks, four packets and a four-flit staging queue
  function automatic agr_cfg_t small_cfg();
    agr_cfg_t cfg;
    cfg = AgrDefaultCfg;
    cfg.DrainFlits = 8;
    cfg.DrainDepth = 4;
    cfg.EjectDepth = 4;
    return cfg;
  endfunction

  localparam agr_cfg_t Cfg = small_cfg();
  localparam int unsigned TagBase = RouteWordWidth;
  localparam logic [3:0] BadTag = 4'hf;

  logic rst_ni = 1'b0;

  always_ff @(posedge clk_i) begin
    rst_ni <= 1'b1;
  end

  // packets of one to four flits, tagged with their number among the good packets and the flit
  // index; a bad packet has a poisoned tail and is dropped whole
  logic [2:0] credits_q;
  logic open_q;
  logic bad_q;
  logic [3:0] length_q;
  logic [3:0] index_q;
  logic [3:0] good_q;
  logic [3:0] length;
  logic bad;
  logic push;
  agr_flit_t flit;
  agr_route_word_t word;

  assign push = rst_ni && send_i && credits_q != '0;
  assign length = open_q ? length_q : 4'(length_i) + 4'd1;
  assign bad = open_q ? bad_q : bad_i;

  always_comb begin
    word = '0;
    word.length = length;
    flit = '0;
    flit.vc = '0;
    if (!open_q) begin
      flit.data[RouteWordWidth-1:0] = word;
    end
    flit.data[TagBase+:4] = bad ? BadTag : good_q;
    flit.data[TagBase+4+:4] = open_q ? index_q : 4'd0;
    flit.ftype = agr_flit_type_e'({(open_q ? index_q : 4'd0) == length - 4'd1, !open_q});
    flit.poison = bad && (poison_i || (open_q ? index_q : 4'd0) == length - 4'd1);
  end

  logic credit;
  logic reinject_valid;
  agr_flit_t reinject_flit;
  logic [15:0] write_ptr;
  logic [15:0] read_ptr;
  logic [ApbDataWidth-1:0] status;
  agr_axi_req_t req;
  agr_event_t drain_event;
  logic [2:0] event_lost;
  logic [NumNodeCounters-1:0] counts;
  agr_csr_cfg_t cfg;

  always_comb begin
    cfg = '0;
    cfg.drain_high_water = high_water_i;
  end

  agr_drain #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .cfg_i            (cfg),
      .valid_i          (push),
      .flit_i           (flit),
      .credit_o         (credit),
      .ring_base_i      ('0),
      .ring_slots_i     (16'(RingSlots)),
      .ring_write_ptr_o (write_ptr),
      .ring_read_ptr_o  (read_ptr),
      .reinject_valid_o (reinject_valid),
      .reinject_flit_o  (reinject_flit),
      .reinject_ready_i (reinject_ready_i),
      .status_o         (status),
      .req_o            (req),
      .rsp_i            (rsp_i),
      .event_o          (drain_event),
      .event_ready_i    (1'b1),
      .event_lost_o     (event_lost),
      .event_due_o      (),
      .count_o          (counts)
  );

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      credits_q <= 3'(Cfg.EjectDepth);
      open_q <= 1'b0;
      bad_q <= 1'b0;
      length_q <= '0;
      index_q <= '0;
      good_q <= '0;
    end else begin
      credits_q <= credits_q - 3'(push) + 3'(credit);
      if (push) begin
        if (flit.ftype[1]) begin
          open_q <= 1'b0;
          good_q <= good_q + 4'(!bad);
        end else begin
          open_q <= 1'b1;
          bad_q <= bad;
          length_q <= length;
          index_q <= (open_q ? index_q : 4'd0) + 4'd1;
        end
      end
    end
  end

  // environment: the node memory answers writes in order and never returns read data, and the
  // good packet numbers stay clear of the bad tag
  logic [2:0] writes_q;
  (* keep *) logic env_ok;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      writes_q <= '0;
    end else begin
      writes_q <= writes_q + 3'(req.aw_valid && rsp_i.aw_ready) -
          3'(rsp_i.b_valid && req.b_ready);
    end
  end

  always_comb begin
    env_ok = good_q != BadTag;
    env_ok &= !rsp_i.ar_ready && !rsp_i.r_valid;
    env_ok &= !rsp_i.b_valid || writes_q != '0;
    if (RingSlots == 0) begin
      env_ok &= rsp_i == '0;
    end
  end

  // reinjected packets are whole, in the order they were captured, each good packet once, and
  // no bad packet leaves
  logic [3:0] out_packet_q;
  logic [3:0] out_index_q;
  logic [3:0] out_length_q;
  logic take;
  agr_route_word_t out_word;
  logic [3:0] out_length;
  (* keep *) logic ok_order;

  assign take = reinject_valid && reinject_ready_i;
  assign out_word = reinject_flit.data[RouteWordWidth-1:0];
  assign out_length = (out_index_q == '0) ? out_word.length : out_length_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      out_packet_q <= '0;
      out_index_q <= '0;
      out_length_q <= '0;
    end else if (take) begin
      out_length_q <= out_length;
      if (out_index_q + 4'd1 == out_length) begin
        out_index_q <= '0;
        out_packet_q <= out_packet_q + 4'd1;
      end else begin
        out_index_q <= out_index_q + 4'd1;
      end
    end
  end

  always_comb begin
    ok_order = 1'b1;
    if (take) begin
      ok_order &= reinject_flit.data[TagBase+:4] == out_packet_q;
      ok_order &= reinject_flit.data[TagBase+4+:4] == out_index_q;
      ok_order &= reinject_flit.vc == '0 && !reinject_flit.poison;
      ok_order &= reinject_flit.ftype[0] == (out_index_q == '0);
      ok_order &= reinject_flit.ftype[1] == (out_index_q + 4'd1 == out_length);
      if (out_index_q == '0) begin
        ok_order &= out_word.length >= 4'd1 && out_word.length <= 4'd4;
      end
    end
    // no packet leaves before it was sent
    ok_order &= !take || out_packet_q != good_q || open_q;
  end

  // buffer space is freed only for a started packet whose reinjection read is done or whose
  // write response was OKAY, and for a dropped packet
  localparam int unsigned WindowDepth = 8;

  logic [WindowDepth-1:0][1:0] slot_state_q;
  logic b_okay_q;
  logic window_free_q;
  logic drop_q;
  logic [11:0] flits_q;
  logic rst_q = 1'b0;
  (* keep *) logic ok_free;

  always_ff @(posedge clk_i) begin
    rst_q <= rst_ni;
    for (int s = 0; s < WindowDepth; s++) begin
      slot_state_q[s] <= u_dut.window_q[s].state;
    end
    b_okay_q <= rsp_i.b_valid && req.b_ready && rsp_i.b.resp == 2'b00;
    window_free_q <= u_dut.window_free;
    drop_q <= u_dut.stage_pop && u_dut.drop;
    flits_q <= status[11:0];
  end

  always_comb begin
    ok_free = 1'b1;
    if (rst_q) begin
      for (int s = 0; s < WindowDepth; s++) begin
        if (slot_state_q[s] == 2'd0 && u_dut.window_q[s].state == 2'd3) begin
          ok_free &= b_okay_q;
        end
      end
      if (status[11:0] < flits_q) begin
        ok_free &= window_free_q || drop_q;
      end
    end
  end

endmodule
