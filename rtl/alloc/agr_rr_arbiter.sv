module agr_rr_arbiter #(
    parameter int unsigned NumReq = 4
) (
    input  logic [NumReq-1:0] req_i,
    // requesters at or after the round-robin pointer
    input  logic [NumReq-1:0] mask_i,
    output logic [NumReq-1:0] grant_o
);

  logic [NumReq-1:0] masked;
  logic [NumReq-1:0] masked_grant;
  logic [NumReq-1:0] plain_grant;

  // lowest set bit
  assign masked = req_i & mask_i;
  assign masked_grant = masked & (~masked + NumReq'(1));
  assign plain_grant = req_i & (~req_i + NumReq'(1));
  assign grant_o = (|masked) ? masked_grant : plain_grant;

`ifndef SYNTHESIS
  always_comb begin
    assert final ($onehot0(grant_o));
    assert final ((|req_i) == (|grant_o));
    assert final ((grant_o & ~req_i) == '0);
  end
`endif

endmodule
