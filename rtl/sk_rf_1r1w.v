module sk_rf_1r1w #(
    parameter DEPTH = 64,
    parameter WIDTH = 64
) (
    input clk,

    // write port
    input                     rf_wr_en,
    input [$clog2(DEPTH)-1:0] rf_wr_addr,
    input [        WIDTH-1:0] rf_wr_data,

    // read port, data valid the cycle after rf_rd_en and held until the next read; a read of the
    // address written in the same cycle is undefined
    input                      rf_rd_en,
    input  [$clog2(DEPTH)-1:0] rf_rd_addr,
    output [        WIDTH-1:0] rf_rd_data
);

  localparam MACRO_DEPTH = 64;
  localparam MACRO_WIDTH = 64;
  localparam MACRO_AW = 6;
  localparam TILES = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam PAD_W = TILES * MACRO_WIDTH;

  generate
    if (DEPTH == MACRO_DEPTH) begin : g_macro
      wire [PAD_W-1:0] rf_wr_pad;
      wire [PAD_W-1:0] rf_rd_pad;

      if (PAD_W > WIDTH) begin : g_pad
        assign rf_wr_pad = {{(PAD_W - WIDTH) {1'b0}}, rf_wr_data};
      end else begin : g_nopad
        assign rf_wr_pad = rf_wr_data;
      end

      genvar tile;
      for (tile = 0; tile < TILES; tile = tile + 1) begin : g_tile
        fakeregfile_64x64 u_macro (
            .rclk     (clk),
            .ren_in   (rf_rd_en),
            .raddr_in (rf_rd_addr[MACRO_AW-1:0]),
            .rdata_out(rf_rd_pad[tile*MACRO_WIDTH+:MACRO_WIDTH]),
            .wclk     (clk),
            .wen_in   (rf_wr_en),
            .waddr_in (rf_wr_addr[MACRO_AW-1:0]),
            .wdata_in (rf_wr_pad[tile*MACRO_WIDTH+:MACRO_WIDTH]),
            .wmask_in ({MACRO_WIDTH{1'b1}})
        );
      end

      assign rf_rd_data = rf_rd_pad[WIDTH-1:0];

      // pad columns of the last tile are written as zero and never read
      /* verilator lint_off UNUSEDSIGNAL */
      wire unused_pad = ^rf_rd_pad;
      /* verilator lint_on UNUSEDSIGNAL */
    end else begin : g_flops
      // the kit has no regfile macro of this depth, and the arrays that use it are small enough
      // for flops
      reg [WIDTH-1:0] rf_mem_q[0:DEPTH-1];
      reg [WIDTH-1:0] rf_rd_q;

      always @(posedge clk) begin
        if (rf_wr_en) begin
          rf_mem_q[rf_wr_addr] <= rf_wr_data;
        end
      end

      always @(posedge clk) begin
        if (rf_rd_en) begin
          rf_rd_q <= rf_mem_q[rf_rd_addr];
        end
      end

      assign rf_rd_data = rf_rd_q;
    end
  endgenerate

endmodule
