module agr_link_map
  import agr_pkg::*;
#(
    parameter agr_cfg_t Cfg = AgrDefaultCfg,
    parameter type map_op_t = agr_map_op_t
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  agr_node_t                      dim_last_i,
    // accepted commit of the table manager
    input  logic                           commit_i,
    input  agr_epoch_t                     commit_epoch_i,
    output logic                           sweep_busy_o,
    // controller operations
    input  logic                           op_valid_i,
    output logic                           op_ready_o,
    input  map_op_t                        op_i,
    output logic                           op_done_o,
    output agr_map_field_t                 op_field_o,
    output agr_map_row_t                   op_row_o,
    // field access of the register block
    input  logic                           apb_valid_i,
    input  logic                           apb_write_i,
    input  agr_node_t                      apb_row_i,
    input  logic           [PortWidth-1:0] apb_port_i,
    input  agr_map_field_t                 apb_field_i,
    output logic                           apb_done_o,
    output agr_map_field_t                 apb_field_o,
    // row reads of the table compute unit
    input  logic                           read_valid_i,
    output logic                           read_ready_o,
    input  agr_node_t                      read_row_i,
    output logic                           read_done_o,
    output agr_map_row_t                   read_data_o
);

  localparam int unsigned Rows = Cfg.TableDepth;
  localparam int unsigned RowWidth = $clog2(Rows);
  localparam int unsigned RowBits = $bits(agr_map_row_t);
  // Each RAM is kept within the 39-bit word of the 2048x39 macro, because the wrapper maps a
  // wider array onto the 256-bit macros.
  localparam int unsigned MacroWordWidth = 39;
  localparam int unsigned NumColumns = (RowBits + MacroWordWidth - 1) / MacroWordWidth;
  localparam int unsigned ColumnWidth = (RowBits + NumColumns - 1) / NumColumns;
  localparam int unsigned StoredBits = NumColumns * ColumnWidth;
  localparam bit DepthLegal = Rows >= 2 && RowWidth <= NodeWidth && (1 << RowWidth) == Rows;

  typedef logic [RowWidth-1:0] row_t;

  typedef enum logic [2:0] {
    KindLookup,
    KindWrite,
    KindRowRead,
    KindOwedClear,
    KindApbRead,
    KindApbWrite,
    KindSweep,
    KindRead
  } kind_e;

  // field carries a register write whole, or the origin part of a controller write
  typedef struct packed {
    logic                     valid;
    kind_e                    kind;
    agr_node_t                node;
    logic [PortWidth-1:0]     port;
    agr_epoch_t               epoch;
    logic                     origin;
    agr_map_field_t           field;
    logic [NumTorusPorts-1:0] clear;
  } stage_t;

  function automatic logic writes(logic valid, kind_e kind);
    return valid && (kind == KindWrite || kind == KindOwedClear || kind == KindApbWrite ||
                     kind == KindSweep);
  endfunction

  // link part of a controller write, whose result does not depend on the order of notices
  function automatic agr_map_field_t merge_link(agr_map_field_t field, agr_epoch_t epoch);
    agr_map_field_t result;
    result = field;
    if (!field.down) begin
      result.down    = 1'b1;
      result.pending = 1'b1;
      result.epoch   = epoch;
    end else if (field.pending && epoch_ahead(field.epoch, epoch)) begin
      result.epoch = epoch;
    end
    return result;
  endfunction

  // a pending field of the committed epoch or older
  function automatic logic committed(logic pending, agr_epoch_t field_epoch, agr_epoch_t epoch);
    agr_epoch_t distance;
    distance = epoch - field_epoch;
    return pending && !distance[EpochNumWidth-1];
  endfunction

  // reset sweep
  logic reset_sweep_q;
  row_t reset_row_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reset_sweep_q <= 1'b1;
      reset_row_q   <= '0;
    end else if (reset_sweep_q) begin
      reset_row_q <= reset_row_q + RowWidth'(1);
      if (reset_row_q == row_t'(Rows - 1)) begin
        reset_sweep_q <= 1'b0;
      end
    end
  end

  // issue slot
  stage_t stage_b_q;
  stage_t stage_c_q;
  stage_t stage_b_d;
  logic slot_free;
  logic apb_pending_q;
  logic apb_any;
  logic apb_issue;
  logic sweep_issue;
  logic op_issue;
  logic shared_free;
  logic read_issue;
  logic read_turn_q;
  logic commit_pending_q;
  agr_epoch_t commit_epoch_q;
  logic sweep_active_q;
  logic sweep_start;
  logic sweep_last;
  agr_epoch_t sweep_epoch_q;
  agr_node_t sweep_node_q;
  agr_node_t sweep_bound_q;
  logic sweep_in_flight;

  // The one-port RAM takes a read in a cycle without a write, and the operation issued two
  // cycles before writes now.
  assign slot_free = !reset_sweep_q && !writes(stage_c_q.valid, stage_c_q.kind);
  assign apb_any = apb_valid_i || apb_pending_q;
  assign apb_issue = slot_free && apb_any;
  assign sweep_issue = slot_free && !apb_any && sweep_active_q;
  assign shared_free = slot_free && !apb_any && !sweep_busy_o;
  assign op_ready_o = shared_free && !(read_valid_i && read_turn_q);
  assign read_ready_o = shared_free && !(op_valid_i && !read_turn_q);
  assign op_issue = op_valid_i && op_ready_o;
  assign read_issue = read_valid_i && read_ready_o;

  // the controller and the reads take turns when both wait
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_turn_q <= 1'b0;
    end else if (op_issue) begin
      read_turn_q <= 1'b1;
    end else if (read_issue) begin
      read_turn_q <= 1'b0;
    end
  end

  assign sweep_in_flight = (stage_b_q.valid && stage_b_q.kind == KindSweep) ||
      (stage_c_q.valid && stage_c_q.kind == KindSweep);
  assign sweep_busy_o = reset_sweep_q || commit_pending_q || sweep_active_q || sweep_in_flight;

  // register access, held until its slot
  logic apb_write_q;
  agr_node_t apb_row_q;
  logic [PortWidth-1:0] apb_port_q;
  agr_map_field_t apb_field_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      apb_pending_q <= 1'b0;
    end else begin
      apb_pending_q <= apb_any && !apb_issue;
    end
  end

  always_ff @(posedge clk_i) begin
    if (apb_valid_i) begin
      apb_write_q <= apb_write_i;
      apb_row_q   <= apb_row_i;
      apb_port_q  <= apb_port_i;
      apb_field_q <= apb_field_i;
    end
  end

  // commit sweep over the programmed torus
  assign sweep_start = commit_pending_q && !sweep_active_q && !reset_sweep_q && !apb_any;
  assign sweep_last  = sweep_node_q == sweep_bound_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_pending_q <= 1'b0;
      sweep_active_q <= 1'b0;
      sweep_node_q <= '0;
      sweep_bound_q <= '0;
    end else begin
      if (sweep_start) begin
        commit_pending_q <= 1'b0;
        sweep_active_q <= 1'b1;
        sweep_node_q <= '0;
        sweep_bound_q <= dim_last_i;
      end else if (sweep_issue) begin
        sweep_active_q <= !sweep_last;
        sweep_node_q   <= torus_next_node(sweep_node_q, sweep_bound_q);
      end

      // a commit during a sweep is kept, and its epoch covers every older one
      if (commit_i) begin
        commit_pending_q <= 1'b1;
      end
    end
  end

  // the commit's epoch is read only behind commit_pending_q, which every load sets, and the swept
  // epoch only while a sweep runs, which always loads it first, so neither takes a reset
  always_ff @(posedge clk_i) begin
    if (commit_i) begin
      commit_epoch_q <= commit_epoch_i;
    end
    if (sweep_start) begin
      sweep_epoch_q <= commit_epoch_q;
    end
  end

  // issue, register access first, then the sweep, then the controller or a row read
  always_comb begin
    stage_b_d = '0;
    if (apb_issue) begin
      stage_b_d.valid = 1'b1;
      if (apb_pending_q) begin
        stage_b_d.kind  = apb_write_q ? KindApbWrite : KindApbRead;
        stage_b_d.node  = apb_row_q;
        stage_b_d.port  = apb_port_q;
        stage_b_d.field = apb_field_q;
      end else begin
        stage_b_d.kind  = apb_write_i ? KindApbWrite : KindApbRead;
        stage_b_d.node  = apb_row_i;
        stage_b_d.port  = apb_port_i;
        stage_b_d.field = apb_field_i;
      end
    end else if (sweep_issue) begin
      stage_b_d.valid = 1'b1;
      stage_b_d.kind  = KindSweep;
      stage_b_d.node  = sweep_node_q;
      stage_b_d.epoch = sweep_epoch_q;
    end else if (op_issue) begin
      stage_b_d.valid = 1'b1;
      unique case (op_i.kind)
        MapWrite:     stage_b_d.kind = KindWrite;
        MapRowRead:   stage_b_d.kind = KindRowRead;
        MapOwedClear: stage_b_d.kind = KindOwedClear;
        default:      stage_b_d.kind = KindLookup;
      endcase
      stage_b_d.node               = op_i.row;
      stage_b_d.port               = op_i.port;
      stage_b_d.epoch              = op_i.epoch;
      stage_b_d.origin             = op_i.origin;
      stage_b_d.field.fault        = op_i.fault;
      stage_b_d.field.last_seq     = op_i.last_seq;
      stage_b_d.field.owed         = op_i.owed;
      stage_b_d.field.notice_epoch = op_i.epoch;
      stage_b_d.field.origin       = 1'b1;
      stage_b_d.clear              = op_i.clear;
    end else if (read_issue) begin
      stage_b_d.valid = 1'b1;
      stage_b_d.kind  = KindRead;
      stage_b_d.node  = read_row_i;
    end
  end

  // ram, every operation reads the whole row and a write writes it back
  logic ram_req;
  logic ram_we;
  row_t ram_addr;
  logic [StoredBits-1:0] ram_wdata;
  logic [StoredBits-1:0] ram_rdata;
  logic write_now;
  agr_map_row_t write_row;

  assign write_now = writes(stage_c_q.valid, stage_c_q.kind);

  always_comb begin
    if (reset_sweep_q) begin
      ram_req   = 1'b1;
      ram_we    = 1'b1;
      ram_addr  = reset_row_q;
      ram_wdata = '0;
    end else if (write_now) begin
      ram_req   = 1'b1;
      ram_we    = 1'b1;
      ram_addr  = stage_c_q.node[RowWidth-1:0];
      ram_wdata = StoredBits'(write_row);
    end else begin
      ram_req   = stage_b_d.valid;
      ram_we    = 1'b0;
      ram_addr  = stage_b_d.node[RowWidth-1:0];
      ram_wdata = StoredBits'(write_row);
    end
  end

  for (genvar c = 0; c < NumColumns; c++) begin : g_column
    agr_ram_1p #(
        .Depth(Rows),
        .Width(ColumnWidth)
    ) u_ram (
        .clk_i  (clk_i),
        .req_i  (ram_req),
        .we_i   (ram_we),
        .addr_i (ram_addr),
        .wdata_i(ram_wdata[c*ColumnWidth+:ColumnWidth]),
        .rdata_o(ram_rdata[c*ColumnWidth+:ColumnWidth])
    );
  end

  // read data registered ahead of the merge
  agr_map_row_t read_row_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_b_q <= '0;
      stage_c_q <= '0;
    end else begin
      stage_b_q <= stage_b_d;
      stage_c_q <= stage_b_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (stage_b_q.valid) begin
      read_row_q <= ram_rdata[RowBits-1:0];
    end
  end

  // The operation issued one cycle earlier wrote its row after this one was read, so its written
  // row replaces the stale one. Nothing is issued in the cycle of a write, so the write before
  // that one was already in the RAM when this row was read.
  logic last_write_q;
  row_t last_row_q;
  agr_map_row_t last_data_q;
  logic forward;
  agr_map_row_t old_row;
  agr_map_field_t old_field;

  assign forward = last_write_q && last_row_q == stage_c_q.node[RowWidth-1:0];

  always_comb begin
    old_row   = forward ? last_data_q : read_row_q;
    old_field = '0;
    for (int p = 0; p < NumTorusPorts; p++) begin
      if (stage_c_q.port == PortWidth'(p)) begin
        old_field = old_row[p];
      end
    end
  end

  // merge
  always_comb begin
    write_row = old_row;
    for (int p = 0; p < NumTorusPorts; p++) begin
      unique case (stage_c_q.kind)
        KindSweep: begin
          if (committed(old_row[p].pending, old_row[p].epoch, stage_c_q.epoch)) begin
            write_row[p].pending = 1'b0;
          end
        end
        KindOwedClear: begin
          if (stage_c_q.clear[p]) begin
            write_row[p].owed = 1'b0;
          end
        end
        KindApbWrite: begin
          if (stage_c_q.port == PortWidth'(p)) begin
            write_row[p] = stage_c_q.field;
          end
        end
        KindWrite: begin
          if (stage_c_q.port == PortWidth'(p)) begin
            write_row[p] = merge_link(old_row[p], stage_c_q.epoch);
            if (stage_c_q.origin) begin
              write_row[p].origin       = 1'b1;
              write_row[p].notice_epoch = stage_c_q.field.notice_epoch;
              write_row[p].fault        = stage_c_q.field.fault;
              write_row[p].last_seq     = stage_c_q.field.last_seq;
              write_row[p].owed         = stage_c_q.field.owed;
            end
          end
        end
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_write_q <= 1'b0;
    end else begin
      last_write_q <= write_now;
    end
  end

  always_ff @(posedge clk_i) begin
    last_row_q  <= stage_c_q.node[RowWidth-1:0];
    last_data_q <= write_row;
  end

  // completion, in issue order
  logic c_field_kind;
  logic c_row_kind;
  logic op_done_q;
  logic apb_done_q;
  agr_map_field_t field_q;
  logic read_done_q;
  agr_map_row_t row_q;

  assign c_field_kind = stage_c_q.kind == KindWrite || stage_c_q.kind == KindLookup ||
      stage_c_q.kind == KindApbRead || stage_c_q.kind == KindApbWrite;
  assign c_row_kind = stage_c_q.kind == KindRowRead || stage_c_q.kind == KindOwedClear ||
      stage_c_q.kind == KindRead;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      op_done_q   <= 1'b0;
      apb_done_q  <= 1'b0;
      read_done_q <= 1'b0;
      field_q     <= '0;
    end else begin
      op_done_q <= stage_c_q.valid && (stage_c_q.kind == KindWrite ||
                                       stage_c_q.kind == KindLookup ||
                                       stage_c_q.kind == KindRowRead ||
                                       stage_c_q.kind == KindOwedClear);
      apb_done_q <= stage_c_q.valid &&
          (stage_c_q.kind == KindApbRead || stage_c_q.kind == KindApbWrite);
      read_done_q <= stage_c_q.valid && stage_c_q.kind == KindRead;
      if (stage_c_q.valid && c_field_kind) begin
        field_q <= old_field;
      end
    end
  end

  // one row register serves the controller and the compute unit, whose results never meet
  always_ff @(posedge clk_i) begin
    if (stage_c_q.valid && c_row_kind) begin
      row_q <= (stage_c_q.kind == KindOwedClear) ? write_row : old_row;
    end
  end

  assign op_done_o   = op_done_q;
  assign op_field_o  = field_q;
  assign op_row_o    = row_q;
  assign apb_done_o  = apb_done_q;
  assign apb_field_o = field_q;
  assign read_done_o = read_done_q;
  assign read_data_o = row_q;

  // last row of a sweep written, read by the proof harness
  logic sweep_row;
  logic sweep_finish;

  assign sweep_row = stage_c_q.valid && stage_c_q.kind == KindSweep;
  assign sweep_finish = sweep_row && !sweep_active_q &&
      !(stage_b_q.valid && stage_b_q.kind == KindSweep);

  // assertions
`ifndef SYNTHESIS
  initial begin
    assert (DepthLegal)
    else $fatal(1, "agr_link_map needs a power-of-two depth of 2 to 4096 rows");
  end

  localparam int unsigned OpLatency = 3;
  localparam int unsigned CountWidth = NodeWidth + 1;
  localparam int unsigned LinkPartWidth = 2 + EpochNumWidth;
  localparam int unsigned OriginPartWidth = MapFieldWidth - LinkPartWidth;

  typedef logic [LinkPartWidth-1:0] link_part_t;
  typedef logic [OriginPartWidth-1:0] origin_part_t;

  // each part reads only some bits of its argument
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic link_part_t link_part(agr_map_field_t field);
    return {field.down, field.pending, field.epoch};
  endfunction

  function automatic origin_part_t origin_part(agr_map_field_t field);
    return {field.owed, field.last_seq, field.fault, field.notice_epoch, field.origin};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  logic [CountWidth-1:0] sweep_count_q;
  logic [CountWidth-1:0] sweep_rows;
  agr_node_t sweep_prior_q;
  logic sweep_seen_q;
  logic apb_in_flight;
  logic c_write_op;
  logic c_clear_op;
  agr_map_field_t c_field;
  agr_map_field_t c_new_field;
  link_part_t c_link;
  link_part_t c_new_link;
  origin_part_t c_origin;
  origin_part_t c_new_origin;
  origin_part_t c_written_origin;
  logic c_older;

  assign sweep_rows = CountWidth'((32'(sweep_bound_q.x) + 1) * (32'(sweep_bound_q.y) + 1) *
                                  (32'(sweep_bound_q.z) + 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_count_q <= '0;
      sweep_prior_q <= '0;
      sweep_seen_q  <= 1'b0;
    end else if (sweep_start) begin
      sweep_count_q <= '0;
      sweep_seen_q  <= 1'b0;
    end else if (sweep_issue) begin
      sweep_count_q <= sweep_count_q + CountWidth'(1);
      sweep_prior_q <= sweep_node_q;
      sweep_seen_q  <= 1'b1;
    end
  end

  // every row as last written, to check the forwarding
  agr_map_row_t shadow_q[Rows];

  always_ff @(posedge clk_i) begin
    if (reset_sweep_q) begin
      shadow_q[reset_row_q] <= '0;
    end else if (write_now) begin
      shadow_q[stage_c_q.node[RowWidth-1:0]] <= write_row;
    end
  end

  assign apb_in_flight = (stage_b_q.valid && (stage_b_q.kind == KindApbRead ||
                                               stage_b_q.kind == KindApbWrite)) ||
      (stage_c_q.valid && (stage_c_q.kind == KindApbRead || stage_c_q.kind == KindApbWrite));
  assign c_write_op = stage_c_q.valid && stage_c_q.kind == KindWrite;
  assign c_clear_op = stage_c_q.valid && stage_c_q.kind == KindOwedClear;
  assign c_field = old_field;
  assign c_link = link_part(c_field);
  assign c_new_link = link_part(c_new_field);
  assign c_origin = origin_part(c_field);
  assign c_new_origin = origin_part(c_new_field);
  assign c_written_origin = {
    stage_c_q.field.owed, stage_c_q.field.last_seq, stage_c_q.field.fault, stage_c_q.epoch, 1'b1
  };
  assign c_older = epoch_ahead(c_field.epoch, stage_c_q.epoch);

  always_comb begin
    c_new_field = '0;
    for (int p = 0; p < NumTorusPorts; p++) begin
      if (stage_c_q.port == PortWidth'(p)) begin
        c_new_field = write_row[p];
      end
    end
  end

  default clocking @(posedge clk_i);
  endclocking

  // the reset only disables the checks, it is not sampled as data
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_ni);
  /* verilator lint_on SYNCASYNCNET */

  // handshakes
  a_op_held :
  assert property (op_valid_i && !op_ready_o |=> op_valid_i && $stable(op_i));
  a_op_port :
  assert property (op_valid_i && (op_i.kind == MapWrite || op_i.kind == MapLookup) |->
                   op_i.port < PortWidth'(NumTorusPorts));
  a_apb_port :
  assert property (apb_valid_i |-> apb_port_i < PortWidth'(NumTorusPorts));
  a_apb_one :
  assert property (apb_valid_i |-> !apb_pending_q && !apb_in_flight);
  a_apb_bound :
  assert property (apb_valid_i |-> ##[OpLatency:OpLatency+2] apb_done_o);
  a_apb_before_sweep :
  assert property (apb_any |-> !sweep_start);

  // in-order completion at a fixed latency
  a_op_done :
  assert property (op_issue |-> ##OpLatency op_done_o);
  a_op_done_issued :
  assert property (op_done_o |-> $past(op_issue, OpLatency));

  // row reads
  a_read_held :
  assert property (read_valid_i && !read_ready_o |=> read_valid_i && $stable(read_row_i));
  a_read_done :
  assert property (read_issue |-> ##OpLatency read_done_o);
  a_read_done_issued :
  assert property (read_done_o |-> $past(read_issue, OpLatency));
  a_read_or_op :
  assert property (!(read_issue && (op_issue || apb_issue || sweep_issue)));
  a_read_turn :
  assert property (read_valid_i && op_valid_i && shared_free |->
                   (read_turn_q ? read_issue : op_issue));
  a_no_read_in_sweep :
  assert property (sweep_busy_o |-> !read_ready_o);

  // sweeps
  a_no_op_in_sweep :
  assert property (sweep_busy_o |-> !op_ready_o);
  a_no_issue_in_reset_sweep :
  assert property (reset_sweep_q |-> !stage_b_d.valid);
  a_one_port :
  assert property (!(stage_b_d.valid && write_now));
  a_sweep_first_row :
  assert property (sweep_issue && !sweep_seen_q |-> sweep_node_q == '0);
  a_sweep_in_torus :
  assert property (sweep_issue |-> sweep_node_q.x <= sweep_bound_q.x &&
                   sweep_node_q.y <= sweep_bound_q.y && sweep_node_q.z <= sweep_bound_q.z);
  a_sweep_ascending :
  assert property (sweep_issue && sweep_seen_q |-> sweep_node_q > sweep_prior_q);
  a_sweep_all_rows :
  assert property (sweep_issue && sweep_last |-> sweep_count_q + CountWidth'(1) == sweep_rows);

  // every operation reads the row as last written, forwarded or not
  a_forwarded_row :
  assert property (stage_c_q.valid |-> old_row == shadow_q[stage_c_q.node[RowWidth-1:0]]);

  // results of the row operations
  a_row_read_data :
  assert property (stage_c_q.valid && stage_c_q.kind == KindRowRead |=>
                   op_done_o && op_row_o == $past(
      old_row
  ));
  a_owed_clear_data :
  assert property (c_clear_op |=> op_done_o && op_row_o == $past(write_row));

  // link part merge of a controller write
  a_merge_up :
  assert property (c_write_op && !c_field.down |-> c_new_link == {2'b11, stage_c_q.epoch});
  a_merge_committed :
  assert property (c_write_op && c_field.down && !c_field.pending |-> c_new_link == c_link);
  a_merge_same_epoch :
  assert property (c_write_op && c_field.down && c_field.pending && !c_older |->
                   c_new_link == c_link);
  a_merge_older :
  assert property (c_write_op && c_field.down && c_field.pending && c_older |->
                   c_new_link == {2'b11, stage_c_q.epoch});

  // origin part, written whole by the origin's write and kept by every other write
  a_origin_written :
  assert property (c_write_op && stage_c_q.origin |-> c_new_origin == c_written_origin);
  a_origin_kept :
  assert property (c_write_op && !stage_c_q.origin |-> c_new_origin == c_origin);

  // a sweep clears only pending bits of the committed epoch and older, an owed clear only owed
  // bits of its ports, and a field write leaves the other fields of its row
  for (genvar p = 0; p < NumTorusPorts; p++) begin : g_field_checks
    agr_epoch_t age;
    agr_map_field_t swept;
    agr_map_field_t owed_cleared;
    assign age = stage_c_q.epoch - old_row[p].epoch;

    always_comb begin
      swept = old_row[p];
      swept.pending = old_row[p].pending && age >= agr_epoch_t'(1 << (EpochNumWidth - 1));
      owed_cleared = old_row[p];
      owed_cleared.owed = 1'b0;
    end

    a_sweep_field :
    assert property (sweep_row |-> write_row[p] == swept);
    a_owed_clear_field :
    assert property (c_clear_op |->
                     write_row[p] == (stage_c_q.clear[p] ? owed_cleared : old_row[p]));
    a_other_fields :
    assert property (stage_c_q.valid && (stage_c_q.kind == KindWrite ||
                                         stage_c_q.kind == KindApbWrite) &&
                     stage_c_q.port != PortWidth'(p) |-> write_row[p] == old_row[p]);
  end

  a_reads_write_nothing :
  assert property (stage_c_q.valid && !write_now |-> write_row == old_row);

  a_outputs_known :
  assert property (!$isunknown(
      {sweep_busy_o, op_ready_o, op_done_o, apb_done_o, read_ready_o, read_done_o}
  ));

  cover_op_waits_sweep :
  cover property (op_valid_i && sweep_busy_o && !reset_sweep_q);
  cover_apb_beside_op :
  cover property (apb_issue && op_valid_i);
  cover_read_beside_op :
  cover property (read_issue && op_valid_i);
  cover_read_after_write :
  cover property (read_issue && stage_b_q.valid && stage_b_q.kind == KindWrite &&
                  stage_b_q.node == read_row_i);
  cover_owed_write_then_clear :
  cover property (c_clear_op && forward && $past(
      c_write_op && stage_c_q.origin && stage_c_q.field.owed
  ));
  cover_clear_then_write :
  cover property (c_write_op && forward && $past(c_clear_op));
  cover_commit_sweep_done :
  cover property (sweep_finish);

`endif
endmodule
