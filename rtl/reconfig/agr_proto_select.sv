module agr_proto_select
  import agr_pkg::*;
#(
    parameter int unsigned NumHeard = NumTorusPorts + 1,
    parameter int unsigned NumLoad = NumTorusPorts + 1,
    parameter int unsigned PhaseWidth = LoadIntervalMax,
    localparam int unsigned QueueDepth = 4
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    // only the selector's settings are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  agr_csr_cfg_t                      cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // user flits on the interfaces this cycle
    input  logic               [ NumLoad-1:0] load_i,
    // from the controller
    input  agr_window_t                       window_i,
    input  logic               [NumHeard-1:0] heard_i,
    input  logic                              declared_i,
    input  logic                              second_epoch_i,
    // to the inputs and the injection unit
    output agr_window_t                       window_o,
    output agr_select_status_t                status_o,
    output agr_event_t                        event_o,
    input  logic                              event_ready_i,
    output logic                              event_lost_o
);

  localparam int unsigned LoadSumWidth = $clog2(NumLoad + 1);
  localparam int unsigned HeardSumWidth = $clog2(NumHeard + 1);
  localparam int unsigned QueuePtrWidth = $clog2(QueueDepth);
  localparam int unsigned QueueCountWidth = $clog2(QueueDepth + 1);

  localparam agr_level_t LevelZero = 2'd0;
  localparam agr_level_t LevelOne = 2'd1;
  localparam agr_level_t LevelTwo = 2'd2;

  typedef logic [PhaseWidth-1:0] phase_t;
  typedef logic [LoadCountWidth-1:0] load_t;
  typedef logic [NoticeCountWidth-1:0] notices_t;

  typedef struct packed {
    logic                         auto_select;
    logic [LoadIntervalWidth-1:0] interval;
    load_t                        load_medium;
    load_t                        load_high;
    notices_t                     moderate;
    notices_t                     severe;
    agr_policy_t                  policy;
  } settings_t;

  logic window_open;

  assign window_open = window_i.open;

  // settings, held while a window is open
  settings_t settings_written;
  settings_t settings_q;
  settings_t settings;

  always_comb begin
    settings_written.auto_select = cfg_i.protocol_auto;
    settings_written.interval = cfg_i.load_interval;
    settings_written.load_medium = cfg_i.load_medium;
    settings_written.load_high = cfg_i.load_high;
    settings_written.moderate = cfg_i.severity_moderate;
    settings_written.severe = cfg_i.severity_severe;
    settings_written.policy = cfg_i.protocol_policy;
  end

  assign settings = window_open ? settings_q : settings_written;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settings_q <= '0;
      settings_q.interval <= LoadIntervalWidth'(LoadIntervalReset);
    end else begin
      settings_q <= settings;
    end
  end

  // interval phase
  phase_t phase_q;
  phase_t phase_last;
  logic   interval_last;
  logic   interval_change;
  logic   interval_last_q;
  logic   interval_drop_q;

  always_comb begin
    phase_last = '0;
    for (int b = 0; b < PhaseWidth; b++) begin
      phase_last[b] = settings_q.interval > LoadIntervalWidth'(b);
    end
  end

  assign interval_last   = phase_q == phase_last;
  assign interval_change = settings.interval != settings_q.interval;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= '0;
      interval_last_q <= 1'b0;
      interval_drop_q <= 1'b0;
    end else begin
      phase_q <= (interval_last || interval_change) ? '0 : phase_q + 1'b1;
      interval_last_q <= interval_last;
      interval_drop_q <= interval_change && !interval_last;
    end
  end

  // Flits are counted a cycle after the interfaces, together with the phase they belong to, so
  // the interface ports reach only a flop.
  logic [NumLoad-1:0] load_q;
  logic [LoadSumWidth-1:0] load_sum;
  load_t accumulated_q;
  load_t interval_total;
  load_t load_count_q;
  agr_level_t load_class_q;
  logic measured_q;

  always_comb begin
    load_sum = '0;
    for (int i = 0; i < NumLoad; i++) begin
      load_sum += LoadSumWidth'(load_q[i]);
    end
  end

  assign interval_total = accumulated_q + load_t'(load_sum);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_q <= '0;
      accumulated_q <= '0;
      load_count_q <= '0;
      load_class_q <= LevelZero;
      measured_q <= 1'b0;
    end else begin
      load_q <= load_i;
      if (interval_last_q) begin
        accumulated_q <= '0;
        load_count_q <= interval_total;
        measured_q <= 1'b1;
        if (interval_total >= settings_q.load_high) begin
          load_class_q <= LevelTwo;
        end else if (interval_total >= settings_q.load_medium) begin
          load_class_q <= LevelOne;
        end else begin
          load_class_q <= LevelZero;
        end
      end else if (interval_drop_q) begin
        accumulated_q <= '0;
      end else begin
        accumulated_q <= interval_total;
      end
    end
  end

  // severity, from zero in every cycle without a window
  logic [HeardSumWidth-1:0] heard_sum;
  logic [NoticeCountWidth:0] notices_wide;
  notices_t notices_q;
  notices_t notices;
  logic local_q;
  logic local_down;
  logic second_q;
  logic second;
  agr_level_t severity_q;
  agr_level_t severity;

  always_comb begin
    heard_sum = '0;
    for (int i = 0; i < NumHeard; i++) begin
      heard_sum += HeardSumWidth'(heard_i[i]);
    end
    notices_wide = (NoticeCountWidth + 1)'(window_open ? notices_q : '0) +
        (NoticeCountWidth + 1)'(heard_sum);
    notices = notices_wide[NoticeCountWidth] ? '1 : notices_wide[NoticeCountWidth-1:0];
    local_down = (window_open && local_q) || declared_i;
    second = (window_open && second_q) || second_epoch_i;
    if (second || notices >= settings.severe) begin
      severity = LevelTwo;
    end else if (local_down || notices >= settings.moderate) begin
      severity = LevelOne;
    end else begin
      severity = LevelZero;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      notices_q <= '0;
      local_q <= 1'b0;
      second_q <= 1'b0;
      severity_q <= LevelZero;
    end else begin
      notices_q <= notices;
      local_q <= local_down;
      second_q <= second;
      severity_q <= severity;
    end
  end

  // choice, with the load class taken before the window opens and held in it
  agr_level_t load_class;
  agr_level_t load_class_held_q;
  agr_protocol_e choice;
  agr_protocol_e choice_q;

  assign load_class = window_open ? load_class_held_q : load_class_q;

  always_comb begin
    choice = ProtocolUdSel;
    for (int c = 0; c < NumLoadClasses; c++) begin
      for (int s = 0; s < NumSeverities; s++) begin
        if (load_class == LevelWidth'(c) && severity == LevelWidth'(s)) begin
          choice = agr_protocol_e'(settings.policy[NumSeverities*c+s]);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_class_held_q <= LevelZero;
      choice_q <= ProtocolUdSel;
    end else begin
      load_class_held_q <= load_class;
      choice_q <= choice;
    end
  end

  // protocol in force, kept after a window for the register reads
  logic auto_shown;
  logic auto_last_q;
  agr_protocol_e chosen_shown;
  agr_protocol_e chosen_last_q;
  agr_level_t severity_shown;
  agr_level_t severity_last_q;

  assign auto_shown = window_open ? settings_q.auto_select : auto_last_q;
  assign chosen_shown = window_open ? choice_q : chosen_last_q;
  assign severity_shown = window_open ? severity_q : severity_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      auto_last_q <= 1'b0;
      chosen_last_q <= ProtocolStatic;
      severity_last_q <= LevelZero;
    end else begin
      auto_last_q <= auto_shown;
      chosen_last_q <= chosen_shown;
      severity_last_q <= severity_shown;
    end
  end

  always_comb begin
    window_o = window_i;
    if (auto_shown) begin
      window_o.protocol = chosen_shown;
    end
  end

  assign status_o = '{
          measured: measured_q,
          protocol: window_o.protocol,
          severity: severity_shown,
          load_class: load_class_q,
          load_count: load_count_q
      };

  // choices in the automatic setting, queued for the event log
  logic open_q;
  agr_level_t severity_before_q;
  logic choice_opening;
  logic choice_rise;
  logic queue_push;
  logic queue_pop;
  agr_event_t choice_event;
  agr_event_t [QueueDepth-1:0] queue_q;
  logic [QueuePtrWidth-1:0] queue_head_q;
  logic [QueueCountWidth-1:0] queue_count_q;
  logic queue_full;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= 1'b0;
      severity_before_q <= LevelZero;
    end else begin
      open_q <= window_open;
      severity_before_q <= severity_q;
    end
  end

  assign choice_opening = window_open && !open_q && settings_q.auto_select;
  assign choice_rise = window_open && open_q && settings_q.auto_select &&
      severity_q > severity_before_q;

  always_comb begin
    choice_event = '0;
    choice_event.valid = 1'b1;
    choice_event.kind = EventWindowOpen;
    choice_event.port = PortWidth'(choice_rise);
    choice_event.epoch = window_i.pending;
    choice_event.info = 7'({severity_q, load_class_held_q, choice_q});
  end

  assign queue_full = queue_count_q == QueueCountWidth'(QueueDepth);
  assign queue_pop  = queue_count_q != '0 && event_ready_i;
  assign queue_push = (choice_opening || choice_rise) && (!queue_full || queue_pop);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_head_q  <= '0;
      queue_count_q <= '0;
      event_lost_o  <= 1'b0;
    end else begin
      queue_head_q  <= queue_head_q + QueuePtrWidth'(queue_pop);
      queue_count_q <= queue_count_q + QueueCountWidth'(queue_push) - QueueCountWidth'(queue_pop);
      event_lost_o  <= (choice_opening || choice_rise) && !queue_push;
    end
  end

  always_ff @(posedge clk_i) begin
    if (queue_push) begin
      queue_q[queue_head_q+QueuePtrWidth'(queue_count_q)] <= choice_event;
    end
  end

  // offered only when the log's holding register can take it, or it would be counted lost there
  assign event_o = queue_pop ? queue_q[queue_head_q] : '0;

  // assertions
`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // severity never falls within a window
  a_severity_held :
  assert property (window_open && open_q |-> severity_q >= severity_before_q)
  else $error("agr_proto_select: severity fell within a window");

  // the protocol in force changes only at the opening or on a severity rise
  a_protocol_change :
  assert property (window_open && $past(
      window_open
  ) && window_o.protocol != $past(
      window_o.protocol
  ) |-> severity_q > severity_before_q)
  else $error("agr_proto_select: protocol changed within a window without a severity rise");

  a_load_class_held :
  assert property (window_open && $past(window_open) |-> $stable(load_class_held_q))
  else $error("agr_proto_select: load class changed within a window");

  a_settings_held :
  assert property (window_open |-> settings == settings_q)
  else $error("agr_proto_select: settings changed within a window");

  a_manual_unchanged :
  assert property (window_open && !settings_q.auto_select |-> window_o == window_i)
  else $error("agr_proto_select: manual window protocol changed");

  a_queue_bound :
  assert property (queue_count_q <= QueueCountWidth'(QueueDepth))
  else $error("agr_proto_select: choice queue over capacity");

  a_load_count_bound :
  assert property (interval_total <= load_t'(NumLoad) << PhaseWidth)
  else $error("agr_proto_select: load count beyond an interval's flits");

  cover_rise_in_window :
  cover property (choice_rise);
  cover_switch_to_static :
  cover property (choice_rise && choice_q == ProtocolStatic);
  cover_event_lost :
  cover property (event_lost_o);
`endif

endmodule
