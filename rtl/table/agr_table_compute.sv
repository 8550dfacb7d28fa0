module agr_table_compute
  import agr_pkg::*;
#(
    parameter agr_cfg_t Cfg = AgrDefaultCfg
) (
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  agr_node_t                               node_i,
    input  agr_node_t                               dim_last_i,
    // start from the register block
    input  logic                                    start_i,
    input  agr_epoch_t                              start_epoch_i,
    // table manager, whose swap flag is not needed here
    /* verilator lint_off UNUSEDSIGNAL */
    input  agr_table_state_t                        table_state_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                    commit_done_i,
    input  agr_epoch_t                              commit_done_epoch_i,
    output logic                                    begin_o,
    output agr_epoch_t                              begin_epoch_o,
    output logic                                    dirs_valid_o,
    output logic                [NumTorusPorts-1:0] dirs_o,
    output agr_table_write_t                        write_o,
    output logic                                    finish_o,
    // link map read port and sweep
    output logic                                    map_read_valid_o,
    input  logic                                    map_read_ready_i,
    output agr_node_t                               map_read_row_o,
    input  logic                                    map_read_done_i,
    input  agr_map_row_t                            map_read_data_i,
    input  logic                                    map_sweep_busy_i,
    // controller operations taken by the map, of which kind, port and epoch matter
    input  logic                                    map_op_issue_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  agr_map_op_t                             map_op_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // register block and event log
    output agr_compute_status_t                     status_o,
    output agr_event_t                              event_o
);

  localparam int unsigned HalfWidth = CoordWidth - 1;
  localparam int unsigned OutstandingWidth = 3;
  localparam logic [6:0] InfoEpoch = 7'd1;
  localparam logic [6:0] InfoBusy = 7'd2;
  localparam logic [6:0] InfoWriting = 7'd3;
  localparam logic [6:0] InfoRestart = 7'd5;

  typedef enum logic [2:0] {
    StateIdle,
    StateWait,
    StateCopy,
    StateRun,
    StateDirs,
    StatePairs,
    StateReady
  } state_e;

  // pair of entries {z, y, x / 2}
  typedef struct packed {
    logic [CoordWidth-1:0] z;
    logic [CoordWidth-1:0] y;
    logic [HalfWidth-1:0]  k;
  } pair_t;

  // the last z of the bound is never passed, so it is not read
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic pair_t next_pair(pair_t pair, agr_node_t bound);
    pair_t result;
    result = pair;
    if (pair.k != bound.x[CoordWidth-1:1]) begin
      result.k = pair.k + HalfWidth'(1);
    end else begin
      result.k = '0;
      if (pair.y != bound.y) begin
        result.y = pair.y + CoordWidth'(1);
      end else begin
        result.y = '0;
        result.z = pair.z + CoordWidth'(1);
      end
    end
    return result;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic last_pair(pair_t pair, agr_node_t bound);
    return pair.k == bound.x[CoordWidth-1:1] && pair.y == bound.y && pair.z == bound.z;
  endfunction

  // a port is live when its ring has two nodes or more and the field is not down for the epoch
  function automatic logic [NumTorusPorts-1:0] live_ports(agr_map_row_t row, agr_node_t bound,
                                                          agr_epoch_t epoch);
    logic [NumTorusPorts-1:0] live;
    logic [2:0] enabled;
    logic down;
    enabled = {bound.z != '0, bound.y != '0, bound.x != '0};
    for (int p = 0; p < NumTorusPorts; p++) begin
      down = row[p].down && (!row[p].pending || !epoch_ahead(row[p].epoch, epoch));
      live[p] = enabled[p/2] && !down;
    end
    return live;
  endfunction

  // crc-32 of six mask bits, bit 5 first
  function automatic logic [CrcWidth-1:0] crc_step(logic [CrcWidth-1:0] crc,
                                                   logic [NumTorusPorts-1:0] mask);
    logic [CrcWidth-1:0] result;
    result = crc;
    for (int b = NumTorusPorts - 1; b >= 0; b--) begin
      result = {result[CrcWidth-2:0], 1'b0} ^ ((result[CrcWidth-1] ^ mask[b]) ? CrcPolynomial : '0);
    end
    return result;
  endfunction

  state_e state_q;
  state_e state_d;
  agr_compute_status_t status_q;
  agr_node_t dim_q;
  logic holding;
  logic commit_hit;

  // start check
  logic active_bank;
  logic active_valid;
  logic shadow_writing;
  agr_epoch_t next_epoch;
  logic refuse_busy;
  logic refuse_writing;
  logic refuse_epoch;
  logic start_accept;
  logic start_refuse;

  assign holding = status_q.busy || status_q.ready;
  assign active_bank = table_state_i.active_bank;
  assign active_valid = table_state_i.bank[active_bank].state == BankActive;
  assign shadow_writing = table_state_i.bank[~active_bank].state == BankWriting;
  assign next_epoch = table_state_i.bank[active_bank].epoch + EpochNumWidth'(1);

  assign refuse_busy = status_q.busy;
  assign refuse_writing = shadow_writing && !holding;
  assign refuse_epoch = active_valid && start_epoch_i != next_epoch;
  assign start_accept = start_i && !refuse_busy && !refuse_writing && !refuse_epoch;
  assign start_refuse = start_i && !start_accept;

  // restart by a map write of the held epoch or an older one, compared a cycle ahead
  logic trigger;
  logic trigger_q;
  logic [PortWidth-1:0] trigger_port_q;
  agr_epoch_t trigger_epoch_q;
  logic restart;

  assign trigger = map_op_issue_i && map_op_i.kind == MapWrite && holding && !epoch_ahead(
      map_op_i.epoch, status_q.epoch
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trigger_q <= 1'b0;
    end else begin
      trigger_q <= trigger && !start_accept;
    end
  end

  always_ff @(posedge clk_i) begin
    if (trigger) begin
      trigger_port_q  <= map_op_i.port;
      trigger_epoch_q <= map_op_i.epoch;
    end
  end

  // A trigger compared in the cycle of an accepted commit arrives here with the commit's done,
  // and is dropped because the bank is already active.
  assign commit_hit = commit_done_i && commit_done_epoch_i == status_q.epoch && holding;
  assign restart = trigger_q && holding && !commit_hit && !start_accept;

  // copy of the map
  logic read_valid_q;
  agr_node_t read_row_q;
  logic read_issue;
  logic [OutstandingWidth-1:0] outstanding_q;
  agr_node_t back_row_q;
  logic live_valid_q;
  logic live_last_q;
  agr_node_t live_row_q;
  logic [NumTorusPorts-1:0] live_mask_q;
  logic [CrcWidth-1:0] crc_q;
  logic root_found_q;
  agr_node_t root_q;
  logic copy_take;
  logic copy_end;
  logic engine_start_q;

  assign read_issue = read_valid_q && map_read_ready_i;
  assign copy_take  = state_q == StateCopy && map_read_done_i;
  assign copy_end   = state_q == StateCopy && live_valid_q && live_last_q;

  // passes
  logic engine_busy;
  logic engine_done;
  logic [NodeWidth:0] engine_nodes;
  logic [NumTorusPorts-1:0] engine_dirs;
  logic result_valid_q;
  logic result_ready;
  pair_t result_pair_q;
  logic result_done;
  agr_table_entry_t [1:0] result_entries;
  logic result_issue;
  pair_t back_pair_q;
  logic back_take;

  assign result_issue = result_valid_q && result_ready;
  assign back_take = state_q == StatePairs && result_done;

  // table writes
  logic dirs_q;
  logic [NumTorusPorts-1:0] dirs_value_q;
  logic write_valid_q;
  pair_t write_pair_q;
  agr_table_entry_t [1:0] write_entries_q;
  logic write_last_q;
  logic finish_q;
  logic [NodeWidth:0] nodes_q;

  // cycle count, stopped while the sweep runs
  logic [ComputeCycleWidth-1:0] cycles_q;
  logic [ComputeCycleWidth-1:0] cycles_d;
  logic counting;

  assign counting = status_q.busy && !(state_q == StateWait && map_sweep_busy_i);
  assign cycles_d = (counting && cycles_q != '1) ? cycles_q + ComputeCycleWidth'(1) : cycles_q;

  // sequence
  always_comb begin
    state_d = state_q;
    unique case (state_q)
      StateWait: begin
        if (!map_sweep_busy_i && outstanding_q == '0) begin
          state_d = StateCopy;
        end
      end
      StateCopy: begin
        if (copy_end) begin
          state_d = StateRun;
        end
      end
      StateRun: begin
        if (engine_done) begin
          state_d = StateDirs;
        end
      end
      StateDirs: state_d = StatePairs;
      StatePairs: begin
        if (finish_q) begin
          state_d = StateReady;
        end
      end
      default:   ;
    endcase

    if (restart) begin
      state_d = StateWait;
    end
    if (commit_hit) begin
      state_d = StateIdle;
    end
    if (start_accept) begin
      state_d = StateWait;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StateIdle;
    end else begin
      state_q <= state_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dim_q <= '0;
    end else begin
      if (start_accept || restart) begin
        dim_q <= dim_last_i;
      end
    end
  end

  // map reads, one per cycle when the map takes them
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q  <= 1'b0;
      read_row_q    <= '0;
      outstanding_q <= '0;
      back_row_q    <= '0;
    end else begin
      if (state_q == StateWait && state_d == StateCopy) begin
        read_valid_q <= 1'b1;
        read_row_q   <= '0;
        back_row_q   <= '0;
      end else if (state_d != StateCopy) begin
        read_valid_q <= 1'b0;
      end else begin
        if (read_issue) begin
          read_valid_q <= read_row_q != dim_q;
          read_row_q   <= torus_next_node(read_row_q, dim_q);
        end
        if (copy_take) begin
          back_row_q <= torus_next_node(back_row_q, dim_q);
        end
      end

      if (read_issue && !map_read_done_i) begin
        outstanding_q <= outstanding_q + OutstandingWidth'(1);
      end else if (!read_issue && map_read_done_i) begin
        outstanding_q <= outstanding_q - OutstandingWidth'(1);
      end
    end
  end

  // live masks, then signature and root
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_valid_q <= 1'b0;
    end else begin
      live_valid_q <= copy_take && state_d == StateCopy;
    end
  end

  always_ff @(posedge clk_i) begin
    if (copy_take) begin
      live_row_q  <= back_row_q;
      live_last_q <= back_row_q == dim_q;
      live_mask_q <= live_ports(map_read_data_i, dim_q, status_q.epoch);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      crc_q <= CrcInit;
      root_found_q <= 1'b0;
      root_q <= '0;
      engine_start_q <= 1'b0;
    end else begin
      engine_start_q <= copy_end && state_d == StateRun;
      if (state_q == StateWait) begin
        crc_q <= CrcInit;
        root_found_q <= 1'b0;
        root_q <= '0;
      end else if (state_q == StateCopy && live_valid_q) begin
        crc_q <= crc_step(crc_q, live_mask_q);
        if (!root_found_q && live_mask_q != '0) begin
          root_found_q <= 1'b1;
          root_q <= live_row_q;
        end
      end
    end
  end

  // result requests and returns, pairs in the same order
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_valid_q <= 1'b0;
      result_pair_q  <= '0;
      back_pair_q    <= '0;
    end else begin
      if (state_q == StateDirs && state_d == StatePairs) begin
        result_valid_q <= 1'b1;
        result_pair_q  <= '0;
        back_pair_q    <= '0;
      end else if (state_d != StatePairs) begin
        result_valid_q <= 1'b0;
      end else begin
        if (result_issue) begin
          result_valid_q <= !last_pair(result_pair_q, dim_q);
          result_pair_q  <= next_pair(result_pair_q, dim_q);
        end
        if (back_take) begin
          back_pair_q <= next_pair(back_pair_q, dim_q);
        end
      end
    end
  end

  // dirs first, then the pairs, then the finish
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dirs_q <= 1'b0;
      write_valid_q <= 1'b0;
      write_last_q <= 1'b0;
      finish_q <= 1'b0;
    end else begin
      dirs_q <= state_q == StateRun && state_d == StateDirs;
      write_valid_q <= back_take && state_d == StatePairs;
      write_last_q <= back_take && last_pair(back_pair_q, dim_q);
      finish_q <= write_valid_q && write_last_q && state_d == StatePairs;
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == StateRun && engine_done) begin
      dirs_value_q <= engine_dirs;
      nodes_q <= engine_nodes;
    end
    if (back_take) begin
      write_pair_q <= back_pair_q;
      write_entries_q <= result_entries;
      // the odd entry of the last pair of a row lies outside a ring of odd length
      if (back_pair_q.k == dim_q.x[CoordWidth-1:1] && !dim_q.x[0]) begin
        write_entries_q[1] <= '0;
      end
    end
  end

  // status and events
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      status_q <= '0;
      cycles_q <= '0;
      event_o  <= '0;
    end else begin
      cycles_q <= cycles_d;
      status_q.busy <= state_d inside {StateWait, StateCopy, StateRun, StateDirs, StatePairs};
      status_q.ready <= state_d == StateReady;
      event_o <= '0;

      // the cycle of the restart's begin is counted, as that of a start's
      if (restart) begin
        cycles_q <= ComputeCycleWidth'(1);
        if (status_q.restarts != '1) begin
          status_q.restarts <= status_q.restarts + ComputeRestartWidth'(1);
        end
        event_o.valid <= 1'b1;
        event_o.kind  <= EventNotice;
        event_o.port  <= trigger_port_q;
        event_o.epoch <= trigger_epoch_q;
        event_o.info  <= InfoRestart;
      end

      if (finish_o) begin
        status_q.nodes <= nodes_q;
        status_q.cycles <= cycles_d;
        status_q.signature <= crc_q;
      end

      // a refusal and a restart in one cycle log the refusal
      if (start_refuse) begin
        status_q.refused <= 1'b1;
        event_o.valid <= 1'b1;
        event_o.kind <= EventBeginRefused;
        event_o.port <= '0;
        event_o.epoch <= start_epoch_i;
        event_o.info <= refuse_busy ? InfoBusy : refuse_writing ? InfoWriting : InfoEpoch;
      end

      if (start_accept) begin
        cycles_q <= '0;
        status_q.refused <= 1'b0;
        status_q.epoch <= start_epoch_i;
        status_q.restarts <= '0;
      end
    end
  end

  assign status_o = status_q;

  // Every request to the table manager is one-hot, so a restart takes the place of a write,
  // the dirs or the finish due in its cycle.
  assign begin_o = start_accept || restart;
  assign begin_epoch_o = start_accept ? start_epoch_i : status_q.epoch;
  assign dirs_valid_o = dirs_q && !restart;
  assign dirs_o = dirs_value_q;
  assign write_o = '{
          valid: write_valid_q && !restart,
          pair: write_pair_q,
          entries: write_entries_q
      };
  assign finish_o = finish_q && !restart;

  assign map_read_valid_o = read_valid_q;
  assign map_read_row_o = read_row_q;

  agr_table_traverse #(
      .Cfg(Cfg)
  ) u_traverse (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .node_i        (node_i),
      .dim_last_i    (dim_q),
      .live_valid_i  (live_valid_q && !restart),
      .live_row_i    (live_row_q),
      .live_mask_i   (live_mask_q),
      .start_i       (engine_start_q),
      .root_i        (root_q),
      .abort_i       (begin_o),
      .busy_o        (engine_busy),
      .done_o        (engine_done),
      .nodes_o       (engine_nodes),
      .dirs_o        (engine_dirs),
      .result_valid_i(result_valid_q),
      .result_ready_o(result_ready),
      .result_pair_i (result_pair_q),
      .result_done_o (result_done),
      .result_o      (result_entries)
  );

  // assertions
`ifndef SYNTHESIS
  localparam int unsigned PairCountWidth = NodeWidth;

  logic [PairCountWidth-1:0] writes_q;
  logic [PairCountWidth-1:0] torus_pairs;
  logic dirs_seen_q;
  logic [NodeWidth:0] rows_q;
  logic [NodeWidth:0] torus_rows;

  assign torus_pairs = PairCountWidth'((32'(dim_q.x >> 1) + 1) * (32'(dim_q.y) + 1) *
                                       (32'(dim_q.z) + 1));
  assign torus_rows = (NodeWidth + 1)'((32'(dim_q.x) + 1) * (32'(dim_q.y) + 1) *
                                       (32'(dim_q.z) + 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      writes_q <= '0;
      dirs_seen_q <= 1'b0;
      rows_q <= '0;
    end else begin
      if (begin_o) begin
        writes_q <= '0;
        dirs_seen_q <= 1'b0;
      end else begin
        if (write_o.valid) writes_q <= writes_q + PairCountWidth'(1);
        if (dirs_valid_o) dirs_seen_q <= 1'b1;
      end
      if (state_q == StateWait) begin
        rows_q <= '0;
      end else if (live_valid_q && state_q == StateCopy) begin
        rows_q <= rows_q + (NodeWidth + 1)'(1);
      end
    end
  end

  default clocking @(posedge clk_i);
  endclocking

  // the reset only disables the checks, it is not sampled as data
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_ni);
  /* verilator lint_on SYNCASYNCNET */

  // start refusal, in the order of its causes
  a_refuse_busy :
  assert property (start_i && status_q.busy |=> status_q.refused && event_o.valid &&
                   event_o.kind == EventBeginRefused && event_o.info == InfoBusy);
  a_refuse_writing :
  assert property (start_i && !status_q.busy && shadow_writing && !status_q.ready |=>
                   status_q.refused && event_o.info == InfoWriting);
  a_refuse_epoch :
  assert property (start_i && !status_q.busy && !(shadow_writing && !status_q.ready) &&
                   active_valid && start_epoch_i != next_epoch |=>
                   status_q.refused && event_o.info == InfoEpoch);
  a_first_start_any_epoch :
  assert property (start_i && !active_valid && !status_q.busy && !(shadow_writing && !holding) |->
                   start_accept);
  a_refuse_no_begin :
  assert property (start_refuse |-> !begin_o || restart);
  a_accept :
  assert property (start_accept |-> begin_o && begin_epoch_o == start_epoch_i);
  a_accept_status :
  assert property (start_accept |=> status_q.busy && !status_q.refused &&
                   status_q.restarts == '0 && status_q.epoch == $past(
      start_epoch_i
  ));

  // begin only on an accepted start or a restart, and always taken by the table manager
  a_begin_cause :
  assert property (begin_o |-> start_accept || restart);
  a_begin_one :
  assert property (!(start_accept && restart));
  a_begin_taken :
  assert property (begin_o |-> !active_valid || begin_epoch_o == next_epoch);

  // requests to the table manager, one at a time and inside the hold
  a_requests_one_hot :
  assert property ($onehot0({begin_o, dirs_valid_o, write_o.valid, finish_o}));
  a_write_in_hold :
  assert property (dirs_valid_o || write_o.valid || finish_o |-> status_q.busy && shadow_writing &&
                   table_state_i.bank[~active_bank].epoch == status_q.epoch);
  a_dirs_first :
  assert property (write_o.valid |-> dirs_seen_q);
  a_finish_all_pairs :
  assert property (finish_o |-> writes_q == torus_pairs);
  a_commit_when_ready :
  assert property (commit_hit |-> status_q.ready);

  // restarts are counted
  a_restart_counted :
  assert property (restart && !start_accept && status_q.restarts != '1 |=>
                   status_q.restarts == $past(
      status_q.restarts
  ) + ComputeRestartWidth'(1));
  a_restart_back :
  assert property (restart && !start_accept |=> status_q.busy && !status_q.ready &&
                   state_q == StateWait);

  // map reads and the engine
  a_read_held :
  assert property (map_read_valid_o && !map_read_ready_i |=> map_read_valid_o && $stable(
      map_read_row_o
  ));
  a_read_in_torus :
  assert property (map_read_valid_o |-> map_read_row_o.x <= dim_q.x &&
                   map_read_row_o.y <= dim_q.y && map_read_row_o.z <= dim_q.z);
  a_outstanding :
  assert property (outstanding_q <= OutstandingWidth'(3));
  a_engine_after_copy :
  assert property (engine_start_q |-> rows_q == torus_rows);
  a_engine_idle_at_start :
  assert property (engine_start_q |-> !engine_busy);
  a_outside_zero :
  assert property (back_take && back_pair_q.k == dim_q.x[CoordWidth-1:1] && !dim_q.x[0] |->
                   result_entries[1] == '0);

  a_outputs_known :
  assert property (!$isunknown(
      {
        begin_o,
        dirs_valid_o,
        write_o.valid,
        finish_o,
        map_read_valid_o,
        status_o.busy,
        status_o.ready,
        event_o.valid
      }
  ));

  cover_restart_while_ready :
  cover property (restart && status_q.ready);
  cover_restart_in_copy :
  cover property (restart && state_q == StateCopy);
  cover_read_waits :
  cover property (map_read_valid_o && !map_read_ready_i && !map_sweep_busy_i);
  cover_start_refused_busy :
  cover property (start_i && status_q.busy);
  cover_start_refused_epoch :
  cover property (start_refuse && !refuse_busy && !refuse_writing);
  cover_root_moved :
  cover property (engine_start_q && root_q != '0);
  cover_longest_run :
  cover property (finish_o && dim_q.x == '1 && dim_q.y == '1 && dim_q.z == '1);

`endif
endmodule
