module agr_tb_compute_ctrl;
  timeunit 1ns; timeprecision 1ps;
  import agr_pkg::*;

  localparam agr_cfg_t Cfg = AgrDefaultCfg;
  localparam int unsigned Rows = 4096;
  localparam int unsigned BudgetPerNode = 16;
  localparam int unsigned BudgetFixed = 512;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1.25 clk = ~clk;

  longint unsigned cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  int errors = 0;
  string test_name;

  // bench drives
  agr_node_t node;
  agr_node_t dim_last;
  logic start;
  agr_epoch_t start_epoch;
  logic commit;
  agr_epoch_t commit_epoch;
  logic bench_begin;
  agr_epoch_t bench_begin_epoch;
  logic bench_finish;
  logic op_valid;
  agr_map_op_t op;
  logic apb_valid;
  logic apb_write;
  agr_node_t apb_row;
  logic [PortWidth-1:0] apb_port;
  agr_map_field_t apb_field;

  // design signals
  logic sweep_busy;
  logic op_ready;
  logic op_done;
  agr_map_field_t op_field;
  agr_map_row_t op_row;
  logic apb_done;
  agr_map_field_t apb_read_field;
  logic read_valid;
  logic read_ready;
  agr_node_t read_row;
  logic read_done;
  agr_map_row_t read_data;
  agr_table_state_t table_state;
  agr_table_state_t [NumTableCopies-1:0] copy_state;
  agr_epoch_t active_epoch;
  agr_table_entry_t [NumTableCopies-1:0][1:0] table_entries;
  logic commit_done;
  agr_epoch_t commit_done_epoch;
  logic begin_done;
  agr_epoch_t begin_done_epoch;
  logic commit_refused;
  logic begin_refused;
  logic readback_valid;
  agr_table_entry_t [1:0] readback;
  agr_event_t table_event;
  logic unit_begin;
  agr_epoch_t unit_begin_epoch;
  logic unit_dirs_valid;
  logic [NumTorusPorts-1:0] unit_dirs;
  agr_table_write_t unit_write;
  logic unit_finish;
  agr_compute_status_t status;
  agr_event_t unit_event;

  agr_link_map #(
      .Cfg     (Cfg),
      .map_op_t(agr_map_op_t)
  ) u_map (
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

  agr_table_mgr #(
      .Cfg(Cfg)
  ) u_table (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .read_i             ('0),
      .entry_o            (table_entries),
      .state_o            (table_state),
      .copy_state_o       (copy_state),
      .active_epoch_o     (active_epoch),
      .write_i            ('0),
      .begin_i            (bench_begin),
      .begin_epoch_i      (bench_begin_epoch),
      .dirs_valid_i       (1'b0),
      .dirs_i             ('0),
      .finish_i           (bench_finish),
      .unit_write_i       (unit_write),
      .unit_begin_i       (unit_begin),
      .unit_begin_epoch_i (unit_begin_epoch),
      .unit_dirs_valid_i  (unit_dirs_valid),
      .unit_dirs_i        (unit_dirs),
      .unit_finish_i      (unit_finish),
      .commit_i           (commit),
      .commit_epoch_i     (commit_epoch),
      .commit_done_o      (commit_done),
      .commit_done_epoch_o(commit_done_epoch),
      .begin_done_o       (begin_done),
      .begin_done_epoch_o (begin_done_epoch),
      .commit_refused_o   (commit_refused),
      .begin_refused_o    (begin_refused),
      .readback_i         (1'b0),
      .readback_pair_i    ('0),
      .readback_valid_o   (readback_valid),
      .readback_o         (readback),
      .event_o            (table_event)
  );

  agr_table_compute #(
      .Cfg(Cfg)
  ) u_compute (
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
      .dirs_valid_o       (unit_dirs_valid),
      .dirs_o             (unit_dirs),
      .write_o            (unit_write),
      .finish_o           (unit_finish),
      .map_read_valid_o   (read_valid),
      .map_read_ready_i   (read_ready),
      .map_read_row_o     (read_row),
      .map_read_done_i    (read_done),
      .map_read_data_i    (read_data),
      .map_sweep_busy_i   (sweep_busy),
      .map_op_issue_i     (op_valid && op_ready),
      .map_op_i           (op),
      .status_o           (status),
      .event_o            (unit_event)
  );

  // reference of the map as written by the bench
  agr_map_field_t shadow[Rows][NumTorusPorts];

  function automatic int unsigned row_index(agr_node_t row);
    return int'(row) % Rows;
  endfunction

  function automatic agr_node_t neighbour(agr_node_t here, int unsigned port, agr_node_t bound);
    agr_node_t   result;
    int unsigned size;
    int unsigned coordinate;
    result = here;
    case (port / 2)
      0: begin
        size = bound.x + 1;
        coordinate = here.x;
      end
      1: begin
        size = bound.y + 1;
        coordinate = here.y;
      end
      default: begin
        size = bound.z + 1;
        coordinate = here.z;
      end
    endcase
    coordinate = (port % 2 == 0) ? (coordinate + 1) % size : (coordinate + size - 1) % size;
    case (port / 2)
      0: result.x = coordinate[CoordWidth-1:0];
      1: result.y = coordinate[CoordWidth-1:0];
      default: result.z = coordinate[CoordWidth-1:0];
    endcase
    return result;
  endfunction

  // epoch a is ahead of b by 1 to 127 modulo 256
  function automatic bit ahead(agr_epoch_t a, agr_epoch_t b);
    int unsigned distance;
    distance = (int'(a) - int'(b) + 256) % 256;
    return distance >= 1 && distance <= 127;
  endfunction

  function automatic logic [NumTorusPorts-1:0] expected_mask(agr_node_t row, agr_node_t bound,
                                                             agr_epoch_t epoch);
    logic [NumTorusPorts-1:0] mask;
    int unsigned sizes[3];
    sizes = '{bound.x + 1, bound.y + 1, bound.z + 1};
    for (int p = 0; p < NumTorusPorts; p++) begin
      agr_map_field_t field;
      bit down;
      field = shadow[row_index(row)][p];
      down = field.down && (!field.pending || !ahead(field.epoch, epoch));
      mask[p] = sizes[p/2] > 1 && !down;
    end
    return mask;
  endfunction

  function automatic agr_node_t node_of(int unsigned x, int unsigned y, int unsigned z);
    agr_node_t result;
    result.x = x[CoordWidth-1:0];
    result.y = y[CoordWidth-1:0];
    result.z = z[CoordWidth-1:0];
    return result;
  endfunction

  function automatic int unsigned torus_nodes(agr_node_t bound);
    return (bound.x + 1) * (bound.y + 1) * (bound.z + 1);
  endfunction

  // signature and root expected from the reference map
  function automatic logic [31:0] expected_signature(agr_node_t bound, agr_epoch_t epoch);
    logic [31:0] crc;
    logic [NumTorusPorts-1:0] mask;
    crc = 32'hFFFF_FFFF;
    for (int unsigned z = 0; z <= bound.z; z++)
    for (int unsigned y = 0; y <= bound.y; y++)
    for (int unsigned x = 0; x <= bound.x; x++) begin
      mask = expected_mask(node_of(x, y, z), bound, epoch);
      for (int b = NumTorusPorts - 1; b >= 0; b--) begin
        bit feedback;
        feedback = crc[31] ^ mask[b];
        crc = crc << 1;
        if (feedback) crc = crc ^ 32'h04C1_1DB7;
      end
    end
    return crc;
  endfunction

  function automatic agr_node_t expected_root(agr_node_t bound, agr_epoch_t epoch);
    for (int unsigned z = 0; z <= bound.z; z++)
    for (int unsigned y = 0; y <= bound.y; y++)
    for (int unsigned x = 0; x <= bound.x; x++) begin
      if (expected_mask(node_of(x, y, z), bound, epoch) != '0) return node_of(x, y, z);
    end
    return '0;
  endfunction

  // what the unit gives the passes and writes into the table manager
  logic [NumTorusPorts-1:0] live_seen[Rows];
  bit live_given[Rows];
  int live_count;
  agr_node_t root_seen;
  int engine_starts;
  longint unsigned copy_first;
  longint unsigned copy_cycles;
  bit pair_written[Rows/2];
  int pair_count;
  bit dirs_seen;
  bit write_before_dirs;
  int finish_count;
  int begin_count;
  agr_event_t events[$];

  always @(posedge clk) begin
    if (rst_n) begin
      if (unit_begin) begin
        begin_count++;
        live_count = 0;
        copy_first = 0;
        engine_starts = 0;
        pair_count = 0;
        dirs_seen = 0;
        write_before_dirs = 0;
        foreach (live_given[i]) live_given[i] = 0;
        foreach (pair_written[i]) pair_written[i] = 0;
      end
      if (read_valid && copy_first == 0) copy_first = cycle;
      if (u_compute.u_traverse.live_valid_i) begin
        live_seen[row_index(u_compute.u_traverse.live_row_i)] = u_compute.u_traverse.live_mask_i;
        if (live_given[row_index(u_compute.u_traverse.live_row_i)]) begin
          $error("row %0h given to the passes twice", u_compute.u_traverse.live_row_i);
          errors++;
        end
        live_given[row_index(u_compute.u_traverse.live_row_i)] = 1;
        live_count++;
      end
      if (u_compute.u_traverse.start_i) begin
        engine_starts++;
        copy_cycles = cycle - copy_first;
        root_seen   = u_compute.u_traverse.root_i;
      end
      if (unit_dirs_valid) dirs_seen = 1;
      if (unit_write.valid) begin
        if (!dirs_seen) write_before_dirs = 1;
        if (pair_written[unit_write.pair]) begin
          $error("pair %0h written twice", unit_write.pair);
          errors++;
        end
        pair_written[unit_write.pair] = 1;
        pair_count++;
        if (unit_write.entries[0].drain || unit_write.entries[0].parity ||
            unit_write.entries[1].drain || unit_write.entries[1].parity) begin
          $error("pair %0h written with drain or parity bits", unit_write.pair);
          errors++;
        end
      end
      if (unit_finish) finish_count++;
      if (unit_event.valid) events.push_back(unit_event);
    end
  end

  // bench actions
  task automatic step(int unsigned cycles = 1);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic map_field_write(agr_node_t row, int unsigned port, agr_map_field_t field);
    while (sweep_busy || u_compute.status_o.busy) step();
    apb_valid <= 1'b1;
    apb_write <= 1'b1;
    apb_row   <= row;
    apb_port  <= port[PortWidth-1:0];
    apb_field <= field;
    step();
    apb_valid <= 1'b0;
    while (!apb_done) step();
    shadow[row_index(row)][port] = field;
  endtask

  // the link part, the only one the unit reads
  function automatic agr_map_field_t merged(agr_map_field_t field, agr_epoch_t epoch);
    agr_map_field_t result = field;
    if (!field.down) begin
      result.down = 1'b1;
      result.pending = 1'b1;
      result.epoch = epoch;
    end else if (field.pending && ahead(field.epoch, epoch)) begin
      result.epoch = epoch;
    end
    return result;
  endfunction

  // a far end's write or a lookup, with no origin part
  function automatic agr_map_op_t map_op(agr_map_op_kind_e kind, agr_node_t row,
                                         logic [PortWidth-1:0] port, agr_epoch_t epoch);
    agr_map_op_t result = '0;
    result.kind = kind;
    result.row = row;
    result.port = port;
    result.epoch = epoch;
    return result;
  endfunction

  // a controller notice write, issued in the cycle it returns after
  task automatic map_notice_write(agr_node_t row, int unsigned port, agr_epoch_t epoch);
    op_valid <= 1'b1;
    op <= map_op(MapWrite, row, port[PortWidth-1:0], epoch);
    do step(); while (!op_ready);
    op_valid <= 1'b0;
    shadow[row_index(row)][port] = merged(shadow[row_index(row)][port], epoch);
  endtask

  task automatic start_pulse(agr_epoch_t epoch);
    start <= 1'b1;
    start_epoch <= epoch;
    step();
    start <= 1'b0;
    step();
  endtask

  task automatic commit_pulse(agr_epoch_t epoch);
    commit <= 1'b1;
    commit_epoch <= epoch;
    step();
    commit <= 1'b0;
  endtask

  task automatic wait_ready(int unsigned limit);
    int unsigned waited = 0;
    while (!status.ready && waited < limit) begin
      step();
      waited++;
    end
    if (!status.ready) begin
      $error("no ready bank after %0d cycles", limit);
      errors++;
    end
  endtask

  task automatic expect_event(agr_event_kind_e kind, agr_epoch_t epoch, int unsigned info,
                              int unsigned port);
    agr_event_t seen;
    step(3);
    if (events.size() == 0) begin
      $error("no %s event", kind.name());
      errors++;
      return;
    end
    seen = events.pop_front();
    if (seen.kind != kind || seen.epoch != epoch || seen.info != info || seen.port != port) begin
      $error("event %s epoch %0d info %0d port %0d, expected %s epoch %0d info %0d port %0d",
             seen.kind.name(), seen.epoch, seen.info, seen.port, kind.name(), epoch, info, port);
      errors++;
    end
  endtask

  task automatic expect_no_event();
    step(3);
    if (events.size() != 0) begin
      $error("unexpected event %s", events[0].kind.name());
      errors++;
      events.delete();
    end
  endtask

  // a finished computation agrees with the reference map
  task automatic check_result(agr_epoch_t epoch, string what);
    agr_node_t   root;
    int unsigned nodes;
    int unsigned pairs;
    nodes = torus_nodes(dim_last);
    pairs = (dim_last.x / 2 + 1) * (dim_last.y + 1) * (dim_last.z + 1);
    if (!status.ready || status.busy || status.epoch != epoch) begin
      $error("%s: status busy %0b ready %0b epoch %0d", what, status.busy, status.ready,
             status.epoch);
      errors++;
    end
    if (live_count != nodes || engine_starts != 1 || pair_count != pairs || !dirs_seen ||
        write_before_dirs) begin
      $error("%s: %0d rows given (%0d), %0d starts, %0d pairs (%0d), dirs %0b, late dirs %0b", what,
             live_count, nodes, engine_starts, pair_count, pairs, dirs_seen, write_before_dirs);
      errors++;
    end
    for (int unsigned z = 0; z <= dim_last.z; z++)
      for (int unsigned y = 0; y <= dim_last.y; y++)
        for (int unsigned x = 0; x <= dim_last.x; x++) begin
          agr_node_t here;
          here = node_of(x, y, z);
          if (live_seen[row_index(here)] != expected_mask(here, dim_last, epoch)) begin
            $error("%s: live mask of %0h is %b, expected %b", what, here, live_seen[row_index(here
                   )], expected_mask(here, dim_last, epoch));
            errors++;
          end
        end
    root = expected_root(dim_last, epoch);
    if (root_seen != root) begin
      $error("%s: root %0h, expected %0h", what, root_seen, root);
      errors++;
    end
    if (status.signature != expected_signature(dim_last, epoch)) begin
      $error("%s: signature %08h, expected %08h", what, status.signature, expected_signature(
             dim_last, epoch));
      errors++;
    end
    if (status.nodes != u_compute.u_traverse.nodes_o) begin
      $error("%s: nodes %0d, the passes found %0d", what, status.nodes,
             u_compute.u_traverse.nodes_o);
      errors++;
    end
    if (status.cycles > BudgetPerNode * nodes + BudgetFixed) begin
      $error("%s: %0d cycles, over the budget of %0d", what, status.cycles,
             BudgetPerNode * nodes + BudgetFixed);
      errors++;
    end
    if (table_state.bank[~table_state.active_bank].state != BankReady ||
        table_state.bank[~table_state.active_bank].epoch != epoch ||
        table_state.bank[~table_state.active_bank].up_dirs != u_compute.u_traverse.dirs_o) begin
      $error("%s: table manager's bank not ready with epoch %0d and the dirs", what, epoch);
      errors++;
    end
    $display("MEASURED compute %0dx%0dx%0d: %0d cycles (budget %0d), copy %0d cycles, %0d restarts",
             dim_last.x + 1, dim_last.y + 1, dim_last.z + 1, status.cycles,
             BudgetPerNode * nodes + BudgetFixed, copy_cycles, status.restarts);
  endtask

  // random fault set in the programmed torus, both ends of every link
  task automatic program_faults(int unsigned links, agr_epoch_t epoch);
    for (int unsigned i = 0; i < links; i++) begin
      agr_node_t here;
      int unsigned port;
      agr_map_field_t field;
      here = node_of(
          $urandom_range(
              0, dim_last.x
          ),
          $urandom_range(
              0, dim_last.y
          ),
          $urandom_range(
              0, dim_last.z)
      );
      port = $urandom_range(0, NumTorusPorts - 1);
      field = '0;
      field.down = $urandom_range(0, 3) != 0;
      field.pending = $urandom_range(0, 1);
      field.origin = $urandom_range(0, 1);
      field.epoch = epoch + agr_epoch_t'($urandom_range(0, 4)) - agr_epoch_t'(2);
      map_field_write(here, port, field);
      field.origin = 1'b0;
      map_field_write(neighbour(here, port, dim_last), port ^ 1, field);
    end
  endtask

  task automatic reset_design();
    rst_n <= 1'b0;
    step(3);
    rst_n <= 1'b1;
    foreach (shadow[r, p]) shadow[r][p] = '0;
    while (sweep_busy) step();
  endtask

  task automatic set_torus(int unsigned x, int unsigned y, int unsigned z);
    dim_last <= node_of(x - 1, y - 1, z - 1);
    node <= node_of($urandom_range(0, x - 1), $urandom_range(0, y - 1), $urandom_range(0, z - 1));
    step();
  endtask

  // computations on several tori, each committed before the next
  task automatic test_copy();
    int unsigned sizes[][3] = '{
        '{4, 4, 2},
        '{3, 1, 2},
        '{2, 2, 2},
        '{5, 3, 1},
        '{1, 1, 1},
        '{16, 16, 16},
        '{4, 4, 2}
    };
    agr_epoch_t epoch;
    epoch = 8'd250;
    foreach (sizes[i]) begin
      set_torus(sizes[i][0], sizes[i][1], sizes[i][2]);
      program_faults(sizes[i][0] * sizes[i][1] * sizes[i][2] / 4 + 1, epoch);
      start_pulse(epoch);
      wait_ready(BudgetPerNode * torus_nodes(dim_last) + BudgetFixed + 64);
      check_result(epoch, $sformatf("round %0d", i));
      commit_pulse(epoch);
      step(2);
      if (status.ready || status.busy) begin
        $error("the commit did not end the hold");
        errors++;
      end
      epoch++;
    end

    // a start in the commit's sweep waits for it, and the wait is not counted
    program_faults(8, epoch);
    start_pulse(epoch);
    wait_ready(BudgetPerNode * torus_nodes(dim_last) + BudgetFixed + 64);
    commit_pulse(epoch);
    epoch++;
    start_pulse(epoch);
    if (!sweep_busy || !status.busy || read_valid) begin
      $error("start in the sweep did not wait");
      errors++;
    end
    wait_ready(BudgetPerNode * torus_nodes(dim_last) + BudgetFixed + 64);
    check_result(epoch, "start in the sweep");
  endtask

  // refusals in the order of their causes
  task automatic test_refuse();
    agr_epoch_t epoch;
    epoch = 8'd7;
    set_torus(4, 4, 2);
    program_faults(4, epoch);

    // busy, ahead of the wrong epoch
    start_pulse(epoch);
    step(4);
    start_pulse(epoch + 8'd5);
    if (!status.refused || status.epoch != epoch || !status.busy) begin
      $error("start while busy not refused");
      errors++;
    end
    expect_event(EventBeginRefused, epoch + 8'd5, 2, 0);
    wait_ready(2000);
    check_result(epoch, "after a refusal while busy");
    if (!status.refused) begin
      $error("refused bit cleared without an accepted start");
      errors++;
    end

    // a start while the unit holds a ready bank computes again
    start_pulse(epoch);
    step();
    if (status.refused || !status.busy) begin
      $error("start while ready not accepted");
      errors++;
    end
    wait_ready(2000);
    check_result(epoch, "computed again");
    commit_pulse(epoch);
    step(2);

    // epoch other than active + 1
    start_pulse(epoch + 8'd2);
    if (!status.refused || status.busy) begin
      $error("start of a skipped epoch not refused");
      errors++;
    end
    expect_event(EventBeginRefused, epoch + 8'd2, 1, 0);
    start_pulse(epoch);
    expect_event(EventBeginRefused, epoch, 1, 0);

    // a bank written over the register port
    bench_begin <= 1'b1;
    bench_begin_epoch <= epoch + 8'd1;
    step();
    bench_begin <= 1'b0;
    step(2);
    start_pulse(epoch + 8'd1);
    if (!status.refused || status.busy) begin
      $error("start beside a written bank not refused");
      errors++;
    end
    expect_event(EventBeginRefused, epoch + 8'd1, 3, 0);
    start_pulse(epoch + 8'd3);
    expect_event(EventBeginRefused, epoch + 8'd3, 3, 0);
    bench_finish <= 1'b1;
    step();
    bench_finish <= 1'b0;
    step();
    commit_pulse(epoch + 8'd1);
    step(2);
    while (sweep_busy) step();
    epoch = epoch + 8'd2;

    // an accepted start clears the refused bit
    start_pulse(epoch);
    step();
    if (status.refused || !status.busy || status.epoch != epoch) begin
      $error("start after refusals not accepted");
      errors++;
    end
    expect_no_event();
    wait_ready(2000);
    check_result(epoch, "after refusals");
  endtask

  // restarts by notice writes, and the ones that do not restart
  task automatic test_restart();
    agr_epoch_t  epoch;
    agr_node_t   here;
    int unsigned restarts;
    epoch = 8'd40;
    set_torus(4, 4, 2);
    program_faults(6, epoch);

    // a notice of the held epoch during the copy
    start_pulse(epoch);
    while (!read_valid) step();
    step(5);
    here = node_of(1, 2, 0);
    map_notice_write(here, 0, epoch);
    expect_event(EventNotice, epoch, 5, 0);
    if (status.restarts != 1 || !status.busy) begin
      $error("no restart in the copy, restarts %0d", status.restarts);
      errors++;
    end
    wait_ready(2000);
    check_result(epoch, "restart in the copy");

    // a notice of a later epoch changes nothing
    start_pulse(epoch);
    while (!read_valid) step();
    map_notice_write(node_of(2, 1, 1), 3, epoch + 8'd1);
    expect_no_event();
    wait_ready(2000);
    check_result(epoch, "later notice");
    if (status.restarts != 0) begin
      $error("a later notice restarted");
      errors++;
    end

    // an older notice while the bank is ready, then two in a row
    map_notice_write(node_of(3, 3, 1), 4, epoch - 8'd1);
    expect_event(EventNotice, epoch - 8'd1, 5, 4);
    if (status.ready || !status.busy || status.restarts != 1) begin
      $error("no restart from a ready bank");
      errors++;
    end
    op_valid <= 1'b1;
    op <= map_op(MapWrite, node_of(0, 0, 0), 3'd2, epoch);
    shadow[0][2] = merged(shadow[0][2], epoch);
    do step(); while (!op_ready);
    op <= map_op(MapWrite, node_of(0, 1, 0), 3'd3, epoch);
    shadow[row_index(node_of(0, 1, 0))][3] = merged(shadow[row_index(node_of(0, 1, 0))][3], epoch);
    do step(); while (!op_ready);
    op_valid <= 1'b0;
    step(3);
    restarts = status.restarts;
    if (restarts != 3) begin
      $error("%0d restarts after three notices", restarts);
      errors++;
    end
    events.delete();
    wait_ready(2000);
    check_result(epoch, "three restarts");

    // a notice in the cycle of the commit, then after it
    while (!op_ready) step();
    commit <= 1'b1;
    commit_epoch <= epoch;
    op_valid <= 1'b1;
    op <= map_op(MapWrite, node_of(2, 2, 0), 3'd1, epoch);
    step();
    commit   <= 1'b0;
    op_valid <= 1'b0;
    shadow[row_index(node_of(2, 2, 0))][1] =
        merged(shadow[row_index(node_of(2, 2, 0))][1], epoch);
    expect_no_event();
    if (status.ready || status.busy || status.restarts != restarts) begin
      $error("a notice in the commit's cycle restarted");
      errors++;
    end
    while (sweep_busy) step();
    map_notice_write(node_of(1, 1, 1), 5, epoch);
    expect_no_event();
    if (status.busy || status.restarts != restarts) begin
      $error("a notice after the commit restarted");
      errors++;
    end
  endtask

  // notices and lookups at random times, each write of the held epoch or older restarting
  task automatic test_storm();
    agr_epoch_t epoch;
    epoch = 8'd100;
    set_torus(4, 4, 2);
    program_faults(6, epoch);
    for (int round = 0; round < 8; round++) begin
      int unsigned expected;
      int unsigned notices;
      expected = 0;
      events.delete();
      start_pulse(epoch);
      repeat ($urandom_range(
          0, 16
      )) begin
        agr_node_t   here;
        int unsigned port;
        agr_epoch_t  notice_epoch;
        here = node_of(
            $urandom_range(
                0, dim_last.x
            ),
            $urandom_range(
                0, dim_last.y
            ),
            $urandom_range(
                0, dim_last.z)
        );
        port = $urandom_range(0, NumTorusPorts - 1);
        notice_epoch = epoch + agr_epoch_t'($urandom_range(0, 4)) - agr_epoch_t'(3);
        step($urandom_range(0, 40));
        if ($urandom_range(0, 3) == 0) begin
          op_valid <= 1'b1;
          op <= map_op(MapLookup, here, port[PortWidth-1:0], notice_epoch);
          do step(); while (!op_ready);
          op_valid <= 1'b0;
        end else begin
          map_notice_write(here, port, notice_epoch);
          if (!ahead(notice_epoch, epoch)) expected++;
        end
      end
      step(3);
      wait_ready(20000);
      check_result(epoch, $sformatf("storm %0d", round));
      notices = 0;
      foreach (events[i]) if (events[i].kind == EventNotice && events[i].info == 5) notices++;
      if (status.restarts != expected || notices != expected) begin
        $error("storm %0d: %0d restarts and %0d events, expected %0d", round, status.restarts,
               notices, expected);
        errors++;
      end
      commit_pulse(epoch);
      step(2);
      epoch++;
    end
  endtask

  // a reset in mid-computation, and a start in the first cycle after it
  task automatic test_reset();
    agr_epoch_t epoch;
    epoch = 8'd3;
    set_torus(4, 4, 2);
    for (int round = 0; round < 4; round++) begin
      program_faults(6, epoch);
      start_pulse(epoch);
      step($urandom_range(0, 150));
      rst_n <= 1'b0;
      step(2);
      rst_n <= 1'b1;
      start <= 1'b1;
      start_epoch <= epoch + 8'd1;
      foreach (shadow[r, q]) shadow[r][q] = '0;
      step();
      start <= 1'b0;
      step();
      if (!status.busy || status.refused || status.epoch != epoch + 8'd1 || !sweep_busy) begin
        $error("reset %0d: start after the reset not accepted or not waiting", round);
        errors++;
      end
      wait_ready(Rows + 2000);
      check_result(epoch + 8'd1, $sformatf("reset %0d", round));
      commit_pulse(epoch + 8'd1);
      step(2);
      while (sweep_busy) step();
      epoch = epoch + 8'd2;
    end
  endtask

  initial begin
    node = '0;
    dim_last = '0;
    start = 1'b0;
    start_epoch = '0;
    commit = 1'b0;
    commit_epoch = '0;
    bench_begin = 1'b0;
    bench_begin_epoch = '0;
    bench_finish = 1'b0;
    op_valid = 1'b0;
    op = '0;
    apb_valid = 1'b0;
    apb_write = 1'b0;
    apb_row = '0;
    apb_port = '0;
    apb_field = '0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "copy";
    reset_design();
    case (test_name)
      "copy": test_copy();
      "refuse": test_refuse();
      "restart": test_restart();
      "storm": test_storm();
      "reset": test_reset();
      default: begin
        $error("unknown test %s", test_name);
        errors++;
      end
    endcase
    step(10);
    if (errors == 0) $display("TEST PASSED %s", test_name);
    else $display("TEST FAILED %s with %0d errors", test_name, errors);
    $finish;
  end

  initial begin
    #10ms;
    $error("watchdog");
    $finish;
  end

endmodule
