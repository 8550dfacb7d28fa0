module agr_drain_log
  import agr_pkg::*;
#(
    localparam int unsigned LostWidth = 3
) (
    input  logic                              clk_i,
    // verilator lint_off SYNCASYNCNET
    // the reset also disables the assertions, which Verilator counts as a synchronous use
    input  logic                              rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                              full_i,
    input  logic                              spill_i,
    input  logic                              write_error_i,
    input  logic            [            1:0] write_resp_i,
    input  agr_route_word_t                   write_header_i,
    input  logic                              read_error_i,
    input  logic            [            1:0] read_resp_i,
    input  logic                              read_bad_length_i,
    input  agr_route_word_t                   read_header_i,
    input  logic                              poison_i,
    input  agr_route_word_t                   poison_header_i,
    input  logic            [LengthWidth-1:0] poison_flits_i,
    output agr_event_t                        event_o,
    // the log's holding register of this unit is free
    input  logic                              event_ready_i,
    output logic            [  LostWidth-1:0] lost_o,
    output logic            [NumEventKinds-1:0] due_o
);

  localparam int unsigned NumKinds = 5;
  localparam logic [6:0] InfoSpill = 7'd1;
  localparam logic [6:0] InfoNoCredit = 7'd2;

  // one waiting event per kind, offered in turn
  logic full_pending_q;
  logic spill_pending_q;
  logic write_pending_q;
  logic read_pending_q;
  logic poison_pending_q;
  agr_event_t write_event_q;
  agr_event_t read_event_q;
  agr_event_t poison_event_q;
  logic [NumKinds-1:0] pending;
  logic [NumKinds-1:0] masked;
  logic [NumKinds-1:0] pick;
  logic [NumKinds-1:0] turn_mask_q;
  logic emit_full;
  logic emit_spill;
  logic emit_write;
  logic emit_read;
  logic emit_poison;
  logic event_send;

  // the event offered to the log stays until the log takes it
  assign event_send = !event_o.valid || event_ready_i;

  assign pending = {
    poison_pending_q, read_pending_q, write_pending_q, spill_pending_q, full_pending_q
  };
  assign masked = pending & turn_mask_q;
  assign pick = !event_send ? '0 : (|masked) ? masked & (~masked + NumKinds'(1)) :
      pending & (~pending + NumKinds'(1));
  assign {emit_poison, emit_read, emit_write, emit_spill, emit_full} = pick;

  // An event that arrives while one of its kind still waits takes its place, so the waiting
  // one is never logged and is counted as lost instead.
  logic [ NumKinds-1:0] replaced;
  logic [LostWidth-1:0] replaced_count;

  assign replaced = {
    full_i && full_pending_q && !emit_full,
    spill_i && spill_pending_q && !emit_spill,
    write_error_i && write_pending_q && !emit_write,
    read_error_i && read_pending_q && !emit_read,
    poison_i && poison_pending_q && !emit_poison
  };

  always_comb begin
    replaced_count = '0;
    for (int kind = 0; kind < NumKinds; kind++) begin
      replaced_count = replaced_count + LostWidth'(replaced[kind]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      full_pending_q <= 1'b0;
      spill_pending_q <= 1'b0;
      write_pending_q <= 1'b0;
      read_pending_q <= 1'b0;
      poison_pending_q <= 1'b0;
      write_event_q <= '0;
      read_event_q <= '0;
      poison_event_q <= '0;
      event_o <= '0;
      lost_o <= '0;
      due_o <= '0;
      turn_mask_q <= '1;
    end else begin
      lost_o <= replaced_count;
      due_o <= '0;
      due_o[EventDrain] <= full_i || spill_i;
      due_o[EventAxiError] <= write_error_i || read_error_i;
      due_o[EventPoisonDrop] <= poison_i;
      // the kinds after the one offered come first next time
      if (pick != '0) begin
        turn_mask_q <= ~((pick << 1) - NumKinds'(1));
      end
      full_pending_q <= (full_pending_q && !emit_full) || full_i;
      spill_pending_q <= (spill_pending_q && !emit_spill) || spill_i;
      write_pending_q <= (write_pending_q && !emit_write) || write_error_i;
      read_pending_q <= (read_pending_q && !emit_read) || read_error_i;
      poison_pending_q <= (poison_pending_q && !emit_poison) || poison_i;

      if (write_error_i) begin
        write_event_q <= '{
            valid: 1'b1,
            kind: EventAxiError,
            port: PortService,
            epoch: agr_epoch_t'(write_header_i.epoch),
            info: {5'd0, write_resp_i},
            header: write_header_i
        };
      end
      if (read_error_i) begin
        read_event_q <= '{
            valid: 1'b1,
            kind: EventAxiError,
            port: PortService,
            epoch: '0,
            info: {3'd0, read_bad_length_i, 1'b1, read_resp_i},
            header: read_header_i
        };
      end
      if (poison_i) begin
        poison_event_q <= '{
            valid: 1'b1,
            kind: EventPoisonDrop,
            port: PortService,
            epoch: agr_epoch_t'(poison_header_i.epoch),
            info: 7'(poison_flits_i),
            header: poison_header_i
        };
      end

      if (event_send) begin
        event_o <= '0;
      end
      if (emit_full) begin
        event_o <= '{
            valid: 1'b1,
            kind: EventDrain,
            port: PortService,
            epoch: '0,
            info: InfoNoCredit,
            header: '0
        };
      end else if (emit_spill) begin
        event_o <= '{
            valid: 1'b1,
            kind: EventDrain,
            port: PortService,
            epoch: '0,
            info: InfoSpill,
            header: '0
        };
      end else if (emit_write) begin
        event_o <= write_event_q;
      end else if (emit_read) begin
        event_o <= read_event_q;
      end else if (emit_poison) begin
        event_o <= poison_event_q;
      end
    end
  end

  // assertions
`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  assert property (write_error_i |-> write_resp_i[1])
  else $error("agr_drain_log: write error logged with an okay response");

  assert property (poison_i |-> poison_flits_i != '0 &&
                   poison_flits_i <= LengthWidth'(MaxPacketFlits))
  else $error("agr_drain_log: poison drop of an impossible length");

  assert property (event_o.valid && $past(event_send) |-> $past(
      full_pending_q || spill_pending_q || write_pending_q || read_pending_q || poison_pending_q
  ))
  else $error("agr_drain_log: event reported that was not waiting");

  assert property (event_o.valid && !event_ready_i |=> $stable(event_o))
  else $error("agr_drain_log: event changed before the log took it");

  cover_drain_event_replaced :
  cover property (replaced != '0);
`endif

endmodule
