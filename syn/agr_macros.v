module fakeram7_2048x39 (
    input  [10:0] addr_in,
    input         we_in,
    input  [38:0] wd_in,
    input         clk,
    input         ce_in,
    output [38:0] rd_out
);
endmodule

module fakeram7_64x256 (
    input  [5:0]   addr_in,
    input          we_in,
    input  [255:0] wd_in,
    input          clk,
    input          ce_in,
    output [255:0] rd_out
);
endmodule

module fakeram7_256x256 (
    input  [7:0]   addr_in,
    input          we_in,
    input  [255:0] wd_in,
    input          clk,
    input          ce_in,
    output [255:0] rd_out
);
endmodule

module fakeregfile_64x64 (
    input         wclk,
    input         wen_in,
    input  [5:0]  waddr_in,
    input  [63:0] wdata_in,
    input  [63:0] wmask_in,
    input         rclk,
    input         ren_in,
    input  [5:0]  raddr_in,
    output [63:0] rdata_out
);
endmodule
