module agr_record_formal
  import agr_pkg::*;
#(
    parameter int unsigned NumAlloc = NumTorusPorts + 1
) (
    input logic                                            clk_i,
    input agr_epoch_t                                      active_i,
    input agr_notice_t [     NumAlloc-1:0]                 lookup_i,
    input logic        [NumTorusPorts-1:0]                 ack_valid_i,
    input agr_notice_t [NumTorusPorts-1:0]                 ack_i,
    input logic        [     NumAlloc-1:0]                 alloc_valid_i,
    input logic        [     NumAlloc-1:0][NumTorusPorts-1:0] alloc_queued_i,
    input logic        [     NumAlloc-1:0][NumTorusPorts-1:0] alloc_taken_i,
    input logic        [NumTorusPorts-1:0]                 ready_ports_i,
    input logic                                            take_i,
    input logic        [NumTorusPorts-1:0]                 drop_ports_i,
    input logic        [NumTorusPorts-1:0]                 resend_ports_i
);

  // four entries
  function automatic agr_cfg_t small_cfg();
    agr_cfg_t cfg;
    cfg = AgrDefaultCfg;
    cfg.RecordDepth = 4;
    return cfg;
  endfunction

  localparam agr_cfg_t Cfg = small_cfg();
  localparam int unsigned Depth = Cfg.RecordDepth;
  localparam int unsigned CountWidth = $clog2(Depth + 1);

  logic rst_ni = 1'b0;
  logic rst_q = 1'b0;

  always_ff @(posedge clk_i) begin
    rst_ni <= 1'b1;
    rst_q  <= rst_ni;
  end

  logic [NumAlloc-1:0] lookup_hit;
  logic [NumAlloc-1:0] alloc_ok;
  logic select_valid;
  agr_notice_t select_notice;
  logic [NumTorusPorts-1:0] select_ports;
  logic [NumTorusPorts-1:0] expected_ports;
  logic [CountWidth-1:0] used;

  agr_reconfig_record #(
      .Cfg     (Cfg),
      .NumAlloc(NumAlloc)
  ) u_dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .active_i        (active_i),
      .lookup_i        (lookup_i),
      .lookup_hit_o    (lookup_hit),
      .ack_valid_i     (ack_valid_i),
      .ack_i           (ack_i),
      .alloc_valid_i   (alloc_valid_i),
      .alloc_notice_i  (lookup_i),
      .alloc_queued_i  (alloc_queued_i),
      .alloc_ok_o      (alloc_ok),
      .alloc_taken_i   (alloc_taken_i),
      .ready_ports_i   (ready_ports_i),
      .select_valid_o  (select_valid),
      .select_notice_o (select_notice),
      .select_ports_o  (select_ports),
      .take_i          (take_i),
      .drop_ports_i    (drop_ports_i),
      .resend_ports_i  (resend_ports_i),
      .expected_ports_o(expected_ports),
      .used_o          (used)
  );

  function automatic logic same_key(agr_notice_t a, agr_notice_t b);
    return a.epoch == b.epoch && a.origin == b.origin && a.origin_port == b.origin_port;
  endfunction

  // environment: the controller records only notices its lookup missed, one copy of a notice in
  // a cycle, takes only a selected notice and sends a new one only on ports it queues
  (* keep *) logic env_ok;

  always_comb begin
    env_ok = !take_i || select_valid;
    for (int k = 0; k < NumAlloc; k++) begin
      env_ok &= !alloc_valid_i[k] || !lookup_hit[k];
      env_ok &= (alloc_taken_i[k] & ~alloc_queued_i[k]) == '0;
      for (int j = k + 1; j < NumAlloc; j++) begin
        env_ok &= !(alloc_valid_i[k] && alloc_valid_i[j] && same_key(lookup_i[k], lookup_i[j]));
      end
    end
  end

  // every held or staged entry, with the ports it is still pending on
  localparam int unsigned Slots = Depth + NumAlloc;

  logic [Slots-1:0] slot_valid;
  agr_notice_t [Slots-1:0] slot_notice;

  always_comb begin
    for (int i = 0; i < Depth; i++) begin
      slot_valid[i] = u_dut.valid_q[i];
      slot_notice[i] = u_dut.notice_q[i];
    end
    for (int s = 0; s < NumAlloc; s++) begin
      slot_valid[Depth+s] = u_dut.stage_valid_q[s];
      slot_notice[Depth+s] = u_dut.stage_notice_q[s];
    end
  end

  // a key is held at most once
  (* keep *) logic ok_unique;

  always_comb begin
    ok_unique = 1'b1;
    for (int a = 0; a < Slots; a++) begin
      for (int b = a + 1; b < Slots; b++) begin
        ok_unique &= !(slot_valid[a] && slot_valid[b] && same_key(slot_notice[a], slot_notice[b]));
      end
    end
  end

  // the record never holds more than its entries, and a new entry goes to a free one
  (* keep *) logic ok_capacity;

  // the free count and the ranked free entries, which the induction needs
  logic [Depth-1:0] ranked;
  logic [NumAlloc-1:0][Depth-1:0] rank_expected;

  assign ranked = ~u_dut.valid_q & ~u_dut.retired_q;

  always_comb begin
    int unsigned seen;
    seen = 0;
    rank_expected = '0;
    for (int i = 0; i < Depth; i++) begin
      for (int r = 0; r < NumAlloc; r++) begin
        if (ranked[i] && seen == r) begin
          rank_expected[r][i] = 1'b1;
        end
      end
      seen += 32'(ranked[i]);
    end
  end

  always_comb begin
    ok_capacity = used <= CountWidth'(Depth);
    ok_capacity &= 32'(u_dut.free_count_q) + 32'(used) + $countones(u_dut.retired_q) == Depth;
    ok_capacity &= (u_dut.retired_q & u_dut.valid_q) == '0;
    ok_capacity &= u_dut.free_slot_q == rank_expected;
    for (int s = 0; s < NumAlloc; s++) begin
      if (u_dut.stage_valid_q[s]) begin
        logic [Depth-1:0] target;
        target = u_dut.free_slot_q[u_dut.stage_rank[s]] & ~u_dut.valid_q;
        ok_capacity &= target != '0 && (target & (target - Depth'(1))) == '0;
      end
    end
  end

  // A recorded notice stays pending on a port until that port acknowledges it or is declared
  // down, and the entry stays until its epoch is no longer ahead of the active one. A new entry
  // is pending on every port it was queued for.
  logic [Depth-1:0][NumTorusPorts-1:0] pending;
  logic [NumAlloc-1:0][NumTorusPorts-1:0] stage_pending;
  logic [Depth-1:0][NumTorusPorts-1:0] pending_q;
  logic [NumAlloc-1:0][NumTorusPorts-1:0] stage_pending_q;
  logic [Depth-1:0] valid_q;
  logic [Depth-1:0] retire_q;
  agr_notice_t [Depth-1:0] notice_q;
  logic [NumAlloc-1:0] stage_q;
  agr_notice_t [NumAlloc-1:0] stage_notice_q;
  logic [NumAlloc-1:0][Depth-1:0] stage_target_q;
  logic [NumAlloc-1:0] alloc_q;
  agr_notice_t [NumAlloc-1:0] alloc_notice_q;
  logic [NumAlloc-1:0][NumTorusPorts-1:0] alloc_ports_q;
  logic [NumTorusPorts-1:0] drop_q;
  logic [NumTorusPorts-1:0] ack_valid_q;
  agr_notice_t [NumTorusPorts-1:0] ack_q;
  (* keep *) logic ok_pending;

  always_comb begin
    for (int i = 0; i < Depth; i++) begin
      pending[i] = u_dut.queued_q[i] | u_dut.expected_q[i];
    end
    for (int s = 0; s < NumAlloc; s++) begin
      stage_pending[s] = u_dut.stage_queued_q[s] | u_dut.stage_expected_q[s];
    end
  end

  always_ff @(posedge clk_i) begin
    pending_q <= pending;
    stage_pending_q <= stage_pending;
    valid_q <= u_dut.valid_q;
    retire_q <= u_dut.retire;
    notice_q <= u_dut.notice_q;
    stage_q <= u_dut.stage_valid_q;
    stage_notice_q <= u_dut.stage_notice_q;
    for (int s = 0; s < NumAlloc; s++) begin
      stage_target_q[s] <= u_dut.free_slot_q[u_dut.stage_rank[s]] & ~u_dut.valid_q;
    end
    alloc_q <= alloc_ok;
    alloc_notice_q <= lookup_i;
    alloc_ports_q <= alloc_queued_i;
    drop_q <= drop_ports_i;
    ack_valid_q <= ack_valid_i;
    ack_q <= ack_i;
  end

  // ports released in the last cycle for a notice
  function automatic logic [NumTorusPorts-1:0] released(agr_notice_t notice,
                                                        logic [NumTorusPorts-1:0] drops,
                                                        logic [NumTorusPorts-1:0] acks,
                                                        agr_notice_t [NumTorusPorts-1:0] keys);
    logic [NumTorusPorts-1:0] result;
    result = drops;
    for (int p = 0; p < NumTorusPorts; p++) begin
      result[p] |= acks[p] && same_key(notice, keys[p]);
    end
    return result;
  endfunction

  always_comb begin
    ok_pending = 1'b1;
    if (rst_q) begin
      for (int i = 0; i < Depth; i++) begin
        if (valid_q[i] && !retire_q[i]) begin
          ok_pending &= u_dut.valid_q[i] && same_key(u_dut.notice_q[i], notice_q[i]);
          ok_pending &= (pending_q[i] & ~pending[i] &
              ~released(notice_q[i], drop_q, ack_valid_q, ack_q)) == '0;
        end
      end
      for (int s = 0; s < NumAlloc; s++) begin
        if (stage_q[s]) begin
          for (int i = 0; i < Depth; i++) begin
            if (stage_target_q[s][i]) begin
              ok_pending &= u_dut.valid_q[i] && same_key(u_dut.notice_q[i], stage_notice_q[s]);
              ok_pending &= (stage_pending_q[s] & ~pending[i] &
                  ~released(stage_notice_q[s], drop_q, ack_valid_q, ack_q)) == '0;
            end
          end
        end
        if (alloc_q[s]) begin
          ok_pending &= u_dut.stage_valid_q[s] && same_key(u_dut.stage_notice_q[s], alloc_notice_q[s]);
          ok_pending &= (alloc_ports_q[s] & ~stage_pending[s] & ~drop_q) == '0;
        end
      end
    end
  end

endmodule
