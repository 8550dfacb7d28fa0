module agr_vc_alloc
  import agr_pkg::*;
#(
    parameter type req_t = agr_alloc_req_t,
    parameter int unsigned NumClasses = 5
) (
    input  logic                                                        clk_i,
    // used by the assertions alone
    input  logic                                                        rst_ni,
    input  req_t [     NumPorts-1:0][       NumVcs-1:0]                 alloc_req_i,
    input  logic [NumTorusPorts-1:0]                                    live_ports_i,
    // registered output state, cycle 2
    input  logic [     NumPorts-1:0][       NumVcs-1:0]                 avail_i,
    input  logic [     NumPorts-1:0][       NumVcs-1:0]                 send_ok_i,
    input  logic [NumTorusPorts-1:0][NumTorusPorts-1:0]                 better_i,
    // one bid per input channel
    output logic [     NumPorts-1:0][       NumVcs-1:0]                 eligible_o,
    output logic [     NumPorts-1:0][       NumVcs-1:0][  NumPorts-1:0] target_o,
    output logic [     NumPorts-1:0][       NumVcs-1:0][   VcWidth-1:0] out_vc_o,
    output logic [     NumPorts-1:0][       NumVcs-1:0][NumClasses-1:0] class_o,
    output logic [     NumPorts-1:0][       NumVcs-1:0]                 nonminimal_o,
    output logic [     NumPorts-1:0][       NumVcs-1:0]                 phase_down_o,
    // a new packet for the escape channel of a torus port
    output logic [     NumPorts-1:0][       NumVcs-1:0]                 escape_o
);

  localparam int unsigned ClassControl = 0;
  localparam int unsigned ClassService = 1;
  localparam int unsigned ClassEscEntry = 2;
  localparam int unsigned ClassHeld = 3;
  localparam int unsigned ClassSpeculative = 4;

  // lowest available adaptive channel of every port
  logic [NumTorusPorts-1:0] adaptive_ok;
  logic [NumTorusPorts-1:0][VcWidth-1:0] adaptive_vc;
  logic [NumTorusPorts-1:0] control_ok;

  always_comb begin
    for (int p = 0; p < NumTorusPorts; p++) begin
      adaptive_ok[p] = 1'b0;
      adaptive_vc[p] = VcAdaptive0;
      for (int v = NumVcs - 1; v >= int'(VcAdaptive0); v--) begin
        if (avail_i[p][v]) begin
          adaptive_ok[p] = 1'b1;
          adaptive_vc[p] = VcWidth'(v);
        end
      end
      control_ok[p] = avail_i[p][VcControl];
    end
  end

  // padded to the index range so no read passes the end
  logic [2**PortWidth-1:0] live_padded;
  logic [2**PortWidth-1:0][2**VcWidth-1:0] send_ok_padded;

  always_comb begin
    live_padded = '0;
    live_padded[NumTorusPorts-1:0] = live_ports_i;
    send_ok_padded = '0;
    for (int p = 0; p < NumPorts; p++) begin
      send_ok_padded[p][NumVcs-1:0] = send_ok_i[p];
    end
  end

  // rank order is total, so exactly one candidate survives
  function automatic logic [NumTorusPorts-1:0] best_port(
      logic [NumTorusPorts-1:0] candidates, logic [NumTorusPorts-1:0][NumTorusPorts-1:0] better);
    logic [NumTorusPorts-1:0] pick;
    for (int p = 0; p < NumTorusPorts; p++) begin
      pick[p] = candidates[p];
      for (int q = 0; q < NumTorusPorts; q++) begin
        if (q != p && candidates[q] && !better[p][q]) begin
          pick[p] = 1'b0;
        end
      end
    end
    return pick;
  endfunction

  always_comb begin
    for (int i = 0; i < NumPorts; i++) begin
      for (int v = 0; v < NumVcs; v++) begin
        // verilator lint_off UNUSEDSIGNAL
        // tail, epoch and bank matter to the inputs only
        req_t req;
        // verilator lint_on UNUSEDSIGNAL
        logic active;
        logic control;
        logic [NumTorusPorts-1:0] min_candidates;
        logic [NumTorusPorts-1:0] nonmin_candidates;
        logic [NumTorusPorts-1:0] min_pick;
        logic [NumTorusPorts-1:0] nonmin_pick;
        logic [NumTorusPorts-1:0] pick;
        logic minimal;
        logic [NumTorusPorts-1:0] control_ports;
        logic escape_live;

        req = alloc_req_i[i][v];
        active = (i < NumTorusPorts) || (v == int'(VcControl));
        control = (i < NumTorusPorts) ? (v == int'(VcControl)) : (i == int'(PortService));

        eligible_o[i][v] = 1'b0;
        target_o[i][v] = '0;
        out_vc_o[i][v] = VcControl;
        class_o[i][v] = '0;
        nonminimal_o[i][v] = 1'b0;
        phase_down_o[i][v] = 1'b0;
        escape_o[i][v] = 1'b0;

        min_candidates = req.route.min_ports & live_ports_i & adaptive_ok;
        nonmin_candidates = req.route.nonmin_ports & live_ports_i & adaptive_ok;
        // both rankings run in parallel, the minimal test only selects the result
        minimal = |min_candidates;
        min_pick = best_port(min_candidates, better_i);
        nonmin_pick = best_port(nonmin_candidates, better_i);
        pick = minimal ? min_pick : nonmin_pick;
        control_ports = req.route.min_ports & live_ports_i;
        escape_live = req.route.esc_valid && live_padded[req.route.esc_port];

        if (active && req.valid) begin
          if (req.held) begin
            // body flit, or a head that already holds its channel
            class_o[i][v][ClassHeld] = 1'b1;
            target_o[i][v][req.out_port] = 1'b1;
            out_vc_o[i][v] = req.out_vc;
            eligible_o[i][v] = send_ok_padded[req.out_port][req.out_vc];
          end else if (req.head && control) begin
            // multicast, every live port at once or none
            class_o[i][v][(i==int'(PortService))?ClassService : ClassControl] = 1'b1;
            target_o[i][v][NumTorusPorts-1:0] = control_ports;
            eligible_o[i][v] = &(~control_ports | control_ok);
          end else if (req.head) begin
            class_o[i][v][req.esc_entry?ClassEscEntry : ClassSpeculative] = 1'b1;
            // output 7 takes drained packets on channel 0 and discarded ones on channel 1,
            // which needs no drain credit
            if (req.route.discard) begin
              target_o[i][v][PortService] = 1'b1;
              out_vc_o[i][v] = VcEscape;
              eligible_o[i][v] = avail_i[PortService][VcEscape];
            end else if (req.route.drain) begin
              target_o[i][v][PortService] = 1'b1;
              eligible_o[i][v] = avail_i[PortService][VcControl];
            end else if (req.route.eject) begin
              target_o[i][v][PortNode] = 1'b1;
              eligible_o[i][v] = avail_i[PortNode][VcControl];
            end else if (req.route.escape || req.esc_entry) begin
              phase_down_o[i][v] = req.route.esc_down;
              if (escape_live) begin
                target_o[i][v][req.route.esc_port] = 1'b1;
                out_vc_o[i][v] = VcEscape;
                escape_o[i][v] = 1'b1;
                eligible_o[i][v] = avail_i[req.route.esc_port][VcEscape];
              end else begin
                // escape port down or missing, drain at this node
                target_o[i][v][PortService] = 1'b1;
                eligible_o[i][v] = avail_i[PortService][VcControl];
              end
            end else begin
              target_o[i][v][NumTorusPorts-1:0] = pick;
              nonminimal_o[i][v] = !minimal;
              eligible_o[i][v] = minimal || |nonmin_candidates;
              for (int p = 0; p < NumTorusPorts; p++) begin
                out_vc_o[i][v] |= pick[p] ? adaptive_vc[p] : '0;
              end
            end
          end
        end
      end
    end
  end

  for (genvar i = 0; i < NumPorts; i++) begin : g_checks
    for (genvar v = 0; v < NumVcs; v++) begin : g_channel
      assert property (@(posedge clk_i) disable iff (!rst_ni) eligible_o[i][v] |-> $onehot(
          class_o[i][v]
      ));
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          eligible_o[i][v] |-> class_o[i][v][ClassControl] || class_o[i][v][ClassService]
          || $onehot(
          target_o[i][v]
      ));
    end
  end

endmodule
