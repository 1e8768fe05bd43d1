module sk_bank #(
    parameter DATA_W     = 256,
    parameter ECC_T      = 2,
    parameter GF_M       = 9,
    parameter BANKS      = 16,
    parameter ROWS       = 33554432 / (BANKS * DATA_W),
    parameter PORTS      = 4,
    /* verilator lint_off UNUSEDPARAM */
    // top parameter set, kept on every module
    parameter ID_W       = 6,
    parameter ADDR_W     = 32,
    /* verilator lint_on UNUSEDPARAM */
    parameter SPARE_ROWS = 4,
    parameter BANK_IDX   = 0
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
    bk_out_row,
    bk_map_valid,
    bk_map_row,
    bk_map_par,
    bk_map_perr
);

  `include "sk_params.vh"
  `include "sk_spare.vh"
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

  // remap entries
  output [SPARE_ROWS-1:0] bk_map_valid;
  output [SPARE_ROWS*ROW_W-1:0] bk_map_row;
  output [SPARE_ROWS-1:0] bk_map_par;
  output bk_map_perr;

  localparam [BANK_W-1:0] BANK_NUM = BANK_IDX;
  localparam [REQ_W-1:0] SRC_RMW = REQ_RMW;
  localparam [ROW_W-1:0] SPARE_LAST = SPARE_ROWS[ROW_W-1:0] - 1'b1;
  // one spare still needs a one-bit address
  localparam SPARE_DEPTH = (SPARE_ROWS > 1) ? SPARE_ROWS : 2;

  // the spare number must fit the tag field, else elaboration stops on a missing module
  generate
    if (SPARE_W > TAG_SPARE_W) begin : g_bad_spares
      sk_bank_spare_field_too_narrow u_stop ();
    end
  endgenerate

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

  // poison word of an empty entry's row, constant
  wire [STORED_W-1:0] bk_poison_code;

  sk_bch_enc #(
      .GF_M  (GF_M),
      .ECC_T (ECC_T),
      .DATA_W(DATA_W),
      .FOLD_W(FOLD_W)
  ) u_poison_enc (
      .enc_data  ({DATA_W{1'b0}}),
      .enc_fold  ({{ROW_W{1'b0}}, BANK_NUM}),
      .enc_poison(1'b1),
      .enc_code  (bk_poison_code)
  );

  // input register, the fill has priority
  reg                bk_acc_valid_s4;
  reg                bk_acc_we_s4;
  reg                bk_acc_rd_s4;
  reg                bk_acc_inst_s4;
  reg                bk_acc_init_s4;
  reg [   ROW_W-1:0] bk_acc_row_s4;
  reg [STORED_W-1:0] bk_acc_code_s4;
  reg [   REQ_W-1:0] bk_acc_src_s4;
  reg [   TAG_W-1:0] bk_acc_tag_s4;

  // The lookup copy equals the macro row flops. It is kept apart, because synthesis would merge
  // them and load the macro address pins with the remap compares.
  (* keep = "true" *)
  reg [   ROW_W-1:0] bk_acc_lrow_s4;

  // The spare array takes its own copies of the access flags, which otherwise drive every macro's
  // enable pins and arrive too late for the spare's 275-bit enables.
  (* keep = "true" *)
  reg                bk_acc_lvalid_s4;
  (* keep = "true" *)
  reg                bk_acc_lwe_s4;

  // reset fill poisons the spares
  reg                bk_spare_init_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bk_spare_init_q <= 1'b1;
    end else if (fill_valid && fill_row == SPARE_LAST) begin
      bk_spare_init_q <= 1'b0;
    end
  end

  // install write of a repair
  wire bk_in_repair = bk_in_src == SRC_RMW && bk_in_tag[TAG_REPAIR];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bk_acc_valid_s4  <= 1'b0;
      bk_acc_we_s4     <= 1'b0;
      bk_acc_lvalid_s4 <= 1'b0;
      bk_acc_lwe_s4    <= 1'b0;
      bk_acc_rd_s4     <= 1'b0;
      bk_acc_inst_s4   <= 1'b0;
      bk_acc_init_s4   <= 1'b0;
    end else begin
      bk_acc_valid_s4  <= fill_valid || bk_in_valid;
      bk_acc_we_s4     <= fill_valid || (bk_in_valid && bk_in_we);
      bk_acc_lvalid_s4 <= fill_valid || bk_in_valid;
      bk_acc_lwe_s4    <= fill_valid || (bk_in_valid && bk_in_we);
      bk_acc_rd_s4     <= !fill_valid && bk_in_valid && !bk_in_we;
      bk_acc_inst_s4   <= !fill_valid && bk_in_valid && bk_in_we && bk_in_repair;
      bk_acc_init_s4   <= fill_valid && bk_spare_init_q && fill_row <= SPARE_LAST;
    end
  end

  always @(posedge clk) begin
    if (fill_valid) begin
      bk_acc_row_s4  <= fill_row;
      bk_acc_lrow_s4 <= fill_row;
      bk_acc_code_s4 <= bk_fill_code;
    end else if (bk_in_valid) begin
      bk_acc_row_s4  <= bk_in_row;
      bk_acc_lrow_s4 <= bk_in_row;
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

  // remap entries
  reg     [      SPARE_ROWS-1:0] bk_map_valid_q;
  reg     [SPARE_ROWS*ROW_W-1:0] bk_map_row_q;
  reg     [      SPARE_ROWS-1:0] bk_map_par_q;
  reg                            bk_map_perr_q;

  // lookup, lowest entry first
  reg     [      SPARE_ROWS-1:0] bk_look_hit_s4;
  reg     [         SPARE_W-1:0] bk_look_idx_s4;
  reg     [      SPARE_ROWS-1:0] bk_inst_sel_s4;
  reg     [      SPARE_ROWS-1:0] bk_map_bad;
  wire    [         SPARE_W-1:0] bk_inst_idx_s4 = bk_acc_tag_s4[TAG_SPARE+:SPARE_W];
  integer                        spare;

  always @(*) begin
    bk_look_idx_s4 = {SPARE_W{1'b0}};
    for (spare = SPARE_ROWS - 1; spare >= 0; spare = spare - 1) begin
      bk_look_hit_s4[spare] = bk_map_valid_q[spare] &&
          bk_map_row_q[spare*ROW_W+:ROW_W] == bk_acc_lrow_s4;
      if (bk_look_hit_s4[spare]) begin
        bk_look_idx_s4 = spare[SPARE_W-1:0];
      end
    end
  end

  always @(*) begin
    for (spare = 0; spare < SPARE_ROWS; spare = spare + 1) begin
      bk_inst_sel_s4[spare] = bk_acc_inst_s4 && bk_inst_idx_s4 == spare[SPARE_W-1:0];
      bk_map_bad[spare] = bk_map_par_q[spare] ^ bk_map_valid_q[spare] ^
          (^bk_map_row_q[spare*ROW_W+:ROW_W]);
    end
  end

  wire bk_look_any_s4 = |bk_look_hit_s4;

  // install
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bk_map_valid_q <= {SPARE_ROWS{1'b0}};
      bk_map_row_q   <= {SPARE_ROWS * ROW_W{1'b0}};
      bk_map_par_q   <= {SPARE_ROWS{1'b0}};
    end else begin
      for (spare = 0; spare < SPARE_ROWS; spare = spare + 1) begin
        if (bk_inst_sel_s4[spare]) begin
          bk_map_valid_q[spare]            <= 1'b1;
          bk_map_row_q[spare*ROW_W+:ROW_W] <= bk_acc_lrow_s4;
          bk_map_par_q[spare]              <= ~^bk_acc_lrow_s4;
        end
      end
    end
  end

  // entry parity
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bk_map_perr_q <= 1'b0;
    end else begin
      bk_map_perr_q <= |bk_map_bad;
    end
  end

  assign bk_map_valid = bk_map_valid_q;
  assign bk_map_row   = bk_map_row_q;
  assign bk_map_par   = bk_map_par_q;
  assign bk_map_perr  = bk_map_perr_q;

  // spare words, one access a cycle: the reset poison, an install or a lookup hit
  wire                bk_spare_fixed;
  wire                bk_spare_ce;
  wire                bk_spare_we;
  wire [ SPARE_W-1:0] bk_spare_fixed_idx;
  wire [ SPARE_W-1:0] bk_spare_addr;
  wire [STORED_W-1:0] bk_spare_wdata;
  wire [STORED_W-1:0] bk_spare_rdata;

  assign bk_spare_fixed     = bk_acc_init_s4 || bk_acc_inst_s4;
  assign bk_spare_ce        = bk_spare_fixed || (bk_acc_lvalid_s4 && bk_look_any_s4);
  assign bk_spare_we        = bk_spare_fixed || (bk_acc_lwe_s4 && bk_look_any_s4);
  assign bk_spare_fixed_idx = bk_acc_init_s4 ? bk_acc_lrow_s4[SPARE_W-1:0] : bk_inst_idx_s4;
  assign bk_spare_addr      = bk_spare_fixed ? bk_spare_fixed_idx : bk_look_idx_s4;
  assign bk_spare_wdata     = bk_acc_init_s4 ? bk_poison_code : bk_acc_code_s4;

  sk_sram_1p #(
      .ROWS (SPARE_DEPTH),
      .WIDTH(STORED_W)
  ) u_spare (
      .clk  (bk_sram_clk),
      .ce   (bk_spare_ce),
      .we   (bk_spare_we),
      .addr (bk_spare_addr),
      .wdata(bk_spare_wdata),
      .rdata(bk_spare_rdata)
  );

  // read in the macro and the spare
  reg              bk_rd_valid_s5;
  reg  [REQ_W-1:0] bk_rd_src_s5;
  reg  [TAG_W-1:0] bk_rd_tag_s5;
  reg  [ROW_W-1:0] bk_rd_row_s5;
  reg              bk_rd_spare_s5;

  wire [TAG_W-1:0] bk_flip_tag = {{(TAG_W - 1) {1'b0}}, bk_addr_flip_en} << TAG_FLIP;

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
      bk_rd_src_s5   <= bk_acc_src_s4;
      bk_rd_tag_s5   <= bk_acc_tag_s4 | bk_flip_tag;
      bk_rd_row_s5   <= bk_acc_lrow_s4;
      bk_rd_spare_s5 <= bk_look_any_s4;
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
      bk_out_tag  <= bk_rd_tag_s5 | ({{(TAG_W - 1) {1'b0}}, bk_rd_spare_s5} << TAG_REMAP);
      bk_out_code <= bk_rd_spare_s5 ? bk_spare_rdata : bk_rd_code;
      bk_out_row  <= bk_rd_row_s5;
    end
  end

endmodule
