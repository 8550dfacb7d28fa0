module agr_xbar_checker
  import agr_pkg::*;
#(
    parameter int unsigned NumIn = NumPorts,
    parameter int unsigned NumOut = NumPorts,
    parameter type flit_t = agr_flit_t
) (
    input logic                            clk_i,
    input logic                            rst_ni,
    input logic  [NumOut-1:0]              sel_valid_i,
    input logic  [NumOut-1:0][  NumIn-1:0] sel_i,
    input logic  [NumOut-1:0][VcWidth-1:0] sel_vc_i,
    input flit_t [ NumIn-1:0]              in_flit_i,
    input logic  [NumOut-1:0]              out_valid_i,
    input flit_t [NumOut-1:0]              out_flit_i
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

  default clocking @(posedge clk_i);
  endclocking

  // the reset only disables the checks, it is not sampled as data
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_ni);
  /* verilator lint_on SYNCASYNCNET */

  for (genvar o = 0; o < NumOut; o++) begin : g_output
    a_valid_follows_select :
    assert property (out_valid_i[o] == valid_q[o]);
    a_channel_from_select :
    assert property (out_valid_i[o] |-> out_flit_i[o].vc == vc_q[o]);
    for (genvar i = 0; i < NumIn; i++) begin : g_input
      a_flit_from_input :
      assert property (out_valid_i[o] && sel_q[o][i] |->
                       out_flit_i[o].data == in_flit_i[i].data &&
                       out_flit_i[o].ftype == in_flit_i[i].ftype &&
                       out_flit_i[o].poison == in_flit_i[i].poison);
    end
  end

endmodule
