module agr_prio_arbiter #(
    parameter int unsigned NumReq = 4,
    parameter int unsigned NumClasses = 2
) (
    // class 0 ranks first
    input  logic [NumClasses-1:0][NumReq-1:0] req_i,
    input  logic [NumClasses-1:0][NumReq-1:0] mask_i,
    output logic [    NumReq-1:0]             grant_o,
    output logic [NumClasses-1:0]             class_o
);

  logic [NumClasses-1:0][NumReq-1:0] class_grant;
  logic [NumClasses-1:0] class_any;

  for (genvar c = 0; c < NumClasses; c++) begin : g_class
    agr_rr_arbiter #(
        .NumReq(NumReq)
    ) u_rr (
        .req_i  (req_i[c]),
        .mask_i (mask_i[c]),
        .grant_o(class_grant[c])
    );
    assign class_any[c] = |req_i[c];
  end

  assign class_o = class_any & (~class_any + NumClasses'(1));

  always_comb begin
    grant_o = '0;
    for (int c = 0; c < NumClasses; c++) begin
      grant_o |= class_o[c] ? class_grant[c] : '0;
    end
  end

`ifndef SYNTHESIS
  always_comb begin
    assert final ($onehot0(grant_o));
    assert final ($onehot0(class_o));
    assert final ((|req_i) == (|grant_o));
  end
`endif

endmodule
