// the ternary 2-cube alone, so that no idle router is simulated
module agr_tb_net_ternary;
  agr_tb_net #(
      .MaxNodes(9),
      .DefaultTorus("3x3x1")
  ) bench ();
endmodule
