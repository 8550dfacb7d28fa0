module agr_tb_compute;
  timeunit 1ns; timeprecision 1ps;
  import agr_pkg::*;
  import agr_tb_pkg::*;

  localparam agr_cfg_t Cfg = AgrDefaultCfg;
  localparam int unsigned NumPairs = Cfg.TableDepth / 2;
  localparam int unsigned CyclesPerNode = 16;
  localparam int unsigned CyclesBase = 512;
  localparam int unsigned RestartDelay = 2;
  localparam logic [6:0] InfoBusy = 7'd2;
  localparam logic [6:0] InfoBankWritten = 7'd3;
  localparam logic [6:0] InfoEpoch = 7'd1;
  localparam logic [6:0] InfoRestart = 7'd5;

  logic clk;
  logic rst_n;

  // dut ports
  agr_node_t node;
  agr_node_t dim_last;
  logic start;
  agr_epoch_t start_epoch;
  agr_table_state_t table_state;
  logic commit_done;
  agr_epoch_t commit_done_epoch;
  logic unit_begin;
  agr_epoch_t unit_begin_epoch;
  logic dirs_valid;
  logic [NumTorusPorts-1:0] dirs;
  agr_table_write_t table_write;
  logic finish;
  logic read_valid;
  logic read_ready;
  agr_node_t read_row;
  logic read_done;
  agr_map_row_t read_data;
  logic sweep_busy;
  logic op_issue;
  agr_compute_status_t status;
  agr_event_t unit_event;

  // link map ports of the controller and the register block
  logic op_valid;
  logic op_ready;
  agr_map_op_t op;
  logic op_done;
  agr_map_field_t op_field;
  agr_map_row_t op_row;
  logic apb_valid;
  logic apb_write;
  agr_node_t apb_row;
  logic [PortWidth-1:0] apb_port;
  agr_map_field_t apb_field;
  logic apb_done;
  agr_map_field_t apb_read_field;

  assign op_issue = op_valid && op_ready;

  agr_table_compute #(
      .Cfg(Cfg)
  ) dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .node_i             (node),
      .dim_last_i         (dim_last),
      .start_i            (start),
      .start_epoch_i      (start_epoch),
      .table_state_i      (table_state),
      .commit_done_i      (commit_done),
      .commit_done_epoch_i(commit_done_epoch),
      .begin_o            (unit_begin),
      .begin_epoch_o      (unit_begin_epoch),
      .dirs_valid_o       (dirs_valid),
      .dirs_o             (dirs),
      .write_o            (table_write),
      .finish_o           (finish),
      .map_read_valid_o   (read_valid),
      .map_read_ready_i   (read_ready),
      .map_read_row_o     (read_row),
      .map_read_done_i    (read_done),
      .map_read_data_i    (read_data),
      .map_sweep_busy_i   (sweep_busy),
      .map_op_issue_i     (op_issue),
      .map_op_i           (op),
      .status_o           (status),
      .event_o            (unit_event)
  );

  agr_link_map #(
      .Cfg     (Cfg),
      .map_op_t(agr_map_op_t)
  ) u_link_map (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .dim_last_i    (dim_last),
      .commit_i      (commit_done),
      .commit_epoch_i(commit_done_epoch),
      .sweep_busy_o  (sweep_busy),
      .op_valid_i    (op_valid),
      .op_ready_o    (op_ready),
      .op_i          (op),
      .op_done_o     (op_done),
      .op_field_o    (op_field),
      .op_row_o      (op_row),
      .apb_valid_i   (apb_valid),
      .apb_write_i   (apb_write),
      .apb_row_i     (apb_row),
      .apb_port_i    (apb_port),
      .apb_field_i   (apb_field),
      .apb_done_o    (apb_done),
      .apb_field_o   (apb_read_field),
      .read_valid_i  (read_valid),
      .read_ready_o  (read_ready),
      .read_row_i    (read_row),
      .read_done_o   (read_done),
      .read_data_o   (read_data)
  );

  initial begin
    clk = 1'b0;
    forever #1.25 clk = ~clk;
  end

  agr_tb_random random;
  string test_name;
  int unsigned seed;
  string fault_log;

  // torus of the test
  int size_x;
  int size_y;
  int size_z;

  function automatic int node_count();
    return size_x * size_y * size_z;
  endfunction

  function automatic int unsigned budget();
    return CyclesPerNode * node_count() + CyclesBase;
  endfunction

  function automatic bit in_torus(int id);
    return (id & 15) < size_x && ((id >> 4) & 15) < size_y && ((id >> 8) & 15) < size_z;
  endfunction

  function automatic bit port_enabled(int port);
    int sizes[3] = '{size_x, size_y, size_z};
    return sizes[port>>1] > 1;
  endfunction

  function automatic int random_node();
    return agr_model_node(random.range(0, size_x - 1), random.range(0, size_y - 1),
                          random.range(0, size_z - 1));
  endfunction

  function automatic int random_port();
    int port;
    do port = random.range(0, NumTorusPorts - 1); while (!port_enabled(port));
    return port;
  endfunction

  function automatic bit any_port();
    return size_x > 1 || size_y > 1 || size_z > 1;
  endfunction

  function automatic string torus_name();
    return $sformatf("%0dx%0dx%0d", size_x, size_y, size_z);
  endfunction

  // table manager model: bank states as the table manager keeps them
  logic apb_begin;
  agr_epoch_t apb_begin_epoch;
  logic apb_finish;
  logic commit_request;
  agr_epoch_t commit_request_epoch;
  logic shadow;
  logic active_valid;
  logic shadow_writing;
  logic begin_accept;
  logic commit_accept;
  agr_epoch_t next_epoch;

  assign shadow = ~table_state.active_bank;
  assign active_valid = table_state.bank[table_state.active_bank].state == BankActive;
  assign shadow_writing = table_state.bank[shadow].state == BankWriting;
  assign next_epoch = table_state.bank[table_state.active_bank].epoch + 8'd1;
  assign begin_accept = (unit_begin && (!active_valid || unit_begin_epoch == next_epoch)) ||
      (apb_begin && (!active_valid || apb_begin_epoch == next_epoch));
  assign commit_accept = commit_request && table_state.bank[shadow].state == BankReady &&
      table_state.bank[shadow].epoch == commit_request_epoch && !begin_accept;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_state <= '0;
      commit_done <= 1'b0;
      commit_done_epoch <= '0;
    end else begin
      table_state.swap <= 1'b0;
      if (begin_accept) begin
        table_state.bank[shadow].state   <= BankWriting;
        table_state.bank[shadow].epoch   <= unit_begin ? unit_begin_epoch : apb_begin_epoch;
        table_state.bank[shadow].up_dirs <= '0;
      end else if (dirs_valid && shadow_writing) begin
        table_state.bank[shadow].up_dirs <= dirs;
      end else if ((finish || apb_finish) && shadow_writing) begin
        table_state.bank[shadow].state <= BankReady;
      end else if (commit_accept) begin
        table_state.active_bank <= shadow;
        table_state.bank[shadow].state <= BankActive;
        table_state.bank[~shadow].state <= BankIdle;
        table_state.swap <= 1'b1;
      end
      commit_done <= commit_accept;
      if (commit_accept) commit_done_epoch <= commit_request_epoch;
    end
  end

  // writing bank as the unit wrote it since its last begin
  agr_table_entry_t [1:0] bank_pairs[NumPairs];
  bit pair_written[NumPairs];
  int unsigned pairs_written;
  int unsigned pairs_rewritten;
  bit dirs_seen;
  logic [NumTorusPorts-1:0] dirs_written;
  bit finish_seen;

  // the unit's hold and the computation as the bench expects them
  bit holding;
  bit begin_expected;
  agr_epoch_t hold_epoch;
  bit expect_busy;
  int unsigned expected_restarts;
  int unsigned triggers_after_begin;
  longint unsigned rebegin_due;
  longint unsigned last_begin_cycle;
  longint unsigned last_trigger_cycle;
  agr_epoch_t last_begin_epoch;
  longint unsigned sweep_end_cycle;
  longint unsigned finish_cycle;
  longint unsigned measured_cycles;
  int unsigned finishes;
  bit result_due;
  logic sweep_busy_q;
  agr_event_t expected_events[$];
  int unsigned starts_refused;
  int unsigned late_begins;
  // a begin one cycle after its start fails only the begin test, so that the others still check
  // the rest of the computation while that difference is open
  bit strict_begin;

  function automatic void clear_bank();
    foreach (pair_written[p]) pair_written[p] = 1'b0;
    pairs_written = 0;
    pairs_rewritten = 0;
    dirs_seen = 1'b0;
    dirs_written = '0;
    finish_seen = 1'b0;
  endfunction

  function automatic void clear_bench();
    clear_bank();
    holding = 1'b0;
    begin_expected = 1'b0;
    hold_epoch = '0;
    expect_busy = 1'b0;
    expected_restarts = 0;
    triggers_after_begin = 0;
    rebegin_due = 0;
    last_begin_cycle = 0;
    last_trigger_cycle = 0;
    sweep_end_cycle = 0;
    finish_cycle = 0;
    finishes = 0;
    result_due = 1'b0;
    expected_events.delete();
  endfunction

  function automatic agr_event_t unit_event_of(agr_event_kind_e kind, int port, agr_epoch_t epoch,
                                               logic [6:0] info);
    agr_event_t expected = '0;
    expected.valid = 1'b1;
    expected.kind  = kind;
    expected.port  = PortWidth'(port);
    expected.epoch = epoch;
    expected.info  = info;
    return expected;
  endfunction

  function automatic string event_text(agr_event_t value);
    return $sformatf("kind %0d port %0d epoch %0d info %0d", value.kind, value.port, value.epoch,
                     value.info);
  endfunction

  // checks of every cycle
  bit verbose;

  always @(posedge clk) begin
    current_cycle++;
    if (rst_n) begin
      if (verbose && (start || unit_begin || finish || commit_done || op_issue || unit_event.valid)) begin
        $display(
            "[%0d] start %0d/%0d begin %0d/%0d finish %0d commit %0d/%0d op %0d %03h.%0d/%0d event %0d",
            current_cycle, start, start_epoch, unit_begin, unit_begin_epoch, finish, commit_done,
            commit_done_epoch, op_issue, op.row, op.port, op.epoch, unit_event.valid);
      end
      sweep_busy_q <= sweep_busy;
      if (sweep_busy_q && !sweep_busy) sweep_end_cycle = current_cycle;

      // restart triggers, ignored in the cycle the table manager takes the commit of the held
      // epoch and in the next, when that commit reaches the unit
      if (op_issue && op.kind == MapWrite && holding && !epoch_ahead(
              op.epoch, hold_epoch
          ) && !(commit_accept && !epoch_ahead(
              hold_epoch, commit_request_epoch
          )) && !(commit_done && !epoch_ahead(
              hold_epoch, commit_done_epoch
          ))) begin
        expected_restarts++;
        triggers_after_begin++;
        last_trigger_cycle = current_cycle;
        rebegin_due = current_cycle + RestartDelay;
        expect_busy = 1'b1;
        result_due = 1'b0;
        expected_events.push_back(unit_event_of(EventNotice, op.port, op.epoch, InfoRestart));
      end

      if (unit_begin) begin
        if (!holding || unit_begin_epoch != hold_epoch) begin
          fail_at_cycle($sformatf(
                        "begin of epoch %0d while the unit holds %s",
                        unit_begin_epoch,
                        holding ? $sformatf(
                            "epoch %0d", hold_epoch
                        ) : "no bank"
                        ));
        end
        if (!begin_accept)
          fail_at_cycle($sformatf("begin of epoch %0d refused by the table state", unit_begin_epoch
                        ));
        if (!begin_expected && triggers_after_begin == 0) begin
          fail_at_cycle("begin without a start or a restarting map write");
        end
        begin_expected = 1'b0;
        if (!(op_issue && op.kind == MapWrite)) triggers_after_begin = 0;
        last_begin_cycle = current_cycle;
        last_begin_epoch = unit_begin_epoch;
        clear_bank();
      end
      if (triggers_after_begin > 0 && current_cycle > rebegin_due) begin
        fail_at_cycle($sformatf("no begin within %0d cycles of a restarting map write", RestartDelay
                      ));
        triggers_after_begin = 0;
      end

      if (dirs_valid) begin
        if (!shadow_writing) fail_at_cycle("directions written while no bank is writing");
        if (pairs_written > 0) fail_at_cycle("directions written after the first pair");
        dirs_seen = 1'b1;
        dirs_written = dirs;
      end
      if (table_write.valid) check_write();
      if (finish) begin
        if (!shadow_writing) fail_at_cycle("finish while no bank is writing");
        if (!dirs_seen) fail_at_cycle("finish without directions");
        finish_seen = 1'b1;
        finish_cycle = current_cycle;
        measured_cycles = current_cycle - (last_begin_cycle > sweep_end_cycle ?
            last_begin_cycle : sweep_end_cycle);
        finishes++;
        if (triggers_after_begin == 0) begin
          expect_busy = 1'b0;
          result_due  = 1'b1;
        end
      end

      if (commit_done && holding && commit_done_epoch == hold_epoch) begin
        holding = 1'b0;
        result_due = 1'b0;
      end

      if (unit_event.valid) begin
        if (expected_events.size() == 0) begin
          fail_at_cycle($sformatf("unexpected event: %s", event_text(unit_event)));
        end else begin
          agr_event_t expected;
          expected = expected_events.pop_front();
          if (unit_event.kind != expected.kind || unit_event.port != expected.port ||
              unit_event.epoch != expected.epoch || unit_event.info != expected.info) begin
            fail_at_cycle($sformatf(
                          "event %s, expected %s", event_text(unit_event), event_text(expected)));
          end
        end
      end
    end
  end

  function automatic void check_write();
    int pair = int'(table_write.pair);
    int even = 2 * pair;
    if (!shadow_writing)
      fail_at_cycle($sformatf("pair %0d written while no bank is writing", pair));
    if (!dirs_seen) fail_at_cycle($sformatf("pair %0d written before the directions", pair));
    if (finish_seen) fail_at_cycle($sformatf("pair %0d written after finish", pair));
    if (!in_torus(even)) fail_at_cycle($sformatf("pair %0d outside the torus written", pair));
    for (int i = 0; i < 2; i++) begin
      if (table_write.entries[i].drain || table_write.entries[i].parity) begin
        fail_at_cycle($sformatf("entry %03h written with drain or parity set", even + i));
      end
    end
    if (pair_written[pair]) begin
      pairs_rewritten++;
      if (bank_pairs[pair] != table_write.entries) begin
        fail_at_cycle($sformatf("pair %0d written twice with different entries", pair));
      end
    end else begin
      pairs_written++;
    end
    pair_written[pair] = 1'b1;
    bank_pairs[pair]   = table_write.entries;
  endfunction

  // controller operations on the map, held until the map takes them
  agr_map_op_t op_queue[$];
  bit op_notice_first[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      op_queue.delete();
      op_notice_first.delete();
      op_valid <= 1'b0;
      op <= '0;
    end else begin
      if (op_issue) begin
        if (op_notice_first[0]) begin
          void'(agr_model_map_notice(int'(op.epoch), int'(op.row), int'(op.port)));
        end
        void'(op_queue.pop_front());
        void'(op_notice_first.pop_front());
      end
      if (commit_done) void'(agr_model_map_commit(int'(commit_done_epoch)));
      op_valid <= op_queue.size() > 0;
      if (op_queue.size() > 0) op <= op_queue[0];
    end
  end

  // a notice as the controller records it: the origin's field, then the far end's
  function automatic void notice(int epoch, int origin, int port);
    agr_map_op_t origin_op = '0;
    agr_map_op_t far_op = '0;
    origin_op.kind = MapWrite;
    origin_op.row = agr_node_t'(origin);
    origin_op.port = PortWidth'(port);
    origin_op.epoch = agr_epoch_t'(epoch);
    origin_op.origin = 1'b1;
    far_op = origin_op;
    far_op.row = agr_node_t'(agr_model_neighbor(origin, port));
    far_op.port = PortWidth'(port ^ 1);
    far_op.origin = 1'b0;
    op_queue.push_back(origin_op);
    op_notice_first.push_back(1'b1);
    op_queue.push_back(far_op);
    op_notice_first.push_back(1'b0);
    fault_log = {fault_log, $sformatf(" n%0d:%03h.%0d", epoch, origin, port)};
  endfunction

  // one controller write to a field that is down and committed, which the write leaves as it is
  function automatic void repeat_write(int epoch, int id, int port);
    agr_map_op_t write_op = '0;
    write_op.kind = MapWrite;
    write_op.row = agr_node_t'(id);
    write_op.port = PortWidth'(port);
    write_op.epoch = agr_epoch_t'(epoch);
    write_op.origin = 1'b1;
    op_queue.push_back(write_op);
    op_notice_first.push_back(1'b0);
  endfunction

  function automatic void node_notices(int epoch, int id);
    for (int port = 0; port < NumTorusPorts; port++) begin
      if (port_enabled(port)) notice(epoch, agr_model_neighbor(id, port), port ^ 1);
    end
  endfunction

  task automatic wait_ops();
    while (op_queue.size() > 0 || op_valid) @(posedge clk);
  endtask

  // one field access of the register block, while the unit is not busy
  task automatic apb_map_write(int row, int port, int field);
    if (expect_busy) fail_at_cycle("bench wrote the map over apb while the unit is busy");
    while (sweep_busy) @(posedge clk);
    apb_valid <= 1'b1;
    apb_write <= 1'b1;
    apb_row   <= agr_node_t'(row);
    apb_port  <= PortWidth'(port);
    apb_field <= agr_map_field_t'(field);
    @(posedge clk);
    // the model takes the write after the controller writes that went into the map before it
    void'(agr_model_map_write(row, port, field));
    apb_valid <= 1'b0;
    apb_write <= 1'b0;
    while (!apb_done) @(posedge clk);
  endtask

  // a link known to be bad, committed at both ends
  task automatic link_down(int epoch, int id, int port);
    int field = 32'h400 | (epoch & 8'hff);
    apb_map_write(id, port, field);
    apb_map_write(agr_model_neighbor(id, port), port ^ 1, field);
    fault_log = {fault_log, $sformatf(" c%0d:%03h.%0d", epoch, id, port)};
  endtask

  // reset with a new torus and node, a random node when id is negative
  task automatic setup(int x, int y, int z, int id);
    size_x = x;
    size_y = y;
    size_z = z;
    void'(agr_model_reset(x, y, z));
    if (id < 0) id = random_node();
    rst_n <= 1'b0;
    dim_last <= agr_node_t'(((z - 1) << 8) | ((y - 1) << 4) | (x - 1));
    node <= agr_node_t'(id);
    start <= 1'b0;
    start_epoch <= '0;
    apb_begin <= 1'b0;
    apb_begin_epoch <= '0;
    apb_finish <= 1'b0;
    commit_request <= 1'b0;
    commit_request_epoch <= '0;
    apb_valid <= 1'b0;
    apb_write <= 1'b0;
    apb_row <= '0;
    apb_port <= '0;
    apb_field <= '0;
    fault_log = "";
    clear_bench();
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    $display("[%0d] torus %s, node %03h, budget %0d cycles", current_cycle, torus_name(), id,
             budget());
  endtask

  // a start pulse in the next cycle, predicted from the table state and the unit's state of that
  // cycle, so the bench steps just past the clock edge before it looks
  localparam realtime Settle = 0.1ns;

  task automatic start_compute(int epoch, output bit accepted);
    bit busy_now;
    bit written_now;
    bit epoch_wrong;
    bit refuse;
    logic [6:0] info;
    #(Settle);
    busy_now = expect_busy;
    written_now = shadow_writing && !holding;
    epoch_wrong = active_valid && agr_epoch_t'(epoch) != next_epoch;
    refuse = busy_now || written_now || epoch_wrong;
    info = busy_now ? InfoBusy : written_now ? InfoBankWritten : InfoEpoch;
    if (refuse) begin
      expected_events.push_back(unit_event_of(EventBeginRefused, 0, agr_epoch_t'(epoch), info));
      starts_refused++;
    end else begin
      holding = 1'b1;
      begin_expected = 1'b1;
      hold_epoch = agr_epoch_t'(epoch);
      expect_busy = 1'b1;
      expected_restarts = 0;
      result_due = 1'b0;
    end
    start = 1'b1;
    start_epoch = agr_epoch_t'(epoch);
    @(posedge clk);
    #(Settle);
    start = 1'b0;
    accepted = last_begin_cycle == current_cycle && last_begin_epoch == agr_epoch_t'(epoch);
    if (!accepted) begin
      @(posedge clk);
      #(Settle);
      if (last_begin_cycle == current_cycle && last_begin_epoch == agr_epoch_t'(epoch)) begin
        accepted = 1'b1;
        late_begins++;
        if (strict_begin)
          fail_at_cycle($sformatf("begin of epoch %0d one cycle after its start", epoch));
      end
    end
    if (refuse) begin
      if (accepted)
        fail_at_cycle($sformatf("start of epoch %0d taken, refusal %0d expected", epoch, info));
      if (!status.refused) fail_at_cycle($sformatf("refused start of epoch %0d not shown", epoch));
    end else begin
      if (!accepted) fail_at_cycle($sformatf("start of epoch %0d not taken with begin", epoch));
      if (!status.busy || status.ready || status.refused || status.epoch != agr_epoch_t'(epoch) ||
          status.restarts != '0) begin
        fail_at_cycle($sformatf(
                      "status after start: busy %0d ready %0d refused %0d epoch %0d restarts %0d",
                      status.busy,
                      status.ready,
                      status.refused,
                      status.epoch,
                      status.restarts
                      ));
      end
    end
  endtask

  // the result is compared in the cycle after finish, once the status has been updated
  task automatic wait_result(int epoch);
    longint unsigned limit = current_cycle + longint'(Cfg.TableDepth) * 3 + 4 * budget();
    do begin
      @(posedge clk);
      #(Settle);
    end while (!result_due && current_cycle < limit);
    if (!result_due) begin
      fail_at_cycle($sformatf(
                    "epoch %0d not ready after %0d cycles (busy %0d, restarts %0d)",
                    epoch,
                    current_cycle - last_begin_cycle,
                    status.busy,
                    status.restarts
                    ));
      return;
    end
    compare_result(epoch);
  endtask

  // a result after every write still queued has reached the map
  task automatic wait_final_result(int epoch);
    wait_result(epoch);
    wait_ops();
    @(posedge clk);
    #(Settle);
    if (expect_busy) wait_result(epoch);
  endtask

  // the written bank, the status and the cycles against the model
  function automatic void compare_result(int epoch);
    int expected_dirs;
    int mismatches = 0;
    int missing = 0;
    int unsigned expected_signature;
    int expected_nodes;
    string first = "";

    void'(agr_model_build_map(epoch, int'(node)));
    expected_dirs = agr_model_up_dirs(epoch, int'(node));
    expected_signature = agr_model_map_signature(epoch);
    expected_nodes = agr_model_map_nodes(epoch);

    if (dirs_written != NumTorusPorts'(expected_dirs) ||
        table_state.bank[shadow].up_dirs != NumTorusPorts'(expected_dirs)) begin
      report_case(epoch, "up directions", $sformatf("%02h", expected_dirs), $sformatf(
                  "%02h", dirs_written));
    end
    for (int pair = 0; pair < NumPairs; pair++) begin
      if (!in_torus(2 * pair)) begin
        if (pair_written[pair]) mismatches++;
        continue;
      end
      if (!pair_written[pair]) begin
        missing++;
        if (first == "") first = $sformatf("pair %0d not written", pair);
        continue;
      end
      for (int i = 0; i < 2; i++) begin
        int dst = 2 * pair + i;
        int expected = in_torus(dst) ? agr_model_entry(epoch, int'(node), dst, -1) & 8'hff : 0;
        int seen = int'(bank_pairs[pair][i][7:0]);
        if (seen != expected) begin
          mismatches++;
          if (first == "")
            first = $sformatf("entry %03h: expected %02h, seen %02h", dst, expected, seen);
        end
      end
    end
    if (mismatches > 0 || missing > 0) begin
      report_case(epoch, "entries", "all equal", $sformatf(
                  "%0d differ, %0d pairs missing, first %s", mismatches, missing, first));
    end
    if (status.busy || !status.ready || status.epoch != agr_epoch_t'(epoch)) begin
      report_case(epoch, "status", $sformatf("ready, epoch %0d", epoch), $sformatf(
                  "busy %0d ready %0d epoch %0d", status.busy, status.ready, status.epoch));
    end
    if (32'(status.restarts) != expected_restarts) begin
      report_case(epoch, "restarts", $sformatf("%0d", expected_restarts), $sformatf(
                  "%0d", status.restarts));
    end
    if (32'(status.signature) != expected_signature) begin
      report_case(epoch, "signature", $sformatf("%08h", expected_signature), $sformatf(
                  "%08h", status.signature));
    end
    if (32'(status.nodes) != expected_nodes) begin
      report_case(epoch, "nodes", $sformatf("%0d", expected_nodes), $sformatf("%0d", status.nodes));
    end
    if (32'(status.cycles) > budget() || measured_cycles > budget()) begin
      report_case(epoch, "cycles", $sformatf("at most %0d", budget()), $sformatf(
                  "%0d (bench counted %0d)", status.cycles, measured_cycles));
    end
    if (measured_cycles > 32'(status.cycles) + 2 || 32'(status.cycles) > measured_cycles + 2) begin
      report_case(epoch, "cycle count", $sformatf("%0d", measured_cycles), $sformatf(
                  "%0d", status.cycles));
    end
    if (pairs_rewritten > 0)
      $display("[%0d] %0d pairs written twice", current_cycle, pairs_rewritten);
    $display("[%0d] epoch %0d at node %03h: %0d nodes, signature %08h, %0d cycles, %0d restarts",
             current_cycle, epoch, node, status.nodes, status.signature, status.cycles,
             status.restarts);
  endfunction

  function automatic void report_case(int epoch, string what, string expected, string seen);
    fail_at_cycle($sformatf(
                  "%s: seed %0d, torus %s, node %03h, epoch %0d, faults%s: expected %s, seen %s",
                  what,
                  seed,
                  torus_name(),
                  node,
                  epoch,
                  fault_log == "" ? " none" : fault_log,
                  expected,
                  seen
                  ));
  endfunction

  task automatic commit(int epoch);
    commit_request <= 1'b1;
    commit_request_epoch <= agr_epoch_t'(epoch);
    @(posedge clk);
    if (!commit_accept) fail_at_cycle($sformatf("commit of epoch %0d refused", epoch));
    commit_request <= 1'b0;
    @(posedge clk);
    @(posedge clk);
    if (status.ready || status.busy) fail_at_cycle("unit still holds the bank after its commit");
  endtask

  // a commit request in the next cycle, which the table state takes or refuses in that cycle
  task automatic commit_pulse(int epoch, bit expect_accept);
    #(Settle);
    commit_request = 1'b1;
    commit_request_epoch = agr_epoch_t'(epoch);
    @(posedge clk);
    if (commit_accept != expect_accept) begin
      fail_at_cycle(
          $sformatf(
          "commit of epoch %0d %s", epoch, commit_accept ? "taken, refusal expected" : "refused"));
    end
    #(Settle);
    commit_request = 1'b0;
  endtask

  task automatic compute(int epoch);
    bit accepted;
    start_compute(epoch, accepted);
    if (accepted) wait_result(epoch);
  endtask

  task automatic compute_commit(int epoch);
    compute(epoch);
    commit(epoch);
  endtask

  // random faults: committed links, pending notices around the epoch, and whole nodes
  task automatic random_faults(int epoch, int count, int node_percent);
    if (!any_port()) return;
    for (int i = 0; i < count; i++) begin
      int id = random_node();
      int port = random_port();
      int kind = random.range(0, 99);
      if (kind < node_percent) begin
        node_notices(epoch - int'(random.range(0, 1)), id);
      end else if (kind < node_percent + (100 - node_percent) / 3) begin
        link_down(epoch - 1, id, port);
      end else begin
        notice(epoch - 1 + int'(random.range(0, 2)), id, port);
      end
    end
    wait_ops();
  endtask

  task automatic wait_cycles(int unsigned cycles);
    repeat (cycles) @(posedge clk);
  endtask

  // tests

  // epochs in a row on one torus, fault sets from none to heavy
  task automatic test_epochs(int x, int y, int z, int epochs);
    int links = 3 * x * y * z;
    setup(x, y, z, -1);
    for (int epoch = 1; epoch <= epochs; epoch++) begin
      int heavy = epoch * links / (2 * epochs);
      random_faults(epoch, random.range(0, heavy), 10);
      compute_commit(epoch);
    end
  endtask

  task automatic test_small();
    test_epochs(2, 2, 2, 6);
    test_epochs(3, 3, 1, 6);
    test_epochs(4, 4, 2, 6);
  endtask

  task automatic test_sizes();
    int shapes[8][3] = '{
        '{1, 1, 1},
        '{2, 1, 1},
        '{1, 2, 1},
        '{1, 1, 2},
        '{2, 2, 1},
        '{2, 16, 1},
        '{16, 1, 2},
        '{1, 3, 2}
    };
    for (int i = 0; i < 8; i++) begin
      int pick = int'((seed + i) % 8);
      test_epochs(shapes[pick][0], shapes[pick][1], shapes[pick][2], 3);
    end
  endtask

  task automatic test_node_faults();
    setup(4, 4, 2, -1);
    for (int epoch = 1; epoch <= 5; epoch++) begin
      int failed = random_node();
      if (failed == int'(node)) failed = agr_model_neighbor(failed, 0);
      if (epoch == 5) failed = int'(node);
      node_notices(epoch, failed);
      if (random.chance(1, 2)) notice(epoch, random_node(), random_port());
      wait_ops();
      compute_commit(epoch);
    end
  endtask

  // node 0 fails, then node 1, and the root moves each time
  task automatic test_root_moves();
    setup(4, 4, 2, agr_model_node(random.range(2, 3), random.range(0, 3), random.range(0, 1)));
    compute_commit(1);
    node_notices(2, 0);
    wait_ops();
    compute_commit(2);
    if (agr_model_level(2, 1) != 0) fail("model root did not move to node 1");
    node_notices(3, 1);
    wait_ops();
    compute_commit(3);
    if (agr_model_level(3, 2) != 0) fail("model root did not move to node 2");
  endtask

  // node 0 alive with every link down, seen from elsewhere and from node 0
  task automatic test_isolated_root();
    for (int round = 0; round < 2; round++) begin
      setup(4, 4, 2, round == 0 ? agr_model_node(
            random.range(0, 3) | 1, random.range(0, 3), random.range(0, 1)) : 0);
      for (int port = 0; port < NumTorusPorts; port++) link_down(1, 0, port);
      compute_commit(1);
      notice(2, random_node() | 2, random_port());
      wait_ops();
      compute_commit(2);
    end
  endtask

  // the torus split into two halves, this node in either
  task automatic test_partition();
    setup(4, 4, 2, -1);
    for (int z = 0; z < 2; z++) begin
      for (int y = 0; y < 4; y++) begin
        notice(1, agr_model_node(1, y, z), PortXPlus);
        notice(1, agr_model_node(3, y, z), PortXPlus);
      end
    end
    wait_ops();
    compute_commit(1);
    random_faults(2, 6, 0);
    compute_commit(2);
  endtask

  // fields pending with older epochs, with e, with e + 1, and committed ones
  task automatic test_pending();
    setup(4, 4, 2, -1);
    compute_commit(1);
    for (int epoch = 2; epoch <= 5; epoch++) begin
      for (int i = 0; i < 4; i++) notice(epoch + 1, random_node(), random_port());
      for (int i = 0; i < 3; i++) notice(epoch, random_node(), random_port());
      notice(epoch - 1, random_node(), random_port());
      link_down(epoch - 1, random_node(), random_port());
      wait_ops();
      compute_commit(epoch);
    end
  endtask

  // notices during the computation: older and own epochs restart it, the next one does not
  task automatic test_notice_busy();
    bit accepted;
    setup(4, 4, 2, -1);
    random_faults(1, 4, 0);
    compute_commit(1);
    for (int epoch = 2; epoch <= 5; epoch++) begin
      int restarts = int'(random.range(1, 3));
      start_compute(epoch, accepted);
      while (sweep_busy) @(posedge clk);
      for (int i = 0; i < restarts; i++) begin
        wait_cycles(random.range(1, budget() / 2));
        notice(epoch - int'(random.range(0, 1)), random_node(), random_port());
        if (random.chance(1, 2)) notice(epoch + 1, random_node(), random_port());
        wait_ops();
      end
      wait_result(epoch);
      if (expected_restarts < 1)
        fail("no restarting notice reached the map during the computation");
      commit(epoch);
    end
    start_compute(6, accepted);
    while (sweep_busy) @(posedge clk);
    wait_cycles(random.range(1, budget() / 2));
    notice(7, random_node(), random_port());
    wait_ops();
    wait_result(6);
    if (status.restarts != '0) fail("notice of the next epoch restarted the computation");
    commit(6);
  endtask

  // notices after ready and before the commit
  task automatic test_notice_ready();
    setup(4, 4, 2, -1);
    compute_commit(1);
    for (int epoch = 2; epoch <= 4; epoch++) begin
      compute(epoch);
      notice(epoch + 1, random_node(), random_port());
      wait_ops();
      wait_cycles(4);
      if (!status.ready || status.restarts != '0)
        fail("notice of the next epoch restarted a ready bank");
      notice(epoch, random_node(), random_port());
      wait_ops();
      wait_result(epoch);
      if (expected_restarts != 2)
        fail($sformatf("%0d map writes of one notice counted", expected_restarts));
      commit(epoch);
    end
  endtask

  // refusals in their order of causes, and a start while ready
  task automatic test_refused();
    bit accepted;
    setup(4, 4, 2, -1);
    start_compute(5, accepted);
    start_compute(5, accepted);
    start_compute(9, accepted);
    wait_result(5);
    start_compute(5, accepted);
    wait_result(5);
    commit(5);
    start_compute(7, accepted);
    start_compute(5, accepted);

    // a bank written over apb
    apb_begin <= 1'b1;
    apb_begin_epoch <= 8'd6;
    @(posedge clk);
    apb_begin <= 1'b0;
    @(posedge clk);
    start_compute(6, accepted);
    start_compute(8, accepted);
    apb_finish <= 1'b1;
    @(posedge clk);
    apb_finish <= 1'b0;
    @(posedge clk);
    random_faults(6, 4, 0);
    compute_commit(6);
    if (starts_refused != 6) fail($sformatf("%0d starts refused, 6 expected", starts_refused));
  endtask

  // compute cycles against the budget: fault-free, with random faults, and with node 0 failed last
  task automatic test_cycles(int x, int y, int z, int epochs, int faults);
    longint unsigned worst = 0;
    setup(x, y, z, -1);
    for (int epoch = 1; epoch <= epochs; epoch++) begin
      if (epoch == epochs) node_notices(epoch, 0);
      else if (epoch > 1) random_faults(epoch, faults, 5);
      wait_ops();
      compute_commit(epoch);
      $display("MEASURED compute_cycles_%s_epoch%0d=%0d nodes=%0d", torus_name(), epoch,
               status.cycles, status.nodes);
      if (32'(status.cycles) > worst) worst = 32'(status.cycles);
    end
    if (agr_model_level(epochs, 0) >= 0) fail("model root did not move from node 0");
    $display("MEASURED compute_cycles_%s=%0d budget=%0d", torus_name(), worst, budget());
  endtask

  // tori of random sizes up to 8 in each dimension
  task automatic test_random_torus();
    for (int round = 0; round < 4; round++) begin
      test_epochs(random.range(1, 8), random.range(1, 8), random.range(1, 8), 3);
    end
  endtask

  // reset in mid-computation, then a start in the first cycle after reset, which waits for the
  // map's reset sweep
  task automatic test_reset();
    bit accepted;
    setup(4, 4, 2, -1);
    random_faults(1, 6, 0);
    start_compute(1, accepted);
    while (sweep_busy) @(posedge clk);
    wait_cycles(random.range(1, budget() / 2));

    rst_n <= 1'b0;
    repeat (4) @(posedge clk);
    #(Settle);
    if (status != '0 || unit_event.valid || unit_begin || finish || table_write.valid) begin
      fail("unit not idle in reset");
    end
    void'(agr_model_reset(size_x, size_y, size_z));
    fault_log = "";
    clear_bench();
    holding = 1'b1;
    begin_expected = 1'b1;
    hold_epoch = 8'd1;
    expect_busy = 1'b1;
    rst_n = 1'b1;
    start = 1'b1;
    start_epoch = 8'd1;
    @(posedge clk);
    #(Settle);
    start = 1'b0;
    accepted = last_begin_cycle == current_cycle;
    if (!accepted) begin
      @(posedge clk);
      #(Settle);
      accepted = last_begin_cycle == current_cycle;
      if (accepted) late_begins++;
    end
    if (!accepted) fail("start in the first cycle after reset not taken");
    if (!sweep_busy) fail("map reset sweep not running after reset");
    wait_result(1);
    commit(1);
    random_faults(2, 6, 0);
    compute_commit(2);
  endtask

  // controller writes landing in the cycles around the finish of a computation
  task automatic test_finish_notice();
    bit accepted;
    int failed_node;
    int failed_port;
    int unsigned cycles;
    int unsigned landed[int];
    setup(4, 4, 2, -1);
    failed_node = random_node();
    failed_port = random_port();
    link_down(0, failed_node, failed_port);
    random_faults(1, 4, 0);
    compute(1);
    cycles = 32'(status.cycles);
    for (int offset = -4; offset <= 4; offset++) begin
      int unsigned restarts_before;
      longint finish_expected;
      start_compute(1, accepted);
      restarts_before = expected_restarts;
      finish_expected = longint'(last_begin_cycle) + longint'(cycles) - 1;
      // the write is issued two cycles after it is queued
      while (longint'(current_cycle) + 2 < finish_expected + offset) @(posedge clk);
      repeat_write(1, failed_node, failed_port);
      wait_final_result(1);
      if (expected_restarts != restarts_before + 1)
        fail("write near the finish did not restart once");
      landed[int'(longint'(last_trigger_cycle)-finish_expected)]++;
    end
    foreach (landed[delta]) begin
      $display("write issued %0d cycles after the finish cycle: %0d times", delta, landed[delta]);
    end
    if (!landed.exists(0) || !landed.exists(1))
      fail("no write issued in the finish cycle or the next");
    commit(1);
  endtask

  // starts in the cycle of an accepted commit and in the cycle its done pulse reaches the unit
  task automatic test_start_at_commit();
    bit accepted;
    setup(4, 4, 2, -1);
    compute_commit(1);
    compute(2);

    // the next epoch in the commit cycle is refused, the bank of 2 is not active yet
    fork
      commit_pulse(2, 1'b1);
      start_compute(3, accepted);
    join
    @(posedge clk);
    if (status.ready || status.busy) fail("unit still holds the bank after its commit");

    // the next epoch in the cycle the commit reaches the unit is taken
    compute(3);
    commit_pulse(3, 1'b1);
    start_compute(4, accepted);
    wait_result(4);

    // the same epoch in the commit cycle is taken, its begin wins and the commit is refused
    fork
      commit_pulse(4, 1'b0);
      start_compute(4, accepted);
    join
    wait_result(4);
    commit(4);
  endtask

  // commits that meet a restart are refused, in the cycle of the begin and after it
  task automatic test_commit_restart();
    int failed_node;
    int failed_port;
    int unsigned delay;
    setup(4, 4, 2, -1);
    failed_node = random_node();
    failed_port = random_port();
    link_down(0, failed_node, failed_port);
    compute(1);
    repeat_write(1, failed_node, failed_port);
    while (triggers_after_begin == 0) @(posedge clk);
    while (triggers_after_begin > 0) @(posedge clk);
    delay = 32'(last_begin_cycle - last_trigger_cycle);
    $display("begin %0d cycles after a restarting write", delay);
    wait_result(1);
    for (int late = 0; late < 3; late++) begin
      repeat_write(1, failed_node, failed_port);
      do begin
        @(posedge clk);
        #(Settle);
      end while (triggers_after_begin == 0);
      repeat (int'(delay) - 1 + late) @(posedge clk);
      commit_pulse(1, 1'b0);
      $display("commit %0d cycles after the begin of the restart",
               current_cycle - last_begin_cycle);
      wait_result(1);
    end
    commit(1);
  endtask

  // a write in the cycle before the commit restarts the unit, whose begin wins over the commit,
  // and a write in the cycle the commit is taken does not restart it
  task automatic test_commit_race();
    int failed_node;
    int failed_port;
    setup(4, 4, 2, -1);
    failed_node = random_node();
    failed_port = random_port();
    link_down(0, failed_node, failed_port);
    compute(1);

    #(Settle);
    repeat_write(1, failed_node, failed_port);
    @(posedge clk);
    @(posedge clk);
    commit_pulse(1, 1'b0);
    $display("commit %0d cycles after a restarting write", current_cycle - last_trigger_cycle);
    wait_result(1);

    #(Settle);
    repeat_write(1, failed_node, failed_port);
    @(posedge clk);
    commit_pulse(1, 1'b1);
    wait_ops();
    wait_cycles(4);
    if (status.restarts != 16'd1 || status.busy || status.ready) begin
      fail($sformatf(
           "write in the cycle of the commit: busy %0d ready %0d restarts %0d",
           status.busy,
           status.ready,
           status.restarts
           ));
    end
    compute_commit(2);
  endtask

  // a write in the cycle the commit reaches the unit does not restart it
  task automatic test_commit_notice();
    int failed_node;
    int failed_port;
    setup(4, 4, 2, -1);
    failed_node = random_node();
    failed_port = random_port();
    link_down(0, failed_node, failed_port);
    compute(1);
    #(Settle);
    repeat_write(1, failed_node, failed_port);
    commit_request = 1'b1;
    commit_request_epoch = 8'd1;
    @(posedge clk);
    #(Settle);
    commit_request = 1'b0;
    wait_ops();
    wait_cycles(4);
    if (status.restarts != '0 || status.busy || status.ready) begin
      fail($sformatf(
           "write in the cycle of the commit: busy %0d ready %0d restarts %0d",
           status.busy,
           status.ready,
           status.restarts
           ));
    end
    compute_commit(2);
  endtask

  // begin in the cycle of the start, for a first start, a start while ready and the next epoch
  task automatic test_begin();
    setup(2, 2, 2, -1);
    compute(1);
    compute(1);
    commit(1);
    compute_commit(2);
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "small";
    if (!$value$plusargs("seed=%d", seed)) seed = $urandom;
    agr_tb_random::base_seed = seed;
    random = new("compute");
    verbose = $test$plusargs("verbose");
    starts_refused = 0;
    late_begins = 0;
    strict_begin = test_name == "begin";
    rst_n = 1'b0;
    $display("test %s, seed %0d", test_name, seed);
    case (test_name)
      "small": test_small();
      "sizes": test_sizes();
      "node_faults": test_node_faults();
      "root_moves": test_root_moves();
      "isolated_root": test_isolated_root();
      "partition": test_partition();
      "pending": test_pending();
      "notice_busy": test_notice_busy();
      "notice_ready": test_notice_ready();
      "refused": test_refused();
      "cycles": test_cycles(4, 4, 2, 4, 6);
      "full_size": test_cycles(16, 16, 16, 3, 200);
      "random_torus": test_random_torus();
      "reset": test_reset();
      "begin": test_begin();
      "finish_notice": test_finish_notice();
      "start_at_commit": test_start_at_commit();
      "commit_restart": test_commit_restart();
      "commit_notice": test_commit_notice();
      "commit_race": test_commit_race();
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    wait_cycles(8);
    if (expected_events.size() > 0) begin
      fail($sformatf(
           "%0d expected events not logged, first %s",
           expected_events.size(),
           event_text(
               expected_events[0]
           )
           ));
    end
    if (late_begins > 0) $display("%0d begins came one cycle after their start", late_begins);
    if (failures == 0) $display("TEST PASSED %s", test_name);
    else $error("TEST FAILED %s with %0d failures", test_name, failures);
    $finish;
  end

endmodule
