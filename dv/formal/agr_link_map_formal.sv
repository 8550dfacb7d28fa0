module agr_link_map_formal
  import agr_pkg::*;
(
    input logic                           clk_i,
    input agr_node_t                      dim_last_i,
    input logic                           commit_i,
    input agr_epoch_t                     commit_epoch_i,
    input logic                           op_valid_i,
    input agr_map_op_t                    op_i,
    input logic                           apb_valid_i,
    input logic                           apb_write_i,
    input agr_node_t                      apb_row_i,
    input logic           [PortWidth-1:0] apb_port_i,
    input agr_map_field_t                 apb_field_i,
    input logic                           read_valid_i,
    input agr_node_t                      read_row_i
);

  // two rows, one per x coordinate
  function automatic agr_cfg_t small_cfg();
    agr_cfg_t cfg;
    cfg = AgrDefaultCfg;
    cfg.TableDepth = 2;
    return cfg;
  endfunction

  localparam agr_cfg_t Cfg = small_cfg();
  localparam int unsigned Rows = 2;
  localparam int unsigned RowWidth = 1;
  localparam int unsigned OpLatency = 3;

  logic rst_ni = 1'b0;

  always_ff @(posedge clk_i) begin
    rst_ni <= 1'b1;
  end

  logic sweep_busy;
  logic op_ready;
  logic op_done;
  agr_map_field_t op_field;
  agr_map_row_t op_row;
  logic apb_done;
  agr_map_field_t apb_field;
  logic read_ready;
  logic read_done;
  agr_map_row_t read_data;

  agr_link_map #(
      .Cfg     (Cfg),
      .map_op_t(agr_map_op_t)
  ) u_map (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .dim_last_i    (dim_last_i),
      .commit_i      (commit_i),
      .commit_epoch_i(commit_epoch_i),
      .sweep_busy_o  (sweep_busy),
      .op_valid_i    (op_valid_i),
      .op_ready_o    (op_ready),
      .op_i          (op_i),
      .op_done_o     (op_done),
      .op_field_o    (op_field),
      .op_row_o      (op_row),
      .apb_valid_i   (apb_valid_i),
      .apb_write_i   (apb_write_i),
      .apb_row_i     (apb_row_i),
      .apb_port_i    (apb_port_i),
      .apb_field_i   (apb_field_i),
      .apb_done_o    (apb_done),
      .apb_field_o   (apb_field),
      .read_valid_i  (read_valid_i),
      .read_ready_o  (read_ready),
      .read_row_i    (read_row_i),
      .read_done_o   (read_done),
      .read_data_o   (read_data)
  );

  // environment: a fixed torus of up to two nodes along x, a controller and a reader that hold
  // their requests until taken, and one register access at a time, asked only when the map was
  // not busy in the cycle before, as the register block does
  logic op_valid_q;
  agr_map_op_t op_q;
  logic op_taken_q;
  logic read_valid_q;
  agr_node_t read_row_q;
  logic read_taken_q;
  logic busy_q;
  logic apb_open_q;
  agr_node_t dim_last_q;
  (* keep *) logic env_ok;

  always_ff @(posedge clk_i) begin
    op_valid_q <= rst_ni && op_valid_i;
    op_q <= op_i;
    op_taken_q <= op_valid_i && op_ready;
    read_valid_q <= rst_ni && read_valid_i;
    read_row_q <= read_row_i;
    read_taken_q <= read_valid_i && read_ready;
    busy_q <= !rst_ni || sweep_busy;
    dim_last_q <= dim_last_i;
    if (!rst_ni) begin
      apb_open_q <= 1'b0;
    end else if (apb_valid_i) begin
      apb_open_q <= 1'b1;
    end else if (apb_done) begin
      apb_open_q <= 1'b0;
    end
  end

  always_comb begin
    env_ok = dim_last_i.y == '0 && dim_last_i.z == '0 && dim_last_i.x < CoordWidth'(Rows);
    env_ok &= !rst_ni || dim_last_i == dim_last_q;
    env_ok &= !op_valid_i || (op_i.row.y == '0 && op_i.row.z == '0 && op_i.row.x < CoordWidth'(Rows));
    env_ok &= !op_valid_i || !(op_i.kind inside {MapWrite, MapLookup}) ||
        op_i.port < PortWidth'(NumTorusPorts);
    env_ok &= !op_valid_q || op_taken_q || (op_valid_i && op_i == op_q);
    env_ok &= !read_valid_i || (read_row_i.y == '0 && read_row_i.z == '0 &&
                                read_row_i.x < CoordWidth'(Rows));
    env_ok &= !read_valid_q || read_taken_q || (read_valid_i && read_row_i == read_row_q);
    env_ok &= !apb_valid_i || (!apb_open_q && !apb_done && !busy_q);
    env_ok &= !apb_valid_i || (apb_row_i.y == '0 && apb_row_i.z == '0 &&
                               apb_row_i.x < CoordWidth'(Rows) && apb_port_i < PortWidth'(NumTorusPorts));
  end

  // reference map, changed in issue order two cycles after issue, when the map writes its row
  typedef struct packed {
    logic                     valid;
    logic                     controller;
    logic                     write;
    logic                     lookup;
    logic                     read;
    logic                     row_read;
    logic                     owed_clear;
    logic [RowWidth-1:0]      row;
    logic [PortWidth-1:0]     port;
    agr_epoch_t               epoch;
    logic                     origin;
    agr_map_field_t           field;
    logic [NumTorusPorts-1:0] clear;
  } pending_t;

  agr_map_row_t [Rows-1:0] model_q;
  pending_t [OpLatency-1:0] queue_q;
  pending_t issued;
  pending_t executing;
  pending_t completing;
  logic reset_sweep_q;
  logic sweep_row;
  logic [RowWidth-1:0] sweep_row_index;
  logic [Rows-1:0] visited_q;
  // field before the last write, which a controller write returns
  agr_map_field_t before_q;

  // a write carries the origin part it writes in field
  function automatic agr_map_field_t merged(agr_map_field_t field, agr_epoch_t epoch, logic origin,
                                            agr_map_field_t part);
    agr_map_field_t result;
    result = field;
    if (!field.down) begin
      result.down = 1'b1;
      result.pending = 1'b1;
      result.epoch = epoch;
    end else if (field.pending && epoch_ahead(field.epoch, epoch)) begin
      result.epoch = epoch;
    end
    if (origin) begin
      result.origin = 1'b1;
      result.notice_epoch = epoch;
      result.fault = part.fault;
      result.last_seq = part.last_seq;
      result.owed = part.owed;
    end
    return result;
  endfunction

  function automatic agr_map_field_t swept(agr_map_field_t field, agr_epoch_t epoch);
    agr_map_field_t result;
    agr_epoch_t distance;
    result = field;
    distance = epoch - field.epoch;
    if (field.pending && !distance[EpochNumWidth-1]) begin
      result.pending = 1'b0;
    end
    return result;
  endfunction

  always_comb begin
    issued = '0;
    if (op_valid_i && op_ready) begin
      issued.valid = 1'b1;
      issued.controller = 1'b1;
      issued.write = op_i.kind == MapWrite;
      issued.lookup = op_i.kind == MapLookup;
      issued.row_read = op_i.kind == MapRowRead;
      issued.owed_clear = op_i.kind == MapOwedClear;
      issued.row = op_i.row.x[RowWidth-1:0];
      issued.port = op_i.port;
      issued.epoch = op_i.epoch;
      issued.origin = op_i.origin;
      issued.field.fault = op_i.fault;
      issued.field.last_seq = op_i.last_seq;
      issued.field.owed = op_i.owed;
      issued.clear = op_i.clear;
    end else if (u_map.apb_issue) begin
      issued.valid = 1'b1;
      if (u_map.apb_pending_q) begin
        issued.write = u_map.apb_write_q;
        issued.row   = u_map.apb_row_q.x[RowWidth-1:0];
        issued.port  = u_map.apb_port_q;
        issued.field = u_map.apb_field_q;
      end else begin
        issued.write = apb_write_i;
        issued.row   = apb_row_i.x[RowWidth-1:0];
        issued.port  = apb_port_i;
        issued.field = apb_field_i;
      end
    end else if (read_valid_i && read_ready) begin
      issued.valid = 1'b1;
      issued.read  = 1'b1;
      issued.row   = read_row_i.x[RowWidth-1:0];
    end
  end

  assign executing = queue_q[OpLatency-2];
  assign completing = queue_q[OpLatency-1];
  assign sweep_row = u_map.sweep_row;
  assign sweep_row_index = u_map.stage_c_q.node.x[RowWidth-1:0];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      queue_q <= '0;
      model_q <= '0;
      reset_sweep_q <= 1'b1;
      visited_q <= '0;
    end else begin
      queue_q <= {queue_q[OpLatency-2:0], issued};
      if (executing.valid && executing.write) begin
        for (int p = 0; p < NumTorusPorts; p++) begin
          if (executing.port == PortWidth'(p)) begin
            model_q[executing.row][p] <= executing.controller ? merged(
                model_q[executing.row][p], executing.epoch, executing.origin, executing.field) :
                executing.field;
            before_q <= model_q[executing.row][p];
          end
        end
      end
      if (executing.valid && executing.owed_clear) begin
        for (int p = 0; p < NumTorusPorts; p++) begin
          if (executing.clear[p]) begin
            model_q[executing.row][p].owed <= 1'b0;
          end
        end
      end
      if (sweep_row) begin
        for (int p = 0; p < NumTorusPorts; p++) begin
          model_q[sweep_row_index][p] <= swept(model_q[sweep_row_index][p], u_map.stage_c_q.epoch);
        end
      end
      if (!sweep_busy) begin
        reset_sweep_q <= 1'b0;
      end
      if (u_map.sweep_start) begin
        visited_q <= '0;
      end else if (sweep_row) begin
        visited_q[sweep_row_index] <= 1'b1;
      end
    end
  end

  // a lookup and a register read give the reference field, and results come in issue order
  agr_map_field_t expected;
  logic [Rows-1:0] torus_rows;
  // a waiting read or controller operation lets the other go at most once
  logic read_passed_q;
  logic op_passed_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || (read_valid_i && read_ready)) begin
      read_passed_q <= 1'b0;
    end else if (read_valid_i && op_valid_i && op_ready) begin
      read_passed_q <= 1'b1;
    end
    if (!rst_ni || (op_valid_i && op_ready)) begin
      op_passed_q <= 1'b0;
    end else if (op_valid_i && read_valid_i && read_ready) begin
      op_passed_q <= 1'b1;
    end
  end

  (* keep *)logic ok_order;
  (* keep *)logic ok_data;
  (* keep *)logic ok_sweep;

  always_comb begin
    expected = '0;
    for (int p = 0; p < NumTorusPorts; p++) begin
      if (completing.port == PortWidth'(p)) begin
        expected = model_q[completing.row][p];
      end
    end

    ok_order = op_done == (completing.valid && completing.controller);
    ok_order &= apb_done == (completing.valid && !completing.controller && !completing.read);
    ok_order &= read_done == (completing.valid && completing.read);
    ok_order &= !(executing.valid && sweep_row);
    ok_order &= !(read_valid_i && read_ready && (op_valid_i && op_ready || u_map.apb_issue));
    ok_order &= !(read_valid_i && read_passed_q && op_valid_i && op_ready);
    ok_order &= !(op_valid_i && op_passed_q && read_valid_i && read_ready);

    ok_data = 1'b1;
    if (op_done && completing.lookup) begin
      ok_data = op_field == expected;
    end
    if (op_done && completing.write) begin
      ok_data &= op_field == before_q;
    end
    if (op_done && (completing.row_read || completing.owed_clear)) begin
      ok_data &= op_row == model_q[completing.row];
    end
    if (apb_done && !completing.write) begin
      ok_data &= apb_field == expected;
    end
    if (read_done) begin
      ok_data &= read_data == model_q[completing.row];
    end

    // nothing is taken during a sweep, and a commit sweep visits the programmed rows only
    for (int r = 0; r < Rows; r++) begin
      torus_rows[r] = CoordWidth'(r) <= dim_last_i.x;
    end
    ok_sweep = !(sweep_busy && (op_ready || read_ready));
    ok_sweep &= !(reset_sweep_q && sweep_busy && (op_ready || read_ready || u_map.apb_issue));
    ok_sweep &= !(u_map.sweep_start && u_map.apb_any);
    ok_sweep &= !sweep_row || torus_rows[sweep_row_index];
    if (u_map.sweep_finish) begin
      ok_sweep &= (visited_q | (Rows'(1) << sweep_row_index)) == torus_rows;
    end
  end

endmodule
