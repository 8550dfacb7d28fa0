module agr_retry_store
  import agr_pkg::*;
#(
    parameter agr_cfg_t Cfg = AgrDefaultCfg,
    localparam int unsigned EntryWidth = $clog2(Cfg.RetryDepth),
    localparam int unsigned ChargeWidth = $clog2(Cfg.RetryDepth + 2 * MaxPacketFlits + 1)
) (
    input  logic                          clk_i,
    // the assertions use the reset in disable iff, which lint takes for a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input  logic                          rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                          clear_i,
    input  logic                          arrive_valid_i,
    input  logic           [ VcWidth-1:0] arrive_vc_i,
    input  agr_flit_type_e                arrive_ftype_i,
    output logic           [  NumVcs-1:0] store_ok_o,
    // the value store_ok_o takes in the next cycle
    output logic           [  NumVcs-1:0] store_ok_next_o,
    input  logic                          push_i,
    input  agr_flit_t                     push_flit_i,
    output logic           [SeqWidth-1:0] next_seq_o,
    input  logic                          ack_valid_i,
    input  logic           [SeqWidth-1:0] ack_i,
    output logic                          ack_progress_o,
    input  logic                          replay_start_i,
    input  logic                          replay_enable_i,
    output logic                          replaying_o,
    output logic                          replay_valid_o,
    output logic           [SeqWidth-1:0] replay_seq_o,
    output agr_flit_t                     replay_flit_o,
    output logic                          unacked_o,
    output logic                          empty_o,
    output logic           [  NumVcs-1:0] open_o,
    output logic                          walk_idle_o,
    input  logic                          scan_start_i,
    input  logic                          scan_take_i,
    input  logic                          scan_finish_i,
    output logic                          scan_valid_o,
    output logic                          scan_stored_o,
    output logic           [SeqWidth-1:0] scan_seq_o,
    output logic           [ VcWidth-1:0] scan_vc_o,
    output agr_flit_type_e                scan_ftype_o,
    output logic                          scan_read_o,
    output agr_flit_t                     scan_flit_o
);

  localparam int unsigned Depth = Cfg.RetryDepth;
  localparam int unsigned BankDepth = Depth / 2;
  localparam int unsigned BankAddrWidth = EntryWidth - 1;
  localparam int unsigned MapDepth = 2 ** (SeqWidth - 1);
  localparam int unsigned MapIndexWidth = SeqWidth - 1;
  localparam int unsigned CountWidth = $clog2(MaxPacketFlits + 1);
  localparam int unsigned SumWidth = ChargeWidth + 3;

  typedef logic [EntryWidth-1:0] entry_t;
  typedef logic [ChargeWidth-1:0] charge_t;

  typedef struct packed {
    logic               poison;
    agr_flit_type_e     ftype;
    logic [VcWidth-1:0] vc;
  } side_t;

  // sequence state
  logic [SeqWidth-1:0] next_seq_q;
  logic [SeqWidth-1:0] ack_q;
  logic [SeqWidth-1:0] walk_q;
  logic [SeqWidth-1:0] replay_q;

  // entry state
  logic [Depth-1:0] used_q;
  side_t [MapDepth-1:0] side_q;
  entry_t [MapDepth-1:0] map_q;
  logic [NumVcs-1:0][Depth-1:0] walked_q;
  logic [NumVcs-1:0][CountWidth-1:0] walked_count_q;
  charge_t [NumVcs-1:0] charge_q;
  logic [NumVcs-1:0][CountWidth-1:0] open_length_q;
  logic [NumVcs-1:0] store_ok_q;

  // replay read pipeline
  logic read_valid_q;
  logic [SeqWidth-1:0] read_seq_q;
  side_t read_side_q;
  logic read_bank_q;

  // acknowledgment window check
  logic [SeqWidth-1:0] ack_step;
  logic [SeqWidth-1:0] ack_window;
  logic ack_take;

  assign ack_step = ack_i - ack_q;
  assign ack_window = next_seq_q - ack_q - SeqWidth'(1);
  assign ack_take = ack_valid_i && (ack_step <= ack_window);
  // progress for the time-out and the replay count skips the window check to
  // keep it off the replay path; an up word never carries an ack outside it
  assign ack_progress_o = ack_valid_i && (ack_step != '0);

  logic [SeqWidth-1:0] ack_next;
  assign ack_next = ack_take ? ack_i : ack_q;

  // free entry for the next push, chosen a cycle ahead from the lowest and
  // highest free entries; entries freed in this cycle are offered one cycle
  // later, which the space accounting already allows for
  entry_t free_low;
  entry_t free_high;
  logic   free_any;
  entry_t free_entry_q;
  logic   free_found_q;
  entry_t free_entry;
  logic   free_found;

  always_comb begin
    free_low  = '0;
    free_high = '0;
    free_any  = 1'b0;
    for (int entry = Depth - 1; entry >= 0; entry--) begin
      if (!used_q[entry]) begin
        free_low = entry_t'(entry);
        free_any = 1'b1;
      end
    end
    for (int entry = 0; entry < Depth; entry++) begin
      if (!used_q[entry]) begin
        free_high = entry_t'(entry);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_entry_q <= '0;
      free_found_q <= 1'b1;
    end else if (push_i && free_low == free_entry_q) begin
      free_entry_q <= free_high;
      free_found_q <= free_any && (free_high != free_entry_q);
    end else begin
      free_entry_q <= free_low;
      free_found_q <= free_any;
    end
  end

  assign free_entry = free_entry_q;
  assign free_found = free_found_q;

  // free walk, one acknowledged flit per cycle in two steps: look up the
  // entry and its side bits, then mark it walked or free its packet
  logic walk_step;
  logic walk_valid_q;
  entry_t walk_entry_q;
  logic [VcWidth-1:0] walk_vc_q;
  logic walk_tail_q;
  logic [SeqWidth-1:0] walk_seq_q;
  logic [NumVcs-1:0][SeqWidth-1:0] walk_head_q;
  // the poison bit of the walked flit is not needed to free it
  /* verilator lint_off UNUSEDSIGNAL */
  side_t walk_side;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [Depth-1:0] free_mask;
  logic [NumVcs-1:0][CountWidth:0] freed_count;

  assign walk_step = (walk_q != ack_q + SeqWidth'(1));
  assign walk_side = side_q[walk_q[MapIndexWidth-1:0]];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_valid_q <= 1'b0;
      walk_entry_q <= '0;
      walk_vc_q <= '0;
      walk_tail_q <= 1'b0;
      walk_seq_q <= '0;
    end else begin
      walk_valid_q <= walk_step && !clear_i;
      walk_entry_q <= map_q[walk_q[MapIndexWidth-1:0]];
      walk_vc_q <= walk_side.vc;
      walk_tail_q <= is_tail(walk_side.ftype);
      walk_seq_q <= walk_q;
    end
  end

  // recovery scan, declared here because it frees entries beside the walk
  logic scan_read;
  entry_t scan_entry;
  side_t scan_side;

  // A scanned entry is freed one cycle after its read, because the read decision comes late
  // from the recovery unit. The recovery finishes no earlier than two cycles after its last read.
  logic scan_free_q;
  entry_t scan_free_entry_q;
  logic [VcWidth-1:0] scan_free_vc_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scan_free_q <= 1'b0;
      scan_free_entry_q <= '0;
      scan_free_vc_q <= '0;
    end else begin
      scan_free_q <= scan_read;
      scan_free_entry_q <= scan_entry;
      scan_free_vc_q <= scan_side.vc;
    end
  end

  always_comb begin
    free_mask   = '0;
    freed_count = '0;
    for (int vc = 0; vc < NumVcs; vc++) begin
      if (walk_valid_q && walk_tail_q && walk_vc_q == VcWidth'(vc)) begin
        free_mask = walked_q[vc];
        free_mask[walk_entry_q] = 1'b1;
        freed_count[vc] = (CountWidth + 1)'(walked_count_q[vc]) + 1'b1;
      end
    end
    if (scan_free_q) begin
      free_mask[scan_free_entry_q] = 1'b1;
      for (int vc = 0; vc < NumVcs; vc++) begin
        if (scan_free_vc_q == VcWidth'(vc)) begin
          freed_count[vc] = freed_count[vc] + 1'b1;
        end
      end
    end
  end

  // replay issue
  logic replay_pending;
  logic read_issue;
  logic [SeqWidth-1:0] replay_base;
  entry_t read_entry;

  assign replay_base = replay_start_i ? ack_next + SeqWidth'(1) : replay_q;
  assign replay_pending = (replay_q != next_seq_q);
  assign read_issue = replay_enable_i && replay_pending && !replay_start_i;
  assign read_entry = map_q[replay_q[MapIndexWidth-1:0]];

  assign replaying_o = replay_pending || read_valid_q;

  // a resend in progress skips what the registered acknowledgment covers; a
  // flit acknowledged in this cycle can still be read once in the next, while
  // the two-step free walk keeps its entry
  logic [SeqWidth-1:0] replay_after_ack;
  logic [SeqWidth-1:0] replay_next;
  logic [SeqWidth-1:0] first_unacked;

  assign first_unacked = ack_q + SeqWidth'(1);

  always_comb begin
    // a replay start overrides this value, so the read need not wait for it
    replay_after_ack = (replay_enable_i && replay_pending) ? replay_q + SeqWidth'(1) : replay_q;
    if ((replay_after_ack - first_unacked) > (next_seq_q - first_unacked)) begin
      replay_after_ack = first_unacked;
    end
    if (replay_start_i) begin
      replay_next = replay_base;
    end else if (push_i) begin
      replay_next = next_seq_q + SeqWidth'(1);
    end else begin
      replay_next = replay_after_ack;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_seq_q <= '0;
      ack_q <= '1;
      walk_q <= '0;
      replay_q <= '0;
      read_valid_q <= 1'b0;
      read_seq_q <= '0;
      read_side_q <= '0;
      read_bank_q <= 1'b0;
    end else if (clear_i) begin
      next_seq_q <= '0;
      ack_q <= '1;
      walk_q <= '0;
      replay_q <= '0;
      read_valid_q <= 1'b0;
    end else if (scan_finish_i) begin
      ack_q <= next_seq_q - SeqWidth'(1);
      walk_q <= next_seq_q;
      replay_q <= next_seq_q;
      read_valid_q <= 1'b0;
    end else begin
      if (push_i) begin
        next_seq_q <= next_seq_q + SeqWidth'(1);
      end
      ack_q <= ack_next;
      if (walk_step) begin
        walk_q <= walk_q + SeqWidth'(1);
      end
      replay_q <= replay_next;
      read_valid_q <= read_issue;
      if (read_issue) begin
        read_seq_q  <= replay_q;
        read_side_q <= side_q[replay_q[MapIndexWidth-1:0]];
        read_bank_q <= read_entry[EntryWidth-1];
      end
    end
  end

  // entries, map and side bits
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      used_q <= '0;
      walked_q <= '0;
      walked_count_q <= '0;
    end else begin
      used_q <= (used_q & ~free_mask) | ((push_i ? Depth'(1) : Depth'(0)) << free_entry);
      for (int vc = 0; vc < NumVcs; vc++) begin
        if (scan_start_i) begin
          walked_q[vc] <= '0;
          walked_count_q[vc] <= '0;
        end else if (walk_valid_q && walk_vc_q == VcWidth'(vc)) begin
          if (walk_tail_q) begin
            walked_q[vc] <= '0;
            walked_count_q[vc] <= '0;
          end else begin
            walked_q[vc][walk_entry_q] <= 1'b1;
            walked_count_q[vc] <= walked_count_q[vc] + 1'b1;
          end
        end
      end
    end
  end

  // head of the packet each channel has walked but not freed
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_head_q <= '0;
    end else begin
      for (int vc = 0; vc < NumVcs; vc++) begin
        if (walk_valid_q && walk_vc_q == VcWidth'(vc) && walked_count_q[vc] == '0) begin
          walk_head_q[vc] <= walk_seq_q;
        end
      end
    end
  end

  // recovery scan over the stored sequence numbers, oldest first; below the walk
  // mark only the walked fronts of unfinished packets are still stored
  logic [SeqWidth-1:0] scan_q;
  logic [SeqWidth-1:0] scan_base_q;
  logic [SeqWidth-1:0] scan_mark_q;
  logic [NumVcs-1:0] scan_open_q;
  logic [SeqWidth-1:0] scan_base;
  logic scan_step;

  // the scan starts at the oldest walked head, found by pairwise compares
  always_comb begin
    logic [NumVcs-1:0][SeqWidth-1:0] reach;
    logic [NumVcs-1:0] oldest;
    for (int vc = 0; vc < NumVcs; vc++) begin
      reach[vc] = walk_q - walk_head_q[vc];
    end
    scan_base = walk_q;
    for (int vc = 0; vc < NumVcs; vc++) begin
      oldest[vc] = walked_count_q[vc] != '0;
      for (int other = 0; other < NumVcs; other++) begin
        if (other != vc && walked_count_q[other] != '0 && (reach[other] > reach[vc] ||
            (reach[other] == reach[vc] && other < vc))) begin
          oldest[vc] = 1'b0;
        end
      end
      if (oldest[vc]) begin
        scan_base = walk_head_q[vc];
      end
    end
  end

  assign scan_side = side_q[scan_q[MapIndexWidth-1:0]];
  assign scan_entry = map_q[scan_q[MapIndexWidth-1:0]];
  assign scan_valid_o = scan_q != next_seq_q;

  // Whether the scanned flit is still stored is worked out a cycle ahead for every channel, at
  // the next scan position, and the flit's channel only picks one. This keeps the compares off
  // the side-bit read and the read decision. The walk is idle during a scan, so its heads hold.
  logic [NumVcs-1:0] scan_kept_q;
  logic scan_below_q;
  logic [NumVcs-1:0] scan_kept_next;
  logic scan_below_next;

  // At the start the scan stands at the oldest walked head, so a channel is kept there when its
  // head is that oldest one, found by pairwise compares rather than through the base.
  always_comb begin
    logic [SeqWidth-1:0] offset;
    logic [NumVcs-1:0] open;
    logic [NumVcs-1:0][SeqWidth-1:0] distance;
    for (int vc = 0; vc < NumVcs; vc++) begin
      open[vc] = walked_count_q[vc] != '0;
      distance[vc] = walk_q - walk_head_q[vc];
    end
    offset = scan_q + SeqWidth'(1) - scan_base_q;
    for (int vc = 0; vc < NumVcs; vc++) begin
      scan_kept_next[vc] = scan_open_q[vc] && (offset >= (walk_head_q[vc] - scan_base_q));
    end
    scan_below_next = offset < (scan_mark_q - scan_base_q);
    if (scan_start_i) begin
      for (int vc = 0; vc < NumVcs; vc++) begin
        scan_kept_next[vc] = open[vc];
        for (int other = 0; other < NumVcs; other++) begin
          if (open[other] && distance[other] > distance[vc]) begin
            scan_kept_next[vc] = 1'b0;
          end
        end
      end
      scan_below_next = 1'b0;
      for (int vc = 0; vc < NumVcs; vc++) begin
        scan_below_next |= open[vc] && distance[vc] != '0;
      end
    end
  end

  always_comb begin
    scan_stored_o = 1'b1;
    if (scan_below_q) begin
      scan_stored_o = 1'b0;
      for (int vc = 0; vc < NumVcs; vc++) begin
        if (scan_side.vc == VcWidth'(vc)) begin
          scan_stored_o = scan_kept_q[vc];
        end
      end
    end
  end

  assign scan_step = scan_take_i && scan_valid_o && !push_i;
  assign scan_read = scan_step && scan_stored_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scan_q <= '0;
      scan_base_q <= '0;
      scan_mark_q <= '0;
      scan_open_q <= '0;
      scan_kept_q <= '0;
      scan_below_q <= 1'b0;
    end else if (scan_start_i) begin
      scan_q <= scan_base;
      scan_base_q <= scan_base;
      scan_mark_q <= walk_q;
      for (int vc = 0; vc < NumVcs; vc++) begin
        scan_open_q[vc] <= walked_count_q[vc] != '0;
      end
      scan_kept_q  <= scan_kept_next;
      scan_below_q <= scan_below_next;
    end else if (scan_step) begin
      scan_q <= scan_q + SeqWidth'(1);
      scan_kept_q <= scan_kept_next;
      scan_below_q <= scan_below_next;
    end
  end

  assign scan_seq_o = scan_q;
  assign scan_vc_o = scan_side.vc;
  assign scan_ftype_o = scan_side.ftype;
  assign scan_read_o = scan_read;

  always_ff @(posedge clk_i) begin
    if (push_i) begin
      map_q[next_seq_q[MapIndexWidth-1:0]] <= free_entry;
      side_q[next_seq_q[MapIndexWidth-1:0]] <= '{
          poison: push_flit_i.poison,
          ftype: push_flit_i.ftype,
          vc: push_flit_i.vc
      };
    end
  end

  // flit data in two one-port banks, written on send and read on resend only
  logic [1:0] bank_req;
  logic [1:0][FlitWidth-1:0] bank_rdata;
  logic [BankAddrWidth-1:0] bank_addr;
  logic bank_write;

  assign bank_write = push_i;

  always_comb begin
    if (push_i) begin
      bank_addr = free_entry[BankAddrWidth-1:0];
    end else if (scan_read) begin
      bank_addr = scan_entry[BankAddrWidth-1:0];
    end else begin
      bank_addr = read_entry[BankAddrWidth-1:0];
    end
  end

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    assign bank_req[bank] = push_i ? (free_entry[EntryWidth-1] == 1'(bank))
                          : scan_read ? (scan_entry[EntryWidth-1] == 1'(bank))
                          : (read_issue && read_entry[EntryWidth-1] == 1'(bank));

    agr_ram_1p #(
        .Depth(BankDepth),
        .Width(FlitWidth)
    ) u_ram (
        .clk_i  (clk_i),
        .req_i  (bank_req[bank]),
        .we_i   (bank_write),
        .addr_i (bank_addr),
        .wdata_i(push_flit_i.data),
        .rdata_o(bank_rdata[bank])
    );
  end

  // a resent flit that was acknowledged since its read is dropped
  assign replay_valid_o = read_valid_q
                        && ((read_seq_q - first_unacked) < (next_seq_q - first_unacked));
  assign replay_seq_o = read_seq_q;
  assign replay_flit_o = '{
          poison: read_side_q.poison,
          ftype: read_side_q.ftype,
          vc: read_side_q.vc,
          data: bank_rdata[read_bank_q]
      };

  // scanned flit, one cycle after its read
  side_t scan_side_q;
  logic  scan_bank_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scan_side_q <= '0;
      scan_bank_q <= 1'b0;
    end else if (scan_read) begin
      scan_side_q <= scan_side;
      scan_bank_q <= scan_entry[EntryWidth-1];
    end
  end

  assign scan_flit_o = '{
          poison: scan_side_q.poison,
          ftype: scan_side_q.ftype,
          vc: scan_side_q.vc,
          data: bank_rdata[scan_bank_q]
      };

  // space accounting per channel: stored flits plus the rest of an open packet;
  // frees reach the charge one cycle late to keep the free walk off the
  // store_ok path, which only makes the count more cautious
  logic [NumVcs-1:0] arrive_vc_hot;
  charge_t [NumVcs-1:0] charge_next;
  logic [NumVcs-1:0][CountWidth:0] freed_count_q;
  logic [NumVcs-1:0][CountWidth-1:0] open_length_next;

  always_comb begin
    for (int vc = 0; vc < NumVcs; vc++) begin
      arrive_vc_hot[vc] = arrive_valid_i && (arrive_vc_i == VcWidth'(vc));
    end
  end

  always_comb begin
    for (int vc = 0; vc < NumVcs; vc++) begin
      charge_next[vc] = charge_q[vc] - charge_t'(freed_count_q[vc]);
      open_length_next[vc] = open_length_q[vc];
      if (arrive_vc_hot[vc]) begin
        unique case (arrive_ftype_i)
          FlitHeadTail: charge_next[vc] = charge_next[vc] + charge_t'(1);
          FlitHead: begin
            charge_next[vc] = charge_next[vc] + charge_t'(MaxPacketFlits);
            open_length_next[vc] = CountWidth'(1);
          end
          FlitBody: open_length_next[vc] = open_length_q[vc] + 1'b1;
          FlitTail: begin
            charge_next[vc] = charge_next[vc]
                            - charge_t'(MaxPacketFlits - 1) + charge_t'(open_length_q[vc]);
            open_length_next[vc] = '0;
          end
          default: ;
        endcase
      end
    end
  end

  // claim counts every channel at least its reserve; a new packet raises the
  // claim by what it needs beyond the reserve, and three packets more are kept
  // back for the grants that the registered charge cannot see yet
  localparam int unsigned GrantsInFlight = 3;

  logic [SumWidth-1:0] claim;
  logic [  NumVcs-1:0] store_ok_next;

  always_comb begin
    claim = '0;
    for (int vc = 0; vc < NumVcs; vc++) begin
      claim = claim + ((charge_q[vc] > charge_t'(Cfg.RetryReserved)) ?
                       SumWidth'(charge_q[vc]) : SumWidth'(Cfg.RetryReserved));
    end
    for (int vc = 0; vc < NumVcs; vc++) begin
      logic [SumWidth-1:0] need;
      if (charge_q[vc] >= charge_t'(Cfg.RetryReserved)) begin
        need = SumWidth'(MaxPacketFlits);
      end else if (charge_q[vc] + charge_t'(MaxPacketFlits) > charge_t'(Cfg.RetryReserved)) begin
        need = SumWidth'(charge_q[vc]) + SumWidth'(MaxPacketFlits) - SumWidth'(Cfg.RetryReserved);
      end else begin
        need = '0;
      end
      store_ok_next[vc] = (claim + need + SumWidth'(GrantsInFlight * MaxPacketFlits))
                        <= SumWidth'(Depth);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      charge_q <= '0;
      open_length_q <= '0;
      store_ok_q <= '0;
      freed_count_q <= '0;
    end else begin
      charge_q <= charge_next;
      freed_count_q <= freed_count;
      open_length_q <= open_length_next;
      store_ok_q <= store_ok_next;
    end
  end

  assign store_ok_o = store_ok_q;
  assign store_ok_next_o = store_ok_next;
  assign next_seq_o = next_seq_q;
  assign unacked_o = (ack_q + SeqWidth'(1) != next_seq_q);
  assign walk_idle_o = (walk_q == ack_q + SeqWidth'(1)) && !walk_valid_q;

  always_comb begin
    for (int vc = 0; vc < NumVcs; vc++) begin
      open_o[vc] = open_length_q[vc] != '0;
    end
  end

  assign empty_o = (used_q == '0) && (walk_q == ack_q + SeqWidth'(1)) && !walk_valid_q
                 && (charge_q == '0) && (freed_count_q == '0) && !scan_free_q;

  // assertions
`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_i |-> free_found)
  else $error("agr_retry_store: push with no free entry");

  assert property (@(posedge clk_i) disable iff (!rst_ni) push_i |-> !used_q[free_entry])
  else $error("agr_retry_store: push into an entry in use");

  assert property (@(posedge clk_i) disable iff (!rst_ni) push_i |-> !read_issue)
  else $error("agr_retry_store: write and resend read in one cycle");

  assert property (@(posedge clk_i) disable iff (!rst_ni) (next_seq_q - walk_q) <= SeqWidth'(Depth))
  else $error("agr_retry_store: sequence window wider than the store");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   walk_valid_q |-> used_q[walk_entry_q] && (walk_vc_q < VcWidth'(NumVcs)))
  else $error("agr_retry_store: walk of an entry not in use");

  assert property (@(posedge clk_i) disable iff (!rst_ni) read_issue |-> used_q[read_entry])
  else $error("agr_retry_store: resend of an entry not in use");

  assert property (@(posedge clk_i) disable iff (!rst_ni) (free_mask & ~used_q) == '0)
  else $error("agr_retry_store: free of an entry not in use");

  assert property (@(posedge clk_i) disable iff (!rst_ni) clear_i |-> empty_o)
  else $error("agr_retry_store: numbering cleared with flits stored");

  logic scan_stored_direct;

  always_comb begin
    scan_stored_direct = 1'b1;
    if ((scan_q - scan_base_q) < (scan_mark_q - scan_base_q)) begin
      scan_stored_direct = 1'b0;
      for (int vc = 0; vc < NumVcs; vc++) begin
        if (scan_side.vc == VcWidth'(vc)) begin
          scan_stored_direct = scan_open_q[vc] &&
              ((scan_q - scan_base_q) >= (walk_head_q[vc] - scan_base_q));
        end
      end
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   scan_take_i |-> scan_stored_o == scan_stored_direct)
  else $error("agr_retry_store: stored flag of the scan out of step with its position");

  assert property (@(posedge clk_i) disable iff (!rst_ni) scan_read |-> used_q[scan_entry])
  else $error("agr_retry_store: recovery read of an entry not in use");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !(scan_read && read_issue))
  else $error("agr_retry_store: recovery read and resend read in one cycle");

  assert property (@(posedge clk_i) disable iff (!rst_ni) scan_read |-> !walk_valid_q)
  else $error("agr_retry_store: recovery and free walk release entries together");

  assert property (@(posedge clk_i) disable iff (!rst_ni) scan_start_i |-> walk_idle_o)
  else $error("agr_retry_store: recovery scan started while the free walk runs");

  assert property (@(posedge clk_i) disable iff (!rst_ni) scan_finish_i |-> used_q == '0 && !push_i)
  else $error("agr_retry_store: recovery finished with entries in use");

  for (genvar vc = 0; vc < NumVcs; vc++) begin : g_charge_check
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     charge_q[vc] <= charge_t'(Depth + MaxPacketFlits))
    else $error("agr_retry_store: channel charge out of range");
  end

  cover_replay_restart :
  cover property (@(posedge clk_i) disable iff (!rst_ni) replay_start_i && replay_pending);

  cover_store_held :
  cover property (@(posedge clk_i) disable iff (!rst_ni) arrive_valid_i && store_ok_q != '1);
`endif

endmodule
