module sk_bank_fv #(
    parameter DATA_W     = 16,
    parameter ECC_T      = 2,
    parameter GF_M       = 5,
    parameter BANKS      = 4,
    parameter ROWS       = 8,
    parameter PORTS      = 1,
    parameter ID_W       = 1,
    parameter ADDR_W     = 12,
    parameter SPARE_ROWS = 2,
    parameter BANK_IDX   = 1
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
    fv_row,
    fv_addr
);

  `include "sk_params.vh"
  `include "sk_spare.vh"

  localparam [BANK_W-1:0] BANK_NUM = BANK_IDX;
  localparam [REQ_W-1:0] SRC_RMW = REQ_RMW;
  localparam [ROW_W-1:0] SPARE_LAST = SPARE_ROWS - 1;

  input logic clk;
  input logic rst_n;
  input logic bk_in_valid;
  input logic bk_in_we;
  input logic [ROW_W-1:0] bk_in_row;
  input logic [STORED_W-1:0] bk_in_code;
  input logic [REQ_W-1:0] bk_in_src;
  input logic [TAG_W-1:0] bk_in_tag;
  input logic fill_valid;
  input logic [ROW_W-1:0] fill_row;
  input logic bk_addr_flip_en;
  input logic [ROW_W-1:0] bk_addr_flip;
  input logic bk_clk_en;
  input logic [ROW_W-1:0] fv_row;
  input logic [ROW_W-1:0] fv_addr;

  logic bk_out_valid;
  logic [REQ_W-1:0] bk_out_src;
  logic [TAG_W-1:0] bk_out_tag;
  logic [STORED_W-1:0] bk_out_code;
  logic [ROW_W-1:0] bk_out_row;
  logic [SPARE_ROWS-1:0] bk_map_valid;
  logic [SPARE_ROWS*ROW_W-1:0] bk_map_row;
  logic [SPARE_ROWS-1:0] bk_map_par;
  logic bk_map_perr;

  sk_bank #(
      .DATA_W    (DATA_W),
      .ECC_T     (ECC_T),
      .GF_M      (GF_M),
      .BANKS     (BANKS),
      .ROWS      (ROWS),
      .PORTS     (PORTS),
      .ID_W      (ID_W),
      .ADDR_W    (ADDR_W),
      .SPARE_ROWS(SPARE_ROWS),
      .BANK_IDX  (BANK_IDX)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .bk_in_valid    (bk_in_valid),
      .bk_in_we       (bk_in_we),
      .bk_in_row      (bk_in_row),
      .bk_in_code     (bk_in_code),
      .bk_in_src      (bk_in_src),
      .bk_in_tag      (bk_in_tag),
      .fill_valid     (fill_valid),
      .fill_row       (fill_row),
      .bk_addr_flip_en(bk_addr_flip_en),
      .bk_addr_flip   (bk_addr_flip),
      .bk_clk_en      (bk_clk_en),
      .bk_out_valid   (bk_out_valid),
      .bk_out_src     (bk_out_src),
      .bk_out_tag     (bk_out_tag),
      .bk_out_code    (bk_out_code),
      .bk_out_row     (bk_out_row),
      .bk_map_valid   (bk_map_valid),
      .bk_map_row     (bk_map_row),
      .bk_map_par     (bk_map_par),
      .bk_map_perr    (bk_map_perr)
  );

  // reset in the first cycle only
  logic fv_init_q;
  logic fv_live_q;

  initial fv_init_q = 1'b1;
  initial fv_live_q = 1'b0;

  always_ff @(posedge clk) begin
    fv_init_q <= 1'b0;
    fv_live_q <= rst_n;
  end

  always_comb begin
    if (fv_init_q) assume (!rst_n);
    else assume (rst_n);
  end

  // spares installed so far, with their rows, and the end of the reset poison
  wire in_inst = bk_in_valid && bk_in_we && bk_in_src == SRC_RMW && bk_in_tag[TAG_REPAIR];
  wire [SPARE_W-1:0] in_spare = bk_in_tag[TAG_SPARE+:SPARE_W];
  logic [SPARE_ROWS-1:0] used_q;
  logic [SPARE_ROWS*ROW_W-1:0] used_row_q;
  logic poison_done_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      used_q        <= '0;
      poison_done_q <= 1'b0;
    end else begin
      for (int s = 0; s < SPARE_ROWS; s++) begin
        if (in_inst && !fill_valid && in_spare == s) begin
          used_q[s] <= 1'b1;
          used_row_q[s*ROW_W+:ROW_W] <= bk_in_row;
        end
      end
      if (fill_valid && fill_row == SPARE_LAST) poison_done_q <= 1'b1;
    end
  end

  // Interface contract: the clock runs, a fill and an access never meet, and an install comes
  // after the reset fill has passed the spares, into a spare that was never installed, for a row
  // that no spare holds (the repair unit refuses an installed address).
  always_comb begin
    assume (bk_clk_en);
    assume (!(fill_valid && bk_in_valid));
    if (in_inst) begin
      assume (poison_done_q);
      assume (in_spare <= SPARE_LAST[SPARE_W-1:0]);
      for (int s = 0; s < SPARE_ROWS; s++) begin
        assume (!(used_q[s] && in_spare == s));
        assume (!(used_q[s] && used_row_q[s*ROW_W+:ROW_W] == bk_in_row));
      end
    end
    if (!fv_live_q) assume (!bk_in_valid && !fill_valid);
  end

  // The tracked row and macro address are free inputs held by an assumption, because the formal
  // front end ties a variable with the anyconst attribute to x.
  logic [ROW_W-1:0] fv_row_q;
  logic [ROW_W-1:0] fv_addr_q;

  always_ff @(posedge clk) begin
    fv_row_q  <= fv_row;
    fv_addr_q <= fv_addr;
  end

  always_comb begin
    if (!fv_init_q) assume (fv_row == fv_row_q && fv_addr == fv_addr_q);
  end

  // zero words of the fill, encoded apart from the bank
  wire [STORED_W-1:0] fv_row_zero;
  wire [STORED_W-1:0] fv_fill_zero;

  sk_bch_enc #(
      .GF_M  (GF_M),
      .ECC_T (ECC_T),
      .DATA_W(DATA_W),
      .FOLD_W(FOLD_W)
  ) u_row_enc (
      .enc_data  ({DATA_W{1'b0}}),
      .enc_fold  ({fv_row, BANK_NUM}),
      .enc_poison(1'b0),
      .enc_code  (fv_row_zero)
  );

  sk_bch_enc #(
      .GF_M  (GF_M),
      .ECC_T (ECC_T),
      .DATA_W(DATA_W),
      .FOLD_W(FOLD_W)
  ) u_fill_enc (
      .enc_data  ({DATA_W{1'b0}}),
      .enc_fold  ({fill_row, BANK_NUM}),
      .enc_poison(1'b0),
      .enc_code  (fv_fill_zero)
  );

  // poison word of an empty entry's row {0, bank}, encoded apart from the bank
  wire [STORED_W-1:0] fv_empty_poison;

  sk_bch_enc #(
      .GF_M  (GF_M),
      .ECC_T (ECC_T),
      .DATA_W(DATA_W),
      .FOLD_W(FOLD_W)
  ) u_poison_enc (
      .enc_data  ({DATA_W{1'b0}}),
      .enc_fold  ({{ROW_W{1'b0}}, BANK_NUM}),
      .enc_poison(1'b1),
      .enc_code  (fv_empty_poison)
  );

  // Spares that the reset fill has poisoned, counted from the cycle after the spare write: a
  // fill row below SPARE_ROWS before the fill of SPARE_LAST ends the poison run.
  logic [SPARE_ROWS-1:0] init_wr_q;
  logic [SPARE_ROWS-1:0] init_done_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      init_wr_q   <= '0;
      init_done_q <= '0;
    end else begin
      for (int s = 0; s < SPARE_ROWS; s++)
        init_wr_q[s] <= fill_valid && !poison_done_q && fill_row == s;
      init_done_q <= init_done_q | init_wr_q;
    end
  end

  // tracked row: its last word written and whether it was installed, as seen at the input
  logic [STORED_W-1:0] row_word_q;
  logic row_inst_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      row_inst_q <= 1'b0;
    end else begin
      if (fill_valid && fill_row == fv_row) row_word_q <= fv_row_zero;
      else if (bk_in_valid && bk_in_we && bk_in_row == fv_row) row_word_q <= bk_in_code;
      if (in_inst && !fill_valid && bk_in_row == fv_row) row_inst_q <= 1'b1;
    end
  end

  // a read of the installed row returns that word three cycles later
  wire row_read = bk_in_valid && !bk_in_we && !fill_valid && bk_in_row == fv_row && row_inst_q;
  logic [2:0] row_chk_q;
  logic [3*STORED_W-1:0] row_exp_q;

  always_ff @(posedge clk) begin
    if (!rst_n) row_chk_q <= '0;
    else row_chk_q <= {row_chk_q[1:0], row_read};
    row_exp_q <= {row_exp_q[2*STORED_W-1:0], row_word_q};
  end

  // the access in the macro cycle, and the last word written at the tracked macro address
  logic acc_valid_q;
  logic acc_we_q;
  logic [ROW_W-1:0] acc_row_q;
  logic [STORED_W-1:0] acc_code_q;
  logic addr_known_q;
  logic [STORED_W-1:0] addr_word_q;

  always_ff @(posedge clk) begin
    if (!rst_n) acc_valid_q <= 1'b0;
    else acc_valid_q <= fill_valid || bk_in_valid;
    acc_we_q   <= fill_valid || bk_in_we;
    acc_row_q  <= fill_valid ? fill_row : bk_in_row;
    acc_code_q <= fill_valid ? fv_fill_zero : bk_in_code;
  end

  wire [ROW_W-1:0] acc_addr = acc_row_q ^ (bk_addr_flip & {ROW_W{bk_addr_flip_en}});
  logic acc_mapped;

  always_comb begin
    acc_mapped = 1'b0;
    for (int s = 0; s < SPARE_ROWS; s++)
      if (bk_map_valid[s] && bk_map_row[s*ROW_W+:ROW_W] == acc_row_q) acc_mapped = 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      addr_known_q <= 1'b0;
    end else if (acc_valid_q && acc_we_q && acc_addr == fv_addr) begin
      addr_known_q <= 1'b1;
      addr_word_q  <= acc_code_q;
    end
  end

  // a read of an unmapped row at the tracked address returns its word two cycles later
  wire addr_read = acc_valid_q && !acc_we_q && acc_addr == fv_addr && !acc_mapped && addr_known_q;
  logic [1:0] addr_chk_q;
  logic [2*STORED_W-1:0] addr_exp_q;

  always_ff @(posedge clk) begin
    if (!rst_n) addr_chk_q <= '0;
    else addr_chk_q <= {addr_chk_q[0], addr_read};
    addr_exp_q <= {addr_exp_q[STORED_W-1:0], addr_word_q};
  end

  // properties
  always_ff @(posedge clk) begin
    if (rst_n && fv_live_q) begin
      // no row is valid in two entries
      for (int i = 0; i < SPARE_ROWS; i++)
        for (int j = i + 1; j < SPARE_ROWS; j++)
          a_map_unique : assert (!(bk_map_valid[i] && bk_map_valid[j] &&
                                   bk_map_row[i*ROW_W+:ROW_W] == bk_map_row[j*ROW_W+:ROW_W]));

      // after its install a row reads the last word written to it
      if (row_chk_q[2])
        a_spare_read : assert (bk_out_valid && bk_out_code == row_exp_q[2*STORED_W+:STORED_W]);

      // a row without an entry reads the macro
      if (addr_chk_q[1])
        a_macro_read : assert (bk_out_valid && bk_out_code == addr_exp_q[STORED_W+:STORED_W]);

      // the spare of an entry never installed holds the poison word of fold {0, bank} once
      // the reset fill has passed it
      for (int s = 0; s < SPARE_ROWS; s++)
        if (init_done_q[s] && !used_q[s])
          assert (u_dut.u_spare.g_flop.mem_q[s] == fv_empty_poison);
    end
  end

  // reachability: an install, a remapped read with a flipped macro row, an unmapped read beside
  // a full set of entries
  always_ff @(posedge clk) begin
    if (rst_n && fv_live_q) begin
      c_install : cover (bk_map_valid[SPARE_ROWS-1]);
      c_spare_read_flip : cover (row_chk_q[0] && bk_addr_flip_en);
      c_spare_out : cover (row_chk_q[2] && row_exp_q[2*STORED_W+:STORED_W] != fv_row_zero);
      c_macro_out : cover (addr_chk_q[1] && &bk_map_valid);
    end
  end

endmodule
