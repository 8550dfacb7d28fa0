module agr_table_mgr
  import agr_pkg::*;
#(
    parameter agr_cfg_t Cfg = AgrDefaultCfg
) (
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  agr_table_read_t  [NumTableCopies-1:0]      read_i,
    output agr_table_entry_t [NumTableCopies-1:0][1:0] entry_o,
    output agr_table_state_t                           state_o,
    output agr_table_state_t [NumTableCopies-1:0]      copy_state_o,
    output agr_epoch_t                                 active_epoch_o,
    output logic                                       active_valid_o,
    input  agr_table_write_t                           write_i,
    input  logic                                       begin_i,
    input  agr_epoch_t                                 begin_epoch_i,
    input  logic                                       dirs_valid_i,
    input  logic             [ NumTorusPorts-1:0]      dirs_i,
    input  logic                                       finish_i,
    input  agr_table_write_t                           unit_write_i,
    input  logic                                       unit_begin_i,
    input  agr_epoch_t                                 unit_begin_epoch_i,
    input  logic                                       unit_dirs_valid_i,
    input  logic             [ NumTorusPorts-1:0]      unit_dirs_i,
    input  logic                                       unit_finish_i,
    input  logic                                       commit_i,
    input  agr_epoch_t                                 commit_epoch_i,
    output logic                                       commit_done_o,
    output agr_epoch_t                                 commit_done_epoch_o,
    output logic                                       begin_done_o,
    output agr_epoch_t                                 begin_done_epoch_o,
    output logic                                       commit_refused_o,
    output logic                                       begin_refused_o,
    input  logic                                       readback_i,
    input  logic             [     NodeWidth-2:0]      readback_pair_i,
    output logic                                       readback_valid_o,
    output agr_table_entry_t [               1:0]      readback_o,
    output agr_event_t                                 event_o
);

  localparam int unsigned Pairs = Cfg.TableDepth / 2;
  localparam int unsigned PairWidth = (Pairs > 1) ? $clog2(Pairs) : 1;
  localparam int unsigned WordWidth = 2 * TableEntryWidth;
  localparam int unsigned NumBanks = 2;
  localparam int unsigned DepthLog = $clog2(Cfg.TableDepth);
  localparam bit DepthLegal = Cfg.TableDepth >= 4 && DepthLog <= NodeWidth &&
      (1 << DepthLog) == Cfg.TableDepth;

  typedef logic [PairWidth-1:0] pair_t;
  typedef logic [WordWidth-1:0] word_t;

  agr_table_state_t state_q;
  agr_table_state_t state_d;

  logic active_bank;
  logic shadow_bank;
  logic active_valid;
  logic shadow_writing;
  logic shadow_ready;
  logic [NumTorusPorts-1:0] active_dirs;
  logic [NumTorusPorts-1:0] shadow_dirs;
  logic commit_accept;
  logic begin_accept;
  agr_epoch_t next_epoch;

  agr_table_write_t write;
  logic begin_valid;
  agr_epoch_t begin_epoch;
  logic dirs_valid;
  logic [NumTorusPorts-1:0] dirs;
  logic finish;

  logic write_valid_q;
  logic write_bank_q;
  pair_t write_pair_q;
  word_t write_word_q;
  agr_table_entry_t [1:0] write_entries;

  localparam int unsigned CopyWidth = $clog2(NumTableCopies);

  typedef logic [CopyWidth-1:0] copy_t;

  logic readback_q;
  logic readback_bank_q;
  pair_t readback_pair_q;
  logic readback_pending_q;
  logic readback_source_q;
  copy_t readback_copy_q;
  logic readback_bank_writing;
  logic readback_serve;
  copy_t readback_copy;
  logic [NumTableCopies-1:0] readback_grant;

  logic commit_done_q;
  agr_epoch_t commit_done_epoch_q;
  logic begin_done_q;
  agr_epoch_t begin_done_epoch_q;
  logic commit_refused_q;
  logic begin_refused_q;
  agr_event_t event_q;

  word_t [NumTableCopies-1:0][NumBanks-1:0] rdata;
  logic [NumTableCopies-1:0][NumBanks-1:0] read_valid_q;
  logic [NumTableCopies-1:0] read_half_q;

  // bank roles
  assign active_bank = state_q.active_bank;
  assign shadow_bank = ~state_q.active_bank;
  assign active_valid = state_q.bank[active_bank].state == BankActive;
  assign shadow_writing = state_q.bank[shadow_bank].state == BankWriting;
  assign shadow_ready = state_q.bank[shadow_bank].state == BankReady;
  assign active_dirs = state_q.bank[active_bank].up_dirs;
  assign shadow_dirs = state_q.bank[shadow_bank].up_dirs;

  // the two writers, never active in the same cycle
  always_comb begin
    write = unit_write_i.valid ? unit_write_i : write_i;
    begin_valid = begin_i || unit_begin_i;
    begin_epoch = unit_begin_i ? unit_begin_epoch_i : begin_epoch_i;
    dirs_valid = dirs_valid_i || unit_dirs_valid_i;
    dirs = unit_dirs_valid_i ? unit_dirs_i : dirs_i;
    finish = finish_i || unit_finish_i;
  end

  // epochs are never skipped, so a new table always carries the active epoch plus one
  assign next_epoch = state_q.bank[active_bank].epoch + EpochNumWidth'(1);
  assign begin_accept = begin_valid && (!active_valid || begin_epoch == next_epoch);

  // A begin of the compute unit can meet a commit in one cycle when a late notice restarts the
  // computation. The begin is taken and the commit refused, because the bank is stale.
  assign commit_accept = commit_i && shadow_ready && !begin_accept &&
      state_q.bank[shadow_bank].epoch == commit_epoch_i;

  // bank state
  always_comb begin
    state_d = state_q;
    state_d.swap = 1'b0;

    if (begin_accept) begin
      state_d.bank[shadow_bank].state   = BankWriting;
      state_d.bank[shadow_bank].epoch   = begin_epoch;
      state_d.bank[shadow_bank].up_dirs = '0;
    end else if (dirs_valid && shadow_writing) begin
      state_d.bank[shadow_bank].up_dirs = dirs;
    end else if (finish && shadow_writing) begin
      state_d.bank[shadow_bank].state = BankReady;
    end else if (commit_accept) begin
      state_d.active_bank = shadow_bank;
      state_d.bank[shadow_bank].state = BankActive;
      state_d.bank[active_bank].state = BankIdle;
      state_d.swap = 1'b1;
      state_d.committed = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= '0;
    end else begin
      state_q <= state_d;
    end
  end

  assign state_o = state_q;

  // one copy of the state per table copy, and the active epoch already selected for the
  // controller, because the active bank fans out into every route compute and the record and
  // its buffering alone missed the clock
  agr_table_state_t [NumTableCopies-1:0] copy_state_q;
  agr_epoch_t active_epoch_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy_state_q   <= '0;
      active_epoch_q <= '0;
    end else begin
      for (int unsigned c = 0; c < NumTableCopies; c++) copy_state_q[c] <= state_d;
      active_epoch_q <= state_d.bank[state_d.active_bank].epoch;
    end
  end

  // the first commit is kept as its own bit, so the inputs and the controller read no bank decode
  assign copy_state_o   = copy_state_q;
  assign active_epoch_o = active_epoch_q;
  assign active_valid_o = state_q.committed;

  // drain flag and parity of a new pair
  function automatic logic turns_up(logic [PortWidth-1:0] port, logic [NumTorusPorts-1:0] old_dirs,
                                    logic [NumTorusPorts-1:0] new_dirs);
    logic result;
    result = 1'b0;
    for (int torus = 0; torus < NumTorusPorts; torus++) begin
      if (port == PortWidth'(torus)) begin
        result = !old_dirs[torus] && new_dirs[torus];
      end
    end
    return result;
  endfunction

  always_comb begin
    for (int half = 0; half < 2; half++) begin
      write_entries[half] = write.entries[half];
      write_entries[half].drain = active_valid &&
          turns_up(write.entries[half].up_port, active_dirs, shadow_dirs);
      write_entries[half].parity = entry_parity(write_entries[half]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_valid_q <= 1'b0;
      write_bank_q  <= 1'b0;
    end else begin
      write_valid_q <= write.valid && shadow_writing;
      write_bank_q  <= shadow_bank;
    end
  end

  always_ff @(posedge clk_i) begin
    if (write.valid) begin
      write_pair_q <= pair_t'(write.pair);
      write_word_q <= write_entries;
    end
  end

  // Read-back of the other bank. A writing bank is read in copy 0 in a cycle without a pair
  // write. A ready bank also serves escape lookahead reads, so it is read in the lowest copy
  // that has no lookahead read in that cycle, and the request waits while every copy has one.
  assign readback_bank_writing = state_q.bank[readback_bank_q].state == BankWriting;

  always_comb begin
    readback_grant = '0;
    readback_copy  = '0;
    if (readback_q) begin
      if (readback_bank_writing) begin
        readback_grant[0] = !write_valid_q;
      end else begin
        for (int c = NumTableCopies - 1; c >= 0; c--) begin
          if (!read_i[c].valid) begin
            readback_grant = NumTableCopies'(1) << c;
            readback_copy  = copy_t'(c);
          end
        end
      end
    end
  end

  assign readback_serve = |readback_grant;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      readback_q <= 1'b0;
      readback_bank_q <= 1'b0;
      readback_pending_q <= 1'b0;
      readback_source_q <= 1'b0;
      readback_copy_q <= '0;
    end else begin
      if (readback_i && (shadow_writing || shadow_ready)) begin
        readback_q <= 1'b1;
        readback_bank_q <= shadow_bank;
      end else if (readback_serve) begin
        readback_q <= 1'b0;
      end
      readback_pending_q <= readback_serve;
      readback_source_q <= readback_bank_q;
      readback_copy_q <= readback_copy;
    end
  end

  always_ff @(posedge clk_i) begin
    if (readback_i) begin
      readback_pair_q <= pair_t'(readback_pair_i);
    end
  end

  assign readback_valid_o = readback_pending_q;
  always_comb begin
    readback_o = '0;
    for (int c = 0; c < NumTableCopies; c++) begin
      if (readback_pending_q && readback_copy_q == copy_t'(c)) begin
        readback_o = rdata[c][readback_source_q];
      end
    end
  end

  // table copies
  for (genvar copy = 0; copy < NumTableCopies; copy++) begin : g_copy
    for (genvar bank = 0; bank < NumBanks; bank++) begin : g_bank
      logic  writing;
      logic  readable;
      logic  request;
      logic  write_enable;
      pair_t address;

      logic  readback;

      // the writing bank serves only the writers and the read-back, the others the lookahead
      // reads and the read-back
      assign writing = state_q.bank[bank].state == BankWriting;
      assign readable = state_q.bank[bank].state inside {BankReady, BankActive};
      assign write_enable = writing && write_valid_q && write_bank_q == 1'(bank);
      assign readback = readback_grant[copy] && readback_bank_q == 1'(bank);
      assign request = writing ? write_enable || readback :
          (read_i[copy].valid && readable) || readback;
      assign address = readback ? readback_pair_q :
          writing ? write_pair_q : pair_t'(read_i[copy].index >> 1);

      agr_ram_1p #(
          .Depth(Pairs),
          .Width(WordWidth)
      ) u_ram (
          .clk_i  (clk_i),
          .req_i  (request),
          .we_i   (write_enable),
          .addr_i (address),
          .wdata_i(write_word_q),
          .rdata_o(rdata[copy][bank])
      );

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          read_valid_q[copy][bank] <= 1'b0;
        end else begin
          read_valid_q[copy][bank] <= read_i[copy].valid && readable;
        end
      end

      assign entry_o[copy][bank] = !read_valid_q[copy][bank] ? '0 :
          read_half_q[copy] ? rdata[copy][bank][TableEntryWidth+:TableEntryWidth] :
          rdata[copy][bank][0+:TableEntryWidth];
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        read_half_q[copy] <= 1'b0;
      end else if (read_i[copy].valid) begin
        read_half_q[copy] <= read_i[copy].index[0];
      end
    end
  end

  // commit outcome and events
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_done_q <= 1'b0;
      commit_done_epoch_q <= '0;
      begin_done_q <= 1'b0;
      begin_done_epoch_q <= '0;
      commit_refused_q <= 1'b0;
      begin_refused_q <= 1'b0;
      event_q <= '0;
    end else begin
      commit_done_q <= commit_accept;
      begin_done_q  <= begin_accept;
      if (commit_accept) begin
        commit_done_epoch_q <= commit_epoch_i;
      end
      if (begin_accept) begin
        begin_done_epoch_q <= begin_epoch;
      end
      commit_refused_q <= commit_i && !commit_accept;
      begin_refused_q <= begin_i && !begin_accept;
      event_q <= '0;
      if (begin_valid && !begin_accept) begin
        event_q.valid <= 1'b1;
        event_q.kind  <= EventBeginRefused;
        event_q.epoch <= begin_epoch;
        event_q.info  <= state_q.bank[active_bank].epoch[6:0];
      end
      if (commit_i) begin
        event_q.valid <= 1'b1;
        event_q.epoch <= commit_epoch_i;
        if (commit_accept) begin
          event_q.kind <= EventCommit;
          event_q.info <= 7'(shadow_bank);
        end else begin
          event_q.kind <= EventCommitRefused;
          event_q.info <= {state_q.bank[shadow_bank].epoch[4:0], state_q.bank[shadow_bank].state};
        end
      end
    end
  end

  assign commit_done_o = commit_done_q;
  assign commit_done_epoch_o = commit_done_epoch_q;
  assign begin_done_o = begin_done_q;
  assign begin_done_epoch_o = begin_done_epoch_q;
  assign commit_refused_o = commit_refused_q;
  assign begin_refused_o = begin_refused_q;
  assign event_o = event_q;

  // assertions
  initial begin
    assert (DepthLegal)
    else $fatal(1, "agr_table_mgr needs a power-of-two table depth of 4 to 4096");
  end

`ifndef SYNTHESIS
  logic [5:0] requests;
  logic [3:0] register_writes;
  logic [3:0] unit_writes;
  logic ram_write_legal;
  logic swap_legal;

  assign requests = {begin_i, dirs_valid_i, finish_i, commit_i, write_i.valid, readback_i};
  assign register_writes = {begin_i, dirs_valid_i, finish_i, write_i.valid};
  assign unit_writes = {unit_begin_i, unit_dirs_valid_i, unit_finish_i, unit_write_i.valid};
  assign ram_write_legal = state_q.bank[write_bank_q].state == BankWriting &&
      !(readback_grant[0] && readback_bank_q == write_bank_q);
  assign swap_legal = state_q.bank[active_bank].state == BankActive &&
      state_q.bank[shadow_bank].state == BankIdle;

  default clocking @(posedge clk_i);
  endclocking

  // the reset only disables the checks, it is not sampled as data
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_ni);
  /* verilator lint_on SYNCASYNCNET */

  a_requests_one_hot :
  assert property ($onehot0(requests));
  a_unit_one_hot :
  assert property ($onehot0(unit_writes));
  a_one_writer :
  assert property (!(|register_writes && |unit_writes));
  a_unit_begin_taken :
  assert property (unit_begin_i |-> begin_accept);
  a_write_needs_writing_bank :
  assert property (write.valid |-> shadow_writing);
  a_readback_needs_other_bank :
  assert property (readback_i |-> shadow_writing || shadow_ready);
  a_readback_one_at_a_time :
  assert property (readback_i |-> !readback_q);
  a_ram_write_in_writing_bank :
  assert property (write_valid_q |-> ram_write_legal);
  a_one_active_bank :
  assert property (state_q.bank[shadow_bank].state != BankActive);
  a_active_stays :
  assert property (active_valid |=> state_q.bank[state_q.active_bank].state == BankActive);
  a_swap_on_commit :
  assert property (commit_accept |=> state_q.swap && swap_legal);
  a_swap_one_cycle :
  assert property (state_q.swap |=> !state_q.swap);
  a_state_known :
  assert property (!$isunknown(state_q));

  for (genvar c = 0; c < NumTableCopies; c++) begin : g_copy_checks
    assert property (copy_state_q[c] == state_q);
  end

  assert property (active_epoch_q == state_q.bank[state_q.active_bank].epoch);

  // no epoch is compared before the first commit, and the first one stays
  a_active_valid :
  assert property (state_q.committed == active_valid);
  a_first_begin_any_epoch :
  assert property (begin_valid && !active_valid |-> begin_accept);
  a_active_valid_kept :
  assert property (state_q.committed |=> state_q.committed);

  cover_begin_refused :
  cover property (begin_i && active_valid && !begin_accept);
  cover_begin_meets_commit :
  cover property (unit_begin_i && commit_i);
  cover_readback_ready_bank :
  cover property (readback_serve && !readback_bank_writing);
`endif

endmodule
