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
    input  logic                                              active_valid_i,
    // arriving and declared notices
    input  notice_t    [     NumAlloc-1:0]                    lookup_i,
    output logic       [     NumAlloc-1:0]                    lookup_hit_o,
    // arriving acknowledgments
    input  logic       [NumTorusPorts-1:0]                    ack_valid_i,
    input  notice_t    [NumTorusPorts-1:0]                    ack_i,
    // new entries, in order of age, held one cycle in a stage before they are written
    input  logic       [     NumAlloc-1:0]                    alloc_valid_i,
    input  notice_t    [     NumAlloc-1:0]                    alloc_notice_i,
    input  logic       [     NumAlloc-1:0][NumTorusPorts-1:0] alloc_queued_i,
    // notices of the owed path, already in the map and sent as resends
    input  logic       [     NumAlloc-1:0]                    alloc_owed_i,
    output logic       [     NumAlloc-1:0]                    alloc_ok_o,
    output logic       [   CountWidth-1:0]                    free_o,
    // ports a new entry is chosen for in the cycle it is granted
    input  logic       [     NumAlloc-1:0][NumTorusPorts-1:0] alloc_taken_i,
    // oldest entry queued on a port that can send
    input  logic       [NumTorusPorts-1:0]                    ready_ports_i,
    output logic                                              select_valid_o,
    output notice_t                                           select_notice_o,
    output logic       [NumTorusPorts-1:0]                    select_ports_o,
    output logic                                              select_retire_o,
    output logic                                              select_resend_o,
    input  logic                                              take_i,
    // the notice in allocation, with the ports it was sent on and those it was not
    input  logic                                              done_valid_i,
    input  notice_t                                           done_i,
    input  logic       [NumTorusPorts-1:0]                    done_sent_i,
    input  logic       [NumTorusPorts-1:0]                    done_return_i,
    // port state
    input  logic       [NumTorusPorts-1:0]                    drop_ports_i,
    input  logic       [NumTorusPorts-1:0]                    resend_ports_i,
    output logic       [NumTorusPorts-1:0]                    expected_ports_o,
    output logic       [NumTorusPorts-1:0]                    queued_ports_o,
    output logic       [   CountWidth-1:0]                    used_o,
    // entries written that still need their map writes
    output logic       [        Depth-1:0]                    written_o,
    output notice_t    [        Depth-1:0]                    notice_o,
    input  logic       [        Depth-1:0]                    map_busy_i
);

  typedef logic [IndexWidth-1:0] index_t;
  typedef logic [Depth-1:0] mask_t;
  typedef logic [$clog2(NumAlloc+1)-1:0] rank_t;

  logic [Depth-1:0] valid_q, valid_d;
  notice_t [Depth-1:0] notice_q;
  logic [Depth-1:0][NumTorusPorts-1:0] queued_q, queued_d;
  logic [Depth-1:0][NumTorusPorts-1:0] expected_q, expected_d;
  // queued again by a resend since it was recorded
  logic [Depth-1:0] resend_q, resend_d;
  // dropped by a commit and waiting for its map writes
  logic [Depth-1:0] stale_q;
  // older_q[i][j] is set when entry i was written before entry j
  logic [Depth-1:0][Depth-1:0] older_q, older_d;

  // A granted notice waits one cycle in the stage, where it is looked up, acknowledged, chosen
  // and dropped like a held entry, and is written from there. The late grant then only loads
  // the stage, and the entries are written from registers.
  logic [NumAlloc-1:0] stage_valid_q;
  logic [NumAlloc-1:0] stage_owed_q;
  notice_t [NumAlloc-1:0] stage_notice_q;
  logic [NumAlloc-1:0][NumTorusPorts-1:0] stage_queued_q, stage_queued_d;
  // rank_slot_q[r][s] is set when staged notice s is written to the free entry of rank r
  logic [NumAlloc-1:0][NumAlloc-1:0] rank_slot_q, rank_slot_d;
  logic [NumAlloc-1:0] rank_written_q, rank_written_d;

  // helpers, each reads only some bits of its argument
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic same_key(notice_t a, notice_t b);
    return a.epoch == b.epoch && a.origin == b.origin && a.origin_port == b.origin_port;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // lookup over held and staged entries
  always_comb begin
    for (int k = 0; k < NumAlloc; k++) begin
      lookup_hit_o[k] = 1'b0;
      for (int i = 0; i < Depth; i++) begin
        lookup_hit_o[k] |= valid_q[i] && !stale_q[i] && same_key(notice_q[i], lookup_i[k]);
      end
      for (int s = 0; s < NumAlloc; s++) begin
        lookup_hit_o[k] |= stage_valid_q[s] && same_key(stage_notice_q[s], lookup_i[k]);
      end
    end
  end

  // The first free entries are kept ranked in registers, lowest entry first. The next ranks
  // are worked out for every possible number of entries written in this cycle, which the
  // registered ranks then choose. An entry dropped in this cycle joins the ranks and the free
  // count in the next. A ranked entry's new rank is the number of free entries below it, joining
  // ones included, less those written, so it takes a count over the free entries of its own
  // rather than a sum of two counts.
  localparam int unsigned BelowWidth = $clog2(2 * NumAlloc + 1);

  typedef logic [BelowWidth-1:0] below_t;

  // set bits below each entry, saturating, by a log-depth prefix network
  function automatic logic [Depth-1:0][BelowWidth-1:0] count_below(mask_t bits);
    logic [Depth-1:0][BelowWidth-1:0] sum;
    logic [Depth-1:0][BelowWidth-1:0] next;
    logic [BelowWidth:0] wide;
    sum[0] = '0;
    for (int i = 1; i < Depth; i++) begin
      sum[i] = below_t'(bits[i-1]);
    end
    for (int step = 1; step < Depth; step = step * 2) begin
      next = sum;
      for (int i = step; i < Depth; i++) begin
        wide = {1'b0, sum[i]} + {1'b0, sum[i-step]};
        next[i] = wide[BelowWidth] ? '1 : wide[BelowWidth-1:0];
      end
      sum = next;
    end
    return sum;
  endfunction

  logic [NumAlloc-1:0][Depth-1:0] free_slot_q, free_slot_d;
  logic [NumAlloc:0][NumAlloc-1:0][Depth-1:0] free_slot_next;
  logic [CountWidth-1:0] free_count_q, free_count_d;
  logic [Depth-1:0] retire;
  logic [Depth-1:0] retired_q;
  logic [Depth-1:0] ranked;

  assign ranked = ~valid_q & ~retired_q;

  always_comb begin
    logic [Depth-1:0][BelowWidth-1:0] ranked_below;
    logic [Depth-1:0][BelowWidth-1:0] joining_below;
    logic [Depth-1:0][BelowWidth-1:0] free_below;
    ranked_below  = count_below(ranked);
    joining_below = count_below(retired_q);
    free_below    = count_below(~valid_q);
    // with m entries written, an entry keeps the ranked entries below it past the first m
    for (int i = 0; i < Depth; i++) begin
      for (int m = 0; m <= NumAlloc; m++) begin
        logic past;
        logic kept;
        past = ranked_below[i] >= below_t'(m);
        kept = retired_q[i] || (ranked[i] && past);
        for (int r = 0; r < NumAlloc; r++) begin
          free_slot_next[m][r][i] = kept && (past ? free_below[i] == below_t'(r + m) :
              joining_below[i] == below_t'(r));
        end
      end
    end
  end

  // the registered ranks give the number of entries written in this cycle
  always_comb begin
    free_slot_d = '0;
    for (int m = 0; m <= NumAlloc; m++) begin
      if ((m == 0 || rank_written_q[m-1]) && (m == NumAlloc || !rank_written_q[m])) begin
        free_slot_d |= free_slot_next[m];
      end
    end
  end

  // Whether a new entry is granted depends only on the registered count of free entries, so
  // the grant and the send path behind it do not wait for the slot search above. The count is
  // compared with every rank ahead of the grants, which then only select a compare.
  rank_t [NumAlloc-1:0] alloc_rank;
  logic [NumAlloc-1:0] room;
  logic [NumAlloc-1:0][NumAlloc-1:0] rank_is;

  always_comb begin
    for (int r = 0; r < NumAlloc; r++) begin
      room[r] = 32'(free_count_q) > r;
    end
    for (int k = 0; k < NumAlloc; k++) begin
      alloc_rank[k] = '0;
      for (int j = 0; j < k; j++) begin
        alloc_rank[k] += rank_t'(alloc_valid_i[j]);
      end
      for (int r = 0; r < NumAlloc; r++) begin
        rank_is[k][r] = alloc_valid_i[k] && alloc_rank[k] == rank_t'(r);
      end
      alloc_ok_o[k] = |(rank_is[k] & room);
    end
  end

  // Staged entries take the ranked free entries in order of their slots. The granted slots are a
  // prefix of the valid ones, so a slot's rank is its grant rank, and the rank of every slot is
  // registered with the grant. The write then starts at registers and not behind a count.
  always_comb begin
    for (int r = 0; r < NumAlloc; r++) begin
      for (int k = 0; k < NumAlloc; k++) begin
        rank_slot_d[r][k] = rank_is[k][r] && room[r];
      end
      rank_written_d[r] = |rank_slot_d[r];
    end
  end

  // oldest selection, held entries before staged ones
  logic [Depth-1:0] eligible;
  logic [Depth-1:0] pick;
  logic [NumAlloc-1:0] stage_eligible;
  logic [NumAlloc-1:0] stage_pick;

  always_comb begin
    for (int i = 0; i < Depth; i++) begin
      eligible[i] = valid_q[i] && !stale_q[i] && |(queued_q[i] & ready_ports_i);
    end
    for (int i = 0; i < Depth; i++) begin
      pick[i] = eligible[i];
      for (int j = 0; j < Depth; j++) begin
        if (j != i && eligible[j] && older_q[j][i]) begin
          pick[i] = 1'b0;
        end
      end
    end
    for (int s = 0; s < NumAlloc; s++) begin
      stage_eligible[s] = stage_valid_q[s] && |(stage_queued_q[s] & ready_ports_i);
    end
    stage_pick = (|eligible) ? '0 : stage_eligible & (~stage_eligible + NumAlloc'(1));
    select_valid_o = |eligible || |stage_eligible;
    select_notice_o = '0;
    select_ports_o = '0;
    select_resend_o = 1'b0;
    for (int i = 0; i < Depth; i++) begin
      if (pick[i]) begin
        select_notice_o |= notice_q[i];
        select_resend_o |= resend_q[i];
        select_ports_o |= queued_q[i] & ready_ports_i;
      end
    end
    for (int s = 0; s < NumAlloc; s++) begin
      if (stage_pick[s]) begin
        select_notice_o |= stage_notice_q[s];
        select_resend_o |= stage_owed_q[s];
        select_ports_o |= stage_queued_q[s] & ready_ports_i;
      end
    end
  end

  // An entry is freed once no port waits for it, or at the commit that leaves its epoch behind,
  // and in both cases only after its map writes. A committed entry still waiting for the map is
  // kept, and from the next cycle no longer looked up, chosen or counted.
  logic [Depth-1:0] in_alloc;
  logic [Depth-1:0] behind;
  logic [Depth-1:0] idle;

  always_comb begin
    for (int i = 0; i < Depth; i++) begin
      in_alloc[i] = done_valid_i && same_key(notice_q[i], done_i);
      behind[i] = valid_q[i] && !stale_q[i] && active_valid_i &&
          !epoch_ahead(notice_q[i].epoch, active_i);
      idle[i] = queued_q[i] == '0 && expected_q[i] == '0 && !in_alloc[i];
      retire[i] = valid_q[i] && !map_busy_i[i] && (behind[i] || stale_q[i] || idle[i]);
    end
  end

  assign select_retire_o = |(pick & behind);

  // port bits of a staged entry, as they are written
  logic [NumAlloc-1:0][NumTorusPorts-1:0] stage_queued_next;
  logic [NumAlloc-1:0][NumTorusPorts-1:0] stage_expected_next;
  logic [NumAlloc-1:0][NumTorusPorts-1:0] rank_queued;
  logic [NumAlloc-1:0][NumTorusPorts-1:0] rank_expected;
  notice_t [NumAlloc-1:0] rank_notice;
  logic [NumAlloc-1:0] rank_owed;

  // a staged notice can only have been sent in this cycle, so nothing is expected of it yet
  always_comb begin
    for (int s = 0; s < NumAlloc; s++) begin
      logic done;
      done = done_valid_i && same_key(stage_notice_q[s], done_i);
      stage_queued_next[s] = stage_queued_q[s];
      stage_expected_next[s] = '0;
      if (take_i && stage_pick[s]) begin
        stage_queued_next[s] &= ~ready_ports_i;
      end
      if (done) begin
        stage_queued_next[s] |= done_return_i;
        stage_expected_next[s] |= done_sent_i;
      end
      stage_queued_next[s] &= ~drop_ports_i;
      stage_expected_next[s] &= ~drop_ports_i;
    end
    rank_queued   = '0;
    rank_expected = '0;
    rank_notice   = '0;
    rank_owed     = '0;
    for (int r = 0; r < NumAlloc; r++) begin
      for (int s = 0; s < NumAlloc; s++) begin
        if (rank_slot_q[r][s]) begin
          rank_queued[r] |= stage_queued_next[s];
          rank_expected[r] |= stage_expected_next[s];
          rank_notice[r] |= stage_notice_q[s];
          rank_owed[r] |= stage_owed_q[s];
        end
      end
    end
  end

  // next state
  logic [Depth-1:0] written;
  logic [Depth-1:0] written_owed;

  always_comb begin
    valid_d = valid_q & ~retire;
    resend_d = resend_q;
    written = '0;
    written_owed = '0;
    for (int i = 0; i < Depth; i++) begin
      logic [NumTorusPorts-1:0] acked;
      acked = '0;
      for (int p = 0; p < NumTorusPorts; p++) begin
        acked[p] = ack_valid_i[p] && same_key(notice_q[i], ack_i[p]);
      end
      queued_d[i] = queued_q[i] | (expected_q[i] & resend_ports_i);
      resend_d[i] |= |(expected_q[i] & resend_ports_i);
      expected_d[i] = expected_q[i] & ~acked;
      if (take_i && pick[i]) begin
        queued_d[i] &= ~ready_ports_i;
      end
      if (done_valid_i && same_key(notice_q[i], done_i)) begin
        queued_d[i] |= done_return_i;
        expected_d[i] |= done_sent_i;
      end
      for (int r = 0; r < NumAlloc; r++) begin
        if (rank_written_q[r] && free_slot_q[r][i]) begin
          written[i] = 1'b1;
          written_owed[i] = rank_owed[r];
          valid_d[i] = 1'b1;
          resend_d[i] = rank_owed[r];
          queued_d[i] = rank_queued[r];
          expected_d[i] = rank_expected[r];
        end
      end
      queued_d[i] &= ~drop_ports_i;
      expected_d[i] &= ~drop_ports_i;
      // the port bits of a dropped entry are cleared a cycle later, off the epoch compare
      if ((!valid_q[i] || stale_q[i]) && !written[i]) begin
        queued_d[i]   = '0;
        expected_d[i] = '0;
      end
    end
  end

  // new entries, without the ports chosen at their grant, which the allocation cycle settles
  always_comb begin
    for (int k = 0; k < NumAlloc; k++) begin
      stage_queued_d[k] = alloc_queued_i[k] & ~alloc_taken_i[k] & ~drop_ports_i;
    end
  end

  // ages, a new entry is younger than every entry already held and than earlier new ones,
  // which were given lower entries
  always_comb begin
    older_d = older_q;
    for (int i = 0; i < Depth; i++) begin
      for (int j = 0; j < Depth; j++) begin
        if (written[i] && written[j]) begin
          older_d[i][j] = i < j;
        end else if (written[i]) begin
          older_d[i][j] = 1'b0;
        end else if (written[j]) begin
          older_d[i][j] = 1'b1;
        end
      end
    end
  end

  // Free count, dropped entries back a cycle later and granted ones out. The ranks written
  // form a prefix, so the count is chosen among the registered sum less each possible number
  // of grants rather than taken through a subtraction of the grants.
  logic [CountWidth-1:0] free_joined;

  always_comb begin
    free_joined = free_count_q;
    for (int i = 0; i < Depth; i++) begin
      free_joined += CountWidth'(retired_q[i]);
    end
    free_count_d = '0;
    for (int m = 0; m <= NumAlloc; m++) begin
      if ((m == 0 || rank_written_d[m-1]) && (m == NumAlloc || !rank_written_d[m])) begin
        free_count_d |= free_joined - CountWidth'(m);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      resend_q <= '0;
      stale_q <= '0;
      queued_q <= '0;
      expected_q <= '0;
      older_q <= '0;
      free_count_q <= CountWidth'(Depth);
      retired_q <= '0;
      stage_valid_q <= '0;
      stage_owed_q <= '0;
      stage_queued_q <= '0;
      rank_slot_q <= '0;
      rank_written_q <= '0;
      for (int r = 0; r < NumAlloc; r++) begin
        free_slot_q[r] <= mask_t'(1) << r;
      end
    end else begin
      valid_q <= valid_d;
      resend_q <= resend_d;
      stale_q <= (stale_q | behind) & valid_d & ~written;
      queued_q <= queued_d;
      expected_q <= expected_d;
      older_q <= older_d;
      free_count_q <= free_count_d;
      retired_q <= retire;
      free_slot_q <= free_slot_d;
      stage_valid_q <= alloc_ok_o;
      stage_owed_q <= alloc_ok_o & alloc_owed_i;
      stage_queued_q <= stage_queued_d;
      rank_slot_q <= rank_slot_d;
      rank_written_q <= rank_written_d;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int k = 0; k < NumAlloc; k++) begin
      if (alloc_ok_o[k]) begin
        stage_notice_q[k] <= alloc_notice_i[k];
      end
    end
    for (int i = 0; i < Depth; i++) begin
      for (int r = 0; r < NumAlloc; r++) begin
        if (rank_written_q[r] && free_slot_q[r][i]) begin
          notice_q[i] <= rank_notice[r];
        end
      end
    end
  end

  always_comb begin
    expected_ports_o = '0;
    queued_ports_o = '0;
    used_o = '0;
    for (int i = 0; i < Depth; i++) begin
      expected_ports_o |= valid_q[i] && !stale_q[i] ? expected_q[i] : '0;
      queued_ports_o |= valid_q[i] && !stale_q[i] ? queued_q[i] : '0;
      used_o += CountWidth'(valid_q[i]);
    end
    for (int s = 0; s < NumAlloc; s++) begin
      queued_ports_o |= stage_valid_q[s] ? stage_queued_q[s] : '0;
      used_o += CountWidth'(stage_valid_q[s]);
    end
  end

  assign written_o = written & ~written_owed;
  assign free_o = free_count_q;
  assign notice_o = notice_q;

  // assertions
`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  assert property (used_o <= CountWidth'(Depth))
  else $error("agr_reconfig_record: more entries than the record holds");

  assert property ($onehot0({stage_pick, pick}))
  else $error("agr_reconfig_record: two entries selected as oldest");

  assert property (free_count_q == CountWidth'(Depth) - used_o - CountWidth'($countones(retired_q)))
  else $error("agr_reconfig_record: free count differs from the free entries");

  assert property (take_i |-> select_valid_o)
  else $error("agr_reconfig_record: take without a selected entry");

  // grants and free count against their plain definitions
  logic [CountWidth-1:0] free_count_sum;

  always_comb begin
    free_count_sum = free_count_q + CountWidth'($countones(retired_q)) -
        CountWidth'($countones(alloc_ok_o));
  end

  assert property (free_count_d == free_count_sum)
  else $error("agr_reconfig_record: free count differs from the grants of the cycle");

  for (genvar k = 0; k < NumAlloc; k++) begin : g_grant_checks
    assert property (alloc_ok_o[k] == (alloc_valid_i[k] && 32'(free_count_q) > 32'(alloc_rank[k])))
    else $error("agr_reconfig_record: grant differs from the count of free entries");
  end

  for (genvar r = 0; r < NumAlloc; r++) begin : g_slot_checks
    assert property ($onehot0(free_slot_q[r]) && (free_slot_q[r] & ~ranked) == '0)
    else $error("agr_reconfig_record: ranked entry not free");
    assert property (free_slot_q[r] == '0 |-> $countones(ranked) <= r)
    else $error("agr_reconfig_record: free entry left out of the ranks");
    if (r > 0) begin : g_order
      assert property (free_slot_q[r] != '0 |-> free_slot_q[r-1] != '0 &&
                       free_slot_q[r-1] < free_slot_q[r])
      else $error("agr_reconfig_record: free entries ranked out of order");
    end
  end

  for (genvar r = 0; r < NumAlloc; r++) begin : g_rank_checks
    assert property (rank_written_q[r] |-> $onehot(free_slot_q[r] & ~valid_q))
    else $error("agr_reconfig_record: new entry written over a held one");
    assert property ($onehot0(rank_slot_q[r]) && rank_written_q[r] == |rank_slot_q[r])
    else $error("agr_reconfig_record: rank taken by two staged notices");
    if (r > 0) begin : g_prefix
      assert property (rank_written_q[r] |-> rank_written_q[r-1])
      else $error("agr_reconfig_record: ranks written out of order");
    end
  end

  for (genvar s = 0; s < NumAlloc; s++) begin : g_stage_checks
    logic [NumAlloc-1:0] ranks;
    for (genvar r = 0; r < NumAlloc; r++) begin : g_column
      assign ranks[r] = rank_slot_q[r][s];
    end
    assert property (stage_valid_q[s] ? $onehot(ranks) : ranks == '0)
    else $error("agr_reconfig_record: staged notice without exactly one rank");
    for (genvar i = 0; i < Depth; i++) begin : g_held
      assert property (stage_valid_q[s] && valid_q[i] && !stale_q[i] |-> !same_key(
          stage_notice_q[s], notice_q[i]
      ))
      else $error("agr_reconfig_record: one notice held twice");
    end
  end

  for (genvar i = 0; i < Depth; i++) begin : g_entry_checks
    assert property (retire[i] |-> !map_busy_i[i])
    else $error("agr_reconfig_record: entry freed before its map writes were done");
    assert property (stale_q[i] |-> valid_q[i])
    else $error("agr_reconfig_record: dropped entry marked without being held");
    assert property (!valid_q[i] && !retired_q[i] |-> queued_q[i] == '0 && expected_q[i] == '0)
    else $error("agr_reconfig_record: port bits on a free entry");
    for (genvar j = i + 1; j < Depth; j++) begin : g_pair
      assert property (valid_q[i] && valid_q[j] |-> older_q[i][j] != older_q[j][i])
      else $error("agr_reconfig_record: two entries without an age order");
      assert property (valid_q[i] && valid_q[j] && !stale_q[i] && !stale_q[j] |-> !same_key(
          notice_q[i], notice_q[j]
      ))
      else $error("agr_reconfig_record: one notice held twice");
    end
  end
`endif

endmodule
