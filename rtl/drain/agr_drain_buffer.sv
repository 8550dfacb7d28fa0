module agr_drain_buffer
  import agr_pkg::*;
#(
    parameter agr_cfg_t Cfg = AgrDefaultCfg,
    localparam int unsigned AddrWidth = $clog2(Cfg.DrainFlits)
) (
    input  logic                 clk_i,
    // verilator lint_off SYNCASYNCNET
    // the reset also disables the assertions, which Verilator counts as a synchronous use
    input  logic                 rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                 write_valid_i,
    output logic                 write_ready_o,
    input  logic [AddrWidth-1:0] write_addr_i,
    input  logic [FlitWidth-1:0] write_data_i,
    input  logic                 write_tail_i,
    // tails written in this cycle, up to two
    output logic [          1:0] written_tails_o,
    input  logic                 read_i,
    input  logic [AddrWidth-1:0] read_addr_i,
    output logic [FlitWidth-1:0] read_data_o
);

  localparam int unsigned NumBanks = 2;
  localparam int unsigned BankDepth = Cfg.DrainFlits / NumBanks;
  localparam int unsigned BankAddrWidth = $clog2(BankDepth);
  localparam int unsigned SkidDepth = 2;

  typedef struct packed {
    logic [AddrWidth-1:0] addr;
    logic                 tail;
    logic [FlitWidth-1:0] data;
  } write_t;

  // skid of waiting writes, oldest in entry 0
  write_t [SkidDepth-1:0] skid_q;
  logic   [          1:0] skid_count_q;
  write_t                 incoming;
  logic                   write_take;
  write_t                 first;
  write_t                 second;
  logic                   first_valid;
  logic                   second_valid;
  logic                   first_go;
  logic                   second_go;

  // Ready comes from the skid count alone, so the staging pop never waits on the read
  // arbitration. The second entry takes the write that arrives while the first still waits.
  assign write_ready_o = skid_count_q != 2'(SkidDepth);
  assign write_take = write_valid_i && write_ready_o;
  assign incoming = '{addr: write_addr_i, tail: write_tail_i, data: write_data_i};

  // the two oldest writes, at most two exist because a full skid takes nothing
  assign first = skid_count_q != '0 ? skid_q[0] : incoming;
  assign first_valid = skid_count_q != '0 || write_take;
  assign second = skid_count_q == 2'd2 ? skid_q[1] : incoming;
  assign second_valid = skid_count_q == 2'd2 || (skid_count_q == 2'd1 && write_take);

  // written in order, two only in a cycle without a read
  assign first_go = first_valid && !(read_i && read_addr_i[0] == first.addr[0]);
  assign second_go = first_go && second_valid && !read_i && second.addr[0] != first.addr[0];
  assign written_tails_o = 2'(first_go && first.tail) + 2'(second_go && second.tail);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      skid_count_q <= '0;
    end else begin
      skid_count_q <= 2'(first_valid) + 2'(second_valid) - 2'(first_go) - 2'(second_go);
    end
  end

  always_ff @(posedge clk_i) begin
    if (first_go ? second_valid && !second_go : skid_count_q == '0 && first_valid) begin
      skid_q[0] <= skid_count_q == 2'd2 ? skid_q[1] : incoming;
    end
    if (!first_go && skid_count_q == 2'd1 && write_take) begin
      skid_q[1] <= incoming;
    end
  end

  // banks, interleaved by flit
  logic [NumBanks-1:0][FlitWidth-1:0] bank_rdata;
  logic read_bank_q;

  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_bank
    logic                 bank_read;
    logic                 bank_write;
    logic                 take_first;
    logic [AddrWidth-1:0] bank_addr;
    logic [FlitWidth-1:0] bank_data;

    assign bank_read = read_i && read_addr_i[0] == 1'(bank);
    assign take_first = first.addr[0] == 1'(bank);
    assign bank_addr = take_first ? first.addr : second.addr;
    assign bank_data = take_first ? first.data : second.data;
    assign bank_write = (first_go && first.addr[0] == 1'(bank)) ||
        (second_go && second.addr[0] == 1'(bank));

    agr_ram_1p #(
        .Depth(BankDepth),
        .Width(FlitWidth)
    ) u_ram (
        .clk_i(clk_i),
        .req_i(bank_read || bank_write),
        .we_i(bank_write),
        .addr_i(bank_read ? BankAddrWidth'(read_addr_i >> 1) : BankAddrWidth'(bank_addr >> 1)),
        .wdata_i(bank_data),
        .rdata_o(bank_rdata[bank])
    );
  end

  always_ff @(posedge clk_i) begin
    if (read_i) begin
      read_bank_q <= read_addr_i[0];
    end
  end

  assign read_data_o = bank_rdata[read_bank_q];

  // assertions
  initial begin
    assert (Cfg.DrainFlits % NumBanks == 0)
    else $fatal(1, "agr_drain_buffer: the flit count must split evenly into two banks");
  end

`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  assert property (read_i |-> read_addr_i < AddrWidth'(Cfg.DrainFlits))
  else $error("agr_drain_buffer: read outside the buffer");

  assert property (write_valid_i && write_ready_o |-> write_addr_i < AddrWidth'(Cfg.DrainFlits))
  else $error("agr_drain_buffer: write outside the buffer");

  assert property (skid_count_q <= 2'(SkidDepth))
  else $error("agr_drain_buffer: skid holds more writes than it has entries");

  assert property (skid_count_q != '0 && !first_go |=> $stable(skid_q[0]))
  else $error("agr_drain_buffer: oldest waiting write changed before it was written");

  assert property (skid_count_q != '0 && !read_i |-> first_go)
  else $error("agr_drain_buffer: waiting write held in a cycle without a read");

  assert property (second_go |-> first_go && first.addr[0] != second.addr[0])
  else $error("agr_drain_buffer: two writes out of order or on one bank");

  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_bank_check
    assert property (!(g_bank[bank].bank_read && g_bank[bank].bank_write))
    else $error("agr_drain_buffer: read and write on one bank");
  end

  cover_bank_conflict :
  cover property (first_valid && read_i && read_addr_i[0] == first.addr[0]);
  cover_two_writes :
  cover property (second_go);
  cover_two_tails :
  cover property (written_tails_o == 2'd2);
  cover_skid_full :
  cover property (skid_count_q == 2'(SkidDepth));
`endif

endmodule
