module agr_counters
  import agr_pkg::*;
#(
    parameter agr_cfg_t Cfg = AgrDefaultCfg,
    localparam int unsigned NumNodeCountSrcs = NumTorusPorts + 3,
    localparam int unsigned CounterWidth = Cfg.CounterWidth
) (
    input  logic                                                               clk_i,
    input  logic                                                               rst_ni,
    input  logic [        NumPorts-1:0][NumPortCounters-1:0]                   port_count_i,
    input  logic [NumNodeCountSrcs-1:0][NumNodeCounters-1:0]                   node_count_i,
    output logic [        NumPorts-1:0][NumPortCounters-1:0][CounterWidth-1:0] port_counter_o,
    output logic [ NumNodeCounters-1:0][   CounterWidth-1:0]                   node_counter_o
);

  localparam int unsigned NodeSumWidth = $clog2(NumNodeCountSrcs + 1);

  typedef logic [CounterWidth-1:0] counter_t;

  logic [NumPorts-1:0][NumPortCounters-1:0] port_pulse_q;
  counter_t [NumPorts-1:0][NumPortCounters-1:0] port_counter_q;
  logic [NumNodeCountSrcs-1:0][NumNodeCounters-1:0] node_pulse_q;
  counter_t [NumNodeCounters-1:0] node_counter_q;

  // count pulses
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_pulse_q <= '0;
      node_pulse_q <= '0;
    end else begin
      port_pulse_q <= port_count_i;
      node_pulse_q <= node_count_i;
    end
  end

  for (genvar port = 0; port < NumPorts; port++) begin : g_port_counter
    for (genvar index = 0; index < NumPortCounters; index++) begin : g_index
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          port_counter_q[port][index] <= '0;
        end else if (port_pulse_q[port][index]) begin
          port_counter_q[port][index] <= port_counter_q[port][index] + 1'b1;
        end
      end
    end
  end

  for (genvar index = 0; index < NumNodeCounters; index++) begin : g_node_counter
    logic [NodeSumWidth-1:0] pulses;

    always_comb begin
      pulses = '0;
      for (int source = 0; source < NumNodeCountSrcs; source++) begin
        pulses = pulses + NodeSumWidth'(node_pulse_q[source][index]);
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        node_counter_q[index] <= '0;
      end else begin
        node_counter_q[index] <= node_counter_q[index] + CounterWidth'(pulses);
      end
    end
  end

  assign port_counter_o = port_counter_q;
  assign node_counter_o = node_counter_q;

  // assertions
  initial begin
    assert (CounterWidth >= 1 && CounterWidth <= ApbDataWidth)
    else $fatal(1, "agr_counters counters must fit a data word");
  end

endmodule
