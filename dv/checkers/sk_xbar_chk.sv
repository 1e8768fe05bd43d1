module sk_xbar_chk #(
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
    xb_req,
    xb_head,
    xb_gnt,
    xb_acc_valid,
    xb_acc_bank,
    xb_acc_we,
    xb_acc_row,
    xb_acc_code,
    xb_acc_tag,
    scrub_urgent,
    bk_in_valid,
    bk_in_we,
    bk_in_row,
    bk_in_code,
    bk_in_src,
    bk_in_tag,
    bk_out_valid,
    bk_out_src,
    bk_out_tag,
    bk_out_code,
    bk_out_row,
    ln_valid,
    ln_code,
    ln_fold,
    ln_tag,
    ln_chk_valid,
    ln_chk_code,
    ln_chk_fold
);

  `include "sk_params.vh"

  input logic clk;
  input logic rst_n;
  input logic [NREQ*BANKS-1:0] xb_req;
  input logic [STREAMS*BANKS-1:0] xb_head;
  input logic [NREQ*BANKS-1:0] xb_gnt;
  input logic [NREQ-1:0] xb_acc_valid;
  input logic [NREQ*BANK_W-1:0] xb_acc_bank;
  input logic [NREQ-1:0] xb_acc_we;
  input logic [NREQ*ROW_W-1:0] xb_acc_row;
  input logic [NREQ*STORED_W-1:0] xb_acc_code;
  input logic [NREQ*TAG_W-1:0] xb_acc_tag;
  input logic scrub_urgent;
  input logic [BANKS-1:0] bk_in_valid;
  input logic [BANKS-1:0] bk_in_we;
  input logic [BANKS*ROW_W-1:0] bk_in_row;
  input logic [BANKS*STORED_W-1:0] bk_in_code;
  input logic [BANKS*REQ_W-1:0] bk_in_src;
  input logic [BANKS*TAG_W-1:0] bk_in_tag;
  input logic [BANKS-1:0] bk_out_valid;
  input logic [BANKS*REQ_W-1:0] bk_out_src;
  input logic [BANKS*TAG_W-1:0] bk_out_tag;
  input logic [BANKS*STORED_W-1:0] bk_out_code;
  input logic [BANKS*ROW_W-1:0] bk_out_row;
  input logic [LANES-1:0] ln_valid;
  input logic [LANES*STORED_W-1:0] ln_code;
  input logic [LANES*WORD_W-1:0] ln_fold;
  input logic [LANES*TAG_W-1:0] ln_tag;
  input logic [LANES-1:0] ln_chk_valid;
  input logic [LANES*STORED_W-1:0] ln_chk_code;
  input logic [LANES*WORD_W-1:0] ln_chk_fold;

  logic [ NREQ*BANKS-1:0] chk_head;
  logic [ BANKS*NREQ-1:0] chk_gnt_of_bank;
  logic [ BANKS*NREQ-1:0] chk_head_req;
  logic [ NREQ*BANKS-1:0] chk_in_of_req;
  logic [LANES*BANKS-1:0] chk_ret;

  // what each lane should take next cycle: the fields of the one bank returning to it
  logic [LANES*STORED_W-1:0] chk_ret_code;
  logic [LANES*WORD_W-1:0] chk_ret_fold;
  logic [LANES*TAG_W-1:0] chk_ret_tag;
  logic [LANES*STORED_W-1:0] chk_ret_code_q;
  logic [LANES*WORD_W-1:0] chk_ret_fold_q;
  logic [LANES*TAG_W-1:0] chk_ret_tag_q;

  function automatic int chk_lane_req(input int lane);
    if (lane == LANE_RMW) return REQ_RMW;
    if (lane == LANE_SCRUB) return REQ_SCRUB;
    return lane;
  endfunction

  // the rmw engine and the scrubber count as head requesters of every bank
  assign chk_head = {{(NREQ - STREAMS) * BANKS{1'b1}}, xb_head};

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      for (int r = 0; r < NREQ; r++) begin
        chk_gnt_of_bank[b*NREQ+r] = xb_gnt[r*BANKS+b];
        chk_head_req[b*NREQ+r] = xb_req[r*BANKS+b] && chk_head[r*BANKS+b];
        chk_in_of_req[r*BANKS+b] = bk_in_valid[b] && int'(bk_in_src[b*REQ_W+:REQ_W]) == r;
      end
      for (int l = 0; l < LANES; l++) begin
        chk_ret[l*BANKS+b] = bk_out_valid[b] && int'(bk_out_src[b*REQ_W+:REQ_W]) == chk_lane_req(l);
      end
    end
  end

  always_comb begin
    chk_ret_code = '0;
    chk_ret_fold = '0;
    chk_ret_tag  = '0;
    for (int l = 0; l < LANES; l++) begin
      for (int b = 0; b < BANKS; b++) begin
        if (chk_ret[l*BANKS+b]) begin
          chk_ret_code[l*STORED_W+:STORED_W] = bk_out_code[b*STORED_W+:STORED_W];
          chk_ret_fold[l*WORD_W+:WORD_W] = {bk_out_row[b*ROW_W+:ROW_W], BANK_W'(b)};
          chk_ret_tag[l*TAG_W+:TAG_W] = bk_out_tag[b*TAG_W+:TAG_W];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    chk_ret_code_q <= chk_ret_code;
    chk_ret_fold_q <= chk_ret_fold;
    chk_ret_tag_q  <= chk_ret_tag;
  end

  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(xb_gnt));
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({bk_in_valid, ln_valid}));

  generate
    for (genvar gb = 0; gb < BANKS; gb++) begin : g_bank
      // one grant per bank per cycle
      assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
          chk_gnt_of_bank[gb*NREQ+:NREQ]
      ));

      // the bank's access comes from the requester holding its grant, which accepted it
      assert property (@(posedge clk) disable iff (!rst_n)
                       bk_in_valid[gb] |->
                           xb_gnt[int'(bk_in_src[gb*REQ_W+:REQ_W])*BANKS+gb] &&
                           xb_acc_valid[bk_in_src[gb*REQ_W+:REQ_W]] &&
                           xb_acc_bank[int'(bk_in_src[gb*REQ_W+:REQ_W])*BANK_W+:BANK_W] == gb);

      // the bank takes the fields of the requester it names
      assert property (@(posedge clk) disable iff (!rst_n)
                       bk_in_valid[gb] |->
                           bk_in_we[gb] == xb_acc_we[bk_in_src[gb*REQ_W+:REQ_W]] &&
                           bk_in_row[gb*ROW_W+:ROW_W] ==
                               xb_acc_row[int'(bk_in_src[gb*REQ_W+:REQ_W])*ROW_W+:ROW_W] &&
                           bk_in_code[gb*STORED_W+:STORED_W] ==
                               xb_acc_code[int'(bk_in_src[gb*REQ_W+:REQ_W])*STORED_W+:STORED_W] &&
                           bk_in_tag[gb*TAG_W+:TAG_W] ==
                               xb_acc_tag[int'(bk_in_src[gb*REQ_W+:REQ_W])*TAG_W+:TAG_W]);

      // a head requester that asks is preferred over requesters that are not
      assert property (@(posedge clk) disable iff (!rst_n)
                       |chk_head_req[gb*NREQ+:NREQ] |=>
                           |(chk_gnt_of_bank[gb*NREQ+:NREQ] & $past(
          chk_head_req[gb*NREQ+:NREQ]
      )));

      // the scrubber's guaranteed slot
      assert property (@(posedge clk) disable iff (!rst_n)
                       scrub_urgent && xb_req[REQ_SCRUB*BANKS+gb] |=>
                           xb_gnt[REQ_SCRUB*BANKS+gb]);

      for (genvar gr = 0; gr < NREQ; gr++) begin : g_req
        // a grant answers last cycle's request
        assert property (@(posedge clk) disable iff (!rst_n) xb_gnt[gr*BANKS+gb] |-> $past(
            xb_req[gr*BANKS+gb]
        ));

        // an accepted grant reaches the bank
        assert property (@(posedge clk) disable iff (!rst_n)
                         xb_gnt[gr*BANKS+gb] && xb_acc_valid[gr] &&
                             xb_acc_bank[gr*BANK_W+:BANK_W] == gb |-> bk_in_valid[gb]);
      end
    end

    for (genvar gr = 0; gr < NREQ; gr++) begin : g_acc
      // accept only of a registered grant, and one bank per requester per cycle
      assert property (@(posedge clk) disable iff (!rst_n)
                       xb_acc_valid[gr] |->
                           xb_gnt[gr*BANKS+int'(xb_acc_bank[gr*BANK_W+:BANK_W])]);
      assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
          chk_in_of_req[gr*BANKS+:BANKS]
      ));
    end

    for (genvar gl = 0; gl < LANES; gl++) begin : g_lane
      // at most one bank returns to a lane, and the lane register follows it
      assert property (@(posedge clk) disable iff (!rst_n) $onehot0(chk_ret[gl*BANKS+:BANKS]));
      assert property (@(posedge clk) disable iff (!rst_n)
                       ln_valid[gl] |->
                           ln_code[gl*STORED_W+:STORED_W] == chk_ret_code_q[gl*STORED_W+:STORED_W] &&
                           ln_fold[gl*WORD_W+:WORD_W] == chk_ret_fold_q[gl*WORD_W+:WORD_W] &&
                           ln_tag[gl*TAG_W+:TAG_W] == chk_ret_tag_q[gl*TAG_W+:TAG_W]);
      assert property (@(posedge clk) disable iff (!rst_n) ln_valid[gl] == ($past(
          |chk_ret[gl*BANKS+:BANKS]
      ) && $past(
          rst_n
      )));

      // the checker copy's register set holds the same access
      assert property (@(posedge clk) disable iff (!rst_n) ln_chk_valid[gl] == ln_valid[gl]);
      assert property (@(posedge clk) disable iff (!rst_n)
                       ln_valid[gl] |->
                           ln_chk_code[gl*STORED_W+:STORED_W] == ln_code[gl*STORED_W+:STORED_W] &&
                           ln_chk_fold[gl*WORD_W+:WORD_W] == ln_fold[gl*WORD_W+:WORD_W]);
    end
  endgenerate

  cover property (@(posedge clk) disable iff (!rst_n) &bk_in_valid);
  cover property (@(posedge clk) disable iff (!rst_n) scrub_urgent && |xb_gnt[REQ_SCRUB*BANKS+:BANKS]);

  // head wait: a port stream's head entry is accepted within the other requesters' weights
  // (at most 15 each), doubled for the scrubber's urgent slot, and once more for each older
  // entry of the window accepted first
  localparam int HEAD_WAIT_MAX = 2 * WIN_N * (15 * NREQ + 2);

  logic [NREQ*BANKS*16-1:0] chk_head_wait;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) chk_head_wait <= '0;
    else begin
      for (int r = 0; r < STREAMS; r++) begin
        for (int b = 0; b < BANKS; b++) begin
          if (!xb_head[r*BANKS+b] ||
              (xb_acc_valid[r] && int'(xb_acc_bank[r*BANK_W+:BANK_W]) == b))
            chk_head_wait[(r*BANKS+b)*16+:16] <= '0;
          else if (chk_head_wait[(r*BANKS+b)*16+:16] != 16'hffff)
            chk_head_wait[(r*BANKS+b)*16+:16] <= chk_head_wait[(r*BANKS+b)*16+:16] + 16'd1;
        end
      end
    end
  end

  generate
    for (genvar hr = 0; hr < STREAMS; hr++) begin : g_head
      for (genvar hb = 0; hb < BANKS; hb++) begin : g_bank
        assert property (@(posedge clk) disable iff (!rst_n)
                         chk_head_wait[(hr*BANKS+hb)*16+:16] < 16'(HEAD_WAIT_MAX));
      end
    end
  endgenerate

endmodule

bind sk_xbar sk_xbar_chk #(
    .DATA_W(DATA_W),
    .ECC_T (ECC_T),
    .GF_M  (GF_M),
    .BANKS (BANKS),
    .ROWS  (ROWS),
    .PORTS (PORTS),
    .ID_W  (ID_W),
    .ADDR_W(ADDR_W)
) u_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .xb_req      (xb_req),
    .xb_head     (xb_head),
    .xb_gnt      (xb_gnt),
    .xb_acc_valid(xb_acc_valid),
    .xb_acc_bank (xb_acc_bank),
    .xb_acc_we   (xb_acc_we),
    .xb_acc_row  (xb_acc_row),
    .xb_acc_code (xb_acc_code),
    .xb_acc_tag  (xb_acc_tag),
    .scrub_urgent(scrub_urgent),
    .bk_in_valid (bk_in_valid),
    .bk_in_we    (bk_in_we),
    .bk_in_row   (bk_in_row),
    .bk_in_code  (bk_in_code),
    .bk_in_src   (bk_in_src),
    .bk_in_tag   (bk_in_tag),
    .bk_out_valid(bk_out_valid),
    .bk_out_src  (bk_out_src),
    .bk_out_tag  (bk_out_tag),
    .bk_out_code (bk_out_code),
    .bk_out_row  (bk_out_row),
    .ln_valid    (ln_valid),
    .ln_code     (ln_code),
    .ln_fold     (ln_fold),
    .ln_tag      (ln_tag),
    .ln_chk_valid(ln_chk_valid),
    .ln_chk_code (ln_chk_code),
    .ln_chk_fold (ln_chk_fold)
);
