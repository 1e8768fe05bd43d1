module sk_sram_1p #(
    parameter ROWS  = 2048,
    parameter WIDTH = 275
) (
    input                     clk,
    input                     ce,
    input                     we,
    input  [$clog2(ROWS)-1:0] addr,
    input  [       WIDTH-1:0] wdata,
    output [       WIDTH-1:0] rdata
);

  localparam ADDR_W = $clog2(ROWS);

  // asap7 macro geometry
  localparam TILE_ROWS = 2048;
  localparam TILE_AW = 11;
  localparam TILE_BITS = 39;
  localparam WIDE_BITS = 256;
  localparam NARROW_BITS = 32;
  localparam WIDE_ROWS = 256;

  // arrays up to this size are built from flops
  localparam FLOP_BITS = 4096;

  generate
    if (ROWS * WIDTH <= FLOP_BITS) begin : g_flop
      reg [WIDTH-1:0] mem_q[0:ROWS-1];
      reg [WIDTH-1:0] rdata_q;

      // read data held until the next read, as the macros do
      always @(posedge clk) begin
        if (ce) begin
          if (we) begin
            mem_q[addr] <= wdata;
          end else begin
            rdata_q <= mem_q[addr];
          end
        end
      end

      assign rdata = rdata_q;

    end else if (ROWS == WIDE_ROWS) begin : g_wide
      /* verilator lint_off UNUSEDSIGNAL */
      // pad columns above WIDTH, and the narrow macro's when WIDTH fits the wide one
      wire [WIDE_BITS+NARROW_BITS-1:0] wide_wdata;
      wire [WIDE_BITS+NARROW_BITS-1:0] wide_rdata;
      /* verilator lint_on UNUSEDSIGNAL */

      assign wide_wdata = {{WIDE_BITS + NARROW_BITS - WIDTH{1'b0}}, wdata};
      assign rdata      = wide_rdata[WIDTH-1:0];

      fakeram7_256x256 u_macro_lo (
          .clk    (clk),
          .ce_in  (ce),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wide_wdata[WIDE_BITS-1:0]),
          .rd_out (wide_rdata[WIDE_BITS-1:0])
      );

      if (WIDTH > WIDE_BITS) begin : g_hi
        fakeram7_256x32 u_macro_hi (
            .clk    (clk),
            .ce_in  (ce),
            .we_in  (we),
            .addr_in(addr),
            .wd_in  (wide_wdata[WIDE_BITS+:NARROW_BITS]),
            .rd_out (wide_rdata[WIDE_BITS+:NARROW_BITS])
        );
      end else begin : g_no_hi
        assign wide_rdata[WIDE_BITS+:NARROW_BITS] = {NARROW_BITS{1'b0}};
      end

    end else begin : g_tiled
      localparam COLS = (WIDTH + TILE_BITS - 1) / TILE_BITS;
      localparam DEPTH = (ROWS > TILE_ROWS) ? ROWS / TILE_ROWS : 1;
      localparam SEL_W = (DEPTH > 1) ? ADDR_W - TILE_AW : 1;
      localparam PAD_W = COLS * TILE_BITS;

      wire [      PAD_W-1:0] tile_wdata;
      /* verilator lint_off UNUSEDSIGNAL */
      // pad columns above WIDTH
      wire [DEPTH*PAD_W-1:0] tile_rdata;
      /* verilator lint_on UNUSEDSIGNAL */
      wire [    TILE_AW-1:0] tile_addr;
      wire [      DEPTH-1:0] tile_ce;

      assign tile_wdata = {{PAD_W - WIDTH{1'b0}}, wdata};

      if (DEPTH > 1) begin : g_deep
        wire [SEL_W-1:0] sel_now;
        reg  [SEL_W-1:0] sel_q;

        assign tile_addr = addr[TILE_AW-1:0];
        assign sel_now   = addr[ADDR_W-1:TILE_AW];

        // depth select for the read mux, no reset because it only steers read data
        always @(posedge clk) begin
          if (ce && !we) begin
            sel_q <= sel_now;
          end
        end

        assign rdata = tile_rdata[sel_q*PAD_W+:WIDTH];

        genvar dep_sel;
        for (dep_sel = 0; dep_sel < DEPTH; dep_sel = dep_sel + 1) begin : g_ce
          assign tile_ce[dep_sel] = ce && (sel_now == dep_sel);
        end
      end else begin : g_shallow
        if (ADDR_W < TILE_AW) begin : g_pad
          // upper macro rows unused
          assign tile_addr = {{TILE_AW - ADDR_W{1'b0}}, addr};
        end else begin : g_exact
          assign tile_addr = addr;
        end
        assign tile_ce = ce;
        assign rdata   = tile_rdata[WIDTH-1:0];
      end

      genvar col;
      genvar dep;
      for (dep = 0; dep < DEPTH; dep = dep + 1) begin : g_dep
        for (col = 0; col < COLS; col = col + 1) begin : g_col
          fakeram7_2048x39 u_macro (
              .clk    (clk),
              .ce_in  (tile_ce[dep]),
              .we_in  (we),
              .addr_in(tile_addr),
              .wd_in  (tile_wdata[col*TILE_BITS+:TILE_BITS]),
              .rd_out (tile_rdata[dep*PAD_W+col*TILE_BITS+:TILE_BITS])
          );
        end
      end
    end
  endgenerate

endmodule
