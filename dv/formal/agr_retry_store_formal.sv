module agr_retry_store_formal
  import agr_pkg::*;
(
    input logic                clk_i,
    input logic                push_valid_i,
    input logic [VcWidth-1:0]  push_vc_i,
    input logic                push_last_i,
    input logic                ack_valid_i,
    input logic [SeqWidth-1:0] ack_i,
    input logic                replay_start_i,
    input logic                replay_enable_i
);

  // four entries in two banks of two
  function automatic agr_cfg_t small_cfg();
    agr_cfg_t cfg;
    cfg = AgrDefaultCfg;
    cfg.RetryDepth = 4;
    cfg.RetryReserved = 1;
    return cfg;
  endfunction

  localparam agr_cfg_t Cfg = small_cfg();
  localparam int unsigned Depth = Cfg.RetryDepth;
  localparam int unsigned MapIndexWidth = SeqWidth - 1;

  logic rst_ni = 1'b0;

  always_ff @(posedge clk_i) begin
    rst_ni <= 1'b1;
  end

  // packets per channel are whole, so every open packet is closed by a tail
  logic [NumVcs-1:0] open_q;
  agr_flit_type_e push_ftype;
  agr_flit_t push_flit;
  logic push;

  always_comb begin
    logic opened;
    opened = open_q[push_vc_i];
    unique case ({opened, push_last_i})
      2'b00: push_ftype = FlitHead;
      2'b01: push_ftype = FlitHeadTail;
      2'b10: push_ftype = FlitBody;
      default: push_ftype = FlitTail;
    endcase
  end

  logic [NumVcs-1:0] store_ok;
  logic [SeqWidth-1:0] next_seq;
  logic ack_progress;
  logic replaying;
  logic replay_valid;
  logic [SeqWidth-1:0] replay_seq;
  agr_flit_t replay_flit;
  logic unacked;
  logic empty;

  // the recovery scan is held idle
  logic [NumVcs-1:0] open_channels;
  logic walk_idle;
  logic scan_valid;
  logic scan_stored;
  logic [SeqWidth-1:0] scan_seq;
  logic [VcWidth-1:0] scan_vc;
  agr_flit_type_e scan_ftype;
  logic scan_read;
  agr_flit_t scan_flit;

  assign push = rst_ni && push_valid_i;

  // each flit carries its own sequence number, channel and type in its data
  always_comb begin
    push_flit = '0;
    push_flit.vc = push_vc_i;
    push_flit.ftype = push_ftype;
    push_flit.data[SeqWidth-1:0] = next_seq;
    push_flit.data[SeqWidth+:VcWidth] = push_vc_i;
    push_flit.data[SeqWidth+VcWidth+:2] = push_ftype;
  end

  agr_retry_store #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (1'b0),
      .arrive_valid_i (push),
      .arrive_vc_i    (push_vc_i),
      .arrive_ftype_i (push_ftype),
      .store_ok_o     (store_ok),
      .push_i         (push),
      .push_flit_i    (push_flit),
      .next_seq_o     (next_seq),
      .ack_valid_i    (rst_ni && ack_valid_i),
      .ack_i          (ack_i),
      .ack_progress_o (ack_progress),
      .replay_start_i (rst_ni && replay_start_i),
      .replay_enable_i(replay_enable_i),
      .replaying_o    (replaying),
      .replay_valid_o (replay_valid),
      .replay_seq_o   (replay_seq),
      .replay_flit_o  (replay_flit),
      .unacked_o      (unacked),
      .empty_o        (empty),
      .open_o         (open_channels),
      .walk_idle_o    (walk_idle),
      .scan_start_i   (1'b0),
      .scan_take_i    (1'b0),
      .scan_finish_i  (1'b0),
      .scan_valid_o   (scan_valid),
      .scan_stored_o  (scan_stored),
      .scan_seq_o     (scan_seq),
      .scan_vc_o      (scan_vc),
      .scan_ftype_o   (scan_ftype),
      .scan_read_o    (scan_read),
      .scan_flit_o    (scan_flit)
  );

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      open_q <= '0;
    end else if (push) begin
      open_q[push_vc_i] <= !push_last_i;
    end
  end

  // environment: the link pushes only into a free entry and never during a resend
  always_comb begin
    if (rst_ni) begin
      assume (push_vc_i < VcWidth'(NumVcs));
      assume (!push_valid_i || u_dut.free_found);
      assume (!push_valid_i || (!replaying && !replay_start_i));
    end
  end

  // entries handed out are free, the unacknowledged window maps to distinct entries in use,
  // and a resent flit is the one pushed with its number
  logic [SeqWidth-1:0] first_unacked;
  logic [SeqWidth-1:0] window;

  assign first_unacked = u_dut.ack_q + SeqWidth'(1);
  assign window = next_seq - first_unacked;

  function automatic logic [1:0] entry_of(int unsigned offset);
    logic [SeqWidth-1:0] seq;
    seq = first_unacked + SeqWidth'(offset);
    return u_dut.map_q[seq[MapIndexWidth-1:0]];
  endfunction

  always_comb begin
    if (rst_ni) begin
      assert (!push || !u_dut.used_q[u_dut.free_entry]);
      assert (32'(window) <= Depth);
      for (int k = 0; k < Depth; k++) begin
        if (k < 32'(window)) begin
          assert (u_dut.used_q[entry_of(k)]);
          for (int j = k + 1; j < Depth; j++) begin
            if (j < 32'(window)) begin
              assert (entry_of(k) != entry_of(j));
            end
          end
        end
      end
      if (replay_valid) begin
        assert (replay_flit.data[SeqWidth-1:0] == replay_seq);
        assert (replay_flit.data[SeqWidth+:VcWidth] == replay_flit.vc);
        assert (replay_flit.data[SeqWidth+VcWidth+:2] == replay_flit.ftype);
      end
    end
  end

  // invariants for the induction: the sequence numbers from the walk to the next push are
  // stored in distinct entries in use, apart from the walked fronts and the entry being walked,
  // which together account for every entry in use, and each entry holds the flit of its number
  localparam int unsigned EntryWidth = $clog2(Depth);

  logic [SeqWidth-1:0] stored;
  logic [SeqWidth-1:0] acked;
  logic [Depth-1:0][FlitWidth-1:0] entry_data;
  logic [Depth-1:0] live_entries;
  logic [Depth-1:0] walked_entries;

  assign stored = next_seq - u_dut.walk_q;
  assign acked = first_unacked - u_dut.walk_q;

  always_comb begin
    entry_data[0] = u_dut.g_bank[0].u_ram.g_flops.memory[0];
    entry_data[1] = u_dut.g_bank[0].u_ram.g_flops.memory[1];
    entry_data[2] = u_dut.g_bank[1].u_ram.g_flops.memory[0];
    entry_data[3] = u_dut.g_bank[1].u_ram.g_flops.memory[1];
  end

  function automatic logic [SeqWidth-1:0] seq_at(int unsigned offset);
    return u_dut.walk_q + SeqWidth'(offset);
  endfunction

  function automatic logic [EntryWidth-1:0] entry_at(int unsigned offset);
    logic [SeqWidth-1:0] seq;
    seq = u_dut.walk_q + SeqWidth'(offset);
    return u_dut.map_q[seq[MapIndexWidth-1:0]];
  endfunction

  always_comb begin
    live_entries = '0;
    for (int k = 0; k < Depth; k++) begin
      if (k < 32'(stored)) begin
        live_entries[entry_at(k)] = 1'b1;
      end
    end
    walked_entries = '0;
    for (int vc = 0; vc < NumVcs; vc++) begin
      walked_entries |= u_dut.walked_q[vc];
    end
  end

  always_comb begin
    if (rst_ni) begin
      assert (32'(stored) <= Depth);
      assert (acked <= stored);
      assert (!u_dut.free_found_q || !u_dut.used_q[u_dut.free_entry_q]);
      assert ((live_entries & ~u_dut.used_q) == '0);
      assert ((walked_entries & ~u_dut.used_q) == '0);
      assert ((walked_entries & live_entries) == '0);
      for (int vc = 0; vc < NumVcs; vc++) begin
        for (int other = vc + 1; other < NumVcs; other++) begin
          assert ((u_dut.walked_q[vc] & u_dut.walked_q[other]) == '0);
        end
      end
      if (u_dut.walk_valid_q) begin
        assert (u_dut.used_q[u_dut.walk_entry_q]);
        assert (!live_entries[u_dut.walk_entry_q] && !walked_entries[u_dut.walk_entry_q]);
        assert (u_dut.walk_seq_q + SeqWidth'(1) == u_dut.walk_q);
        assert (u_dut.walk_vc_q < VcWidth'(NumVcs));
      end
      assert ($countones(u_dut.used_q) == 32'(stored) + $countones(walked_entries) +
              32'(u_dut.walk_valid_q));
      for (int k = 0; k < Depth; k++) begin
        if (k < 32'(stored)) begin
          logic [SeqWidth-1:0] seq;
          logic [EntryWidth-1:0] entry;
          seq = seq_at(k);
          entry = u_dut.map_q[seq[MapIndexWidth-1:0]];
          assert (entry_data[entry][SeqWidth-1:0] == seq);
          assert (entry_data[entry][SeqWidth+:VcWidth] == u_dut.side_q[seq[MapIndexWidth-1:0]].vc);
          assert (entry_data[entry][SeqWidth+VcWidth+:2] ==
                  u_dut.side_q[seq[MapIndexWidth-1:0]].ftype);
          assert (u_dut.side_q[seq[MapIndexWidth-1:0]].vc < VcWidth'(NumVcs));
          for (int j = k + 1; j < Depth; j++) begin
            if (j < 32'(stored)) begin
              assert (entry != entry_at(j));
            end
          end
        end
      end
    end
  end

endmodule
