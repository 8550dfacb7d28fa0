module agr_record_checker
  import agr_pkg::*;
#(
    parameter type notice_t = agr_notice_t,
    parameter int unsigned Depth = 32,
    parameter int unsigned NumAlloc = NumTorusPorts + 1,
    parameter int unsigned CountWidth = 6,
    parameter int unsigned RankWidth = 3
) (
    input logic                                                clk_i,
    input logic                                                rst_ni,
    input logic    [   Depth-1:0]                              valid_i,
    input notice_t [   Depth-1:0]                              notice_i,
    input logic    [   Depth-1:0][NumTorusPorts-1:0]           queued_i,
    input logic    [   Depth-1:0][NumTorusPorts-1:0]           expected_i,
    input logic    [   Depth-1:0]                              retire_i,
    input logic    [NumAlloc-1:0]                              stage_valid_i,
    input notice_t [NumAlloc-1:0]                              stage_notice_i,
    input logic    [NumAlloc-1:0][NumTorusPorts-1:0]           stage_queued_i,
    input logic    [NumAlloc-1:0][NumTorusPorts-1:0]           stage_expected_i,
    input logic    [NumAlloc-1:0][   Depth-1:0]                free_slot_i,
    input logic    [NumAlloc-1:0][RankWidth-1:0]               stage_rank_i,
    input logic    [NumAlloc-1:0]                              alloc_ok_i,
    input notice_t [NumAlloc-1:0]                              alloc_notice_i,
    input logic    [NumAlloc-1:0][NumTorusPorts-1:0]           alloc_queued_i,
    input logic    [NumTorusPorts-1:0]                         drop_ports_i,
    input logic    [NumTorusPorts-1:0]                         ack_valid_i,
    input notice_t [NumTorusPorts-1:0]                         ack_i,
    input logic    [CountWidth-1:0]                            used_i
);

  function automatic logic same_key(notice_t a, notice_t b);
    return a.epoch == b.epoch && a.origin == b.origin && a.origin_port == b.origin_port;
  endfunction

  // ports on which each held and staged entry may stop being pending
  logic [Depth-1:0][NumTorusPorts-1:0] pending;
  logic [Depth-1:0][NumTorusPorts-1:0] released;
  logic [NumAlloc-1:0][NumTorusPorts-1:0] stage_pending;
  logic [NumAlloc-1:0][NumTorusPorts-1:0] stage_released;
  logic [NumAlloc-1:0][Depth-1:0] stage_target;

  always_comb begin
    for (int i = 0; i < Depth; i++) begin
      pending[i] = queued_i[i] | expected_i[i];
      released[i] = drop_ports_i;
      for (int p = 0; p < NumTorusPorts; p++) begin
        released[i][p] |= ack_valid_i[p] && same_key(notice_i[i], ack_i[p]);
      end
    end
    for (int s = 0; s < NumAlloc; s++) begin
      stage_pending[s] = stage_queued_i[s] | stage_expected_i[s];
      stage_released[s] = drop_ports_i;
      for (int p = 0; p < NumTorusPorts; p++) begin
        stage_released[s][p] |= ack_valid_i[p] && same_key(stage_notice_i[s], ack_i[p]);
      end
      stage_target[s] = free_slot_i[stage_rank_i[s]] & ~valid_i;
    end
  end

  default clocking @(posedge clk_i);
  endclocking

  // the reset only disables the checks, it is not sampled as data
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_ni);
  /* verilator lint_on SYNCASYNCNET */

  a_capacity :
  assert property (used_i <= CountWidth'(Depth));

  for (genvar i = 0; i < Depth; i++) begin : g_entry
    a_entry_kept :
    assert property (valid_i[i] && !retire_i[i] |=> valid_i[i] &&
                     same_key(notice_i[i], $past(notice_i[i])));
    a_entry_pending :
    assert property (valid_i[i] && !retire_i[i] |=>
                     ($past(pending[i] & ~released[i]) & ~pending[i]) == '0);
    for (genvar j = i + 1; j < Depth; j++) begin : g_pair
      a_key_once :
      assert property (!(valid_i[i] && valid_i[j] && same_key(notice_i[i], notice_i[j])));
    end
    for (genvar s = 0; s < NumAlloc; s++) begin : g_stage
      a_key_once_staged :
      assert property (!(valid_i[i] && stage_valid_i[s] &&
                         same_key(notice_i[i], stage_notice_i[s])));
    end
  end

  for (genvar s = 0; s < NumAlloc; s++) begin : g_stage
    a_stage_slot_free :
    assert property (stage_valid_i[s] |-> $onehot(stage_target[s]));
    a_new_entry_pending :
    assert property (alloc_ok_i[s] |=> stage_valid_i[s] &&
                     same_key(stage_notice_i[s], $past(alloc_notice_i[s])) &&
                     ($past(alloc_queued_i[s] & ~drop_ports_i) & ~stage_pending[s]) == '0);
    for (genvar t = s + 1; t < NumAlloc; t++) begin : g_pair
      a_key_once_stage :
      assert property (!(stage_valid_i[s] && stage_valid_i[t] &&
                         same_key(stage_notice_i[s], stage_notice_i[t])));
    end
  end

  // a staged entry is written with the ports it was pending on
  for (genvar s = 0; s < NumAlloc; s++) begin : g_write
    for (genvar i = 0; i < Depth; i++) begin : g_entry
      a_staged_written :
      assert property (stage_valid_i[s] && stage_target[s][i] |=> valid_i[i] &&
                       same_key(notice_i[i], $past(stage_notice_i[s])) &&
                       ($past(stage_pending[s] & ~stage_released[s]) & ~pending[i]) == '0);
    end
  end

endmodule
