// behavioural models of the asap7 ram macros that the synthesized netlist instantiates

module agr_gate_ram_1p #(
    parameter int unsigned Depth = 64,
    parameter int unsigned Width = 32,
    localparam int unsigned AddrWidth = $clog2(Depth)
) (
    input  logic                 clk,
    input  logic                 ce_in,
    input  logic                 we_in,
    input  logic [AddrWidth-1:0] addr_in,
    input  logic [    Width-1:0] wd_in,
    output logic [    Width-1:0] rd_out
);
  timeunit 1ns; timeprecision 1ps;

  logic [Width-1:0] memory[Depth];

  // read data is only defined in the cycle after a read, as the wrapper promises
  always @(posedge clk) begin
    if (ce_in === 1'b1 && we_in === 1'b0 && !$isunknown(addr_in)) rd_out <= memory[addr_in];
    else rd_out <= 'x;
  end

  // a write with an unknown enable or address spoils every entry it might reach
  always @(posedge clk) begin
    if (ce_in !== 1'b0 && we_in !== 1'b0) begin
      if (ce_in === 1'b1 && we_in === 1'b1 && !$isunknown(addr_in)) begin
        memory[addr_in] <= wd_in;
      end else if (!$isunknown(addr_in)) begin
        memory[addr_in] <= 'x;
      end else begin
        for (int entry = 0; entry < Depth; entry++) memory[entry] <= 'x;
      end
    end
  end

endmodule

module fakeram7_2048x39 (
    input  logic [10:0] addr_in,
    input  logic        we_in,
    input  logic [38:0] wd_in,
    input  logic        clk,
    input  logic        ce_in,
    output logic [38:0] rd_out
);
  agr_gate_ram_1p #(
      .Depth(2048),
      .Width(39)
  ) u_ram (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );
endmodule

module fakeram7_64x256 (
    input  logic [  5:0] addr_in,
    input  logic         we_in,
    input  logic [255:0] wd_in,
    input  logic         clk,
    input  logic         ce_in,
    output logic [255:0] rd_out
);
  agr_gate_ram_1p #(
      .Depth(64),
      .Width(256)
  ) u_ram (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );
endmodule

module fakeram7_256x256 (
    input  logic [  7:0] addr_in,
    input  logic         we_in,
    input  logic [255:0] wd_in,
    input  logic         clk,
    input  logic         ce_in,
    output logic [255:0] rd_out
);
  agr_gate_ram_1p #(
      .Depth(256),
      .Width(256)
  ) u_ram (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );
endmodule

module fakeregfile_64x64 (
    input  logic        wclk,
    input  logic        wen_in,
    input  logic [ 5:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in,
    input  logic        rclk,
    input  logic        ren_in,
    input  logic [ 5:0] raddr_in,
    output logic [63:0] rdata_out
);
  timeunit 1ns; timeprecision 1ps;

  localparam int unsigned Depth = 64;

  logic [63:0] memory[Depth];

  // masked write, an unknown mask bit or enable leaves the bit unknown
  always @(posedge wclk) begin
    if (wen_in !== 1'b0) begin
      if (!$isunknown(waddr_in)) begin
        for (int bit_index = 0; bit_index < 64; bit_index++) begin
          if (wen_in === 1'b1 && wmask_in[bit_index] === 1'b1)
            memory[waddr_in][bit_index] <= wdata_in[bit_index];
          else if (wmask_in[bit_index] !== 1'b0) memory[waddr_in][bit_index] <= 1'bx;
        end
      end else begin
        for (int entry = 0; entry < Depth; entry++) memory[entry] <= 'x;
      end
    end
  end

  // both clocks are the router clock, so a read of the entry written at the same edge is
  // detected here and reads as unknown
  always @(posedge rclk) begin
    if (ren_in === 1'b1 && !$isunknown(raddr_in)) begin
      if (wen_in !== 1'b0 && (waddr_in === raddr_in || $isunknown(waddr_in))) rdata_out <= 'x;
      else rdata_out <= memory[raddr_in];
    end else begin
      rdata_out <= 'x;
    end
  end

endmodule
