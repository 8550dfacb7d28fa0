package agr_pkg;

  // fabric geometry
  localparam int unsigned NumTorusPorts = 6;
  localparam int unsigned NumPorts = 8;
  localparam int unsigned PortWidth = 3;
  localparam int unsigned NumVcs = 5;
  localparam int unsigned VcWidth = 3;
  localparam int unsigned CoordWidth = 4;
  localparam int unsigned NodeWidth = 3 * CoordWidth;
  localparam int unsigned NumTableCopies = 7;

  // flit and header formats
  localparam int unsigned FlitWidth = 256;
  localparam int unsigned RouteWordWidth = 64;
  localparam int unsigned MaxPacketFlits = 9;
  localparam int unsigned LengthWidth = 4;
  localparam int unsigned EpochWidth = 2;
  localparam int unsigned EpochNumWidth = 8;
  localparam int unsigned MisrouteWidth = 3;

  // link word
  localparam int unsigned SeqWidth = 8;
  localparam int unsigned FreedWidth = 8;
  localparam int unsigned CrcWidth = 32;
  localparam logic [CrcWidth-1:0] CrcPolynomial = 32'h04C1_1DB7;
  localparam logic [CrcWidth-1:0] CrcInit = 32'hFFFF_FFFF;

  // bus widths
  localparam int unsigned ApbAddrWidth = 16;
  localparam int unsigned ApbDataWidth = 32;
  localparam int unsigned AxiAddrWidth = 48;
  localparam int unsigned AxiDataWidth = 256;
  localparam int unsigned AxiIdWidth = 4;
  localparam int unsigned TimeoutWidth = 16;

  // ports
  typedef enum logic [PortWidth-1:0] {
    PortXPlus   = 3'd0,
    PortXMinus  = 3'd1,
    PortYPlus   = 3'd2,
    PortYMinus  = 3'd3,
    PortZPlus   = 3'd4,
    PortZMinus  = 3'd5,
    PortNode    = 3'd6,
    PortService = 3'd7
  } agr_port_e;

  // virtual channels of a torus link
  typedef enum logic [VcWidth-1:0] {
    VcControl   = 3'd0,
    VcEscape    = 3'd1,
    VcAdaptive0 = 3'd2,
    VcAdaptive1 = 3'd3,
    VcAdaptive2 = 3'd4
  } agr_vc_e;

  // bit 0 marks a head, bit 1 a tail
  typedef enum logic [1:0] {
    FlitBody     = 2'b00,
    FlitHead     = 2'b01,
    FlitTail     = 2'b10,
    FlitHeadTail = 2'b11
  } agr_flit_type_e;

  typedef enum logic [1:0] {
    ProtocolStatic   = 2'd0,
    ProtocolUdSel    = 2'd1,
    ProtocolThrottle = 2'd2,
    ProtocolFaSel    = 2'd3
  } agr_protocol_e;

  // protocol selection
  localparam int unsigned NumLoadClasses = 3;
  localparam int unsigned NumSeverities = 3;
  localparam int unsigned NumPolicyChoices = NumLoadClasses * NumSeverities;
  localparam int unsigned LevelWidth = 2;
  localparam int unsigned LoadCountWidth = 19;
  localparam int unsigned LoadIntervalWidth = 5;
  localparam int unsigned LoadIntervalMin = 8;
  localparam int unsigned LoadIntervalMax = 16;
  localparam int unsigned LoadIntervalReset = 10;
  localparam int unsigned NoticeCountWidth = 8;

  typedef logic [LevelWidth-1:0] agr_level_t;
  typedef logic [NumPolicyChoices-1:0][1:0] agr_policy_t;

  // epoch numbers of the controller, tables and registers, headers carry the low bits
  typedef logic [EpochNumWidth-1:0] agr_epoch_t;

  typedef struct packed {
    logic [CoordWidth-1:0] z;
    logic [CoordWidth-1:0] y;
    logic [CoordWidth-1:0] x;
  } agr_node_t;

  // low 64 bits of every head flit
  typedef struct packed {
    logic [27:0]              reserved;
    logic                     reinjected;
    logic                     phase_down;
    logic                     escape;
    logic [MisrouteWidth-1:0] misroute;
    logic [EpochWidth-1:0]    epoch;
    logic [LengthWidth-1:0]   length;
    agr_node_t                src;
    agr_node_t                dst;
  } agr_route_word_t;

  // router-internal flit
  typedef struct packed {
    logic                 poison;
    agr_flit_type_e       ftype;
    logic [VcWidth-1:0]   vc;
    logic [FlitWidth-1:0] data;
  } agr_flit_t;

  localparam int unsigned InternalFlitWidth = $bits(agr_flit_t);

  // control packets, single flits on the control channel
  typedef enum logic [1:0] {
    ControlNone   = 2'd0,
    ControlNotice = 2'd1,
    ControlAck    = 2'd2
  } agr_control_kind_e;

  typedef enum logic [1:0] {
    FaultLossOfSignal = 2'd0,
    FaultTimeout      = 2'd1,
    FaultReplayLimit  = 2'd2,
    FaultSoftware     = 2'd3
  } agr_fault_kind_e;

  typedef struct packed {
    logic [FlitWidth-37:0] reserved;
    logic [SeqWidth-1:0]   last_seq;
    agr_fault_kind_e       fault;
    logic [PortWidth-1:0]  origin_port;
    agr_node_t             origin;
    agr_epoch_t            epoch;
    logic                  resend;
    agr_control_kind_e     kind;
  } agr_control_flit_t;

  // notice fields kept by the reconfiguration controller
  typedef struct packed {
    logic [SeqWidth-1:0]  last_seq;
    agr_fault_kind_e      fault;
    logic [PortWidth-1:0] origin_port;
    agr_node_t            origin;
    agr_epoch_t           epoch;
  } agr_notice_t;

  // link map, one row per node and one field per torus port of the row. The link part (down,
  // pending, epoch) is merged by every notice naming the port, the origin part (origin,
  // notice_epoch, fault, last_seq, owed) is written only by the notice whose origin is the port.
  typedef struct packed {
    logic                owed;
    logic [SeqWidth-1:0] last_seq;
    agr_fault_kind_e     fault;
    agr_epoch_t          notice_epoch;
    logic                down;
    logic                pending;
    logic                origin;
    agr_epoch_t          epoch;
  } agr_map_field_t;

  localparam int unsigned MapFieldWidth = $bits(agr_map_field_t);

  typedef agr_map_field_t [NumTorusPorts-1:0] agr_map_row_t;

  typedef enum logic [1:0] {
    MapWrite     = 2'd0,
    MapLookup    = 2'd1,
    MapRowRead   = 2'd2,
    MapOwedClear = 2'd3
  } agr_map_op_kind_e;

  // controller operation on the map. A write merges the link part of one field, and with origin
  // set also writes that field's origin part. A row read returns a whole row, and an owed clear
  // clears the owed bits of the ports in clear by read-modify-write and returns the row written.
  typedef struct packed {
    agr_map_op_kind_e         kind;
    agr_node_t                row;
    logic [PortWidth-1:0]     port;
    agr_epoch_t               epoch;
    logic                     origin;
    agr_fault_kind_e          fault;
    logic [SeqWidth-1:0]      last_seq;
    logic                     owed;
    logic [NumTorusPorts-1:0] clear;
  } agr_map_op_t;

  // table compute unit, reported to the register block
  localparam int unsigned ComputeRestartWidth = 16;
  localparam int unsigned ComputeCycleWidth = 24;

  typedef struct packed {
    logic                           busy;
    logic                           ready;
    logic                           refused;
    agr_epoch_t                     epoch;
    logic [ComputeRestartWidth-1:0] restarts;
    logic [NodeWidth:0]             nodes;
    logic [ComputeCycleWidth-1:0]   cycles;
    logic [CrcWidth-1:0]            signature;
  } agr_compute_status_t;

  // link training field of the link word
  typedef enum logic [1:0] {
    TrainUp    = 2'd0,
    TrainReset = 2'd1,
    TrainReady = 2'd2,
    TrainDown  = 2'd3
  } agr_train_e;

  // word beside every flit on the PHY, crc covers all other fields and the data
  typedef struct packed {
    logic [CrcWidth-1:0]               crc;
    logic [NumVcs-1:0][FreedWidth-1:0] freed;
    logic                              replay_req;
    logic [SeqWidth-1:0]               ack;
    agr_train_e                        train;
    logic                              poison;
    agr_flit_type_e                    ftype;
    logic [VcWidth-1:0]                vc;
    logic [SeqWidth-1:0]               seq;
    logic                              is_data;
  } agr_link_ctrl_t;

  localparam int unsigned CrcMessageWidth = $bits(agr_link_ctrl_t) - CrcWidth + FlitWidth;

  typedef struct packed {
    logic                 valid;
    agr_link_ctrl_t       ctrl;
    logic [FlitWidth-1:0] data;
  } agr_phy_word_t;

  // phy port, request out of the router and response into it
  typedef struct packed {agr_phy_word_t word;} agr_phy_req_t;

  typedef struct packed {
    logic          los;
    agr_phy_word_t word;
  } agr_phy_rsp_t;

  // routing table entry, parity is even over the other nine bits
  typedef struct packed {
    logic                 parity;
    logic                 drain;
    logic                 reachable;
    logic                 down_valid;
    logic [PortWidth-1:0] down_port;
    logic [PortWidth-1:0] up_port;
  } agr_table_entry_t;

  localparam int unsigned TableEntryWidth = $bits(agr_table_entry_t);

  typedef enum logic [1:0] {
    BankIdle    = 2'd0,
    BankWriting = 2'd1,
    BankReady   = 2'd2,
    BankActive  = 2'd3
  } agr_bank_state_e;

  typedef struct packed {
    agr_bank_state_e          state;
    agr_epoch_t               epoch;
    logic [NumTorusPorts-1:0] up_dirs;
  } agr_bank_info_t;

  // table state seen by every route compute, registered
  typedef struct packed {
    logic                 active_bank;
    agr_bank_info_t [1:0] bank;
    logic                 swap;
    logic                 committed;
  } agr_table_state_t;

  typedef struct packed {
    logic                 valid;
    logic [NodeWidth-1:0] index;
  } agr_table_read_t;

  // shadow-bank write of one entry pair, broadcast to every copy
  typedef struct packed {
    logic                   valid;
    logic [NodeWidth-2:0]   pair;
    agr_table_entry_t [1:0] entries;
  } agr_table_write_t;

  // route of one head, stored beside it in the buffer
  typedef struct packed {
    logic                     eject;
    logic                     drain;
    logic                     discard;
    logic                     escape;
    logic [NumTorusPorts-1:0] min_ports;
    logic [NumTorusPorts-1:0] nonmin_ports;
    logic                     esc_valid;
    logic [PortWidth-1:0]     esc_port;
    logic                     esc_down;
    logic [EpochWidth-1:0]    epoch;
    logic                     bank;
  } agr_route_t;

  localparam int unsigned RouteWidth = $bits(agr_route_t);

  // one input channel's request to the allocators
  typedef struct packed {
    logic                 valid;
    logic                 head;
    logic                 tail;
    logic                 held;
    logic                 esc_entry;
    agr_route_t           route;
    logic [PortWidth-1:0] out_port;
    logic [VcWidth-1:0]   out_vc;
  } agr_alloc_req_t;

  // switch grant to one input, for the flit read in the next cycle
  typedef struct packed {
    logic                 valid;
    logic [VcWidth-1:0]   vc;
    logic [PortWidth-1:0] out_port;
    logic [VcWidth-1:0]   out_vc;
    logic                 new_channel;
    logic                 nonminimal;
    logic                 phase_down;
  } agr_grant_t;

  // flit leaving an input towards the crossbar
  typedef struct packed {
    logic                 valid;
    logic [PortWidth-1:0] out_port;
    agr_flit_t            flit;
  } agr_xbar_in_t;

  // configuration from the register block
  typedef struct packed {
    agr_node_t                    node;
    agr_node_t                    dim_last;
    agr_protocol_e                protocol;
    logic [MisrouteWidth-1:0]     misroute_limit;
    logic [TimeoutWidth-1:0]      blocked_timeout;
    logic [TimeoutWidth-1:0]      heartbeat;
    logic [TimeoutWidth-1:0]      link_down_timeout;
    logic [TimeoutWidth-1:0]      ack_timeout;
    logic [3:0]                   replay_limit;
    logic [TimeoutWidth-1:0]      resend_timeout;
    logic [TimeoutWidth-1:0]      recovery_timeout;
    logic [TimeoutWidth-1:0]      throttle_rate;
    logic [TimeoutWidth-1:0]      throttle_burst;
    logic [NumTorusPorts-1:0]     link_enable;
    logic [TimeoutWidth-1:0]      drain_high_water;
    logic                         protocol_auto;
    logic [LoadIntervalWidth-1:0] load_interval;
    logic [LoadCountWidth-1:0]    load_medium;
    logic [LoadCountWidth-1:0]    load_high;
    logic [NoticeCountWidth-1:0]  severity_moderate;
    logic [NoticeCountWidth-1:0]  severity_severe;
    agr_policy_t                  protocol_policy;
  } agr_csr_cfg_t;

  // state of the protocol selector, read in SELECT_STATUS
  typedef struct packed {
    logic                      measured;
    agr_protocol_e             protocol;
    agr_level_t                severity;
    agr_level_t                load_class;
    logic [LoadCountWidth-1:0] load_count;
  } agr_select_status_t;

  // reconfiguration window, from the controller to the inputs and the injection unit
  typedef struct packed {
    logic          open;
    agr_protocol_e protocol;
    agr_epoch_t    pending;
    logic          pending_valid;
  } agr_window_t;

  // event log
  typedef enum logic [3:0] {
    EventNone          = 4'd0,
    EventLinkDown      = 4'd1,
    EventNotice        = 4'd2,
    EventWindowOpen    = 4'd3,
    EventWindowClose   = 4'd4,
    EventCommit        = 4'd5,
    EventDrain         = 4'd6,
    EventCut           = 4'd7,
    EventUnreachable   = 4'd8,
    EventMerge         = 4'd9,
    EventAxiError      = 4'd10,
    EventPoisonDrop    = 4'd11,
    EventRangeDrop     = 4'd12,
    EventCommitRefused = 4'd13,
    EventLinkUp        = 4'd14,
    EventBeginRefused  = 4'd15
  } agr_event_kind_e;

  localparam int unsigned NumEventKinds = 2 ** $bits(agr_event_kind_e);

  typedef struct packed {
    logic                 valid;
    agr_event_kind_e      kind;
    logic [PortWidth-1:0] port;
    agr_epoch_t           epoch;
    logic [6:0]           info;
    agr_route_word_t      header;
  } agr_event_t;

  // sources of the event log, one entry each
  localparam int unsigned EventSrcLink = 0;
  localparam int unsigned EventSrcInput = NumTorusPorts;
  localparam int unsigned EventSrcInject = 2 * NumTorusPorts;
  localparam int unsigned EventSrcEject = EventSrcInject + 1;
  localparam int unsigned EventSrcDrain = EventSrcInject + 2;
  localparam int unsigned EventSrcTable = EventSrcInject + 3;
  localparam int unsigned EventSrcControl = EventSrcInject + 4;
  localparam int unsigned EventSrcCompute = EventSrcInject + 5;
  localparam int unsigned EventSrcSelect = EventSrcInject + 6;
  localparam int unsigned NumEventSrcs = EventSrcInject + 7;

  // sources that keep an entry until the log's holding register takes it, and sources that
  // offer one only when the holding register is free
  localparam logic [NumEventSrcs-1:0] EventHeldSources =
      (((NumEventSrcs)'(1) << NumTorusPorts) - 1'b1) << EventSrcInput |
      (NumEventSrcs)'(1) << EventSrcEject | (NumEventSrcs)'(1) << EventSrcDrain;
  localparam logic [NumEventSrcs-1:0] EventReadyFirstSources =
      (NumEventSrcs)'(1) << EventSrcControl | (NumEventSrcs)'(1) << EventSrcSelect;

  // counter pulses into the register block
  localparam int unsigned PortCountFlitIn = 0;
  localparam int unsigned PortCountFlitOut = 1;
  localparam int unsigned PortCountCrcError = 2;
  localparam int unsigned PortCountReplay = 3;
  localparam int unsigned PortCountLinkDown = 4;
  localparam int unsigned NumPortCounters = 5;

  localparam int unsigned NodeCountInjected = 0;
  localparam int unsigned NodeCountEjected = 1;
  localparam int unsigned NodeCountPoisonDrop = 2;
  localparam int unsigned NodeCountRangeDrop = 3;
  localparam int unsigned NodeCountUnreachable = 4;
  localparam int unsigned NodeCountDrained = 5;
  localparam int unsigned NodeCountRingLost = 6;
  localparam int unsigned NumNodeCounters = 7;

  typedef struct packed {
    logic            up;
    logic            training;
    agr_fault_kind_e cause;
  } agr_link_status_t;

  // axi4-stream, 256-bit, one frame per packet
  typedef struct packed {
    logic                 tvalid;
    logic [FlitWidth-1:0] tdata;
    logic                 tlast;
    logic [NodeWidth-1:0] tdest;
  } agr_axis_req_t;

  typedef struct packed {logic tready;} agr_axis_rsp_t;

  // axi4 manager for the drain ring
  typedef struct packed {
    logic [AxiIdWidth-1:0]   id;
    logic [AxiAddrWidth-1:0] addr;
    logic [7:0]              len;
    logic [2:0]              size;
    logic [1:0]              burst;
    logic [3:0]              cache;
    logic [2:0]              prot;
  } agr_axi_addr_t;

  typedef struct packed {
    logic [AxiDataWidth-1:0]   data;
    logic [AxiDataWidth/8-1:0] strb;
    logic                      last;
  } agr_axi_w_t;

  typedef struct packed {
    logic [AxiIdWidth-1:0] id;
    logic [1:0]            resp;
  } agr_axi_b_t;

  typedef struct packed {
    logic [AxiIdWidth-1:0]   id;
    logic [AxiDataWidth-1:0] data;
    logic [1:0]              resp;
    logic                    last;
  } agr_axi_r_t;

  typedef struct packed {
    logic          aw_valid;
    agr_axi_addr_t aw;
    logic          w_valid;
    agr_axi_w_t    w;
    logic          b_ready;
    logic          ar_valid;
    agr_axi_addr_t ar;
    logic          r_ready;
  } agr_axi_req_t;

  typedef struct packed {
    logic       aw_ready;
    logic       w_ready;
    logic       b_valid;
    agr_axi_b_t b;
    logic       ar_ready;
    logic       r_valid;
    agr_axi_r_t r;
  } agr_axi_rsp_t;

  // apb4
  typedef struct packed {
    logic [ApbAddrWidth-1:0]   paddr;
    logic [2:0]                pprot;
    logic                      psel;
    logic                      penable;
    logic                      pwrite;
    logic [ApbDataWidth-1:0]   pwdata;
    logic [ApbDataWidth/8-1:0] pstrb;
  } agr_apb_req_t;

  typedef struct packed {
    logic                    pready;
    logic [ApbDataWidth-1:0] prdata;
    logic                    pslverr;
  } agr_apb_rsp_t;

  // sizes of one build
  typedef struct packed {
    int unsigned BufDepth;
    int unsigned BufReserved;
    int unsigned BufEscapeShare;
    int unsigned RetryDepth;
    int unsigned RetryReserved;
    int unsigned SkidDepth;
    int unsigned TableDepth;
    int unsigned InjectDepth;
    int unsigned EjectDepth;
    int unsigned DrainDepth;
    int unsigned EventDepth;
    int unsigned CounterWidth;
    int unsigned RecordDepth;
    int unsigned DrainFlits;
  } agr_cfg_t;

  localparam agr_cfg_t AgrDefaultCfg = '{
      BufDepth: 48,
      BufReserved: 2,
      BufEscapeShare: MaxPacketFlits,
      RetryDepth: 128,
      RetryReserved: 9,
      SkidDepth: 4,
      TableDepth: 4096,
      InjectDepth: 32,
      EjectDepth: 32,
      DrainDepth: 512,
      EventDepth: 64,
      CounterWidth: 32,
      RecordDepth: 32,
      DrainFlits: 3072
  };

  // register map, byte addresses
  localparam logic [ApbAddrWidth-1:0] RegId = 16'h0000;
  localparam logic [ApbAddrWidth-1:0] RegVersion = 16'h0004;
  localparam logic [ApbAddrWidth-1:0] RegNode = 16'h0008;
  localparam logic [ApbAddrWidth-1:0] RegTorusSize = 16'h000C;
  localparam logic [ApbAddrWidth-1:0] RegProtocol = 16'h0010;
  localparam logic [ApbAddrWidth-1:0] RegMisrouteLimit = 16'h0014;
  localparam logic [ApbAddrWidth-1:0] RegBlockedTimeout = 16'h0018;
  localparam logic [ApbAddrWidth-1:0] RegHeartbeat = 16'h001C;
  localparam logic [ApbAddrWidth-1:0] RegLinkDownTimeout = 16'h0020;
  localparam logic [ApbAddrWidth-1:0] RegAckTimeout = 16'h0024;
  localparam logic [ApbAddrWidth-1:0] RegReplayLimit = 16'h0028;
  localparam logic [ApbAddrWidth-1:0] RegResendTimeout = 16'h002C;
  localparam logic [ApbAddrWidth-1:0] RegRecoveryTimeout = 16'h0030;
  localparam logic [ApbAddrWidth-1:0] RegThrottle = 16'h0034;
  localparam logic [ApbAddrWidth-1:0] RegLinkEnable = 16'h0040;
  localparam logic [ApbAddrWidth-1:0] RegLinkRetrain = 16'h0044;
  localparam logic [ApbAddrWidth-1:0] RegFaultDeclare = 16'h004C;
  localparam logic [ApbAddrWidth-1:0] RegLinkStatus = 16'h0080;
  localparam logic [ApbAddrWidth-1:0] RegTableCtrl = 16'h0100;
  localparam logic [ApbAddrWidth-1:0] RegTableDirs = 16'h0104;
  localparam logic [ApbAddrWidth-1:0] RegTableAddr = 16'h0108;
  localparam logic [ApbAddrWidth-1:0] RegTableData = 16'h010C;
  localparam logic [ApbAddrWidth-1:0] RegCommit = 16'h0110;
  localparam logic [ApbAddrWidth-1:0] RegTableStatus = 16'h0114;
  localparam logic [ApbAddrWidth-1:0] RegTableEpoch = 16'h0118;
  localparam logic [ApbAddrWidth-1:0] RegWindow = 16'h011C;
  localparam logic [ApbAddrWidth-1:0] RegMapAddr = 16'h0120;
  localparam logic [ApbAddrWidth-1:0] RegMapData = 16'h0124;
  localparam logic [ApbAddrWidth-1:0] RegMapStatus = 16'h0128;
  localparam logic [ApbAddrWidth-1:0] RegDeferred = 16'h012C;
  localparam logic [ApbAddrWidth-1:0] RegTableSource = 16'h0140;
  localparam logic [ApbAddrWidth-1:0] RegComputeStart = 16'h0144;
  localparam logic [ApbAddrWidth-1:0] RegComputeStatus = 16'h0148;
  localparam logic [ApbAddrWidth-1:0] RegComputeNodes = 16'h014C;
  localparam logic [ApbAddrWidth-1:0] RegComputeCycles = 16'h0150;
  localparam logic [ApbAddrWidth-1:0] RegComputeSignature = 16'h0154;
  localparam logic [ApbAddrWidth-1:0] RegLoadInterval = 16'h0160;
  localparam logic [ApbAddrWidth-1:0] RegLoadMedium = 16'h0164;
  localparam logic [ApbAddrWidth-1:0] RegLoadHigh = 16'h0168;
  localparam logic [ApbAddrWidth-1:0] RegSeverityThreshold = 16'h016C;
  localparam logic [ApbAddrWidth-1:0] RegProtocolPolicy = 16'h0170;
  localparam logic [ApbAddrWidth-1:0] RegSelectStatus = 16'h0174;
  localparam logic [ApbAddrWidth-1:0] RegEventCount = 16'h0200;
  localparam logic [ApbAddrWidth-1:0] RegEventPop = 16'h0204;
  localparam logic [ApbAddrWidth-1:0] RegEventLost = 16'h0208;
  localparam logic [ApbAddrWidth-1:0] RegEventData = 16'h0210;
  localparam logic [ApbAddrWidth-1:0] RegIrqStatus = 16'h0300;
  localparam logic [ApbAddrWidth-1:0] RegIrqEnable = 16'h0304;
  localparam logic [ApbAddrWidth-1:0] RegPortCounters = 16'h0400;
  localparam logic [ApbAddrWidth-1:0] RegNodeCounters = 16'h0500;
  localparam logic [ApbAddrWidth-1:0] RegRing = 16'h0600;
  localparam logic [ApbAddrWidth-1:0] RegDrainHighWater = 16'h0614;
  localparam logic [ApbAddrWidth-1:0] RegDrainStatus = 16'h0618;

  localparam logic [ApbDataWidth-1:0] AgrIdValue = 32'h4147_5231;
  localparam logic [ApbDataWidth-1:0] AgrVersionValue = 32'h0001_0200;

  // helpers, each reads only some bits of its argument
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic entry_parity(agr_table_entry_t entry);
    return ^entry[TableEntryWidth-2:0];
  endfunction

  function automatic logic is_head(agr_flit_type_e ftype);
    return ftype[0];
  endfunction

  function automatic logic is_tail(agr_flit_type_e ftype);
    return ftype[1];
  endfunction

  function automatic logic [PortWidth-1:0] port_opposite(logic [PortWidth-1:0] port);
    return {port[PortWidth-1:1], ~port[0]};
  endfunction

  // an epoch is ahead when it lies less than half the epoch space in front of the reference
  function automatic logic epoch_ahead(agr_epoch_t epoch, agr_epoch_t reference);
    agr_epoch_t distance;
    distance = epoch - reference;
    return distance != '0 && !distance[EpochNumWidth-1];
  endfunction

  // next node of a scan of the torus up to last, x fastest, then y, then z. The scan stops at
  // last, so last.z is never compared.
  function automatic agr_node_t torus_next_node(agr_node_t node, agr_node_t last);
    agr_node_t result;
    result = node;
    if (node.x != last.x) begin
      result.x = node.x + CoordWidth'(1);
    end else begin
      result.x = '0;
      if (node.y != last.y) begin
        result.y = node.y + CoordWidth'(1);
      end else begin
        result.y = '0;
        result.z = node.z + CoordWidth'(1);
      end
    end
    return result;
  endfunction

  // neighbour across a torus port, wrapping around at the last coordinate of the torus
  function automatic agr_node_t torus_neighbour(agr_node_t node, logic [PortWidth-1:0] port,
                                                agr_node_t last);
    logic [CoordWidth-1:0] coord;
    logic [CoordWidth-1:0] limit;
    logic [CoordWidth-1:0] next;
    agr_node_t result;
    result = node;
    coord  = '0;
    limit  = '0;
    case (port[PortWidth-1:1])
      2'd0: begin
        coord = node.x;
        limit = last.x;
      end
      2'd1: begin
        coord = node.y;
        limit = last.y;
      end
      default: begin
        coord = node.z;
        limit = last.z;
      end
    endcase
    if (!port[0]) begin
      next = (coord == limit) ? '0 : coord + CoordWidth'(1);
    end else begin
      next = (coord == '0) ? limit : coord - CoordWidth'(1);
    end
    case (port[PortWidth-1:1])
      2'd0: result.x = next;
      2'd1: result.y = next;
      2'd2: result.z = next;
      default: result = node;
    endcase
    return result;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
