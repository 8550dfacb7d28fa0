module agr_drain_reinject
  import agr_pkg::*;
#(
    parameter int unsigned Depth = 12,
    localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
    input  logic                             clk_i,
    // verilator lint_off SYNCASYNCNET
    // the reset also disables the assertions, which Verilator counts as a synchronous use
    input  logic                             rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                             read_valid_i,
    input  agr_flit_type_e                   read_ftype_i,
    input  logic            [ FlitWidth-1:0] read_data_i,
    input  logic                             fetch_start_i,
    input  logic                             fetch_beat_i,
    input  logic            [ FlitWidth-1:0] fetch_data_i,
    input  logic            [           1:0] fetch_resp_i,
    input  logic                             fetch_last_i,
    output logic                             fetch_active_o,
    output logic                             fetch_lost_o,
    output logic            [           1:0] fetch_error_o,
    output logic                             fetch_bad_length_o,
    output agr_route_word_t                  fetch_header_o,
    output logic            [CountWidth-1:0] total_o,
    output logic                             valid_o,
    output agr_flit_t                        flit_o,
    input  logic                             ready_i
);

  localparam int unsigned AddrWidth = $clog2(Depth);
  localparam int unsigned BeatWidth = $clog2(MaxPacketFlits + 1);

  typedef struct packed {
    agr_flit_type_e       ftype;
    logic [FlitWidth-1:0] data;
  } entry_t;

  function automatic logic [AddrWidth-1:0] next_addr(logic [AddrWidth-1:0] addr);
    return (addr == AddrWidth'(Depth - 1)) ? '0 : addr + 1'b1;
  endfunction

  // read-back of one slot, shown only once every beat arrived without error
  logic [BeatWidth-1:0] fetch_index_q;
  logic [LengthWidth-1:0] fetch_length_q;
  logic [1:0] fetch_error_q;
  logic fetch_bad_length_q;
  logic [1:0] fetch_error;
  logic fetch_bad_length;
  logic [LengthWidth-1:0] fetch_length;
  logic fetch_bad;
  logic fetch_push;
  logic fetch_commit;
  logic fetch_lost;
  logic fetch_active_q;
  agr_route_word_t fetch_header_q;
  agr_route_word_t fetch_word;

  assign fetch_word = fetch_data_i[RouteWordWidth-1:0];
  assign fetch_length = (fetch_index_q == '0) ? fetch_word.length : fetch_length_q;
  assign fetch_error = (fetch_error_q != 2'b00) ? fetch_error_q : fetch_resp_i;
  assign fetch_bad_length = fetch_bad_length_q || (fetch_index_q == '0 &&
      (fetch_length == '0 || fetch_length > LengthWidth'(MaxPacketFlits)));
  assign fetch_bad = fetch_error != 2'b00 || fetch_bad_length;
  assign fetch_push = fetch_beat_i && !fetch_bad && fetch_length > fetch_index_q;
  assign fetch_commit = fetch_beat_i && fetch_last_i && !fetch_bad;
  assign fetch_lost = fetch_beat_i && fetch_last_i && fetch_bad;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_active_q <= 1'b0;
      fetch_index_q <= '0;
      fetch_length_q <= '0;
      fetch_error_q <= '0;
      fetch_bad_length_q <= 1'b0;
      fetch_header_q <= '0;
    end else begin
      if (fetch_start_i) begin
        fetch_active_q <= 1'b1;
        fetch_index_q <= '0;
        fetch_error_q <= '0;
        fetch_bad_length_q <= 1'b0;
      end else if (fetch_beat_i) begin
        fetch_index_q <= fetch_index_q + 1'b1;
        fetch_length_q <= fetch_length;
        fetch_error_q <= fetch_error;
        fetch_bad_length_q <= fetch_bad_length;
        if (fetch_index_q == '0) begin
          fetch_header_q <= fetch_word;
        end
        if (fetch_last_i) begin
          fetch_active_q <= 1'b0;
        end
      end
    end
  end

  // reinjection queue, ring beats stay hidden until their burst ends well
  entry_t [Depth-1:0] queue_q;
  logic [AddrWidth-1:0] write_q;
  logic [AddrWidth-1:0] commit_q;
  logic [AddrWidth-1:0] read_q;
  logic [CountWidth-1:0] total_q;
  logic [CountWidth-1:0] pending_q;
  logic push;
  entry_t entry;
  logic take;
  logic [CountWidth-1:0] visible;

  assign push = read_valid_i || fetch_push;
  assign entry = read_valid_i ?
      '{ftype: read_ftype_i, data: read_data_i} :
      '{
          ftype: agr_flit_type_e'({fetch_length == fetch_index_q + 1'b1, fetch_index_q == '0}),
          data: fetch_data_i
      };
  assign visible = total_q - pending_q;
  assign take = valid_o && ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q <= '0;
      commit_q <= '0;
      read_q <= '0;
      total_q <= '0;
      pending_q <= '0;
    end else begin
      if (fetch_lost) begin
        write_q   <= commit_q;
        pending_q <= '0;
        total_q   <= total_q - pending_q - CountWidth'(take);
      end else begin
        if (push) begin
          write_q <= next_addr(write_q);
        end
        if (read_valid_i) begin
          commit_q <= next_addr(write_q);
        end else if (fetch_commit) begin
          commit_q  <= fetch_push ? next_addr(write_q) : write_q;
          pending_q <= '0;
        end else if (fetch_push) begin
          pending_q <= pending_q + 1'b1;
        end
        total_q <= total_q + CountWidth'(push) - CountWidth'(take);
      end
      if (take) begin
        read_q <= next_addr(read_q);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (push) begin
      queue_q[write_q] <= entry;
    end
  end

  assign valid_o = visible != '0;
  assign flit_o = '{
          poison: 1'b0,
          ftype: queue_q[read_q].ftype,
          vc: '0,
          data: queue_q[read_q].data
      };

  assign fetch_active_o = fetch_active_q;
  assign fetch_lost_o = fetch_lost;
  assign fetch_error_o = fetch_error;
  assign fetch_bad_length_o = fetch_bad_length;
  assign fetch_header_o = fetch_header_q;
  assign total_o = total_q;

  // assertions
  initial begin
    assert (Depth >= MaxPacketFlits)
    else $fatal(1, "agr_drain_reinject: the queue must hold a whole packet");
  end

`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  assert property (total_q <= CountWidth'(Depth))
  else $error("agr_drain_reinject: queue overflow");

  assert property (!(read_valid_i && fetch_active_q && fetch_beat_i))
  else $error("agr_drain_reinject: buffer read and ring beat in one cycle");

  assert property (valid_o && !ready_i |=> valid_o && $stable(flit_o))
  else $error("agr_drain_reinject: reinjected flit changed before it was taken");
`endif

endmodule
