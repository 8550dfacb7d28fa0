module agr_table_swap_formal
  import agr_pkg::*;
(
    input logic                                 clk_i,
    input agr_csr_cfg_t                         cfg_i,
    input logic             [NumTorusPorts-1:0] live_ports_i,
    input logic                                 rx_valid_i,
    input agr_flit_t                            rx_flit_i,
    input agr_table_read_t                      lookahead_i,
    input logic                                 link_down_i,
    input agr_window_t                          window_i,
    input agr_grant_t                           grant_i,
    input logic                                 control_keep_i,
    input logic             [NumTorusPorts-1:0] control_ports_i,
    input agr_table_write_t                     write_i,
    input logic                                 begin_i,
    input agr_epoch_t                           begin_epoch_i,
    input logic                                 dirs_valid_i,
    input logic             [NumTorusPorts-1:0] dirs_i,
    input logic                                 finish_i,
    input agr_table_write_t                     unit_write_i,
    input logic                                 unit_begin_i,
    input agr_epoch_t                           unit_begin_epoch_i,
    input logic                                 unit_dirs_valid_i,
    input logic             [NumTorusPorts-1:0] unit_dirs_i,
    input logic                                 unit_finish_i,
    input logic                                 commit_i,
    input agr_epoch_t                           commit_epoch_i,
    input logic                                 readback_i,
    input logic             [    NodeWidth-2:0] readback_pair_i
);

  // four table entries and a 12-flit input buffer
  function automatic agr_cfg_t small_cfg();
    agr_cfg_t cfg;
    cfg = AgrDefaultCfg;
    cfg.TableDepth = 4;
    cfg.BufDepth = 12;
    cfg.BufReserved = 2;
    return cfg;
  endfunction

  localparam agr_cfg_t Cfg = small_cfg();

  logic rst_ni = 1'b0;

  always_ff @(posedge clk_i) begin
    rst_ni <= 1'b1;
  end

  agr_table_read_t  [ NumTableCopies-1:0]      table_read;
  agr_table_entry_t [ NumTableCopies-1:0][1:0] table_entry;
  agr_table_state_t                            table_state;
  agr_table_state_t [ NumTableCopies-1:0]      copy_state;
  agr_epoch_t                                  active_epoch;
  logic                                        active_epoch_valid;
  logic                                        commit_done;
  logic                                        commit_refused;
  logic                                        begin_refused;
  logic                                        readback_valid;
  agr_table_entry_t [                1:0]      readback;
  agr_event_t                                  table_event;

  agr_alloc_req_t   [         NumVcs-1:0]      alloc_req;
  agr_table_read_t                             input_read;
  logic             [         NumVcs-1:0]      rx_freed;
  logic                                        empty;
  logic             [         NumVcs-1:0]      poison;
  agr_xbar_in_t                                xbar;
  logic                                        control_valid;
  agr_flit_t                                   control_flit;
  agr_event_t                                  input_event;
  logic             [NumNodeCounters-1:0]      counts;

  always_comb begin
    table_read = '0;
    table_read[0] = input_read;
  end

  agr_table_mgr #(
      .Cfg(Cfg)
  ) u_table (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .read_i            (table_read),
      .entry_o           (table_entry),
      .state_o           (table_state),
      .copy_state_o      (copy_state),
      .active_epoch_o    (active_epoch),
      .active_valid_o    (active_epoch_valid),
      .write_i           (write_i),
      .begin_i           (begin_i),
      .begin_epoch_i     (begin_epoch_i),
      .dirs_valid_i      (dirs_valid_i),
      .dirs_i            (dirs_i),
      .finish_i          (finish_i),
      .unit_write_i      (unit_write_i),
      .unit_begin_i      (unit_begin_i),
      .unit_begin_epoch_i(unit_begin_epoch_i),
      .unit_dirs_valid_i (unit_dirs_valid_i),
      .unit_dirs_i       (unit_dirs_i),
      .unit_finish_i     (unit_finish_i),
      .commit_i          (commit_i),
      .commit_epoch_i    (commit_epoch_i),
      .commit_done_o     (commit_done),
      .commit_refused_o  (commit_refused),
      .begin_refused_o   (begin_refused),
      .readback_i        (readback_i),
      .readback_pair_i   (readback_pair_i),
      .readback_valid_o  (readback_valid),
      .readback_o        (readback),
      .event_o           (table_event)
  );

  agr_input_unit #(
      .Cfg (Cfg),
      .Port(0)
  ) u_input (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cfg_i          (cfg_i),
      .live_ports_i   (live_ports_i),
      .rx_valid_i     (rx_valid_i),
      .rx_flit_i      (rx_flit_i),
      .lookahead_i    (lookahead_i),
      .rx_freed_o     (rx_freed),
      .empty_o        (empty),
      .poison_o       (poison),
      .link_down_i    (link_down_i),
      .table_read_o   (input_read),
      .table_entry_i  (table_entry[0]),
      .table_state_i  (copy_state[0]),
      .window_i       (window_i),
      .alloc_req_o    (alloc_req),
      .grant_i        (grant_i),
      .xbar_o         (xbar),
      .control_valid_o(control_valid),
      .control_flit_o (control_flit),
      .control_keep_i (control_keep_i),
      .control_ports_i(control_ports_i),
      .event_o        (input_event),
      .event_ready_i  (1'b1),
      .event_lost_o   (),
      .event_due_o    (),
      .count_o        (counts)
  );

  // environment: one register request at a time, one compute unit request at a time and never
  // beside a register write, writes only to the writing bank, read-back of a writing or ready
  // bank, a unit begin only with an epoch the manager takes, and grants only to requesting
  // channels
  logic shadow_writing;
  logic shadow_ready;
  logic active_valid;
  (* keep *)logic env_ok;

  assign shadow_writing = table_state.bank[!table_state.active_bank].state == BankWriting;
  assign shadow_ready   = table_state.bank[!table_state.active_bank].state == BankReady;
  assign active_valid   = table_state.bank[table_state.active_bank].state == BankActive;

  always_comb begin
    logic [5:0] requests;
    logic [3:0] unit_requests;
    logic [3:0] register_writes;
    requests = {begin_i, dirs_valid_i, finish_i, commit_i, write_i.valid, readback_i};
    unit_requests = {unit_begin_i, unit_dirs_valid_i, unit_finish_i, unit_write_i.valid};
    register_writes = {begin_i, dirs_valid_i, finish_i, write_i.valid};
    env_ok = (requests & (requests - 6'd1)) == '0;
    env_ok &= (unit_requests & (unit_requests - 4'd1)) == '0;
    env_ok &= !(|unit_requests && |register_writes);
    env_ok &= !(write_i.valid || unit_write_i.valid) || shadow_writing;
    env_ok &= !readback_i || shadow_writing || shadow_ready;
    env_ok &= !unit_begin_i || !active_valid ||
        unit_begin_epoch_i == table_state.bank[table_state.active_bank].epoch + 8'd1;
    env_ok &= !grant_i.valid || (grant_i.vc < VcWidth'(NumVcs) && alloc_req[grant_i.vc].valid);
  end

  // the bank roles change only at an accepted commit, on the same cycle at every input
  logic commit_ok;
  logic commit_ok_q;
  agr_epoch_t commit_epoch_q;
  logic active_bank_q;
  (* keep *) logic ok_banks;

  assign commit_ok = commit_i && !unit_begin_i &&
      table_state.bank[!table_state.active_bank].state == BankReady &&
      table_state.bank[!table_state.active_bank].epoch == commit_epoch_i;

  always_ff @(posedge clk_i) begin
    commit_ok_q <= rst_ni && commit_ok;
    commit_epoch_q <= commit_epoch_i;
    active_bank_q <= table_state.active_bank;
  end

  always_comb begin
    ok_banks = table_state.bank[!table_state.active_bank].state != BankActive;
    ok_banks &= active_epoch_valid == active_valid;
    ok_banks &= (table_state.active_bank != active_bank_q) == commit_ok_q;
    ok_banks &= table_state.swap == commit_ok_q;
    if (commit_ok_q) begin
      ok_banks &= table_state.bank[table_state.active_bank].state == BankActive &&
          table_state.bank[table_state.active_bank].epoch == commit_epoch_q;
    end
    for (int c = 0; c < NumTableCopies; c++) begin
      ok_banks &= copy_state[c] == table_state;
    end
  end

  // a route is read from the active bank, or from the ready bank only for an escape packet of
  // that bank's own epoch, and never from a bank being written
  agr_table_state_t route_state;
  agr_route_word_t route_word;
  agr_route_t route;
  logic route_used;
  (* keep *) logic ok_route_bank;

  assign route_state = copy_state[0];
  assign route_word = u_input.u_route.compute_word;
  assign route = u_input.u_route.computed_route;
  assign route_used = u_input.u_route.compute_arrival || u_input.u_route.reread_q;

  always_comb begin
    logic table_valid;
    table_valid   = route_state.bank[route_state.active_bank].state == BankActive;
    ok_route_bank = 1'b1;
    if (route_used && table_valid && !route.discard) begin
      ok_route_bank = route.bank == route_state.active_bank ||
          (route_state.bank[route.bank].state == BankReady && route_word.escape &&
           route_state.bank[route.bank].epoch[EpochWidth-1:0] == route_word.epoch);
    end
  end

  // a packet keeps the bank, epoch, output port and channel of its head from the head's grant
  // until its tail leaves, which the input shows as a held request
  logic [NumVcs-1:0] held_q;
  logic [NumVcs-1:0] head_granted_q;
  logic [NumVcs-1:0] bank_q;
  logic [NumVcs-1:0][EpochWidth-1:0] epoch_q;
  logic [NumVcs-1:0][PortWidth-1:0] port_q;
  logic [NumVcs-1:0][VcWidth-1:0] out_vc_q;
  (* keep *) logic ok_packet;

  always_ff @(posedge clk_i) begin
    for (int v = 0; v < NumVcs; v++) begin
      held_q[v] <= rst_ni && alloc_req[v].held;
      head_granted_q[v] <= rst_ni && grant_i.valid && grant_i.vc == VcWidth'(v) &&
          !alloc_req[v].held;
      bank_q[v] <= alloc_req[v].route.bank;
      epoch_q[v] <= alloc_req[v].route.epoch;
      if (grant_i.valid && grant_i.vc == VcWidth'(v) && !alloc_req[v].held) begin
        port_q[v]   <= grant_i.out_port;
        out_vc_q[v] <= grant_i.out_vc;
      end else begin
        port_q[v]   <= alloc_req[v].out_port;
        out_vc_q[v] <= alloc_req[v].out_vc;
      end
    end
  end

  always_comb begin
    ok_packet = 1'b1;
    for (int v = 0; v < NumVcs; v++) begin
      if (alloc_req[v].held && (held_q[v] || head_granted_q[v])) begin
        ok_packet &= alloc_req[v].route.bank == bank_q[v];
        ok_packet &= alloc_req[v].route.epoch == epoch_q[v];
        ok_packet &= alloc_req[v].out_port == port_q[v];
        ok_packet &= alloc_req[v].out_vc == out_vc_q[v];
      end
      ok_packet &= !alloc_req[v].held || held_q[v] || head_granted_q[v];
    end
  end

  // an escape head without an output channel is not granted in the cycle of a swap, because its
  // route still comes from the old bank
  (* keep *) logic ok_swap_grant;

  always_comb begin
    ok_swap_grant = 1'b1;
    for (int v = 0; v < NumVcs; v++) begin
      if (route_state.swap && grant_i.valid && grant_i.vc == VcWidth'(v) && !alloc_req[v].held &&
          alloc_req[v].route.escape && alloc_req[v].route.esc_valid) begin
        ok_swap_grant = 1'b0;
      end
    end
  end

  // an arriving control flit goes to the controller in its cycle and never into the buffer
  (* keep *) logic ok_control;

  always_comb begin
    ok_control = 1'b1;
    if (rx_valid_i && rx_flit_i.vc == VcControl && !control_keep_i) begin
      ok_control = control_valid && control_flit == rx_flit_i && !u_input.write_valid;
    end
  end

endmodule
