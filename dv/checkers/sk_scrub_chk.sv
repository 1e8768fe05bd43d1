module sk_scrub_chk #(
    parameter BANKS = 16,
    parameter ROW_W = 13
) (
    input                   clk,
    input                   rst_n,
    input [      BANKS-1:0] fill_start,
    input [      BANKS-1:0] fill_valid,
    input [BANKS*ROW_W-1:0] fill_row,
    input [      BANKS-1:0] fill_done,
    input [      BANKS-1:0] sc_req,
    input                   sc_acc_valid,
    input                   sc_wb_valid,
    input                   scrub_urgent
);

  localparam [ROW_W-1:0] LAST_ROW = {ROW_W{1'b1}};

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    // $past of this wire reads wrong in Verilator 5, so $past takes the slice
    wire [ROW_W-1:0] row = fill_row[bank*ROW_W+:ROW_W];

    // a fill is started only on a bank that is not filling
    a_start_idle :
    assert property (@(posedge clk) disable iff (!rst_n) fill_start[bank] |-> !fill_valid[bank]);

    a_first_row :
    assert property (@(posedge clk) disable iff (!rst_n)
        fill_start[bank] |=> fill_valid[bank] && row == 0);

    // one row a cycle, in order, to the last
    a_next_row :
    assert property (@(posedge clk) disable iff (!rst_n)
        fill_valid[bank] && row != LAST_ROW |=> fill_valid[bank] && row == $past(
        fill_row[bank*ROW_W+:ROW_W]
    ) + 1'b1);

    a_done_after_last :
    assert property (@(posedge clk) disable iff (!rst_n)
        fill_valid[bank] && row == LAST_ROW |=> fill_done[bank] && !fill_valid[bank]);

    a_done_only_after_last :
    assert property (@(posedge clk) disable iff (!rst_n) fill_done[bank] |-> $past(
        fill_valid[bank] && fill_row[bank*ROW_W+:ROW_W] == LAST_ROW
    ));
  end

  // patrol is not built in this release
  a_patrol_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      sc_req == '0 && !sc_acc_valid && !sc_wb_valid && !scrub_urgent);

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({fill_valid, fill_done}));

endmodule

bind sk_scrub sk_scrub_chk #(
    .BANKS(BANKS),
    .ROW_W(ROW_W)
) u_scrub_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .fill_start  (fill_start),
    .fill_valid  (fill_valid),
    .fill_row    (fill_row),
    .fill_done   (fill_done),
    .sc_req      (sc_req),
    .sc_acc_valid(sc_acc_valid),
    .sc_wb_valid (sc_wb_valid),
    .scrub_urgent(scrub_urgent)
);
