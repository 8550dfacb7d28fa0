module agr_router
  import agr_pkg::*;
#(
    parameter agr_cfg_t Cfg = AgrDefaultCfg,
    parameter type phy_req_t = agr_phy_req_t,
    parameter type phy_rsp_t = agr_phy_rsp_t,
    parameter type axis_req_t = agr_axis_req_t,
    parameter type axis_rsp_t = agr_axis_rsp_t,
    parameter type axi_req_t = agr_axi_req_t,
    parameter type axi_rsp_t = agr_axi_rsp_t,
    parameter type apb_req_t = agr_apb_req_t,
    parameter type apb_rsp_t = agr_apb_rsp_t
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    output phy_req_t  [NumTorusPorts-1:0] phy_tx_o,
    input  phy_rsp_t  [NumTorusPorts-1:0] phy_rx_i,
    input  axis_req_t                     inject_req_i,
    output axis_rsp_t                     inject_rsp_o,
    output axis_req_t                     eject_req_o,
    input  axis_rsp_t                     eject_rsp_i,
    output axi_req_t                      ring_req_o,
    input  axi_rsp_t                      ring_rsp_i,
    input  apb_req_t                      apb_req_i,
    output apb_rsp_t                      apb_rsp_o,
    output logic                          irq_o
);

  localparam int unsigned NumNodeCountSrcs = NumTorusPorts + 3;
  localparam int unsigned NodeCountSrcInject = NumTorusPorts;
  localparam int unsigned NodeCountSrcEject = NumTorusPorts + 1;
  localparam int unsigned NodeCountSrcDrain = NumTorusPorts + 2;
  localparam int unsigned RingPtrWidth = 16;

  // reset
  logic rst_n;

  agr_reset_sync u_reset_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // configuration and status
  agr_csr_cfg_t cfg;
  logic [NumTorusPorts-1:0] retrain;
  agr_link_status_t [NumTorusPorts-1:0] link_status;
  logic [NumTorusPorts-1:0] live_ports;
  logic [NumTorusPorts-1:0] link_up;

  logic [NumTorusPorts-1:0] fault_declare;

  for (genvar p = 0; p < NumTorusPorts; p++) begin : g_live
    localparam int unsigned Dim = p / 2;
    assign link_up[p] = link_status[p].up;
    assign live_ports[p] = link_status[p].up && cfg.link_enable[p] &&
        cfg.dim_last[CoordWidth*Dim+:CoordWidth] != '0;
  end

  // between the reconfiguration controller, the links, the inputs, injection and drain
  agr_window_t window;
  agr_window_t controller_window;
  logic [NumTorusPorts:0] heard;
  logic declared;
  logic second_epoch;
  logic flood_busy;
  logic [Cfg.CounterWidth-1:0] deferred_count;
  logic [NumTorusPorts-1:0] link_declare;
  logic [NumTorusPorts-1:0] far_notice;
  logic [NumTorusPorts-1:0][SeqWidth-1:0] far_seq;
  logic reinject_valid;
  agr_flit_t reinject_flit;
  logic reinject_ready;

  // tables
  agr_table_read_t [NumTableCopies-1:0] table_read;
  agr_table_entry_t [NumTableCopies-1:0][1:0] table_entry;
  agr_table_state_t table_state;
  agr_table_state_t [NumTableCopies-1:0] copy_table_state;
  agr_epoch_t active_epoch;
  logic active_valid;
  agr_table_write_t table_write;
  logic table_begin;
  agr_epoch_t table_begin_epoch;
  logic table_dirs_valid;
  logic [NumTorusPorts-1:0] table_dirs;
  logic table_finish;
  logic table_commit;
  agr_epoch_t table_commit_epoch;
  logic table_commit_done;
  agr_epoch_t table_commit_done_epoch;
  logic table_begin_done;
  agr_epoch_t table_begin_done_epoch;
  logic table_commit_refused;
  logic table_begin_refused;
  logic table_readback;
  logic [NodeWidth-2:0] table_readback_pair;
  logic table_readback_valid;
  agr_table_entry_t [1:0] table_readback_entry;

  // table compute unit
  logic compute_start;
  agr_epoch_t compute_start_epoch;
  agr_compute_status_t compute_status;
  logic compute_begin;
  agr_epoch_t compute_begin_epoch;
  logic compute_dirs_valid;
  logic [NumTorusPorts-1:0] compute_dirs;
  agr_table_write_t compute_write;
  logic compute_finish;
  logic map_read_valid;
  logic map_read_ready;
  agr_node_t map_read_row;
  logic map_read_done;
  agr_map_row_t map_read_data;
  logic map_op_issue;

  // link map
  logic map_op_valid;
  agr_map_op_t map_op;
  logic map_op_ready;
  logic map_op_done;
  agr_map_field_t map_op_field;
  agr_map_row_t map_op_row;
  logic raise_valid;
  agr_epoch_t raise_epoch;
  logic map_busy;
  logic map_valid;
  logic map_write;
  agr_node_t map_row;
  logic [PortWidth-1:0] map_port;
  agr_map_field_t map_write_field;
  logic map_done;
  agr_map_field_t map_read_field;

  // allocation and crossbar
  agr_alloc_req_t [NumPorts-1:0][NumVcs-1:0] alloc_req;
  agr_xbar_in_t [NumPorts-1:0] xbar_in;
  logic [NumTorusPorts-1:0] tx_valid;
  agr_flit_t [NumTorusPorts-1:0] tx_flit;
  logic [NumTorusPorts-1:0] tx_ready;
  logic [NumTorusPorts-1:0][NumVcs-1:0] tx_store_ok;
  logic [NumTorusPorts-1:0][NumVcs-1:0][FreedWidth-1:0] credit_return;
  logic [NumTorusPorts-1:0] credit_reset;
  logic eject_valid;
  agr_flit_t eject_flit;
  logic eject_credit;
  logic drain_valid;
  logic drain_credit;
  agr_flit_t drain_flit;
  agr_grant_t [NumPorts-1:0] grant;
  logic [NumTorusPorts-1:0] control_avail;

  // events and counters
  agr_event_t [NumEventSrcs-1:0] events;
  logic [NumEventSrcs-1:0] event_free;
  logic [NumTorusPorts-1:0][2:0] input_events_lost;
  logic eject_event_lost;
  logic [NumTorusPorts-1:0][NumEventKinds-1:0] input_events_due;
  logic [NumEventKinds-1:0] eject_events_due;
  logic [NumEventKinds-1:0] drain_events_due;
  logic [NumEventKinds-1:0] events_due;
  logic [NumPorts-1:0][NumPortCounters-1:0] port_count;
  logic [NumPortCounters-1:0] node_port_count;
  logic [NumPortCounters-1:0] service_port_count;
  logic [NumNodeCountSrcs-1:0][NumNodeCounters-1:0] node_count;

  // torus ports
  logic [NumTorusPorts-1:0] rx_valid;
  agr_flit_t [NumTorusPorts-1:0] rx_flit;
  agr_table_read_t [NumTorusPorts-1:0] lookahead;
  logic [NumTorusPorts-1:0][NumVcs-1:0] rx_freed;
  logic [NumTorusPorts-1:0] rx_empty;
  logic [NumTorusPorts-1:0][NumVcs-1:0] rx_poison;
  logic [NumTorusPorts-1:0] link_down;

  logic [NumTorusPorts-1:0][SeqWidth-1:0] last_rx_seq;
  logic [NumTorusPorts-1:0] user_out;
  logic [NumTorusPorts-1:0] control_valid;
  agr_flit_t [NumTorusPorts-1:0] control_flit;

  for (genvar p = 0; p < NumTorusPorts; p++) begin : g_port
    agr_link #(
        .Cfg      (Cfg),
        .Port     (p),
        .phy_req_t(phy_req_t),
        .phy_rsp_t(phy_rsp_t)
    ) u_link (
        .clk_i          (clk_i),
        .rst_ni         (rst_n),
        .phy_tx_o       (phy_tx_o[p]),
        .phy_rx_i       (phy_rx_i[p]),
        .cfg_i          (cfg),
        .enable_i       (cfg.link_enable[p]),
        .retrain_i      (retrain[p]),
        .declare_i      (link_declare[p]),
        .far_notice_i   (far_notice[p]),
        .far_seq_i      (far_seq[p]),
        .rx_valid_o     (rx_valid[p]),
        .rx_flit_o      (rx_flit[p]),
        .lookahead_o    (lookahead[p]),
        .rx_freed_i     (rx_freed[p]),
        .rx_empty_i     (rx_empty[p]),
        .rx_poison_i    (rx_poison[p]),
        .tx_valid_i     (tx_valid[p]),
        .tx_flit_i      (tx_flit[p]),
        .tx_ready_o     (tx_ready[p]),
        .tx_store_ok_o  (tx_store_ok[p]),
        .credit_return_o(credit_return[p]),
        .credit_reset_o (credit_reset[p]),
        .status_o       (link_status[p]),
        .down_o         (link_down[p]),
        .last_rx_seq_o  (last_rx_seq[p]),
        .count_o        (port_count[p]),
        .user_out_o     (user_out[p]),
        .event_o        (events[EventSrcLink+p])
    );

    agr_input_unit #(
        .Cfg (Cfg),
        .Port(p)
    ) u_input (
        .clk_i          (clk_i),
        .rst_ni         (rst_n),
        .cfg_i          (cfg),
        .live_ports_i   (live_ports),
        .rx_valid_i     (rx_valid[p]),
        .rx_flit_i      (rx_flit[p]),
        .lookahead_i    (lookahead[p]),
        .rx_freed_o     (rx_freed[p]),
        .empty_o        (rx_empty[p]),
        .poison_o       (rx_poison[p]),
        .link_down_i    (link_down[p]),
        .table_read_o   (table_read[p]),
        .table_entry_i  (table_entry[p]),
        .table_state_i  (copy_table_state[p]),
        .window_i       (window),
        .alloc_req_o    (alloc_req[p]),
        .grant_i        (grant[p]),
        .xbar_o         (xbar_in[p]),
        .control_valid_o(control_valid[p]),
        .control_flit_o (control_flit[p]),
        .control_keep_i (1'b0),
        .control_ports_i('0),
        .event_o        (events[EventSrcInput+p]),
        .event_ready_i  (event_free[EventSrcInput+p]),
        .event_lost_o   (input_events_lost[p]),
        .event_due_o    (input_events_due[p]),
        .count_o        (node_count[p])
    );
  end

  // node port, injection and ejection
  agr_alloc_req_t inject_alloc_req;

  agr_inject #(
      .Cfg       (Cfg),
      .axis_req_t(axis_req_t),
      .axis_rsp_t(axis_rsp_t)
  ) u_inject (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .cfg_i           (cfg),
      .req_i           (inject_req_i),
      .rsp_o           (inject_rsp_o),
      .enable_i        (1'b1),
      .window_i        (window),
      .reinject_valid_i(reinject_valid),
      .reinject_flit_i (reinject_flit),
      .reinject_ready_o(reinject_ready),
      .live_ports_i    (live_ports),
      .table_read_o    (table_read[PortNode]),
      .table_entry_i   (table_entry[PortNode]),
      .table_state_i   (copy_table_state[PortNode]),
      .alloc_req_o     (inject_alloc_req),
      .grant_i         (grant[PortNode]),
      .xbar_o          (xbar_in[PortNode]),
      .event_o         (events[EventSrcInject]),
      .count_o         (node_count[NodeCountSrcInject])
  );

  agr_eject #(
      .Cfg       (Cfg),
      .axis_req_t(axis_req_t),
      .axis_rsp_t(axis_rsp_t)
  ) u_eject (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .valid_i      (eject_valid),
      .flit_i       (eject_flit),
      .credit_o     (eject_credit),
      .req_o        (eject_req_o),
      .rsp_i        (eject_rsp_i),
      .event_o      (events[EventSrcEject]),
      .event_ready_i(event_free[EventSrcEject]),
      .event_lost_o (eject_event_lost),
      .event_due_o  (eject_events_due),
      .count_o      (node_count[NodeCountSrcEject])
  );

  assign alloc_req[PortNode][0] = inject_alloc_req;
  assign alloc_req[PortNode][NumVcs-1:1] = '0;

  // service port, the reconfiguration controller on input 7
  logic [4:0] control_events_dropped;

  agr_reconfig #(
      .Cfg(Cfg)
  ) u_reconfig (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .cfg_i          (cfg),
      .active_epoch_i (active_epoch),
      .active_valid_i (active_valid),
      .raise_valid_i  (raise_valid),
      .raise_epoch_i  (raise_epoch),
      .live_ports_i   (live_ports),
      .link_status_i  (link_status),
      .link_down_i    (link_down),
      .last_rx_seq_i  (last_rx_seq),
      .fault_declare_i(fault_declare),
      .link_declare_o (link_declare),
      .far_notice_o   (far_notice),
      .far_seq_o      (far_seq),
      .control_valid_i(control_valid),
      .control_flit_i (control_flit),
      .control_avail_i(control_avail),
      .alloc_req_o    (alloc_req[PortService][0]),
      .grant_i        (grant[PortService]),
      .xbar_o         (xbar_in[PortService]),
      .map_op_valid_o (map_op_valid),
      .map_op_ready_i (map_op_ready),
      .map_op_o       (map_op),
      .map_op_done_i  (map_op_done),
      .map_op_field_i (map_op_field),
      .map_op_row_i   (map_op_row),
      .window_o       (controller_window),
      .heard_o        (heard),
      .declared_o     (declared),
      .second_epoch_o (second_epoch),
      .flood_busy_o   (flood_busy),
      .event_o        (events[EventSrcControl]),
      .event_ready_i  (event_free[EventSrcControl]),
      .event_lost_o   (control_events_dropped),
      .deferred_o     (deferred_count)
  );

  assign alloc_req[PortService][NumVcs-1:1] = '0;

  // protocol selector, between the controller and the units that read the window
  logic [NumTorusPorts:0] load;
  agr_select_status_t select_status;
  logic select_event_lost;

  assign load = {eject_req_o.tvalid && eject_rsp_i.tready, user_out};

  agr_proto_select u_proto_select (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .cfg_i         (cfg),
      .load_i        (load),
      .window_i      (controller_window),
      .heard_i       (heard),
      .declared_i    (declared),
      .second_epoch_i(second_epoch),
      .window_o      (window),
      .status_o      (select_status),
      .event_o       (events[EventSrcSelect]),
      .event_ready_i (event_free[EventSrcSelect]),
      .event_lost_o  (select_event_lost)
  );

  // drain unit
  logic [AxiAddrWidth-1:0] ring_base;
  logic [RingPtrWidth-1:0] ring_slots;
  logic [RingPtrWidth-1:0] ring_write_ptr;
  logic [RingPtrWidth-1:0] ring_read_ptr;
  logic [ApbDataWidth-1:0] drain_status;
  logic [2:0] drain_events_lost;

  agr_drain #(
      .Cfg      (Cfg),
      .axi_req_t(axi_req_t),
      .axi_rsp_t(axi_rsp_t)
  ) u_drain (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .cfg_i           (cfg),
      .valid_i         (drain_valid),
      .flit_i          (drain_flit),
      .credit_o        (drain_credit),
      .ring_base_i     (ring_base),
      .ring_slots_i    (ring_slots),
      .ring_write_ptr_o(ring_write_ptr),
      .ring_read_ptr_o (ring_read_ptr),
      .reinject_valid_o(reinject_valid),
      .reinject_flit_o (reinject_flit),
      .reinject_ready_i(reinject_ready),
      .status_o        (drain_status),
      .req_o           (ring_req_o),
      .rsp_i           (ring_rsp_i),
      .event_o         (events[EventSrcDrain]),
      .event_ready_i   (event_free[EventSrcDrain]),
      .event_lost_o    (drain_events_lost),
      .event_due_o     (drain_events_due),
      .count_o         (node_count[NodeCountSrcDrain])
  );

  // drained and discarded packets are counted where they leave their input, so the
  // service port only counts their flits
  always_comb begin
    node_port_count = '0;
    node_port_count[PortCountFlitIn] = xbar_in[PortNode].valid;
    node_port_count[PortCountFlitOut] = eject_valid;
    service_port_count = '0;
    service_port_count[PortCountFlitOut] = drain_valid;
  end

  assign port_count[PortNode] = node_port_count;
  assign port_count[PortService] = service_port_count;

  // switch
  agr_switch #(
      .Cfg(Cfg)
  ) u_switch (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .cfg_i          (cfg),
      .live_ports_i   (live_ports),
      .link_up_i      (link_up),
      .alloc_req_i    (alloc_req),
      .grant_o        (grant),
      .xbar_i         (xbar_in),
      .tx_valid_o     (tx_valid),
      .tx_flit_o      (tx_flit),
      .tx_ready_i     (tx_ready),
      .tx_store_ok_i  (tx_store_ok),
      .credit_return_i(credit_return),
      .credit_reset_i (credit_reset),
      .eject_valid_o  (eject_valid),
      .eject_flit_o   (eject_flit),
      .eject_credit_i (eject_credit),
      .drain_valid_o  (drain_valid),
      .drain_flit_o   (drain_flit),
      .drain_credit_i (drain_credit),
      .control_avail_o(control_avail)
  );

  // table manager
  agr_table_mgr #(
      .Cfg(Cfg)
  ) u_table_mgr (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .read_i             (table_read),
      .entry_o            (table_entry),
      .state_o            (table_state),
      .copy_state_o       (copy_table_state),
      .active_epoch_o     (active_epoch),
      .active_valid_o     (active_valid),
      .write_i            (table_write),
      .begin_i            (table_begin),
      .begin_epoch_i      (table_begin_epoch),
      .dirs_valid_i       (table_dirs_valid),
      .dirs_i             (table_dirs),
      .finish_i           (table_finish),
      .unit_write_i       (compute_write),
      .unit_begin_i       (compute_begin),
      .unit_begin_epoch_i (compute_begin_epoch),
      .unit_dirs_valid_i  (compute_dirs_valid),
      .unit_dirs_i        (compute_dirs),
      .unit_finish_i      (compute_finish),
      .commit_i           (table_commit),
      .commit_epoch_i     (table_commit_epoch),
      .commit_done_o      (table_commit_done),
      .commit_done_epoch_o(table_commit_done_epoch),
      .begin_done_o       (table_begin_done),
      .begin_done_epoch_o (table_begin_done_epoch),
      .commit_refused_o   (table_commit_refused),
      .begin_refused_o    (table_begin_refused),
      .readback_i         (table_readback),
      .readback_pair_i    (table_readback_pair),
      .readback_valid_o   (table_readback_valid),
      .readback_o         (table_readback_entry),
      .event_o            (events[EventSrcTable])
  );

  // table compute unit
  assign map_op_issue = map_op_valid && map_op_ready;

  agr_table_compute #(
      .Cfg(Cfg)
  ) u_table_compute (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .node_i             (cfg.node),
      .dim_last_i         (cfg.dim_last),
      .start_i            (compute_start),
      .start_epoch_i      (compute_start_epoch),
      .table_state_i      (table_state),
      .commit_done_i      (table_commit_done),
      .commit_done_epoch_i(table_commit_done_epoch),
      .begin_o            (compute_begin),
      .begin_epoch_o      (compute_begin_epoch),
      .dirs_valid_o       (compute_dirs_valid),
      .dirs_o             (compute_dirs),
      .write_o            (compute_write),
      .finish_o           (compute_finish),
      .map_read_valid_o   (map_read_valid),
      .map_read_ready_i   (map_read_ready),
      .map_read_row_o     (map_read_row),
      .map_read_done_i    (map_read_done),
      .map_read_data_i    (map_read_data),
      .map_sweep_busy_i   (map_busy),
      .map_op_issue_i     (map_op_issue),
      .map_op_i           (map_op),
      .status_o           (compute_status),
      .event_o            (events[EventSrcCompute])
  );

  // link map
  assign raise_valid = table_begin_done;
  assign raise_epoch = table_begin_done_epoch;

  agr_link_map #(
      .Cfg     (Cfg),
      .map_op_t(agr_map_op_t)
  ) u_link_map (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .dim_last_i    (cfg.dim_last),
      .commit_i      (table_commit_done),
      .commit_epoch_i(table_commit_done_epoch),
      .sweep_busy_o  (map_busy),
      .op_valid_i    (map_op_valid),
      .op_ready_o    (map_op_ready),
      .op_i          (map_op),
      .op_done_o     (map_op_done),
      .op_field_o    (map_op_field),
      .op_row_o      (map_op_row),
      .apb_valid_i   (map_valid),
      .apb_write_i   (map_write),
      .apb_row_i     (map_row),
      .apb_port_i    (map_port),
      .apb_field_i   (map_write_field),
      .apb_done_o    (map_done),
      .apb_field_o   (map_read_field),
      .read_valid_i  (map_read_valid),
      .read_ready_o  (map_read_ready),
      .read_row_i    (map_read_row),
      .read_done_o   (map_read_done),
      .read_data_o   (map_read_data)
  );

  // registers
  always_comb begin
    events_due = eject_events_due | drain_events_due;
    for (int p = 0; p < NumTorusPorts; p++) begin
      events_due = events_due | input_events_due[p];
    end
  end

  agr_csr #(
      .Cfg      (Cfg),
      .apb_req_t(apb_req_t),
      .apb_rsp_t(apb_rsp_t)
  ) u_csr (
      .clk_i                 (clk_i),
      .rst_ni                (rst_n),
      .apb_req_i             (apb_req_i),
      .apb_rsp_o             (apb_rsp_o),
      .cfg_o                 (cfg),
      .retrain_o             (retrain),
      .fault_declare_o       (fault_declare),
      .link_status_i         (link_status),
      .table_write_o         (table_write),
      .table_begin_o         (table_begin),
      .table_begin_epoch_o   (table_begin_epoch),
      .table_dirs_valid_o    (table_dirs_valid),
      .table_dirs_o          (table_dirs),
      .table_finish_o        (table_finish),
      .table_commit_o        (table_commit),
      .table_commit_epoch_o  (table_commit_epoch),
      .table_commit_done_i   (table_commit_done),
      .table_commit_refused_i(table_commit_refused),
      .table_begin_refused_i (table_begin_refused),
      .table_readback_o      (table_readback),
      .table_readback_pair_o (table_readback_pair),
      .table_readback_valid_i(table_readback_valid),
      .table_readback_i      (table_readback_entry),
      .table_state_i         (table_state),
      .compute_start_o       (compute_start),
      .compute_start_epoch_o (compute_start_epoch),
      .compute_status_i      (compute_status),
      .map_busy_i            (map_busy),
      .map_valid_o           (map_valid),
      .map_write_o           (map_write),
      .map_row_o             (map_row),
      .map_port_o            (map_port),
      .map_field_o           (map_write_field),
      .map_done_i            (map_done),
      .map_field_i           (map_read_field),
      .event_i               (events),
      .event_dropped_i       (control_events_dropped),
      .drain_event_lost_i    (drain_events_lost),
      .select_event_lost_i   (select_event_lost),
      .input_event_lost_i    (input_events_lost),
      .eject_event_lost_i    (eject_event_lost),
      .event_due_i           (events_due),
      .select_status_i       (select_status),
      .event_free_o          (event_free),
      .window_i              (window),
      .flood_busy_i          (flood_busy),
      .deferred_i            (deferred_count),
      .port_count_i          (port_count),
      .node_count_i          (node_count),
      .ring_base_o           (ring_base),
      .ring_slots_o          (ring_slots),
      .ring_write_ptr_i      (ring_write_ptr),
      .ring_read_ptr_i       (ring_read_ptr),
      .drain_status_i        (drain_status),
      .irq_o                 (irq_o)
  );

  // assertions
`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking

  // the synchronized reset only disables the checks here
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_n);
  /* verilator lint_on SYNCASYNCNET */

  assert property (grant[PortNode].valid |-> grant[PortNode].vc == '0)
  else $error("agr_router: grant to a node input channel other than 0");

  assert property ((live_ports & ~cfg.link_enable) == '0)
  else $error("agr_router: a disabled port is live");

  assert property (eject_valid |-> !$isunknown(eject_flit.ftype))
  else $error("agr_router: ejected flit of unknown type");

  // the controller and the selector offer an entry only when its holding register can take
  // it, and the other sources of the inputs, ejection and drain units keep it until then
  for (genvar source = 0; source < NumEventSrcs; source++) begin : g_event_check
    if (EventReadyFirstSources[source]) begin : g_ready_first
      assert property (events[source].valid |-> event_free[source])
      else $error("agr_router: event of source %0d offered to a full holding register", source);
    end else if (EventHeldSources[source]) begin : g_held
      assert property (events[source].valid && !event_free[source] |=> $stable(events[source]))
      else $error("agr_router: event of source %0d changed before the log took it", source);
    end
  end
`endif

endmodule
