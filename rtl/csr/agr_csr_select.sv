module agr_csr_select
  import agr_pkg::*;
(
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  logic                                       select_i,
    input  logic               [                  2:0] word_i,
    input  logic                                       write_done_i,
    // the upper data bits hold no field
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic               [     ApbDataWidth-1:0] wdata_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic               [     ApbDataWidth-1:0] rdata_o,
    input  agr_select_status_t                         status_i,
    output logic               [LoadIntervalWidth-1:0] load_interval_o,
    output logic               [   LoadCountWidth-1:0] load_medium_o,
    output logic               [   LoadCountWidth-1:0] load_high_o,
    output logic               [ NoticeCountWidth-1:0] severity_moderate_o,
    output logic               [ NoticeCountWidth-1:0] severity_severe_o,
    output agr_policy_t                                protocol_policy_o
);

  typedef logic [ApbDataWidth-1:0] data_t;

  typedef enum logic [2:0] {
    WordInterval = 3'd0,
    WordMedium   = 3'd1,
    WordHigh     = 3'd2,
    WordSeverity = 3'd3,
    WordPolicy   = 3'd4,
    WordStatus   = 3'd5
  } word_e;

  localparam logic [LoadIntervalWidth-1:0] IntervalReset = LoadIntervalWidth'(10);
  localparam logic [LoadCountWidth-1:0] MediumReset = LoadCountWidth'(256);
  localparam logic [LoadCountWidth-1:0] HighReset = LoadCountWidth'(1024);
  localparam logic [NoticeCountWidth-1:0] ModerateReset = NoticeCountWidth'(3);
  localparam logic [NoticeCountWidth-1:0] SevereReset = NoticeCountWidth'(5);
  localparam int unsigned PolicyWidth = $bits(agr_policy_t);

  // the reset policy never chooses static
  localparam agr_policy_t PolicyReset = '{
      ProtocolFaSel,
      ProtocolFaSel,
      ProtocolThrottle,
      ProtocolFaSel,
      ProtocolFaSel,
      ProtocolThrottle,
      ProtocolFaSel,
      ProtocolUdSel,
      ProtocolUdSel
  };

  logic [LoadIntervalWidth-1:0] interval_q;
  logic [LoadCountWidth-1:0] medium_q;
  logic [LoadCountWidth-1:0] high_q;
  logic [NoticeCountWidth-1:0] moderate_q;
  logic [NoticeCountWidth-1:0] severe_q;
  agr_policy_t policy_q;
  logic [LoadIntervalWidth-1:0] interval_written;

  // k is stored within its range
  always_comb begin
    interval_written = wdata_i[LoadIntervalWidth-1:0];
    if (interval_written < LoadIntervalWidth'(LoadIntervalMin)) begin
      interval_written = LoadIntervalWidth'(LoadIntervalMin);
    end else if (interval_written > LoadIntervalWidth'(LoadIntervalMax)) begin
      interval_written = LoadIntervalWidth'(LoadIntervalMax);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      interval_q <= IntervalReset;
      medium_q <= MediumReset;
      high_q <= HighReset;
      moderate_q <= ModerateReset;
      severe_q <= SevereReset;
      policy_q <= PolicyReset;
    end else if (select_i && write_done_i) begin
      unique case (word_e'(word_i))
        WordInterval: interval_q <= interval_written;
        WordMedium:   medium_q <= wdata_i[LoadCountWidth-1:0];
        WordHigh:     high_q <= wdata_i[LoadCountWidth-1:0];
        WordSeverity: begin
          moderate_q <= wdata_i[NoticeCountWidth-1:0];
          severe_q   <= wdata_i[8+:NoticeCountWidth];
        end
        WordPolicy:   policy_q <= wdata_i[PolicyWidth-1:0];
        default:      ;
      endcase
    end
  end

  assign load_interval_o = interval_q;
  assign load_medium_o = medium_q;
  assign load_high_o = high_q;
  assign severity_moderate_o = moderate_q;
  assign severity_severe_o = severe_q;
  assign protocol_policy_o = policy_q;

  // read data
  always_comb begin
    rdata_o = '0;
    unique case (word_e'(word_i))
      WordInterval: rdata_o = data_t'(interval_q);
      WordMedium:   rdata_o = data_t'(medium_q);
      WordHigh:     rdata_o = data_t'(high_q);
      WordSeverity: rdata_o = data_t'({severe_q, moderate_q});
      WordPolicy:   rdata_o = data_t'(policy_q);
      WordStatus: begin
        rdata_o[LoadCountWidth-1:0] = status_i.load_count;
        rdata_o[21:20] = status_i.load_class;
        rdata_o[25:24] = status_i.severity;
        rdata_o[29:28] = status_i.protocol;
        rdata_o[31] = status_i.measured;
      end
      default:      rdata_o = '0;
    endcase
  end

  // assertions
`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  assert property (interval_q >= LoadIntervalWidth'(LoadIntervalMin) &&
                   interval_q <= LoadIntervalWidth'(LoadIntervalMax))
  else $error("agr_csr_select: interval exponent out of range");
`endif

endmodule
