module sk_bank #(
    parameter DATA_W   = 256,
    parameter ECC_T    = 2,
    parameter GF_M     = 9,
    parameter BANKS    = 16,
    parameter ROWS     = 33554432 / (BANKS * DATA_W),
    parameter PORTS    = 4,
    /* verilator lint_off UNUSEDPARAM */
    // top parameter set, kept on every module
    parameter ID_W     = 6,
    parameter ADDR_W   = 32,
    /* verilator lint_on UNUSEDPARAM */
    parameter BANK_IDX = 0
) (
    clk,
    rst_n,
    bk_in_valid,
    bk_in_we,
    bk_in_row,
    bk_in_code,
    bk_in_src,
    bk_in_tag,
    fill_valid,
    fill_row,
    bk_addr_flip_en,
    bk_addr_flip,
    bk_clk_en,
    bk_out_valid,
    bk_out_src,
    bk_out_tag,
    bk_out_code,
    bk_out_row
);

  `include "sk_params.vh"
  /* verilator lint_off UNUSEDSIGNAL */
  // the hash functions are not called here
  `include "sk_hash.vh"
  /* verilator lint_on UNUSEDSIGNAL */
  `include "sk_bch_tables.vh"

  input clk;
  input rst_n;

  // access from the crossbar, registered here
  input bk_in_valid;
  input bk_in_we;
  input [ROW_W-1:0] bk_in_row;
  input [STORED_W-1:0] bk_in_code;
  input [REQ_W-1:0] bk_in_src;
  input [TAG_W-1:0] bk_in_tag;

  // zero fill
  input fill_valid;
  input [ROW_W-1:0] fill_row;

  // address fault point
  input bk_addr_flip_en;
  input [ROW_W-1:0] bk_addr_flip;

  // macro clock enable from power control
  input bk_clk_en;

  // bank output register, reads only
  output reg bk_out_valid;
  output reg [REQ_W-1:0] bk_out_src;
  output reg [TAG_W-1:0] bk_out_tag;
  output reg [STORED_W-1:0] bk_out_code;
  output reg [ROW_W-1:0] bk_out_row;

  localparam [BANK_W-1:0] BANK_NUM = BANK_IDX;

  // zero codeword of the fill row
  wire [STORED_W-1:0] bk_fill_code;

  sk_bch_enc #(
      .GF_M  (GF_M),
      .ECC_T (ECC_T),
      .DATA_W(DATA_W),
      .FOLD_W(FOLD_W)
  ) u_fill_enc (
      .enc_data  ({DATA_W{1'b0}}),
      .enc_fold  ({fill_row, BANK_NUM}),
      .enc_poison(1'b0),
      .enc_code  (bk_fill_code)
  );

  // input register, the fill has priority
  reg                 bk_acc_valid_s4;
  reg                 bk_acc_we_s4;
  reg                 bk_acc_rd_s4;
  reg  [   ROW_W-1:0] bk_acc_row_s4;
  reg  [STORED_W-1:0] bk_acc_code_s4;
  reg  [   REQ_W-1:0] bk_acc_src_s4;
  reg  [   TAG_W-1:0] bk_acc_tag_s4;


  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bk_acc_valid_s4 <= 1'b0;
      bk_acc_we_s4    <= 1'b0;
      bk_acc_rd_s4    <= 1'b0;
    end else begin
      bk_acc_valid_s4 <= fill_valid || bk_in_valid;
      bk_acc_we_s4    <= fill_valid || (bk_in_valid && bk_in_we);
      bk_acc_rd_s4    <= !fill_valid && bk_in_valid && !bk_in_we;
    end
  end

  always @(posedge clk) begin
    if (fill_valid) begin
      bk_acc_row_s4  <= fill_row;
      bk_acc_code_s4 <= bk_fill_code;
    end else if (bk_in_valid) begin
      bk_acc_row_s4  <= bk_in_row;
      bk_acc_code_s4 <= bk_in_code;
      bk_acc_src_s4  <= bk_in_src;
      bk_acc_tag_s4  <= bk_in_tag;
    end
  end

  // physical column order
  wire [STORED_W-1:0] bk_sram_wdata;
  wire [STORED_W-1:0] bk_sram_rdata;
  wire [STORED_W-1:0] bk_rd_code;

  genvar bit_index;
  generate
    for (bit_index = 0; bit_index < STORED_W; bit_index = bit_index + 1) begin : g_col
      localparam integer COL = sk_col_of(GF_M, ECC_T, DATA_W, bit_index);
      assign bk_sram_wdata[COL]    = bk_acc_code_s4[bit_index];
      assign bk_rd_code[bit_index] = bk_sram_rdata[COL];
    end
  endgenerate

  // The address fault is decided from the registered match of the accept cycle and applied
  // at the macro address in the next cycle, so its compares stay off the accept path.
  wire [   ROW_W-1:0] bk_acc_addr_s4 = bk_acc_row_s4 ^ (bk_addr_flip & {ROW_W{bk_addr_flip_en}});

  // macro
  wire bk_sram_clk;

  sk_clock_gate u_cg (
      .clk    (clk),
      .en     (bk_clk_en),
      .test_en(1'b0),
      .gclk   (bk_sram_clk)
  );

  sk_sram_1p #(
      .ROWS (ROWS),
      .WIDTH(STORED_W)
  ) u_sram (
      .clk  (bk_sram_clk),
      .ce   (bk_acc_valid_s4),
      .we   (bk_acc_we_s4),
      .addr (bk_acc_addr_s4),
      .wdata(bk_sram_wdata),
      .rdata(bk_sram_rdata)
  );

  // read in the macro
  reg             bk_rd_valid_s5;
  reg [REQ_W-1:0] bk_rd_src_s5;
  reg [TAG_W-1:0] bk_rd_tag_s5;
  reg [ROW_W-1:0] bk_rd_row_s5;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bk_rd_valid_s5 <= 1'b0;
    end else begin
      bk_rd_valid_s5 <= bk_acc_rd_s4;
    end
  end

  // the read flag is its own flop, so the capture enables stay off the macro's write-enable net
  always @(posedge clk) begin
    if (bk_acc_rd_s4) begin
      bk_rd_src_s5 <= bk_acc_src_s4;
      bk_rd_tag_s5 <= bk_acc_tag_s4;
      bk_rd_row_s5 <= bk_acc_row_s4;
    end
  end

  // output register
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bk_out_valid <= 1'b0;
    end else begin
      bk_out_valid <= bk_rd_valid_s5;
    end
  end

  always @(posedge clk) begin
    if (bk_rd_valid_s5) begin
      bk_out_src  <= bk_rd_src_s5;
      bk_out_tag  <= bk_rd_tag_s5;
      bk_out_code <= bk_rd_code;
      bk_out_row  <= bk_rd_row_s5;
    end
  end

endmodule
