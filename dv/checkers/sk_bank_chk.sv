module sk_bank_chk #(
    parameter ROW_W = 13,
    parameter REQ_W = 4,
    parameter TAG_W = 8
) (
    input             clk,
    input             rst_n,
    input             bk_in_valid,
    input             bk_in_we,
    input [ROW_W-1:0] bk_in_row,
    input [REQ_W-1:0] bk_in_src,
    input [TAG_W-1:0] bk_in_tag,
    input             fill_valid,
    input             bk_clk_en,
    input             bk_sram_clk,
    input             bk_out_valid,
    input [REQ_W-1:0] bk_out_src,
    input [TAG_W-1:0] bk_out_tag,
    input [ROW_W-1:0] bk_out_row
);

  localparam READ_LAT = 3;

  wire read_in = bk_in_valid && !bk_in_we;

  // the crossbar never grants a bank that fills
  a_fill_alone :
  assert property (@(posedge clk) disable iff (!rst_n) !(fill_valid && bk_in_valid));

  // the macro edge after the input register must be enabled
  a_clock_on :
  assert property (@(posedge clk) disable iff (!rst_n) (bk_in_valid || fill_valid) |=> bk_clk_en);

  // the macro sees a clock edge only where the gate was enabled, so a bank in retention, whose
  // enable is low, leaves its macro unclocked
  a_clock_gated :
  assert property (@(posedge bk_sram_clk) disable iff (!rst_n) bk_clk_en);

  // fixed read latency, one output per read
  a_read_out :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_in |-> ##READ_LAT (bk_out_valid && bk_out_src == $past(
      bk_in_src, READ_LAT
  ) && bk_out_tag == $past(
      bk_in_tag, READ_LAT
  ) && bk_out_row == $past(
      bk_in_row, READ_LAT
  )));

  a_out_from_read :
  assert property (@(posedge clk) disable iff (!rst_n) bk_out_valid |-> $past(read_in, READ_LAT));

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {bk_out_valid, bk_clk_en, fill_valid, bk_in_valid}
  ));

  a_out_known :
  assert property (@(posedge clk) disable iff (!rst_n) bk_out_valid |-> !$isunknown(
      {bk_out_src, bk_out_tag, bk_out_row}
  ));

endmodule

bind sk_bank sk_bank_chk #(
    .ROW_W(ROW_W),
    .REQ_W(REQ_W),
    .TAG_W(TAG_W)
) u_bank_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .bk_in_valid (bk_in_valid),
    .bk_in_we    (bk_in_we),
    .bk_in_row   (bk_in_row),
    .bk_in_src   (bk_in_src),
    .bk_in_tag   (bk_in_tag),
    .fill_valid  (fill_valid),
    .bk_clk_en   (bk_clk_en),
    .bk_sram_clk (bk_sram_clk),
    .bk_out_valid(bk_out_valid),
    .bk_out_src  (bk_out_src),
    .bk_out_tag  (bk_out_tag),
    .bk_out_row  (bk_out_row)
);
