module agr_ram_1r1w #(
    parameter int unsigned Depth = 64,
    parameter int unsigned Width = 32,
    localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                 clk_i,
    // used by the assertion alone
    input  logic                 rst_ni,
    input  logic                 we_i,
    input  logic [AddrWidth-1:0] waddr_i,
    input  logic [Width-1:0]     wdata_i,
    input  logic                 re_i,
    input  logic [AddrWidth-1:0] raddr_i,
    output logic [Width-1:0]     rdata_o
);

`ifdef SYNTHESIS
  localparam int unsigned FlopLimitBits = 4096;
  localparam bit UseMacro = (Depth * Width) > FlopLimitBits;
  localparam int unsigned MacroDepth = 64;
  localparam int unsigned MacroWidth = 64;
  localparam int unsigned MacroAddrWidth = 6;
  localparam int unsigned Rows = (Depth + MacroDepth - 1) / MacroDepth;
  localparam int unsigned Columns = (Width + MacroWidth - 1) / MacroWidth;
  localparam int unsigned RowWidth = (Rows > 1) ? $clog2(Rows) : 1;

  if (UseMacro) begin : g_macro
    logic [Rows-1:0][Columns*MacroWidth-1:0] row_rdata;
    logic [RowWidth-1:0] row_q;
    logic [Columns*MacroWidth-1:0] wdata_wide;
    logic [RowWidth-1:0] write_row;
    logic [RowWidth-1:0] read_row;

    assign wdata_wide = {{(Columns * MacroWidth - Width) {1'b0}}, wdata_i};
    assign write_row = (Rows > 1) ? RowWidth'(waddr_i >> MacroAddrWidth) : '0;
    assign read_row = (Rows > 1) ? RowWidth'(raddr_i >> MacroAddrWidth) : '0;

    always_ff @(posedge clk_i) begin
      if (re_i) begin
        row_q <= read_row;
      end
    end

    for (genvar row = 0; row < Rows; row++) begin : g_row
      for (genvar column = 0; column < Columns; column++) begin : g_column
        fakeregfile_64x64 u_macro (
            .wclk     (clk_i),
            .wen_in   (we_i && (write_row == RowWidth'(row))),
            .waddr_in (MacroAddrWidth'(waddr_i)),
            .wdata_in (wdata_wide[column*MacroWidth+:MacroWidth]),
            .wmask_in ({MacroWidth{1'b1}}),
            .rclk     (clk_i),
            .ren_in   (re_i && (read_row == RowWidth'(row))),
            .raddr_in (MacroAddrWidth'(raddr_i)),
            .rdata_out(row_rdata[row][column*MacroWidth+:MacroWidth])
        );
      end
    end

    assign rdata_o = Width'(row_rdata[(Rows > 1) ? row_q : 0]);
  end else begin : g_flops
`else
  if (1) begin : g_flops
`endif
    logic [Width-1:0] memory[Depth];

    always_ff @(posedge clk_i) begin
      if (we_i) begin
        memory[waddr_i] <= wdata_i;
      end
    end

    // read data is only defined in the cycle after a read
    always_ff @(posedge clk_i) begin
      if (re_i) begin
        rdata_o <= memory[raddr_i];
      end else begin
        rdata_o <= 'x;
      end
    end
  end

`ifndef SYNTHESIS
  // a read of the entry being written in the same cycle is undefined
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(we_i && re_i && waddr_i == raddr_i))
  else $error("agr_ram_1r1w: read and write of one entry in one cycle");
`endif

endmodule
