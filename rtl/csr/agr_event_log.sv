module agr_event_log
  import agr_pkg::*;
#(
    parameter agr_cfg_t Cfg = AgrDefaultCfg,
    localparam int unsigned LogCountWidth = $clog2(Cfg.EventDepth) + 1,
    localparam int unsigned LostWidth = 16,
    localparam int unsigned NumEntryWords = 4,
    localparam int unsigned DroppedWidth = 7
) (
    input  logic                                             clk_i,
    input  logic                                             rst_ni,
    input  agr_event_t [ NumEventSrcs-1:0]                   event_i,
    // events a source dropped before they reached the log
    input  logic       [  DroppedWidth-1:0]                  dropped_i,
    // holding registers that can take an event now
    output logic       [ NumEventSrcs-1:0]                   free_o,
    input  logic                                             read_i,
    input  logic                                             pop_i,
    input  logic                                             lost_clear_i,
    output logic       [LogCountWidth-1:0]                   count_o,
    output logic       [NumEntryWords-1:0][ApbDataWidth-1:0] entry_o,
    output logic       [    LostWidth-1:0]                   lost_count_o,
    output logic                                             lost_o
);

  localparam int unsigned LogDepth = Cfg.EventDepth;
  localparam int unsigned LogPtrWidth = $clog2(LogDepth);
  localparam int unsigned SourceWidth = $clog2(NumEventSrcs);
  localparam int unsigned TimeWidth = 32;
  localparam int unsigned LostSumWidth = $clog2(NumEventSrcs + 1);

  typedef logic [LogPtrWidth-1:0] log_ptr_t;
  typedef logic [LogCountWidth-1:0] log_count_t;

  typedef struct packed {
    logic [TimeWidth-1:0] time_stamp;
    agr_route_word_t      header;
    logic [6:0]           info;
    agr_epoch_t           epoch;
    logic [PortWidth-1:0] port;
    agr_event_kind_e      kind;
  } hold_entry_t;

  // one log entry as stored
  typedef struct packed {
    logic [SourceWidth-1:0] source;
    hold_entry_t            event_data;
  } log_entry_t;

  localparam int unsigned LogWidth = $bits(log_entry_t);

  logic [NumEventSrcs-1:0] hold_valid;
  logic [NumEventSrcs-1:0] free;
  hold_entry_t [NumEventSrcs-1:0] hold_q;
  logic [NumEventSrcs-1:0] arrival;
  logic [NumEventSrcs-1:0] lost;
  logic [NumEventSrcs-1:0] lost_q;
  logic [NumEventSrcs-1:0] log_request;
  logic [NumEventSrcs-1:0] masked_request;
  logic [NumEventSrcs-1:0] grant;
  logic [NumEventSrcs-1:0] rr_mask_q;
  logic log_push;
  logic log_pop;
  logic log_read;
  log_entry_t log_in;
  log_entry_t log_out;
  log_ptr_t log_write_ptr_q;
  log_ptr_t log_read_ptr_q;
  log_count_t log_count_q;
  logic [LostWidth-1:0] lost_count_q;
  logic [LostSumWidth-1:0] lost_sum;
  logic [LostWidth:0] lost_next;
  logic [TimeWidth-1:0] time_q;

  // time stamps
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      time_q <= '0;
    end else begin
      time_q <= time_q + 1'b1;
    end
  end

  // holding registers
  for (genvar source = 0; source < NumEventSrcs; source++) begin : g_hold
    hold_entry_t arrival_entry;

    assign arrival_entry = '{
            time_stamp: time_q,
            header: event_i[source].header,
            info: event_i[source].info,
            epoch: event_i[source].epoch,
            port: event_i[source].port,
            kind: event_i[source].kind
        };

    if (!EventReadyFirstSources[source]) begin : g_double
      // Two slots. A held source sees a flag straight from a register and still moves one entry
      // per cycle, and a source that never waits loses an entry only when both are in use.
      logic [1:0] count_q;
      hold_entry_t skid_q;

      if (EventHeldSources[source]) begin : g_held
        assign arrival[source] = event_i[source].valid && !count_q[1];
        assign lost[source] = 1'b0;
      end else begin : g_unheld
        assign arrival[source] = event_i[source].valid && (!count_q[1] || grant[source]);
        assign lost[source] = event_i[source].valid && !arrival[source];
      end
      assign hold_valid[source] = count_q != '0;
      assign free[source] = !count_q[1];

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          count_q <= '0;
        end else begin
          count_q <= count_q + 2'(arrival[source]) - 2'(grant[source]);
        end
      end

      always_ff @(posedge clk_i) begin
        if (grant[source] && count_q[1]) begin
          hold_q[source] <= skid_q;
        end else if (arrival[source] && (count_q == '0 || grant[source])) begin
          hold_q[source] <= arrival_entry;
        end
        if (arrival[source]) begin
          skid_q <= arrival_entry;
        end
      end
    end else begin : g_single
      logic valid_q;

      assign arrival[source] = event_i[source].valid;
      assign lost[source] = arrival[source] && valid_q && !grant[source];
      assign hold_valid[source] = valid_q;
      assign free[source] = !valid_q || grant[source];

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          valid_q <= 1'b0;
        end else if (arrival[source] && (!valid_q || grant[source])) begin
          valid_q <= 1'b1;
        end else if (grant[source]) begin
          valid_q <= 1'b0;
        end
      end

      always_ff @(posedge clk_i) begin
        if (arrival[source] && (!valid_q || grant[source])) begin
          hold_q[source] <= arrival_entry;
        end
      end
    end
  end

  // one entry into the log per cycle, round robin over the sources
  assign log_request = (log_count_q < log_count_t'(LogDepth)) ? hold_valid : '0;
  assign masked_request = log_request & rr_mask_q;
  assign grant = (|masked_request) ? masked_request & (~masked_request + NumEventSrcs'(1)) :
      log_request & (~log_request + NumEventSrcs'(1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rr_mask_q <= '1;
    end else if (|grant) begin
      // sources after the granted one go first next time
      rr_mask_q <= ~((grant << 1) - NumEventSrcs'(1));
    end
  end

  always_comb begin
    log_in = '0;
    for (int source = 0; source < NumEventSrcs; source++) begin
      if (grant[source]) begin
        log_in.source = log_in.source | SourceWidth'(source);
        log_in.event_data = log_in.event_data | hold_q[source];
      end
    end
  end

  assign log_push = |grant;

  // an empty log is not read, because its read entry may be written in the same cycle
  assign log_read = read_i && log_count_q != '0;
  assign log_pop  = pop_i && log_count_q != '0;

  agr_ram_1r1w #(
      .Depth(LogDepth),
      .Width(LogWidth)
  ) u_log (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (log_push),
      .waddr_i(log_write_ptr_q),
      .wdata_i(log_in),
      .re_i   (log_read),
      .raddr_i(log_read_ptr_q),
      .rdata_o(log_out)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      log_write_ptr_q <= '0;
      log_read_ptr_q <= '0;
      log_count_q <= '0;
    end else begin
      if (log_push) begin
        log_write_ptr_q <= log_write_ptr_q + LogPtrWidth'(1);
      end
      if (log_pop) begin
        log_read_ptr_q <= log_read_ptr_q + LogPtrWidth'(1);
      end
      if (log_push && !log_pop) begin
        log_count_q <= log_count_q + LogCountWidth'(1);
      end else if (log_pop && !log_push) begin
        log_count_q <= log_count_q - LogCountWidth'(1);
      end
    end
  end

  // lost events, registered to keep the arbiter out of the count
  logic [DroppedWidth-1:0] dropped_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lost_q <= '0;
      dropped_q <= '0;
    end else begin
      lost_q <= lost;
      dropped_q <= dropped_i;
    end
  end

  always_comb begin
    lost_sum = '0;
    for (int source = 0; source < NumEventSrcs; source++) begin
      lost_sum = lost_sum + LostSumWidth'(lost_q[source]);
    end
  end

  assign lost_next = {1'b0, lost_count_q} + (LostWidth + 1)'(lost_sum) + (LostWidth + 1)'(dropped_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lost_count_q <= '0;
    end else if (lost_clear_i) begin
      lost_count_q <= LostWidth'(lost_sum) + LostWidth'(dropped_q);
    end else if (lost_next[LostWidth]) begin
      lost_count_q <= '1;
    end else begin
      lost_count_q <= lost_next[LostWidth-1:0];
    end
  end

  // entry as read over the bus
  always_comb begin
    entry_o = '0;
    entry_o[0][3:0] = log_out.event_data.kind;
    entry_o[0][6:4] = log_out.event_data.port;
    entry_o[0][15:8] = log_out.event_data.epoch;
    entry_o[0][22:16] = log_out.event_data.info;
    entry_o[0][24+:SourceWidth] = log_out.source;
    entry_o[1] = log_out.event_data.header[31:0];
    entry_o[2] = log_out.event_data.header[63:32];
    entry_o[3] = log_out.event_data.time_stamp;
  end

  assign free_o = free;
  assign count_o = log_count_q;
  assign lost_count_o = lost_count_q;
  assign lost_o = |lost_q || dropped_q != '0;

  // assertions
  initial begin
    assert (LogDepth >= 2 && (1 << LogPtrWidth) == LogDepth)
    else $fatal(1, "agr_event_log needs a power-of-two depth");
  end

  logic log_overrun;

  assign log_overrun = log_count_q > log_count_t'(LogDepth) ||
      (log_push && log_count_q == log_count_t'(LogDepth));

  default clocking @(posedge clk_i);
  endclocking

  // the reset only disables the checks, it is not sampled as data
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_ni);
  /* verilator lint_on SYNCASYNCNET */

  a_log_bounds :
  assert property (!log_overrun);

  for (genvar source = 0; source < NumEventSrcs; source++) begin : g_hold_check
    if (!EventReadyFirstSources[source]) begin : g_double
      a_slots :
      assert property (g_hold[source].g_double.count_q != 2'd3);

      a_held_entry_kept :
      assert property (hold_valid[source] && !grant[source] |=> $stable(hold_q[source]));
    end else begin : g_single
      a_held_entry_kept :
      assert property (hold_valid[source] && !grant[source] |=> $stable(hold_q[source]));
    end
  end

  cover_second_slot_used :
  cover property (g_hold[EventSrcInput].g_double.count_q == 2'd2);

  cover_event_lost :
  cover property (lost_sum != '0 || dropped_q != '0);

endmodule
