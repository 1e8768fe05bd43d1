// port views of the asap7 sram macros, black boxes for elaboration and synthesis
module fakeram7_2048x39 (
    output [38:0] rd_out,
    input  [10:0] addr_in,
    input         we_in,
    input  [38:0] wd_in,
    input         clk,
    input         ce_in
);
endmodule

module fakeram7_256x256 (
    output [255:0] rd_out,
    input  [  7:0] addr_in,
    input          we_in,
    input  [255:0] wd_in,
    input          clk,
    input          ce_in
);
endmodule

module fakeram7_256x32 (
    output [31:0] rd_out,
    input  [ 7:0] addr_in,
    input         we_in,
    input  [31:0] wd_in,
    input         clk,
    input         ce_in
);
endmodule

module fakeregfile_64x64 (
    input         rclk,
    input         ren_in,
    input  [ 5:0] raddr_in,
    output [63:0] rdata_out,
    input         wclk,
    input         wen_in,
    input  [ 5:0] waddr_in,
    input  [63:0] wdata_in,
    input  [63:0] wmask_in
);
endmodule
