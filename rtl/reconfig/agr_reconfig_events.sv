module agr_reconfig_events
  import agr_pkg::*;
#(
    localparam int unsigned NumCandidates = 2 * NumTorusPorts + 5,
    localparam int unsigned LostWidth = $clog2(NumCandidates + 1)
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    // window
    input  agr_epoch_t                        active_i,
    input  agr_epoch_t                        pending_i,
    input  logic                              window_open_i,
    input  logic                              window_was_open_i,
    input  agr_protocol_e                     protocol_i,
    // arriving notices, new ones and those the record refused
    input  agr_notice_t   [NumTorusPorts-1:0] arrival_i,
    input  logic          [NumTorusPorts-1:0] arrival_new_i,
    input  logic          [NumTorusPorts-1:0] arrival_full_i,
    input  logic          [NumTorusPorts-1:0] arrival_deferred_i,
    input  logic          [NumTorusPorts-1:0] arrival_refused_i,
    input  logic          [NumTorusPorts-1:0] resend_ports_i,
    // resend taken as new after its lookup
    input  logic                              lookup_new_i,
    input  logic                              lookup_recorded_i,
    input  logic                              lookup_deferred_i,
    input  logic          [    PortWidth-1:0] lookup_port_i,
    input  agr_notice_t                       lookup_notice_i,
    // own declaration
    input  logic                              declare_valid_i,
    input  logic                              declare_held_i,
    input  logic                              declare_recorded_i,
    input  logic                              declare_logged_i,
    input  logic                              declare_merge_i,
    input  agr_notice_t                       declare_notice_i,
    // event log
    output agr_event_t                        event_o,
    input  logic                              event_ready_i,
    output logic          [    LostWidth-1:0] event_lost_o
);

  localparam int unsigned QueueDepth = 8;
  localparam int unsigned QueuePtrWidth = $clog2(QueueDepth);
  localparam int unsigned QueueCountWidth = $clog2(QueueDepth + 1);
  localparam int unsigned SlotWidth = $clog2(NumCandidates + 1);

  typedef enum logic [6:0] {
    InfoDeclare    = 7'd0,
    InfoNewNotice  = 7'd1,
    InfoResend     = 7'd2,
    InfoRecordFull = 7'd3,
    InfoSlotBusy   = 7'd4,
    InfoDeferred   = 7'd6
  } info_e;

  // only the routing word of the flit built here is logged
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic agr_route_word_t notice_word(agr_notice_t notice);
    agr_control_flit_t flit;
    flit = '0;
    flit.kind = ControlNotice;
    flit.epoch = notice.epoch;
    flit.origin = notice.origin;
    flit.origin_port = notice.origin_port;
    flit.fault = notice.fault;
    flit.last_seq = notice.last_seq;
    return flit[RouteWordWidth-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // a notice is kept instead of its header, and candidates are registered once so that the
  // queue's slot count starts at a clock edge and not behind the record lookup
  typedef struct packed {
    agr_event_kind_e      kind;
    logic [PortWidth-1:0] port;
    agr_epoch_t           epoch;
    info_e                info;
    logic                 has_notice;
    agr_notice_t          notice;
  } entry_t;

  logic   [NumCandidates-1:0] candidate_valid;
  logic   [NumCandidates-1:0] staged_valid_q;
  entry_t [NumCandidates-1:0] candidate;
  entry_t [NumCandidates-1:0] staged_q;

  always_comb begin
    candidate = '0;
    candidate_valid = '0;
    for (int p = 0; p < NumTorusPorts; p++) begin
      candidate_valid[p] = arrival_new_i[p] || arrival_refused_i[p];
      candidate[p] = '{
          kind: EventNotice,
          port: PortWidth'(p),
          epoch: arrival_i[p].epoch,
          info:
          arrival_refused_i[p]
          ?
          InfoSlotBusy
          :
          arrival_full_i[p]
          ?
          InfoRecordFull
          :
          arrival_deferred_i[p]
          ?
          InfoDeferred
          :
          InfoNewNotice,
          has_notice: 1'b1,
          notice: arrival_i[p]
      };
      candidate_valid[NumTorusPorts+p] = resend_ports_i[p];
      candidate[NumTorusPorts+p] = '{
          kind: EventNotice,
          port: PortWidth'(p),
          epoch: pending_i,
          info: InfoResend,
          has_notice: 1'b0,
          notice: '0
      };
    end
    candidate_valid[2*NumTorusPorts] = lookup_new_i;
    candidate[2*NumTorusPorts] = '{
        kind: EventNotice,
        port: lookup_port_i,
        epoch: lookup_notice_i.epoch,
        info:
        lookup_recorded_i
        ?
        InfoNewNotice
        :
        lookup_deferred_i
        ?
        InfoDeferred
        :
        InfoRecordFull,
        has_notice: 1'b1,
        notice: lookup_notice_i
    };
    candidate_valid[2*NumTorusPorts+1] = declare_valid_i && !declare_held_i && (declare_recorded_i || !declare_logged_i);
    candidate[2*NumTorusPorts+1] = '{
        kind: EventNotice,
        port: declare_notice_i.origin_port,
        epoch: declare_notice_i.epoch,
        info: declare_recorded_i ? InfoDeclare : InfoRecordFull,
        has_notice: 1'b1,
        notice: declare_notice_i
    };
    candidate_valid[2*NumTorusPorts+2] = declare_recorded_i && declare_merge_i;
    candidate[2*NumTorusPorts+2] = '{
        kind: EventMerge,
        port: declare_notice_i.origin_port,
        epoch: declare_notice_i.epoch,
        info: InfoDeclare,
        has_notice: 1'b1,
        notice: declare_notice_i
    };
    candidate_valid[2*NumTorusPorts+3] = window_open_i && !window_was_open_i;
    candidate[2*NumTorusPorts+3] = '{
        kind: EventWindowOpen,
        port: '0,
        epoch: pending_i,
        info: info_e'(protocol_i),
        has_notice: 1'b0,
        notice: '0
    };
    candidate_valid[2*NumTorusPorts+4] = !window_open_i && window_was_open_i;
    candidate[2*NumTorusPorts+4] = '{
        kind: EventWindowClose,
        port: '0,
        epoch: active_i,
        info: InfoDeclare,
        has_notice: 1'b0,
        notice: '0
    };
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      staged_valid_q <= '0;
    end else begin
      staged_valid_q <= candidate_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int c = 0; c < NumCandidates; c++) begin
      if (candidate_valid[c]) begin
        staged_q[c] <= candidate[c];
      end
    end
  end

  entry_t [QueueDepth-1:0] queue_q;
  logic [QueuePtrWidth-1:0] queue_head_q;
  logic [QueuePtrWidth-1:0] queue_tail_q;
  logic [QueueCountWidth-1:0] queue_count_q;
  logic [SlotWidth-1:0] pushed;
  logic [SlotWidth-1:0] lost;
  logic queue_pop;

  // the log's holding register for this source must be free, or the event would be lost there
  assign queue_pop = queue_count_q != '0 && event_ready_i;

  // A candidate's slot is the number of staged candidates below it, kept as a thermometer that
  // saturates at the queue depth (bit j set for at least j), so that a log-depth prefix builds it
  // without adders. Queue entry e takes the candidate whose slot is e less the tail, and only the
  // late pop chooses between two counts worked out beforehand.
  typedef logic [QueueDepth:0] level_t;

  function automatic level_t level_add(level_t a, level_t b);
    level_t sum;
    sum = '0;
    for (int j = 0; j <= QueueDepth; j++) begin
      for (int i = 0; i <= j; i++) begin
        sum[j] |= a[i] && b[j-i];
      end
    end
    return sum;
  endfunction

  function automatic level_t [NumCandidates:0] levels_below(logic [NumCandidates-1:0] bits);
    level_t [NumCandidates:0] sum;
    level_t [NumCandidates:0] next;
    sum[0] = level_t'(1);
    for (int c = 1; c <= NumCandidates; c++) begin
      sum[c] = {{(QueueDepth - 1) {1'b0}}, bits[c-1], 1'b1};
    end
    for (int step = 1; step <= NumCandidates; step = step * 2) begin
      next = sum;
      for (int c = step; c <= NumCandidates; c++) begin
        next[c] = level_add(sum[c], sum[c-step]);
      end
      sum = next;
    end
    return sum;
  endfunction

  level_t [NumCandidates:0] below;
  logic [NumCandidates-1:0][QueueDepth-1:0] at_slot;
  logic [QueueDepth-1:0] slot_used;
  logic [QueueDepth-1:0][QueuePtrWidth-1:0] offset;
  logic [QueueDepth-1:0] write;

  always_comb begin
    logic [QueueCountWidth-1:0] space_kept;
    below = levels_below(staged_valid_q);
    for (int c = 0; c < NumCandidates; c++) begin
      for (int k = 0; k < QueueDepth; k++) begin
        at_slot[c][k] = staged_valid_q[c] && below[c][k] && !below[c][k+1];
      end
    end
    for (int k = 0; k < QueueDepth; k++) begin
      slot_used[k] = below[NumCandidates][k+1];
    end
    space_kept = QueueCountWidth'(QueueDepth) - queue_count_q;
    for (int e = 0; e < QueueDepth; e++) begin
      offset[e] = QueuePtrWidth'(e) - queue_tail_q;
      write[e] = slot_used[offset[e]] && (QueueCountWidth'(offset[e]) < space_kept ||
          (queue_pop && QueueCountWidth'(offset[e]) == space_kept));
    end
  end

  // counts with and without this cycle's pop
  always_comb begin
    logic [SlotWidth-1:0] staged;
    logic [SlotWidth-1:0] space_kept;
    logic [SlotWidth-1:0] pushed_kept;
    logic [SlotWidth-1:0] pushed_popped;
    staged = SlotWidth'($countones(staged_valid_q));
    space_kept = SlotWidth'(QueueDepth) - SlotWidth'(queue_count_q);
    pushed_kept = staged < space_kept ? staged : space_kept;
    pushed_popped = staged < space_kept + SlotWidth'(1) ? staged : space_kept + SlotWidth'(1);
    pushed = queue_pop ? pushed_popped : pushed_kept;
    lost = staged - pushed;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_head_q  <= '0;
      queue_tail_q  <= '0;
      queue_count_q <= '0;
      event_lost_o  <= '0;
    end else begin
      queue_tail_q  <= queue_tail_q + QueuePtrWidth'(pushed);
      queue_head_q  <= queue_head_q + QueuePtrWidth'(queue_pop);
      queue_count_q <= queue_count_q + QueueCountWidth'(pushed) - QueueCountWidth'(queue_pop);
      event_lost_o  <= lost;
    end
  end

  always_comb begin
    entry_t head;
    head = queue_q[queue_head_q];
    event_o = '0;
    if (queue_pop) begin
      event_o = '{
          valid: 1'b1,
          kind: head.kind,
          port: head.port,
          epoch: head.epoch,
          info: head.info,
          header: head.has_notice ? notice_word(head.notice) : '0
      };
    end
  end

  always_ff @(posedge clk_i) begin
    for (int e = 0; e < QueueDepth; e++) begin
      logic [$bits(entry_t)-1:0] data;
      data = '0;
      for (int c = 0; c < NumCandidates; c++) begin
        if (at_slot[c][offset[e]]) begin
          data |= staged_q[c];
        end
      end
      if (write[e]) begin
        queue_q[e] <= entry_t'(data);
      end
    end
  end

  // assertions
`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  assert property (queue_count_q <= QueueCountWidth'(QueueDepth))
  else $error("agr_reconfig_events: event queue overrun");

  assert property ($countones(write) == int'(pushed))
  else $error("agr_reconfig_events: event queue entries written differ from the events pushed");
`endif

endmodule
