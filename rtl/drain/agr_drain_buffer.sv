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
    output logic                 written_tail_o,
    input  logic                 read_i,
    input  logic [AddrWidth-1:0] read_addr_i,
    output logic [FlitWidth-1:0] read_data_o
);

  localparam int unsigned NumBanks = 2;
  localparam int unsigned BankDepth = Cfg.DrainFlits / NumBanks;
  localparam int unsigned BankAddrWidth = $clog2(BankDepth);

  typedef struct packed {
    logic [AddrWidth-1:0] addr;
    logic                 tail;
    logic [FlitWidth-1:0] data;
  } write_t;

  // skid register, filled when a read takes the bank of the write
  write_t skid_q;
  logic   skid_valid_q;
  write_t candidate;
  logic   candidate_valid;
  logic   conflict;
  logic   write_go;

  assign candidate = skid_valid_q ? skid_q : '{
          addr: write_addr_i,
          tail: write_tail_i,
          data: write_data_i
      };
  assign candidate_valid = skid_valid_q || write_valid_i;
  assign conflict = read_i && (read_addr_i[0] == candidate.addr[0]);
  assign write_go = candidate_valid && !conflict;
  assign write_ready_o = !skid_valid_q;
  assign written_tail_o = write_go && candidate.tail;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      skid_valid_q <= 1'b0;
    end else if (skid_valid_q) begin
      skid_valid_q <= conflict;
    end else begin
      skid_valid_q <= write_valid_i && conflict;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!skid_valid_q && write_valid_i && conflict) begin
      skid_q <= candidate;
    end
  end

  // banks, interleaved by flit
  logic [NumBanks-1:0][FlitWidth-1:0] bank_rdata;
  logic read_bank_q;

  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_bank
    logic bank_read;
    logic bank_write;

    assign bank_read  = read_i && read_addr_i[0] == 1'(bank);
    assign bank_write = write_go && candidate.addr[0] == 1'(bank);

    agr_ram_1p #(
        .Depth(BankDepth),
        .Width(FlitWidth)
    ) u_ram (
        .clk_i(clk_i),
        .req_i(bank_read || bank_write),
        .we_i(bank_write),
        .addr_i(bank_read ? BankAddrWidth'(read_addr_i >> 1) : BankAddrWidth'(candidate.addr >> 1)),
        .wdata_i(candidate.data),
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

  assert property (skid_valid_q && conflict |=> skid_valid_q && $stable(skid_q))
  else $error("agr_drain_buffer: skid entry changed while it waited");

  assert property (!(write_go && read_i && candidate.addr[0] == read_addr_i[0]))
  else $error("agr_drain_buffer: read and write on one bank");

  cover_bank_conflict :
  cover property (candidate_valid && conflict);
`endif

endmodule
