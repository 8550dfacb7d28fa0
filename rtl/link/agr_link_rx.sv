module agr_link_rx
  import agr_pkg::*;
#(
    parameter type phy_rsp_t = agr_phy_rsp_t
) (
    input  logic                                           clk_i,
    // the assertions use the reset in disable iff, which lint takes for a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                           rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  phy_rsp_t                                       phy_rx_i,
    input  logic                                           link_up_i,
    input  logic                                           train_ready_i,
    input  logic                                           take_old_ack_i,
    input  logic                                           request_sent_i,
    input  logic                                           loop_valid_i,
    input  agr_flit_t                                      loop_flit_i,
    output agr_table_read_t                                lookahead_o,
    output logic                                           rx_valid_o,
    output agr_flit_t                                      rx_flit_o,
    output logic            [  NumVcs-1:0][FreedWidth-1:0] credit_return_o,
    output logic                                           good_o,
    output logic                                           bad_o,
    output agr_train_e                                     far_train_o,
    output logic                                           ack_valid_o,
    output logic            [SeqWidth-1:0]                 ack_o,
    output logic                                           replay_req_o,
    output logic                                           restart_o,
    output logic            [SeqWidth-1:0]                 last_seq_o,
    output logic                                           request_pending_o
);

  localparam int unsigned HalfSpace = 2 ** (SeqWidth - 1);

  agr_phy_word_t word;
  logic word_valid;
  logic [CrcWidth-1:0] crc;
  logic crc_ok;
  logic good;

  assign word = phy_rx_i.word;
  assign word_valid = word.valid && !phy_rx_i.los;

  agr_crc32 u_crc (
      .message_i({word.ctrl[$bits(agr_link_ctrl_t)-CrcWidth-1:0], word.data}),
      .crc_o    (crc)
  );

  assign crc_ok = (crc == word.ctrl.crc);
  assign good   = word_valid && crc_ok;

  // routing-table read for a head, issued before the word is checked
  // only the destination is read ahead
  /* verilator lint_off UNUSEDSIGNAL */
  agr_route_word_t route_word;
  /* verilator lint_on UNUSEDSIGNAL */
  assign route_word = agr_route_word_t'(word.data[RouteWordWidth-1:0]);
  // a looped-back head reads its table entry exactly as a received one
  /* verilator lint_off UNUSEDSIGNAL */
  agr_route_word_t loop_word;
  /* verilator lint_on UNUSEDSIGNAL */
  assign loop_word = agr_route_word_t'(loop_flit_i.data[RouteWordWidth-1:0]);

  always_comb begin
    if (loop_valid_i) begin
      lookahead_o.valid = is_head(loop_flit_i.ftype) && (loop_flit_i.vc != VcControl);
      lookahead_o.index = loop_word.dst;
    end else begin
      lookahead_o.valid = word_valid && word.ctrl.is_data && is_head(word.ctrl.ftype) &&
          (word.ctrl.vc != VcControl);
      lookahead_o.index = route_word.dst;
    end
  end

  // sequence check
  logic [SeqWidth-1:0] expected_q;
  logic [SeqWidth-1:0] expected;
  logic episode_q;
  logic request_q;
  logic restart;
  logic up_word;
  logic [SeqWidth-1:0] distance;
  logic accept;
  logic ahead;
  logic drop_error;
  logic [SeqWidth-1:0] expected_toggle;

  // a ready or up word from the far end completes training; the numbering
  // restarts at zero and an up word is taken in the same cycle, which in the
  // ready state can only be such a word
  assign restart = train_ready_i && good
                 && (word.ctrl.train == TrainUp || word.ctrl.train == TrainReady);
  assign expected = train_ready_i ? '0 : expected_q;
  assign up_word = good && (word.ctrl.train == TrainUp) && (link_up_i || train_ready_i);
  assign distance = word.ctrl.seq - expected;
  assign accept = up_word && word.ctrl.is_data && (distance == '0);
  assign ahead = (distance != '0) && (distance < SeqWidth'(HalfSpace));
  assign drop_error = link_up_i && word_valid && (!crc_ok || (up_word && word.ctrl.is_data && ahead));

  // increment as a toggle mask taken from the register alone, so that the late accept only
  // gates it and does not become the carry input of an adder
  assign expected_toggle[0] = 1'b1;
  for (genvar i = 1; i < SeqWidth; i++) begin : g_toggle
    assign expected_toggle[i] = &expected_q[i-1:0];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expected_q <= '0;
      episode_q  <= 1'b0;
      request_q  <= 1'b0;
    end else if (restart) begin
      expected_q <= accept ? SeqWidth'(1) : '0;
      episode_q  <= 1'b0;
      request_q  <= 1'b0;
    end else begin
      if (accept) begin
        expected_q <= expected_q ^ expected_toggle;
        episode_q  <= 1'b0;
        request_q  <= 1'b0;
      end else if (drop_error && !episode_q) begin
        episode_q <= 1'b1;
        request_q <= 1'b1;
      end else if (request_sent_i) begin
        request_q <= 1'b0;
      end
      if (!link_up_i && !train_ready_i) begin
        episode_q <= 1'b0;
        request_q <= 1'b0;
      end
    end
  end

  assign restart_o = restart;
  assign last_seq_o = expected_q - SeqWidth'(1);
  assign request_pending_o = request_q;

  // accepted flit
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rx_valid_o <= 1'b0;
    end else begin
      rx_valid_o <= accept || loop_valid_i;
    end
  end

  // every data word is captured, before its check, so that the late accept drives only
  // rx_valid_o and the sequence state; rx_flit_o is valid only with rx_valid_o
  always_ff @(posedge clk_i) begin
    if (loop_valid_i) begin
      rx_flit_o <= loop_flit_i;
    end else if (word_valid && word.ctrl.is_data) begin
      rx_flit_o <= '{
          poison: word.ctrl.poison,
          ftype: word.ctrl.ftype,
          vc: word.ctrl.vc,
          data: word.data
      };
    end
  end

  // cumulative freed counters from the far end; the difference is registered
  // for every word and masked after the register, so that the late crc result
  // only reaches one enable
  logic [NumVcs-1:0][FreedWidth-1:0] freed_seen_q;
  logic [NumVcs-1:0][FreedWidth-1:0] credit_diff_q;
  logic credit_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      freed_seen_q   <= '0;
      credit_diff_q  <= '0;
      credit_valid_q <= 1'b0;
    end else begin
      for (int vc = 0; vc < NumVcs; vc++) begin
        credit_diff_q[vc] <= word.ctrl.freed[vc] - freed_seen_q[vc];
      end
      credit_valid_q <= up_word && link_up_i;
      if (restart) begin
        freed_seen_q <= up_word ? word.ctrl.freed : '0;
      end else if (up_word && link_up_i) begin
        freed_seen_q <= word.ctrl.freed;
      end
    end
  end

  assign credit_return_o = credit_valid_q ? credit_diff_q : '0;

  // far-end fields for the transmitter and the link state, one cycle later
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      good_o <= 1'b0;
      bad_o <= 1'b0;
      far_train_o <= TrainDown;
      ack_valid_o <= 1'b0;
      ack_o <= '0;
      replay_req_o <= 1'b0;
    end else begin
      good_o <= good;
      bad_o  <= word_valid && !crc_ok;
      if (good) begin
        far_train_o <= word.ctrl.train;
      end
      ack_valid_o <= good && (up_word || (take_old_ack_i
          && (word.ctrl.train == TrainUp || word.ctrl.train == TrainDown)));
      ack_o <= word.ctrl.ack;
      replay_req_o <= up_word && word.ctrl.replay_req;
    end
  end

  // assertions
`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) accept |-> good)
  else $error("agr_link_rx: flit accepted from a bad word");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !(accept && loop_valid_i))
  else $error("agr_link_rx: received and looped-back flit in one cycle");

  assert property (@(posedge clk_i) disable iff (!rst_ni) rx_valid_o |-> !$isunknown(rx_flit_o))
  else $error("agr_link_rx: accepted flit unknown");

  assert property (@(posedge clk_i) disable iff (!rst_ni) request_q |-> episode_q)
  else $error("agr_link_rx: replay request outside an error episode");
`endif

endmodule
