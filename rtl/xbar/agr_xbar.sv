module agr_xbar
  import agr_pkg::*;
#(
    parameter int unsigned NumIn = NumPorts,
    parameter int unsigned NumOut = NumPorts,
    parameter type flit_t = agr_flit_t
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    // select from allocation, cycle 2
    input  logic  [NumOut-1:0]              sel_valid_i,
    input  logic  [NumOut-1:0][  NumIn-1:0] sel_i,
    input  logic  [NumOut-1:0][VcWidth-1:0] sel_vc_i,
    // flits, cycle 3
    input  logic  [ NumIn-1:0]              in_valid_i,
    input  flit_t [ NumIn-1:0]              in_flit_i,
    output logic  [NumOut-1:0]              out_valid_o,
    output flit_t [NumOut-1:0]              out_flit_o
);

  logic [NumOut-1:0] valid_q;
  logic [NumOut-1:0][NumIn-1:0] sel_q;
  logic [NumOut-1:0][VcWidth-1:0] vc_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      sel_q <= '0;
      vc_q <= '0;
    end else begin
      valid_q <= sel_valid_i;
      sel_q <= sel_i;
      vc_q <= sel_vc_i;
    end
  end

  // one input may feed several outputs in the same cycle
  always_comb begin
    for (int o = 0; o < NumOut; o++) begin
      out_flit_o[o] = '0;
      for (int i = 0; i < NumIn; i++) begin
        out_flit_o[o] |= sel_q[o][i] ? in_flit_i[i] : '0;
      end
      out_flit_o[o].vc = vc_q[o];
      out_valid_o[o]   = valid_q[o];
    end
  end

  for (genvar o = 0; o < NumOut; o++) begin : g_checks
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(sel_i[o]));
    assert property (@(posedge clk_i) disable iff (!rst_ni) sel_valid_i[o] == (|sel_i[o]));
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        valid_q[o] |-> (sel_q[o] & ~in_valid_i) == '0);
  end

endmodule
