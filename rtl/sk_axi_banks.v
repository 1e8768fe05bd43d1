module sk_axi_banks #(
    parameter DATA_W = 256,
    parameter ECC_T  = 2,
    parameter GF_M   = 9,
    parameter BANKS  = 16,
    parameter ROWS   = 33554432 / (BANKS * DATA_W),
    parameter PORTS  = 4,
    /* verilator lint_off UNUSEDPARAM */
    // top parameter set, kept on every module
    parameter ID_W   = 6,
    parameter ADDR_W = 32
    /* verilator lint_on UNUSEDPARAM */
) (
    clk,
    rst_n,
    bq_push,
    bq_addr,
    bq_len,
    bq_size,
    bq_burst,
    bq_kind,
    bq_pop,
    bq_banks
);

  `include "sk_params.vh"
  /* verilator lint_off UNUSEDSIGNAL */
  // only the bank hash is called here
  `include "sk_hash.vh"
  /* verilator lint_on UNUSEDSIGNAL */

  localparam PAGE_W = 12;
  localparam CUBE_AW = WORD_W + BYTE_OFF_W;
  localparam SEQ_AW = (CUBE_AW > PAGE_W) ? CUBE_AW : PAGE_W;
  localparam SLOTS = AQ_DEPTH + 1;
  localparam SLOT_W = $clog2(SLOTS);
  localparam [SLOT_W-1:0] SLOT_LAST = SLOTS - 1;

  input clk;
  input rst_n;

  // burst accepted at the address handshake
  input bq_push;
  input [SEQ_AW-1:0] bq_addr;
  input [7:0] bq_len;
  input [2:0] bq_size;
  input [1:0] bq_burst;
  input [1:0] bq_kind;

  // oldest burst sequenced
  input bq_pop;

  // banks of the bursts not yet sequenced
  output [BANKS-1:0] bq_banks;

  integer s;

  // banks of a range of low fields in one row, permuted by the row's fold
  function [BANKS-1:0] sk_row_banks;
    input [BANK_W-1:0] low_first;
    input [BANK_W-1:0] low_last;
    input [BANK_W-1:0] fold;
    integer b;
    reg [BANK_W-1:0] low;
    begin
      for (b = 0; b < BANKS; b = b + 1) begin
        low = b[BANK_W-1:0] ^ fold;
        sk_row_banks[b] = low >= low_first && low <= low_last;
      end
    end
  endfunction

  // slots in acceptance order
  reg [SLOT_W-1:0] bq_in_ptr_q;
  reg [SLOT_W-1:0] bq_out_ptr_q;
  reg [SLOTS-1:0] bq_live_q;
  reg [SLOTS*BANKS-1:0] bq_mask_q;

  // stage 1: the handshake's fields
  reg bq1_valid_q;
  reg [SLOT_W-1:0] bq1_slot_q;
  reg bq1_access_q;
  reg [SEQ_AW-1:0] bq1_addr_q;
  reg [7:0] bq1_len_q;
  reg [2:0] bq1_size_q;
  reg [1:0] bq1_burst_q;

  // stage 2: first and last word of the run
  reg bq2_valid_q;
  reg [SLOT_W-1:0] bq2_slot_q;
  reg bq2_access_q;
  reg [WORD_W-1:0] bq2_first_q;
  reg [WORD_W-1:0] bq2_last_q;

  // run of words
  wire [PAGE_W-1:0] bq1_low = bq1_addr_q[PAGE_W-1:0];
  wire [PAGE_W-1:0] bq1_size_mask = ~({PAGE_W{1'b1}} << bq1_size_q);
  wire [PAGE_W-1:0] bq1_span = {{(PAGE_W - 8) {1'b0}}, bq1_len_q} << bq1_size_q;
  wire [PAGE_W-1:0] bq1_wrap_mask = ({{(PAGE_W - 4) {1'b0}}, bq1_len_q[3:0]} << bq1_size_q) | bq1_size_mask;
  reg [PAGE_W-1:0] bq1_first_low;
  reg [PAGE_W-1:0] bq1_last_low;
  wire [SEQ_AW-1:0] bq1_first_addr;
  wire [SEQ_AW-1:0] bq1_last_addr;

  always @(*) begin
    case (bq1_burst_q)
      BURST_WRAP: begin
        bq1_first_low = bq1_low & ~bq1_wrap_mask;
        bq1_last_low  = bq1_low | bq1_wrap_mask;
      end
      BURST_INCR: begin
        bq1_first_low = bq1_low;
        bq1_last_low  = (bq1_low & ~bq1_size_mask) + bq1_span;
      end
      default: begin
        bq1_first_low = bq1_low;
        bq1_last_low  = bq1_low;
      end
    endcase
  end

  // a legal burst never leaves its 4 KiB page
  generate
    if (SEQ_AW > PAGE_W) begin : g_upper
      assign bq1_first_addr = {bq1_addr_q[SEQ_AW-1:PAGE_W], bq1_first_low};
      assign bq1_last_addr  = {bq1_addr_q[SEQ_AW-1:PAGE_W], bq1_last_low};
    end else begin : g_page
      assign bq1_first_addr = bq1_first_low;
      assign bq1_last_addr  = bq1_last_low;
    end
  endgenerate

  // banks of the run: a whole row covers every bank, otherwise at most two rows in part
  wire [ROW_W-1:0] bq2_row_first = sk_row_of(bq2_first_q);
  wire [ROW_W-1:0] bq2_row_last = sk_row_of(bq2_last_q);
  wire [BANK_W-1:0] bq2_low_first = bq2_first_q[BANK_W-1:0];
  wire [BANK_W-1:0] bq2_low_last = bq2_last_q[BANK_W-1:0];
  wire [BANK_W-1:0] bq2_fold_first = sk_bank_of(bq2_first_q) ^ bq2_low_first;
  wire [BANK_W-1:0] bq2_fold_last = sk_bank_of(bq2_last_q) ^ bq2_low_last;
  wire bq2_one_row = bq2_row_first == bq2_row_last;
  wire bq2_two_rows = bq2_row_first + {{(ROW_W - 1) {1'b0}}, 1'b1} == bq2_row_last;
  wire [BANKS-1:0] bq2_part_first = sk_row_banks(
      bq2_low_first, bq2_one_row ? bq2_low_last : {BANK_W{1'b1}}, bq2_fold_first
  );
  wire [BANKS-1:0] bq2_part_last = sk_row_banks({BANK_W{1'b0}}, bq2_low_last, bq2_fold_last);
  wire [BANKS-1:0] bq2_banks = !bq2_access_q ? {BANKS{1'b0}} :
      (bq2_one_row || bq2_two_rows) ?
      bq2_part_first | (bq2_part_last & {BANKS{bq2_two_rows}}) : {BANKS{1'b1}};

  // the mask lands in its slot unless the burst was sequenced meanwhile
  reg bq2_live;

  always @(*) begin
    bq2_live = 1'b0;
    for (s = 0; s < SLOTS; s = s + 1) begin
      if (bq2_slot_q == s[SLOT_W-1:0]) bq2_live = bq_live_q[s];
    end
  end

  wire bq2_write = bq2_valid_q && bq2_live && !(bq_pop && bq_out_ptr_q == bq2_slot_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bq_in_ptr_q  <= {SLOT_W{1'b0}};
      bq_out_ptr_q <= {SLOT_W{1'b0}};
      bq_live_q    <= {SLOTS{1'b0}};
      bq_mask_q    <= {SLOTS * BANKS{1'b0}};
      bq1_valid_q  <= 1'b0;
      bq1_slot_q   <= {SLOT_W{1'b0}};
      bq1_access_q <= 1'b0;
      bq2_valid_q  <= 1'b0;
      bq2_slot_q   <= {SLOT_W{1'b0}};
      bq2_access_q <= 1'b0;
    end else begin
      if (bq_push) begin
        bq_in_ptr_q <= (bq_in_ptr_q == SLOT_LAST) ? {SLOT_W{1'b0}} : bq_in_ptr_q + 1'b1;
        bq_live_q[bq_in_ptr_q] <= 1'b1;
      end
      if (bq2_write) begin
        bq_mask_q[bq2_slot_q*BANKS+:BANKS] <= bq2_banks;
      end
      if (bq_pop) begin
        bq_out_ptr_q <= (bq_out_ptr_q == SLOT_LAST) ? {SLOT_W{1'b0}} : bq_out_ptr_q + 1'b1;
        bq_live_q[bq_out_ptr_q] <= 1'b0;
        bq_mask_q[bq_out_ptr_q*BANKS+:BANKS] <= {BANKS{1'b0}};
      end
      bq1_valid_q  <= bq_push;
      bq1_slot_q   <= bq_in_ptr_q;
      bq1_access_q <= bq_kind == RESP_OKAY;
      bq2_valid_q  <= bq1_valid_q;
      bq2_slot_q   <= bq1_slot_q;
      bq2_access_q <= bq1_access_q;
    end
  end

  // burst fields, no reset
  always @(posedge clk) begin
    bq1_addr_q  <= bq_addr;
    bq1_len_q   <= bq_len;
    bq1_size_q  <= bq_size;
    bq1_burst_q <= bq_burst;
    bq2_first_q <= bq1_first_addr[BYTE_OFF_W+:WORD_W];
    bq2_last_q  <= bq1_last_addr[BYTE_OFF_W+:WORD_W];
  end

  // banks of every slot
  reg [BANKS-1:0] bq_any;

  always @(*) begin
    bq_any = {BANKS{1'b0}};
    for (s = 0; s < SLOTS; s = s + 1) begin
      bq_any = bq_any | bq_mask_q[s*BANKS+:BANKS];
    end
  end

  assign bq_banks = bq_any;

  /* verilator lint_off UNUSEDSIGNAL */
  // address bits above the cube and below the word only shape the run
  wire bq_unused = (^bq1_first_addr) ^ (^bq1_last_addr);
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
