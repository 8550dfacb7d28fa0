module agr_reconfig_record
  import agr_pkg::*;
#(
    parameter agr_cfg_t Cfg = AgrDefaultCfg,
    parameter type notice_t = agr_notice_t,
    parameter int unsigned NumAlloc = NumTorusPorts + 1,
    localparam int unsigned Depth = Cfg.RecordDepth,
    localparam int unsigned IndexWidth = $clog2(Depth),
    localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
    input  logic                                              clk_i,
    input  logic                                              rst_ni,
    input  agr_epoch_t                                        active_i,
    // arriving and declared notices
    input  notice_t    [     NumAlloc-1:0]                    lookup_i,
    output logic       [     NumAlloc-1:0]                    lookup_hit_o,
    // arriving acknowledgments
    input  logic       [NumTorusPorts-1:0]                    ack_valid_i,
    input  notice_t    [NumTorusPorts-1:0]                    ack_i,
    // new entries, in order of age
    input  logic       [     NumAlloc-1:0]                    alloc_valid_i,
    input  notice_t    [     NumAlloc-1:0]                    alloc_notice_i,
    input  logic       [     NumAlloc-1:0][NumTorusPorts-1:0] alloc_queued_i,
    input  logic       [     NumAlloc-1:0][NumTorusPorts-1:0] alloc_expected_i,
    output logic       [     NumAlloc-1:0]                    alloc_ok_o,
    // oldest entry queued on a port that can send
    input  logic       [NumTorusPorts-1:0]                    ready_ports_i,
    output logic                                              select_valid_o,
    output notice_t                                           select_notice_o,
    output logic       [NumTorusPorts-1:0]                    select_ports_o,
    input  logic                                              take_i,
    // port state
    input  logic       [NumTorusPorts-1:0]                    drop_ports_i,
    input  logic       [NumTorusPorts-1:0]                    resend_ports_i,
    output logic       [NumTorusPorts-1:0]                    expected_ports_o,
    output logic       [   CountWidth-1:0]                    used_o
);

  typedef logic [IndexWidth-1:0] index_t;

  logic [Depth-1:0] valid_q, valid_d;
  notice_t [Depth-1:0] notice_q;
  logic [Depth-1:0][NumTorusPorts-1:0] queued_q, queued_d;
  logic [Depth-1:0][NumTorusPorts-1:0] expected_q, expected_d;
  // older_q[i][j] is set when entry i was written before entry j
  logic [Depth-1:0][Depth-1:0] older_q, older_d;

  // helpers, each reads only some bits of its argument
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic same_key(notice_t a, notice_t b);
    return a.epoch == b.epoch && a.origin == b.origin && a.origin_port == b.origin_port;
  endfunction

  function automatic logic epoch_ahead(agr_epoch_t epoch, agr_epoch_t reference);
    agr_epoch_t distance;
    distance = epoch - reference;
    return distance != '0 && !distance[EpochNumWidth-1];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // lookup
  always_comb begin
    for (int k = 0; k < NumAlloc; k++) begin
      lookup_hit_o[k] = 1'b0;
      for (int i = 0; i < Depth; i++) begin
        lookup_hit_o[k] |= valid_q[i] && same_key(notice_q[i], lookup_i[k]);
      end
    end
  end

  // the first free entries, taken from the registered state so the chain starts at the clock
  logic [NumAlloc-1:0][Depth-1:0] free_slot;
  logic [NumAlloc-1:0] free_slot_valid;
  logic [CountWidth-1:0] free_count_q, free_count_d;

  always_comb begin
    logic [Depth-1:0] remaining;
    remaining = ~valid_q;
    for (int k = 0; k < NumAlloc; k++) begin
      free_slot[k] = remaining & (~remaining + 1'b1);
      remaining &= ~free_slot[k];
    end
  end

  // Whether a new entry is granted depends only on the registered count of free entries, so
  // the grant and the send path behind it do not wait for the slot search above.
  always_comb begin
    for (int r = 0; r < NumAlloc; r++) begin
      free_slot_valid[r] = free_count_q > CountWidth'(r);
    end
  end

  logic [NumAlloc-1:0][Depth-1:0] alloc_slot;
  logic [NumAlloc-1:0][$clog2(NumAlloc+1)-1:0] alloc_rank;

  always_comb begin
    for (int k = 0; k < NumAlloc; k++) begin
      alloc_rank[k] = '0;
      for (int j = 0; j < k; j++) begin
        alloc_rank[k] += $clog2(NumAlloc + 1)'(alloc_valid_i[j]);
      end
      alloc_slot[k] = '0;
      alloc_ok_o[k] = 1'b0;
      for (int r = 0; r < NumAlloc; r++) begin
        if (alloc_valid_i[k] && alloc_rank[k] == $clog2(
                NumAlloc + 1
            )'(r) && free_slot_valid[r]) begin
          alloc_slot[k] = free_slot[r];
          alloc_ok_o[k] = 1'b1;
        end
      end
    end
  end

  // oldest selection
  logic [Depth-1:0] eligible;
  logic [Depth-1:0] pick;

  always_comb begin
    for (int i = 0; i < Depth; i++) begin
      eligible[i] = valid_q[i] && |(queued_q[i] & ready_ports_i);
    end
    for (int i = 0; i < Depth; i++) begin
      pick[i] = eligible[i];
      for (int j = 0; j < Depth; j++) begin
        if (j != i && eligible[j] && older_q[j][i]) begin
          pick[i] = 1'b0;
        end
      end
    end
    select_valid_o  = |eligible;
    select_notice_o = '0;
    select_ports_o  = '0;
    for (int i = 0; i < Depth; i++) begin
      if (pick[i]) begin
        select_notice_o |= notice_q[i];
        select_ports_o |= queued_q[i] & ready_ports_i;
      end
    end
  end

  // entries of the active epoch or behind are dropped
  logic [Depth-1:0] retire;

  always_comb begin
    for (int i = 0; i < Depth; i++) begin
      retire[i] = valid_q[i] && !epoch_ahead(notice_q[i].epoch, active_i);
    end
  end

  // next state
  logic [Depth-1:0] written;

  always_comb begin
    valid_d = valid_q & ~retire;
    written = '0;
    for (int i = 0; i < Depth; i++) begin
      logic [NumTorusPorts-1:0] acked;
      acked = '0;
      for (int p = 0; p < NumTorusPorts; p++) begin
        acked[p] = ack_valid_i[p] && same_key(notice_q[i], ack_i[p]);
      end
      queued_d[i]   = queued_q[i] | (expected_q[i] & resend_ports_i);
      expected_d[i] = expected_q[i] & ~acked;
      if (take_i && pick[i]) begin
        queued_d[i] &= ~ready_ports_i;
        expected_d[i] |= queued_q[i] & ready_ports_i;
      end
      for (int k = 0; k < NumAlloc; k++) begin
        if (alloc_ok_o[k] && alloc_slot[k][i]) begin
          written[i] = 1'b1;
          valid_d[i] = 1'b1;
          queued_d[i] = alloc_queued_i[k];
          expected_d[i] = alloc_expected_i[k];
        end
      end
      queued_d[i] &= ~drop_ports_i;
      expected_d[i] &= ~drop_ports_i;
      if (!valid_d[i]) begin
        queued_d[i]   = '0;
        expected_d[i] = '0;
      end
    end
  end

  // ages, a new entry is younger than every entry already held and than earlier new ones
  always_comb begin
    older_d = older_q;
    for (int i = 0; i < Depth; i++) begin
      for (int j = 0; j < Depth; j++) begin
        if (written[i] && written[j]) begin
          older_d[i][j] = 1'b0;
          for (int a = 0; a < NumAlloc; a++) begin
            for (int b = a + 1; b < NumAlloc; b++) begin
              if (alloc_ok_o[a] && alloc_slot[a][i] && alloc_ok_o[b] && alloc_slot[b][j]) begin
                older_d[i][j] = 1'b1;
              end
            end
          end
        end else if (written[i]) begin
          older_d[i][j] = 1'b0;
        end else if (written[j]) begin
          older_d[i][j] = 1'b1;
        end
      end
    end
  end

  // free count, retired entries back and granted ones out
  always_comb begin
    free_count_d = free_count_q;
    for (int i = 0; i < Depth; i++) begin
      free_count_d += CountWidth'(retire[i]);
    end
    for (int k = 0; k < NumAlloc; k++) begin
      free_count_d -= CountWidth'(alloc_ok_o[k]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      queued_q <= '0;
      expected_q <= '0;
      older_q <= '0;
      free_count_q <= CountWidth'(Depth);
    end else begin
      valid_q <= valid_d;
      queued_q <= queued_d;
      expected_q <= expected_d;
      older_q <= older_d;
      free_count_q <= free_count_d;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int k = 0; k < NumAlloc; k++) begin
      for (int i = 0; i < Depth; i++) begin
        if (alloc_ok_o[k] && alloc_slot[k][i]) begin
          notice_q[i] <= alloc_notice_i[k];
        end
      end
    end
  end

  always_comb begin
    expected_ports_o = '0;
    used_o = '0;
    for (int i = 0; i < Depth; i++) begin
      expected_ports_o |= expected_q[i];
      used_o += CountWidth'(valid_q[i]);
    end
  end

  // assertions
`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  assert property (used_o <= CountWidth'(Depth))
  else $error("agr_reconfig_record: more entries than the record holds");

  assert property ($onehot0(pick))
  else $error("agr_reconfig_record: two entries selected as oldest");

  assert property (free_count_q == CountWidth'(Depth) - used_o)
  else $error("agr_reconfig_record: free count differs from the free entries");

  assert property (take_i |-> select_valid_o)
  else $error("agr_reconfig_record: take without a selected entry");

  for (genvar k = 0; k < NumAlloc; k++) begin : g_alloc_checks
    assert property (alloc_ok_o[k] |-> $onehot(alloc_slot[k] & ~valid_q))
    else $error("agr_reconfig_record: new entry written over a held one");
  end

  for (genvar i = 0; i < Depth; i++) begin : g_entry_checks
    assert property (!valid_q[i] |-> queued_q[i] == '0 && expected_q[i] == '0)
    else $error("agr_reconfig_record: port bits on a free entry");
    for (genvar j = i + 1; j < Depth; j++) begin : g_pair
      assert property (valid_q[i] && valid_q[j] |-> older_q[i][j] != older_q[j][i])
      else $error("agr_reconfig_record: two entries without an age order");
      assert property (valid_q[i] && valid_q[j] |-> !same_key(notice_q[i], notice_q[j]))
      else $error("agr_reconfig_record: one notice held twice");
    end
  end
`endif

endmodule
