// The deferral unit beside a mutated copy of itself, whose module dv/mutants/run.sh renames to
// agr_reconfig_defer_mutant. Both start from one state and take the same inputs, and their
// outputs must agree in every cycle after the first reset.
module agr_defer_equal_formal
  import agr_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         reset_i,
    input  agr_epoch_t                   active_i,
    input  agr_node_t                    dim_last_i,
    input  logic        [1:0]            cand_valid_i,
    input  logic        [1:0]            cand_recorded_i,
    input  agr_notice_t [1:0]            cand_notice_i,
    input  logic        [1:0]            record_free_i,
    input  agr_notice_t [2:0]            lookup_i,
    input  logic        [1:0]            new_valid_i,
    input  logic                         write_issue_i,
    input  logic                         write_done_i,
    input  logic                         owed_op_issue_i,
    input  logic                         owed_op_done_i,
    input  agr_map_field_t [5:0]         owed_row_i,
    input  logic                         owed_hit_i,
    input  logic                         owed_recorded_i
);
  function automatic agr_cfg_t small_cfg();
    agr_cfg_t cfg;
    cfg = AgrDefaultCfg;
    cfg.RecordDepth = 2;
    cfg.TableDepth = 4;
    return cfg;
  endfunction
  localparam agr_cfg_t Cfg = small_cfg();

  // reset in the first cycle and whenever reset_i asks
  logic started = 1'b0;
  always_ff @(posedge clk_i) started <= 1'b1;
  logic rst_ni;
  assign rst_ni = started && !reset_i;

  typedef struct packed {
    logic [1:0] push;
    logic [1:0] taken;
    logic [2:0] lookup_hit;
    logic write_valid;
    agr_map_op_t write_op;
    logic owed_op_valid;
    agr_map_op_t owed_op;
    logic owed_valid;
    agr_notice_t owed_notice;
    logic deferring;
    logic busy;
    logic [31:0] count;
  } outs_t;

  outs_t gold, mutant;

  agr_reconfig_defer #(.Cfg(Cfg), .NumCand(2), .NumLookup(3), .QueueDepth(2)) u_gold (
      .clk_i, .rst_ni, .active_i, .dim_last_i, .cand_valid_i, .cand_recorded_i, .cand_notice_i,
      .record_free_i, .push_o(gold.push), .taken_o(gold.taken), .lookup_i,
      .lookup_hit_o(gold.lookup_hit), .new_valid_i, .write_valid_o(gold.write_valid),
      .write_op_o(gold.write_op), .write_issue_i, .write_done_i,
      .owed_op_valid_o(gold.owed_op_valid), .owed_op_o(gold.owed_op), .owed_op_issue_i,
      .owed_op_done_i, .owed_row_i, .owed_valid_o(gold.owed_valid),
      .owed_notice_o(gold.owed_notice), .owed_hit_i, .owed_recorded_i,
      .deferring_o(gold.deferring), .busy_o(gold.busy), .count_o(gold.count));

  agr_reconfig_defer_mutant #(.Cfg(Cfg), .NumCand(2), .NumLookup(3), .QueueDepth(2)) u_mutant (
      .clk_i, .rst_ni, .active_i, .dim_last_i, .cand_valid_i, .cand_recorded_i, .cand_notice_i,
      .record_free_i, .push_o(mutant.push), .taken_o(mutant.taken), .lookup_i,
      .lookup_hit_o(mutant.lookup_hit), .new_valid_i, .write_valid_o(mutant.write_valid),
      .write_op_o(mutant.write_op), .write_issue_i, .write_done_i,
      .owed_op_valid_o(mutant.owed_op_valid), .owed_op_o(mutant.owed_op), .owed_op_issue_i,
      .owed_op_done_i, .owed_row_i, .owed_valid_o(mutant.owed_valid),
      .owed_notice_o(mutant.owed_notice), .owed_hit_i, .owed_recorded_i,
      .deferring_o(mutant.deferring), .busy_o(mutant.busy), .count_o(mutant.count));

  always_comb begin
    if (started) begin
      assert (gold == mutant);
    end
  end
endmodule
