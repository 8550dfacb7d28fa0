module agr_arbiter_formal #(
    parameter int unsigned NumPorts = 8,
    parameter int unsigned NumClasses = 5
) (
    input logic                                  clk_i,
    input logic [NumClasses-1:0][NumPorts-1:0]   req_i,
    input logic                                  stands_i
);

  localparam int unsigned WaitWidth = 4;

  logic rst_ni = 1'b0;

  always_ff @(posedge clk_i) begin
    rst_ni <= 1'b1;
  end

  // masks move past the winner of a class when its grant stands, as in the switch allocator
  logic [NumClasses-1:0][NumPorts-1:0] mask_q;
  logic [  NumPorts-1:0]               grant;
  logic [NumClasses-1:0]               class_grant;

  agr_prio_arbiter #(
      .NumReq    (NumPorts),
      .NumClasses(NumClasses)
  ) u_dut (
      .req_i  (req_i),
      .mask_i (mask_q),
      .grant_o(grant),
      .class_o(class_grant)
  );

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      mask_q <= '1;
    end else if (stands_i) begin
      for (int c = 0; c < NumClasses; c++) begin
        if (class_grant[c]) begin
          mask_q[c] <= ~(grant | (grant - NumPorts'(1)));
        end
      end
    end
  end

  // cycles each requester has waited while its class was served
  logic [NumClasses-1:0][NumPorts-1:0][WaitWidth-1:0] wait_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else begin
      for (int c = 0; c < NumClasses; c++) begin
        for (int i = 0; i < NumPorts; i++) begin
          if (!req_i[c][i] || (class_grant[c] && grant[i])) begin
            wait_q[c][i] <= '0;
          end else if (class_grant[c]) begin
            wait_q[c][i] <= wait_q[c][i] + 1'b1;
          end
        end
      end
    end
  end

  // a request, once raised, is held until granted
  logic [NumClasses-1:0][NumPorts-1:0] req_q;
  logic [NumClasses-1:0][NumPorts-1:0] grant_q;

  always_ff @(posedge clk_i) begin
    req_q <= req_i;
    for (int c = 0; c < NumClasses; c++) begin
      grant_q[c] <= class_grant[c] ? grant : '0;
    end
  end

  always_comb begin
    if (rst_ni) begin
      assume (stands_i);
      assume ((req_q & ~grant_q & ~req_i) == '0);
    end
  end

  // one grant, to the first class with a request, and no requester passed over a full round
  logic [NumClasses-1:0] class_any;
  logic [NumClasses-1:0] first_class;

  always_comb begin
    for (int c = 0; c < NumClasses; c++) begin
      class_any[c] = |req_i[c];
    end
    first_class = class_any & (~class_any + NumClasses'(1));
  end

  always_comb begin
    if (rst_ni) begin
      assert ((grant & (grant - NumPorts'(1))) == '0);
      assert (class_grant == first_class);
      assert ((|req_i) == (|grant));
      for (int c = 0; c < NumClasses; c++) begin
        assert (!class_grant[c] || (grant & ~req_i[c]) == '0);
        for (int i = 0; i < NumPorts; i++) begin
          assert (32'(wait_q[c][i]) < NumPorts);
        end
      end
    end
  end

  // the pointer sits just past the last winner, and every pass brings a waiting requester closer
  always_comb begin
    if (rst_ni) begin
      for (int c = 0; c < NumClasses; c++) begin
        int unsigned last;
        last = (2 * NumPorts - 1 - $countones(mask_q[c])) % NumPorts;
        assert (((~mask_q[c]) & ((~mask_q[c]) + NumPorts'(1))) == '0);
        for (int i = 0; i < NumPorts; i++) begin
          int unsigned distance;
          distance = (NumPorts + i - last) % NumPorts;
          if (distance == 0) begin
            distance = NumPorts;
          end
          assert (wait_q[c][i] == '0 || 32'(wait_q[c][i]) + distance <= NumPorts);
        end
      end
    end
  end

endmodule
