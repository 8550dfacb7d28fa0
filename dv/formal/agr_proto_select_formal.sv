module agr_proto_select_formal
  import agr_pkg::*;
(
    input logic                            clk_i,
    input agr_csr_cfg_t                    cfg_i,
    input logic          [NumTorusPorts:0] load_i,
    input agr_window_t                     window_i,
    input logic          [NumTorusPorts:0] heard_i,
    input logic                            declared_i,
    input logic                            second_epoch_i,
    input logic                            event_ready_i
);

  // a 16-cycle interval at most
  localparam int unsigned PhaseWidth = 4;

  logic rst_ni = 1'b0;

  always_ff @(posedge clk_i) begin
    rst_ni <= 1'b1;
  end

  agr_window_t window;
  agr_select_status_t status;
  agr_event_t event_out;
  logic event_lost;

  agr_proto_select #(
      .PhaseWidth(PhaseWidth)
  ) u_dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .cfg_i         (cfg_i),
      .load_i        (load_i),
      .window_i      (window_i),
      .heard_i       (heard_i),
      .declared_i    (declared_i),
      .second_epoch_i(second_epoch_i),
      .window_o      (window),
      .status_o      (status),
      .event_o       (event_out),
      .event_ready_i (event_ready_i),
      .event_lost_o  (event_lost)
  );

  // the controller keeps its latched protocol while a window is open
  logic past_valid_q;
  agr_window_t window_in_q;
  agr_window_t window_q;
  agr_select_status_t status_q;
  agr_level_t held_class_q;

  always_ff @(posedge clk_i) begin
    past_valid_q <= rst_ni;
    window_in_q <= window_i;
    window_q <= window;
    status_q <= status;
    held_class_q <= u_dut.load_class_held_q;
  end

  (* keep *) logic env_ok;

  assign env_ok = !(past_valid_q && window_in_q.open && window_i.open) ||
      window_i.protocol == window_in_q.protocol;

  logic in_window;

  assign in_window = past_valid_q && window_q.open && window.open;

  // severity never falls within a window
  (* keep *) logic ok_severity;

  assign ok_severity = !in_window || status.severity >= status_q.severity;

  // the protocol changes within a window only on a severity rise
  (* keep *) logic ok_protocol;

  assign ok_protocol = !in_window || window.protocol == window_q.protocol ||
      status.severity > status_q.severity;

  // the load class taken before the opening is held
  (* keep *) logic ok_class;

  assign ok_class = !in_window || u_dut.load_class_held_q == held_class_q;

endmodule
