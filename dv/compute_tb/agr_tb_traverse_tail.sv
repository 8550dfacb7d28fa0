module agr_tb_traverse_tail;

  // A tail of eight states holds fewer than the 18 that three states in flight may push, so the
  // tail room check decides most issues.
  agr_tb_traverse #(.TailDepth(8)) bench ();

endmodule
