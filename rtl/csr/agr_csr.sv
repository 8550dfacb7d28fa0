module agr_csr
  import agr_pkg::*;
#(
    parameter agr_cfg_t Cfg = AgrDefaultCfg,
    parameter type apb_req_t = agr_apb_req_t,
    parameter type apb_rsp_t = agr_apb_rsp_t,
    localparam int unsigned NumNodeCountSrcs = NumTorusPorts + 3,
    localparam int unsigned RingPtrWidth = 16
) (
    input  logic                                                            clk_i,
    input  logic                                                            rst_ni,
    // verilator lint_off UNUSEDSIGNAL
    // pprot is not checked, every access is allowed
    input  apb_req_t                                                        apb_req_i,
    // verilator lint_on UNUSEDSIGNAL
    output apb_rsp_t                                                        apb_rsp_o,
    output agr_csr_cfg_t                                                    cfg_o,
    output logic                [   NumTorusPorts-1:0]                      retrain_o,
    output logic                [   NumTorusPorts-1:0]                      fault_declare_o,
    input  agr_link_status_t    [   NumTorusPorts-1:0]                      link_status_i,
    output agr_table_write_t                                                table_write_o,
    output logic                                                            table_begin_o,
    output agr_epoch_t                                                      table_begin_epoch_o,
    output logic                                                            table_dirs_valid_o,
    output logic                [   NumTorusPorts-1:0]                      table_dirs_o,
    output logic                                                            table_finish_o,
    output logic                                                            table_commit_o,
    output agr_epoch_t                                                      table_commit_epoch_o,
    input  logic                                                            table_commit_done_i,
    input  logic                                                            table_commit_refused_i,
    input  logic                                                            table_begin_refused_i,
    output logic                                                            table_readback_o,
    output logic                [       NodeWidth-2:0]                      table_readback_pair_o,
    input  logic                                                            table_readback_valid_i,
    input  agr_table_entry_t    [                 1:0]                      table_readback_i,
    input  agr_table_state_t                                                table_state_i,
    output logic                                                            compute_start_o,
    output agr_epoch_t                                                      compute_start_epoch_o,
    input  agr_compute_status_t                                             compute_status_i,
    input  logic                                                            map_busy_i,
    output logic                                                            map_valid_o,
    output logic                                                            map_write_o,
    output agr_node_t                                                       map_row_o,
    output logic                [       PortWidth-1:0]                      map_port_o,
    output agr_map_field_t                                                  map_field_o,
    input  logic                                                            map_done_i,
    input  agr_map_field_t                                                  map_field_i,
    input  agr_event_t          [    NumEventSrcs-1:0]                      event_i,
    input  logic                [                 4:0]                      event_dropped_i,
    input  logic                [                 2:0]                      drain_event_lost_i,
    input  logic                                                            select_event_lost_i,
    // entries the inputs and the ejection unit could not queue, and the kinds that fell due there
    // and in the drain unit
    input  logic                [   NumTorusPorts-1:0][                2:0] input_event_lost_i,
    input  logic                                                            eject_event_lost_i,
    input  logic                [   NumEventKinds-1:0]                      event_due_i,
    input  agr_select_status_t                                              select_status_i,
    output logic                [    NumEventSrcs-1:0]                      event_free_o,
    input  agr_window_t                                                     window_i,
    input  logic                                                            flood_busy_i,
    input  logic                [Cfg.CounterWidth-1:0]                      deferred_i,
    input  logic                [        NumPorts-1:0][NumPortCounters-1:0] port_count_i,
    input  logic                [NumNodeCountSrcs-1:0][NumNodeCounters-1:0] node_count_i,
    output logic                [    AxiAddrWidth-1:0]                      ring_base_o,
    output logic                [    RingPtrWidth-1:0]                      ring_slots_o,
    input  logic                [    RingPtrWidth-1:0]                      ring_write_ptr_i,
    input  logic                [    RingPtrWidth-1:0]                      ring_read_ptr_i,
    input  logic                [    ApbDataWidth-1:0]                      drain_status_i,
    output logic                                                            irq_o
);

  localparam int unsigned DataWidth = ApbDataWidth;
  localparam int unsigned CounterWidth = Cfg.CounterWidth;
  localparam int unsigned LogCountWidth = $clog2(Cfg.EventDepth) + 1;
  localparam int unsigned LostWidth = 16;
  localparam int unsigned NumIrqs = NumEventKinds;
  localparam int unsigned RingBaseLow = 9;

  typedef logic [DataWidth-1:0] data_t;
  typedef logic [CounterWidth-1:0] counter_t;

  typedef enum logic [5:0] {
    SelNone,
    SelId,
    SelVersion,
    SelNode,
    SelTorusSize,
    SelProtocol,
    SelMisroute,
    SelBlocked,
    SelHeartbeat,
    SelLinkDown,
    SelAck,
    SelReplay,
    SelResend,
    SelRecovery,
    SelThrottle,
    SelLinkEnable,
    SelRetrain,
    SelFault,
    SelLinkStatus,
    SelTable,
    SelWindow,
    SelMap,
    SelDeferred,
    SelCompute,
    SelSelect,
    SelEventCount,
    SelEventPop,
    SelEventLost,
    SelEventData,
    SelIrqStatus,
    SelIrqEnable,
    SelPortCounter,
    SelNodeCounter,
    SelRingBaseLo,
    SelRingBaseHi,
    SelRingSize,
    SelRingWrite,
    SelRingRead,
    SelDrainHighWater,
    SelDrainStatus
  } sel_e;

  typedef struct packed {
    sel_e       sel;
    logic [2:0] port;
    logic [2:0] index;
  } decode_t;

  // address decode
  function automatic decode_t decode(logic [ApbAddrWidth-1:0] address);
    decode_t result;
    result = '{sel: SelNone, port: '0, index: '0};
    unique case (address)
      RegId:              result.sel = SelId;
      RegVersion:         result.sel = SelVersion;
      RegNode:            result.sel = SelNode;
      RegTorusSize:       result.sel = SelTorusSize;
      RegProtocol:        result.sel = SelProtocol;
      RegMisrouteLimit:   result.sel = SelMisroute;
      RegBlockedTimeout:  result.sel = SelBlocked;
      RegHeartbeat:       result.sel = SelHeartbeat;
      RegLinkDownTimeout: result.sel = SelLinkDown;
      RegAckTimeout:      result.sel = SelAck;
      RegReplayLimit:     result.sel = SelReplay;
      RegResendTimeout:   result.sel = SelResend;
      RegRecoveryTimeout: result.sel = SelRecovery;
      RegThrottle:        result.sel = SelThrottle;
      RegLinkEnable:      result.sel = SelLinkEnable;
      RegLinkRetrain:     result.sel = SelRetrain;
      RegFaultDeclare:    result.sel = SelFault;
      RegTableCtrl, RegTableDirs, RegTableAddr, RegTableData, RegCommit, RegTableStatus,
          RegTableEpoch: begin
        result.sel   = SelTable;
        result.index = address[4:2];
      end
      RegWindow:          result.sel = SelWindow;
      RegDeferred:        result.sel = SelDeferred;
      RegMapAddr, RegMapData, RegMapStatus: begin
        result.sel   = SelMap;
        result.index = address[4:2];
      end
      RegTableSource, RegComputeStart, RegComputeStatus, RegComputeNodes, RegComputeCycles,
          RegComputeSignature: begin
        result.sel   = SelCompute;
        result.index = address[4:2];
      end
      RegLoadInterval, RegLoadMedium, RegLoadHigh, RegSeverityThreshold, RegProtocolPolicy,
          RegSelectStatus: begin
        result.sel   = SelSelect;
        result.index = address[4:2];
      end
      RegEventCount:      result.sel = SelEventCount;
      RegEventPop:        result.sel = SelEventPop;
      RegEventLost:       result.sel = SelEventLost;
      RegIrqStatus:       result.sel = SelIrqStatus;
      RegIrqEnable:       result.sel = SelIrqEnable;
      RegRing:            result.sel = SelRingBaseLo;
      RegRing + 16'h4:    result.sel = SelRingBaseHi;
      RegRing + 16'h8:    result.sel = SelRingSize;
      RegRing + 16'hC:    result.sel = SelRingWrite;
      RegRing + 16'h10:   result.sel = SelRingRead;
      RegDrainHighWater:  result.sel = SelDrainHighWater;
      RegDrainStatus:     result.sel = SelDrainStatus;
      default:            result.sel = SelNone;
    endcase

    // indexed groups, word aligned only
    if (address[1:0] == 2'b00) begin
      if (address[15:5] == RegLinkStatus[15:5] && address[4:2] < 3'(NumTorusPorts)) begin
        result.sel  = SelLinkStatus;
        result.port = address[4:2];
      end
      if (address[15:4] == RegEventData[15:4]) begin
        result.sel   = SelEventData;
        result.index = {1'b0, address[3:2]};
      end
      if (address[15:8] == RegPortCounters[15:8] && address[4:2] < 3'(NumPortCounters)) begin
        result.sel   = SelPortCounter;
        result.port  = address[7:5];
        result.index = address[4:2];
      end
      if (address[15:5] == RegNodeCounters[15:5] && address[4:2] < 3'(NumNodeCounters)) begin
        result.sel   = SelNodeCounter;
        result.index = address[4:2];
      end
    end
    return result;
  endfunction

  logic ready_q;
  decode_t decode_q;
  logic strobe_error_q;
  logic log_nonempty_q;

  logic access;
  logic transfer_done;
  logic write_done;
  logic slave_error;
  logic pready;
  data_t wdata;
  data_t rdata;

  // table access
  logic table_read;
  logic table_access;
  logic table_error;
  logic table_wait;
  data_t table_rdata;

  // configuration
  agr_node_t node_q;
  agr_node_t dim_last_q;
  agr_protocol_e protocol_q;
  logic protocol_auto_q;
  logic [MisrouteWidth-1:0] misroute_q;
  logic [TimeoutWidth-1:0] blocked_q;
  logic [TimeoutWidth-1:0] heartbeat_q;
  logic [TimeoutWidth-1:0] link_down_q;
  logic [TimeoutWidth-1:0] ack_q;
  logic [3:0] replay_q;
  logic [TimeoutWidth-1:0] resend_q;
  logic [TimeoutWidth-1:0] recovery_q;
  logic [TimeoutWidth-1:0] throttle_rate_q;
  logic [TimeoutWidth-1:0] throttle_burst_q;
  logic [NumTorusPorts-1:0] link_enable_q;
  logic [AxiAddrWidth-1:RingBaseLow] ring_base_q;
  logic [RingPtrWidth-1:0] ring_slots_q;
  logic [TimeoutWidth-1:0] drain_high_water_q;

  // link strobes
  logic [NumTorusPorts-1:0] retrain_q;
  logic [NumTorusPorts-1:0] fault_q;

  // counters
  counter_t [NumPorts-1:0][NumPortCounters-1:0] port_counter;
  counter_t [NumNodeCounters-1:0] node_counter;

  // event log
  logic log_pop;
  logic lost_clear;
  logic [LogCountWidth-1:0] log_count;
  data_t [3:0] log_entry;
  logic [LostWidth-1:0] lost_count;
  logic lost;

  // interrupts
  logic [NumIrqs-1:0] irq_status_q;
  logic [NumIrqs-1:0] irq_enable_q;
  logic [NumIrqs-1:0] irq_set;
  logic irq_q;

  // bus phases
  assign access = apb_req_i.psel && apb_req_i.penable;
  assign wdata = apb_req_i.pwdata;
  assign transfer_done = access && pready;
  assign write_done = transfer_done && apb_req_i.pwrite && !slave_error;
  assign table_read = access && ready_q && !apb_req_i.pwrite && !slave_error;
  assign table_access = access && ready_q && !slave_error;

  // the decode is taken in every selected cycle, so a setup phase during reset is covered
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
      decode_q <= '{sel: SelNone, port: '0, index: '0};
      strobe_error_q <= 1'b0;
      log_nonempty_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
      if (apb_req_i.psel) begin
        decode_q <= decode(apb_req_i.paddr);
        strobe_error_q <= apb_req_i.pwrite && apb_req_i.pstrb != '1;
        log_nonempty_q <= log_count != '0;
      end
    end
  end

  assign slave_error = decode_q.sel == SelNone || strobe_error_q || table_error;

  // a table data read waits for the table manager, and a map data access for the map
  assign pready = ready_q && !table_wait;

  // register writes
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      node_q <= '0;
      dim_last_q <= '0;
      protocol_q <= ProtocolUdSel;
      protocol_auto_q <= 1'b0;
      misroute_q <= MisrouteWidth'(2);
      blocked_q <= TimeoutWidth'(32);
      heartbeat_q <= TimeoutWidth'(32);
      link_down_q <= TimeoutWidth'(1024);
      ack_q <= TimeoutWidth'(128);
      replay_q <= 4'd8;
      resend_q <= TimeoutWidth'(256);
      recovery_q <= TimeoutWidth'(4096);
      throttle_rate_q <= TimeoutWidth'(16);
      throttle_burst_q <= TimeoutWidth'(4);
      link_enable_q <= '1;
      ring_base_q <= '0;
      ring_slots_q <= '0;
      drain_high_water_q <= TimeoutWidth'(2048);
      irq_enable_q <= '0;
    end else if (write_done) begin
      unique case (decode_q.sel)
        SelNode:           node_q <= wdata[NodeWidth-1:0];
        SelTorusSize:      dim_last_q <= wdata[NodeWidth-1:0];
        SelProtocol: begin
          protocol_q      <= agr_protocol_e'(wdata[1:0]);
          protocol_auto_q <= wdata[4];
        end
        SelMisroute:       misroute_q <= wdata[MisrouteWidth-1:0];
        SelBlocked:        blocked_q <= wdata[TimeoutWidth-1:0];
        SelHeartbeat:      heartbeat_q <= wdata[TimeoutWidth-1:0];
        SelLinkDown:       link_down_q <= wdata[TimeoutWidth-1:0];
        SelAck:            ack_q <= wdata[TimeoutWidth-1:0];
        SelReplay:         replay_q <= wdata[3:0];
        SelResend:         resend_q <= wdata[TimeoutWidth-1:0];
        SelRecovery:       recovery_q <= wdata[TimeoutWidth-1:0];
        SelLinkEnable:     link_enable_q <= wdata[NumTorusPorts-1:0];
        SelIrqEnable:      irq_enable_q <= wdata[NumIrqs-1:0];
        SelRingBaseLo:     ring_base_q[31:RingBaseLow] <= wdata[31:RingBaseLow];
        SelRingBaseHi:     ring_base_q[AxiAddrWidth-1:32] <= wdata[AxiAddrWidth-33:0];
        SelRingSize:       ring_slots_q <= wdata[RingPtrWidth-1:0];
        SelDrainHighWater: drain_high_water_q <= wdata[TimeoutWidth-1:0];
        SelThrottle: begin
          throttle_rate_q  <= wdata[TimeoutWidth-1:0];
          throttle_burst_q <= wdata[16+:TimeoutWidth];
        end
        default:           ;
      endcase
    end
  end

  // strobes, one cycle after the access phase
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retrain_q <= '0;
      fault_q   <= '0;
    end else begin
      retrain_q <= '0;
      fault_q   <= '0;
      if (write_done) begin
        unique case (decode_q.sel)
          SelRetrain: retrain_q <= wdata[NumTorusPorts-1:0];
          SelFault: fault_q <= wdata[NumTorusPorts-1:0];
          default: ;
        endcase
      end
    end
  end

  assign retrain_o = retrain_q;
  assign fault_declare_o = fault_q;

  // table access
  agr_csr_table u_table (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .select_i              (decode_q.sel == SelTable),
      .map_select_i          (decode_q.sel == SelMap),
      .compute_select_i      (decode_q.sel == SelCompute),
      .word_i                (decode_q.index),
      .write_i               (apb_req_i.pwrite),
      .wdata_i               (wdata),
      .read_i                (table_read),
      .access_i              (table_access),
      .write_done_i          (write_done),
      .error_o               (table_error),
      .wait_o                (table_wait),
      .rdata_o               (table_rdata),
      .table_write_o         (table_write_o),
      .table_begin_o         (table_begin_o),
      .table_begin_epoch_o   (table_begin_epoch_o),
      .table_dirs_valid_o    (table_dirs_valid_o),
      .table_dirs_o          (table_dirs_o),
      .table_finish_o        (table_finish_o),
      .table_commit_o        (table_commit_o),
      .table_commit_epoch_o  (table_commit_epoch_o),
      .table_commit_done_i   (table_commit_done_i),
      .table_commit_refused_i(table_commit_refused_i),
      .table_begin_refused_i (table_begin_refused_i),
      .table_readback_o      (table_readback_o),
      .table_readback_pair_o (table_readback_pair_o),
      .table_readback_valid_i(table_readback_valid_i),
      .table_readback_i      (table_readback_i),
      .table_state_i         (table_state_i),
      .window_open_i         (window_i.open),
      .compute_start_o       (compute_start_o),
      .compute_start_epoch_o (compute_start_epoch_o),
      .compute_status_i      (compute_status_i),
      .map_busy_i            (map_busy_i),
      .map_valid_o           (map_valid_o),
      .map_write_o           (map_write_o),
      .map_row_o             (map_row_o),
      .map_port_o            (map_port_o),
      .map_field_o           (map_field_o),
      .map_done_i            (map_done_i),
      .map_field_i           (map_field_i)
  );

  // protocol selector registers
  logic [LoadIntervalWidth-1:0] load_interval;
  logic [LoadCountWidth-1:0] load_medium;
  logic [LoadCountWidth-1:0] load_high;
  logic [NoticeCountWidth-1:0] severity_moderate;
  logic [NoticeCountWidth-1:0] severity_severe;
  agr_policy_t protocol_policy;
  data_t select_rdata;

  agr_csr_select u_select (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .select_i           (decode_q.sel == SelSelect),
      .word_i             (decode_q.index),
      .write_done_i       (write_done),
      .wdata_i            (wdata),
      .rdata_o            (select_rdata),
      .status_i           (select_status_i),
      .load_interval_o    (load_interval),
      .load_medium_o      (load_medium),
      .load_high_o        (load_high),
      .severity_moderate_o(severity_moderate),
      .severity_severe_o  (severity_severe),
      .protocol_policy_o  (protocol_policy)
  );

  // configuration out
  always_comb begin
    cfg_o = '0;
    cfg_o.node = node_q;
    cfg_o.dim_last = dim_last_q;
    cfg_o.protocol = protocol_q;
    cfg_o.misroute_limit = misroute_q;
    cfg_o.blocked_timeout = blocked_q;
    cfg_o.heartbeat = heartbeat_q;
    cfg_o.link_down_timeout = link_down_q;
    cfg_o.ack_timeout = ack_q;
    cfg_o.replay_limit = replay_q;
    cfg_o.resend_timeout = resend_q;
    cfg_o.recovery_timeout = recovery_q;
    cfg_o.throttle_rate = throttle_rate_q;
    cfg_o.throttle_burst = throttle_burst_q;
    cfg_o.link_enable = link_enable_q;
    cfg_o.drain_high_water = drain_high_water_q;
    cfg_o.protocol_auto = protocol_auto_q;
    cfg_o.load_interval = load_interval;
    cfg_o.load_medium = load_medium;
    cfg_o.load_high = load_high;
    cfg_o.severity_moderate = severity_moderate;
    cfg_o.severity_severe = severity_severe;
    cfg_o.protocol_policy = protocol_policy;
  end

  assign ring_base_o  = {ring_base_q, RingBaseLow'(0)};
  assign ring_slots_o = ring_slots_q;

  // counters
  agr_counters #(
      .Cfg(Cfg)
  ) u_counters (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .port_count_i  (port_count_i),
      .node_count_i  (node_count_i),
      .port_counter_o(port_counter),
      .node_counter_o(node_counter)
  );

  // event log
  logic [6:0] dropped;
  logic [6:0] input_dropped;

  assign log_pop = write_done && decode_q.sel == SelEventPop;
  assign lost_clear = write_done && decode_q.sel == SelEventLost;

  always_comb begin
    input_dropped = '0;
    for (int p = 0; p < NumTorusPorts; p++) begin
      input_dropped = input_dropped + 7'(input_event_lost_i[p]);
    end
  end

  assign dropped = 7'(event_dropped_i) + 7'(drain_event_lost_i) + 7'(select_event_lost_i) +
      7'(eject_event_lost_i) + input_dropped;

  agr_event_log #(
      .Cfg(Cfg)
  ) u_event_log (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .event_i     (event_i),
      .dropped_i   (dropped),
      .free_o      (event_free_o),
      .read_i      (apb_req_i.psel),
      .pop_i       (log_pop),
      .lost_clear_i(lost_clear),
      .count_o     (log_count),
      .entry_o     (log_entry),
      .lost_count_o(lost_count),
      .lost_o      (lost)
  );

  // Interrupts. The inputs, the ejection unit and the drain unit report the kinds of their
  // events in the cycle they fall due, because an entry can wait there for the log.
  always_comb begin
    irq_set = event_due_i;
    irq_set[0] = lost;
    for (int source = 0; source < NumEventSrcs; source++) begin
      for (int kind = 1; kind < NumIrqs; kind++) begin
        if (!EventHeldSources[source] && event_i[source].valid &&
            event_i[source].kind == agr_event_kind_e'(kind)) begin
          irq_set[kind] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q <= '0;
      irq_q <= 1'b0;
    end else begin
      if (write_done && decode_q.sel == SelIrqStatus) begin
        irq_status_q <= (irq_status_q & ~wdata[NumIrqs-1:0]) | irq_set;
      end else begin
        irq_status_q <= irq_status_q | irq_set;
      end
      irq_q <= |(irq_status_q & irq_enable_q);
    end
  end

  assign irq_o = irq_q;

  // read data, selected in the access phase from registers
  always_comb begin
    rdata = '0;
    unique case (decode_q.sel)
      SelId:                        rdata = AgrIdValue;
      SelVersion:                   rdata = AgrVersionValue;
      SelNode:                      rdata = data_t'(node_q);
      SelTorusSize:                 rdata = data_t'(dim_last_q);
      SelProtocol:                  rdata = data_t'({protocol_auto_q, 2'b00, protocol_q});
      SelMisroute:                  rdata = data_t'(misroute_q);
      SelBlocked:                   rdata = data_t'(blocked_q);
      SelHeartbeat:                 rdata = data_t'(heartbeat_q);
      SelLinkDown:                  rdata = data_t'(link_down_q);
      SelAck:                       rdata = data_t'(ack_q);
      SelReplay:                    rdata = data_t'(replay_q);
      SelResend:                    rdata = data_t'(resend_q);
      SelRecovery:                  rdata = data_t'(recovery_q);
      SelThrottle:                  rdata = {throttle_burst_q, throttle_rate_q};
      SelLinkEnable:                rdata = data_t'(link_enable_q);
      SelLinkStatus: begin
        for (int port = 0; port < NumTorusPorts; port++) begin
          if (decode_q.port == 3'(port)) begin
            rdata = data_t'({
              link_status_i[port].cause, link_status_i[port].training, link_status_i[port].up
            });
          end
        end
      end
      SelTable, SelMap, SelCompute: rdata = table_rdata;
      SelSelect:                    rdata = select_rdata;
      SelWindow: begin
        rdata[0] = window_i.open;
        rdata[1] = flood_busy_i;
        rdata[2] = window_i.pending_valid;
        rdata[5:4] = window_i.protocol;
        rdata[15:8] = window_i.pending;
      end
      SelDeferred:                  rdata = data_t'(deferred_i);
      SelEventCount:                rdata = data_t'(log_count);
      SelEventLost:                 rdata = data_t'(lost_count);
      SelEventData: begin
        if (log_nonempty_q) begin
          rdata = log_entry[decode_q.index[1:0]];
        end
      end
      SelIrqStatus:                 rdata = data_t'(irq_status_q);
      SelIrqEnable:                 rdata = data_t'(irq_enable_q);
      SelPortCounter: begin
        for (int port = 0; port < NumPorts; port++) begin
          for (int index = 0; index < NumPortCounters; index++) begin
            if (decode_q.port == 3'(port) && decode_q.index == 3'(index)) begin
              rdata = data_t'(port_counter[port][index]);
            end
          end
        end
      end
      SelNodeCounter: begin
        for (int index = 0; index < NumNodeCounters; index++) begin
          if (decode_q.index == 3'(index)) begin
            rdata = data_t'(node_counter[index]);
          end
        end
      end
      SelRingBaseLo:                rdata = {ring_base_q[31:RingBaseLow], RingBaseLow'(0)};
      SelRingBaseHi:                rdata = data_t'(ring_base_q[AxiAddrWidth-1:32]);
      SelRingSize:                  rdata = data_t'(ring_slots_q);
      SelRingWrite:                 rdata = data_t'(ring_write_ptr_i);
      SelRingRead:                  rdata = data_t'(ring_read_ptr_i);
      SelDrainHighWater:            rdata = data_t'(drain_high_water_q);
      SelDrainStatus:               rdata = drain_status_i;
      default:                      rdata = '0;
    endcase
  end

  always_comb begin
    apb_rsp_o = '0;
    apb_rsp_o.pready = access && pready;
    apb_rsp_o.pslverr = access && pready && slave_error;
    apb_rsp_o.prdata = (access && pready && !apb_req_i.pwrite && !slave_error) ? rdata : '0;
  end

  // assertions
`ifndef SYNTHESIS
  logic transfer_open;
  logic [1:0] response_flags;

  assign transfer_open  = apb_req_i.psel && !transfer_done;

  assign response_flags = {apb_rsp_o.pready, apb_rsp_o.pslverr};

  default clocking @(posedge clk_i);
  endclocking

  // the reset only disables the checks, it is not sampled as data
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_ni);
  /* verilator lint_on SYNCASYNCNET */

  a_enable_needs_select :
  assert property (apb_req_i.penable |-> apb_req_i.psel);
  a_request_stable :
  assert property (transfer_open |=> $stable(apb_req_i.paddr) && $stable(apb_req_i.pwrite));
  a_response_known :
  assert property (access |-> !$isunknown(response_flags));
`endif

endmodule
