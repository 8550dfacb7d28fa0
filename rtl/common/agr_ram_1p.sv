module agr_ram_1p #(
    parameter int unsigned Depth = 64,
    parameter int unsigned Width = 32,
    localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                 clk_i,
    input  logic                 req_i,
    input  logic                 we_i,
    input  logic [AddrWidth-1:0] addr_i,
    input  logic [Width-1:0]     wdata_i,
    output logic [Width-1:0]     rdata_o
);

`ifdef SYNTHESIS
  localparam int unsigned FlopLimitBits = 4096;
  localparam bit UseMacro = (Depth * Width) > FlopLimitBits;

  // macro shape chosen by the array's aspect
  localparam int unsigned MacroKind = (Width <= 39 && Depth > 256) ? 0 : (Depth > 64) ? 1 : 2;
  localparam int unsigned MacroDepth = (MacroKind == 0) ? 2048 : (MacroKind == 1) ? 256 : 64;
  localparam int unsigned MacroWidth = (MacroKind == 0) ? 39 : 256;
  localparam int unsigned MacroAddrWidth = $clog2(MacroDepth);
  localparam int unsigned Rows = (Depth + MacroDepth - 1) / MacroDepth;
  localparam int unsigned Columns = (Width + MacroWidth - 1) / MacroWidth;
  localparam int unsigned RowWidth = (Rows > 1) ? $clog2(Rows) : 1;

  if (UseMacro) begin : g_macro
    logic [Rows-1:0][Columns*MacroWidth-1:0] row_rdata;
    logic [RowWidth-1:0] row_q;
    logic [Columns*MacroWidth-1:0] wdata_wide;
    logic [MacroAddrWidth-1:0] macro_addr;
    logic [RowWidth-1:0] row_sel;

    assign wdata_wide = {{(Columns * MacroWidth - Width) {1'b0}}, wdata_i};
    assign macro_addr = MacroAddrWidth'(addr_i);
    assign row_sel = (Rows > 1) ? RowWidth'(addr_i >> MacroAddrWidth) : '0;

    always_ff @(posedge clk_i) begin
      if (req_i && !we_i) begin
        row_q <= row_sel;
      end
    end

    for (genvar row = 0; row < Rows; row++) begin : g_row
      logic row_req;
      assign row_req = req_i && (row_sel == RowWidth'(row));
      for (genvar column = 0; column < Columns; column++) begin : g_column
        if (MacroKind == 0) begin : g_2048x39
          fakeram7_2048x39 u_macro (
              .clk    (clk_i),
              .ce_in  (row_req),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (wdata_wide[column*MacroWidth+:MacroWidth]),
              .rd_out (row_rdata[row][column*MacroWidth+:MacroWidth])
          );
        end else if (MacroKind == 1) begin : g_256x256
          fakeram7_256x256 u_macro (
              .clk    (clk_i),
              .ce_in  (row_req),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (wdata_wide[column*MacroWidth+:MacroWidth]),
              .rd_out (row_rdata[row][column*MacroWidth+:MacroWidth])
          );
        end else begin : g_64x256
          fakeram7_64x256 u_macro (
              .clk    (clk_i),
              .ce_in  (row_req),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (wdata_wide[column*MacroWidth+:MacroWidth]),
              .rd_out (row_rdata[row][column*MacroWidth+:MacroWidth])
          );
        end
      end
    end

    assign rdata_o = Width'(row_rdata[(Rows > 1) ? row_q : 0]);
  end else begin : g_flops
`else
  if (1) begin : g_flops
`endif
    logic [Width-1:0] memory[Depth];

    always_ff @(posedge clk_i) begin
      if (req_i && we_i) begin
        memory[addr_i] <= wdata_i;
      end
    end

    // read data is only defined in the cycle after a read
    always_ff @(posedge clk_i) begin
      if (req_i && !we_i) begin
        rdata_o <= memory[addr_i];
      end else begin
        rdata_o <= 'x;
      end
    end
  end

  initial begin
    assert (Depth > 0 && Width > 0)
    else $fatal(1, "agr_ram_1p needs a nonzero size");
  end

endmodule
