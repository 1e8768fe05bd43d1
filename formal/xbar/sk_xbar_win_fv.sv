module sk_xbar_win_fv #(
    parameter DATA_W = 16,
    parameter ECC_T  = 2,
    parameter GF_M   = 5,
    parameter BANKS  = 4,
    parameter ROWS   = 4,
    parameter PORTS  = 1,
    parameter ID_W   = 2,
    parameter ADDR_W = 8
) (
    input logic clk,
    input logic rst_n,
    input logic push_valid,
    input logic [$clog2(ROWS)+$clog2(BANKS)-1:0] push_word,
    input logic push_we,
    input logic push_partial,
    input logic [DATA_W+DATA_W/8-1:0] push_payload,
    // free tag bits, wider than any build's access tag; the window takes the low TAG_W
    input logic [31:0] push_tag_in,
    input logic [16-1:0] lock_valid,
    input logic [16*($clog2(ROWS)+$clog2(BANKS))-1:0] lock_word,
    input logic [BANKS-1:0] bank_run,
    input logic [BANKS-1:0] gnt,
    input logic rmw_ready,
    input logic pick_first,
    input logic pick_second
);

  `include "sk_params.vh"
  `include "sk_hash.vh"

  localparam PAY_W = DATA_W + STRB_W;

  logic [TAG_W-1:0] push_tag;
  assign push_tag = push_tag_in[TAG_W-1:0];

  logic push_ready;
  logic [BANKS-1:0] req;
  logic acc_valid;
  logic [BANK_W-1:0] acc_bank;
  logic acc_we;
  logic [ROW_W-1:0] acc_row;
  logic [STORED_W-1:0] acc_code;
  logic [TAG_W-1:0] acc_tag;
  logic rmw_valid;
  logic [WORD_W-1:0] rmw_word;
  logic [DATA_W-1:0] rmw_data;
  logic [STRB_W-1:0] rmw_strb;
  logic [TAG_W-1:0] rmw_tag;
  logic [BANKS-1:0] pend;
  logic [HAZ_N-1:0] lock_wait;

  sk_xbar_win #(
      .DATA_W(DATA_W),
      .ECC_T (ECC_T),
      .GF_M  (GF_M),
      .BANKS (BANKS),
      .ROWS  (ROWS),
      .PORTS (PORTS),
      .ID_W  (ID_W),
      .ADDR_W(ADDR_W),
      .PAY_W (PAY_W)
  ) u_win (
      .clk             (clk),
      .rst_n           (rst_n),
      .win_push_valid  (push_valid),
      .win_push_ready  (push_ready),
      .win_push_word   (push_word),
      .win_push_we     (push_we),
      .win_push_partial(push_partial),
      .win_push_payload(push_payload),
      .win_push_tag    (push_tag),
      .lock_valid      (lock_valid),
      .lock_word       (lock_word),
      .bank_run        (bank_run),
      .win_req         (req),
      .win_gnt         (gnt),
      .win_acc_valid   (acc_valid),
      .win_acc_bank    (acc_bank),
      .win_acc_we      (acc_we),
      .win_acc_row     (acc_row),
      .win_acc_code    (acc_code),
      .win_acc_tag     (acc_tag),
      .win_rmw_valid   (rmw_valid),
      .win_rmw_ready   (rmw_ready),
      .win_rmw_word    (rmw_word),
      .win_rmw_bank    (),
      .win_rmw_data    (rmw_data),
      .win_rmw_strb    (rmw_strb),
      .win_rmw_tag     (rmw_tag),
      .win_pend        (pend),
      .win_lock_wait   (lock_wait)
  );

  // two entries of one bank are tracked, the first picked at any push and the second at a
  // later push to the same bank; tag bits 0 and 1 mark them, and the payload carries the word
  localparam CNT_W = WIN_W + 1;

  logic fv_a_seen_q;
  logic fv_a_in_q;
  logic fv_a_gone_q;
  logic [BANK_W-1:0] fv_a_bank_q;
  logic fv_b_seen_q;
  logic fv_b_in_q;
  logic [CNT_W-1:0] fv_count_q;
  logic [BANKS-1:0] fv_req_q;
  logic [BANKS-1:0] fv_run1_q;
  logic [BANKS-1:0] fv_run2_q;
  logic [HAZ_N-1:0] fv_lock_v1_q;
  logic [HAZ_N-1:0] fv_lock_v2_q;
  logic [HAZ_N*WORD_W-1:0] fv_lock_w1_q;
  logic [HAZ_N*WORD_W-1:0] fv_lock_w2_q;
  logic fv_offer_q;
  logic [TAG_W-1:0] fv_offer_tag_q;
  logic fv_ready_q;
  logic fv_live_q;
  logic [WIN_N-1:0] fv_new_q;

  logic push_fire;
  logic [BANK_W-1:0] push_bank;
  logic [BANK_W-1:0] rmw_bank;
  logic [WORD_W-1:0] acc_word;
  logic mark_a;
  logic mark_b;
  logic a_leaves;
  logic b_leaves;
  logic [1:0] n_leave;

  assign push_fire = push_valid && push_ready;
  assign push_bank = sk_bank_of(push_word);
  assign rmw_bank  = sk_bank_of(rmw_word);
  assign acc_word  = acc_code[WORD_W-1:0];
  assign mark_a    = !fv_a_seen_q && pick_first;
  assign mark_b    = fv_a_seen_q && !fv_b_seen_q && pick_second && push_bank == fv_a_bank_q;
  assign a_leaves  = (acc_valid && acc_tag[0]) || (rmw_ready && fv_offer_tag_q[0]);
  assign b_leaves  = (acc_valid && acc_tag[1]) || (rmw_ready && fv_offer_tag_q[1]);
  assign n_leave   = {1'b0, acc_valid} + {1'b0, rmw_ready};

  // reset in the first cycle only
  logic fv_init = 1'b1;
  always_ff @(posedge clk) fv_init <= 1'b0;

  // input protocol
  always_comb begin
    assume (rst_n == !fv_init);
    assume (push_tag[0] == mark_a);
    assume (push_tag[1] == mark_b);
    assume (push_tag[TAG_W-1] == push_we);
    assume (push_payload[WORD_W-1:0] == push_word);
    if (!fv_live_q) begin
      assume (gnt == '0);
      assume (!rmw_ready);
    end else begin
      // a grant answers last cycle's request; the intake's ready is registered and takes the
      // offer of last cycle, never two cycles running
      assume ((gnt & ~fv_req_q) == '0);
      if (rmw_ready) assume (fv_offer_q && !fv_ready_q);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fv_a_seen_q <= 1'b0;
      fv_a_in_q <= 1'b0;
      fv_a_gone_q <= 1'b0;
      fv_a_bank_q <= '0;
      fv_b_seen_q <= 1'b0;
      fv_b_in_q <= 1'b0;
      fv_count_q <= '0;
      fv_req_q <= '0;
      fv_run1_q <= '0;
      fv_run2_q <= '0;
      fv_lock_v1_q <= '0;
      fv_lock_v2_q <= '0;
      fv_offer_q <= 1'b0;
      fv_ready_q <= 1'b0;
      fv_live_q <= 1'b0;
      fv_new_q <= '0;
    end else begin
      if (push_fire && mark_a) begin
        fv_a_seen_q <= 1'b1;
        fv_a_in_q <= 1'b1;
        fv_a_bank_q <= push_bank;
      end
      if (a_leaves) begin
        fv_a_in_q <= 1'b0;
        fv_a_gone_q <= 1'b1;
      end
      if (push_fire && mark_b) begin
        fv_b_seen_q <= 1'b1;
        fv_b_in_q <= 1'b1;
      end
      if (b_leaves) fv_b_in_q <= 1'b0;
      fv_count_q <= fv_count_q + CNT_W'(push_fire) - CNT_W'(n_leave);
      fv_req_q <= req;
      fv_run1_q <= bank_run;
      fv_run2_q <= fv_run1_q;
      fv_lock_v1_q <= lock_valid;
      fv_lock_v2_q <= fv_lock_v1_q;
      fv_offer_q <= rmw_valid;
      fv_ready_q <= rmw_ready;
      fv_live_q <= 1'b1;
      fv_new_q <= push_fire ? u_win.push_oh : '0;
    end
  end

  always_ff @(posedge clk) begin
    fv_offer_tag_q <= rmw_tag;
    fv_lock_w1_q <= lock_word;
    fv_lock_w2_q <= fv_lock_w1_q;
  end

  // interface properties
  always_comb begin
    if (rst_n) begin
      // each tracked entry leaves once, and the later one only after the earlier one has left
      if (a_leaves) assert (fv_a_in_q);
      if (b_leaves) assert (fv_b_in_q && fv_a_gone_q);

      // an accepted entry brings its own word and kind
      if (acc_valid) begin
        assert (sk_bank_of(acc_word) == acc_bank && acc_word[BANK_W+:ROW_W] == acc_row);
        assert (acc_we == acc_tag[TAG_W-1]);
        if (acc_tag[0] || acc_tag[1]) assert (acc_bank == fv_a_bank_q);
      end

      // a partial word is offered only when no older entry holds its bank
      if (rmw_valid && !rmw_ready) begin
        assert (rmw_data[WORD_W-1:0] == rmw_word);
        if (rmw_tag[1]) assert (fv_a_gone_q);
        if (rmw_tag[0] || rmw_tag[1]) assert (rmw_bank == fv_a_bank_q);
      end

      // nothing lost or duplicated: pending banks and space follow the count
      if (fv_a_in_q || fv_b_in_q) assert (pend[fv_a_bank_q]);
      assert ((fv_count_q == '0) == (pend == '0));
      assert (fv_count_q <= WIN_N);
      assert (push_ready == (fv_count_q != WIN_N));

      // one accept per cycle, of a granted bank requested last cycle, running and unlocked then
      if (acc_valid) begin
        assert (gnt[acc_bank] && fv_req_q[acc_bank]);
        assert (fv_run2_q[acc_bank]);
        for (int h = 0; h < HAZ_N; h++) begin
          assert (!(fv_lock_v2_q[h] && fv_lock_w2_q[h*WORD_W+:WORD_W] == acc_word));
        end
      end
      if (fv_live_q) assert ((req & ~fv_run1_q) == '0);
    end
  end

`ifdef FV_HELPERS
  // age rank of every entry, the number of older entries, kept beside the window's own matrix
  logic [WIN_N*WIN_W-1:0] fv_rank_q;
  logic [WIN_N*WIN_W-1:0] fv_rank_d;
  logic [WIN_W:0] fv_kept_n;

  always_comb begin
    fv_kept_n = '0;
    for (int i = 0; i < WIN_N; i++) fv_kept_n = fv_kept_n + (WIN_W + 1)'(u_win.keep[i]);
    for (int i = 0; i < WIN_N; i++) begin
      automatic logic [WIN_W-1:0] r = fv_rank_q[i*WIN_W+:WIN_W];
      for (int j = 0; j < WIN_N; j++) begin
        if (u_win.win_vld_q[j] && !u_win.keep[j] &&
            fv_rank_q[j*WIN_W+:WIN_W] < fv_rank_q[i*WIN_W+:WIN_W])
          r = r - 1'b1;
      end
      if (u_win.push_oh[i]) r = fv_kept_n[WIN_W-1:0];
      fv_rank_d[i*WIN_W+:WIN_W] = r;
    end
  end

  always_ff @(posedge clk) fv_rank_q <= fv_rank_d;

  // induction helpers on the window's entries and registered eligibility
  logic [WIN_N-1:0] fv_block;
  logic [WIN_N-1:0] fv_locked1;
  logic [WIN_N-1:0] fv_first;
  logic [WIN_N-1:0] fv_pelig;
  logic [WIN_N-1:0] fv_elig;
  logic [BANKS-1:0] fv_ebank;
  logic [BANKS-1:0] fv_sbank;
  logic [WIN_N-1:0] fv_oldest;
  logic [CNT_W-1:0] fv_valid_n;
  logic [WIN_N-1:0] fv_is_a;
  logic [WIN_N-1:0] fv_is_b;

  always_comb begin
    fv_ebank = '0;
    fv_valid_n = '0;
    for (int i = 0; i < WIN_N; i++) begin
      fv_valid_n = fv_valid_n + CNT_W'(u_win.win_vld_q[i]);
      fv_is_a[i] = u_win.win_vld_q[i] && u_win.win_tag_q[i*TAG_W];
      fv_is_b[i] = u_win.win_vld_q[i] && u_win.win_tag_q[i*TAG_W+1];
      fv_block[i] = 1'b0;
      fv_locked1[i] = 1'b0;
      for (int j = 0; j < WIN_N; j++) begin
        if (j != i && u_win.win_vld_q[j] && u_win.win_older_q[j*WIN_N+i] &&
            u_win.win_bank_q[j*BANK_W+:BANK_W] == u_win.win_bank_q[i*BANK_W+:BANK_W])
          fv_block[i] = 1'b1;
      end
      for (int h = 0; h < HAZ_N; h++) begin
        if (fv_lock_v1_q[h] &&
            fv_lock_w1_q[h*WORD_W+:WORD_W] == u_win.win_word_q[i*WORD_W+:WORD_W])
          fv_locked1[i] = 1'b1;
      end
      fv_first[i] = u_win.win_vld_q[i] && !fv_new_q[i] && !fv_block[i];
      fv_pelig[i] = fv_first[i] && u_win.win_part_q[i];
      fv_elig[i] = fv_first[i] && !u_win.win_part_q[i] && !fv_locked1[i] &&
          fv_run1_q[u_win.win_bank_q[i*BANK_W+:BANK_W]];
      if (fv_elig[i]) fv_ebank[u_win.win_bank_q[i*BANK_W+:BANK_W]] = 1'b1;
    end

    // second entry: behind exactly one older entry of its bank, which is eligible
    fv_sbank = '0;
    for (int i = 0; i < WIN_N; i++) begin
      automatic logic block2 = 1'b0;
      automatic logic older_elig = 1'b0;
      for (int j = 0; j < WIN_N; j++) begin
        if (j != i && u_win.win_vld_q[j] && u_win.win_older_q[j*WIN_N+i] &&
            u_win.win_bank_q[j*BANK_W+:BANK_W] == u_win.win_bank_q[i*BANK_W+:BANK_W]) begin
          block2 = block2 | fv_block[j];
          older_elig = older_elig | fv_elig[j];
        end
      end
      if (u_win.win_vld_q[i] && !fv_new_q[i] && !u_win.win_part_q[i] && !fv_locked1[i] &&
          fv_run1_q[u_win.win_bank_q[i*BANK_W+:BANK_W]] && fv_block[i] && !block2 && older_elig)
        fv_sbank[u_win.win_bank_q[i*BANK_W+:BANK_W]] = 1'b1;
    end

    for (int i = 0; i < WIN_N; i++) begin
      fv_oldest[i] = fv_pelig[i];
      for (int j = 0; j < WIN_N; j++) begin
        if (j != i && fv_pelig[j] && u_win.win_older_q[j*WIN_N+i]) fv_oldest[i] = 1'b0;
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      assert (fv_live_q || (u_win.win_vld_q == '0 && u_win.win_roh_q == '0 && !fv_offer_q));
      assert (fv_valid_n == fv_count_q);
      assert (u_win.win_first_q == fv_first);
      assert (u_win.win_pelig_q == fv_pelig);
      assert (u_win.win_ebank_q == fv_ebank);
      assert ((u_win.win_sbank_q & u_win.win_ebank_q) == fv_sbank);
      assert (u_win.win_roh_q == fv_oldest);
      assert ((fv_new_q & ~u_win.win_vld_q) == '0);
      assert ((fv_is_a & (fv_is_a - 1'b1)) == '0);
      assert ((fv_is_b & (fv_is_b - 1'b1)) == '0);
      assert ((fv_is_a & fv_is_b) == '0);
      assert ((fv_is_a != '0) == fv_a_in_q);
      assert ((fv_is_b != '0) == fv_b_in_q);
      assert (fv_a_seen_q || !fv_b_seen_q);
      assert (fv_a_seen_q == (fv_a_in_q || fv_a_gone_q));
      assert (!(fv_a_in_q && fv_a_gone_q));
      assert (fv_b_seen_q || !fv_b_in_q);
      if (fv_offer_q && !fv_ready_q) begin
        assert (u_win.win_off_q != '0 && (u_win.win_off_q & (u_win.win_off_q - 1'b1)) == '0);
      end
      for (int i = 0; i < WIN_N; i++) begin
        if (u_win.win_roh_q[i]) assert (u_win.win_rword_q == u_win.win_word_q[i*WORD_W+:WORD_W]);
        if (fv_offer_q && !fv_ready_q && u_win.win_off_q[i]) begin
          assert (u_win.win_vld_q[i] && u_win.win_part_q[i]);
          assert (u_win.win_tag_q[i*TAG_W+:2] == fv_offer_tag_q[1:0]);
        end
        if (u_win.win_first_q[i] && u_win.win_part_q[i])
          assert (!fv_req_q[u_win.win_bank_q[i*BANK_W+:BANK_W]]);
        if (u_win.win_vld_q[i]) begin
          assert ({1'b0, fv_rank_q[i*WIN_W+:WIN_W]} < fv_count_q);
          assert (sk_bank_of(u_win.win_word_q[i*WORD_W+:WORD_W]) ==
                  u_win.win_bank_q[i*BANK_W+:BANK_W]);
          assert (u_win.win_boh_q[i*BANKS+:BANKS] ==
                  (BANKS'(1) << u_win.win_bank_q[i*BANK_W+:BANK_W]));
          assert (u_win.win_tag_q[i*TAG_W+TAG_W-1] == u_win.win_we_q[i]);
          assert (u_win.win_pay_q[i*PAY_W+:WORD_W] == u_win.win_word_q[i*WORD_W+:WORD_W]);
          if (fv_is_a[i] || fv_is_b[i])
            assert (u_win.win_bank_q[i*BANK_W+:BANK_W] == fv_a_bank_q);
        end
        for (int j = 0; j < WIN_N; j++) begin
          if (j != i && u_win.win_vld_q[i] && u_win.win_vld_q[j]) begin
            assert (fv_rank_q[i*WIN_W+:WIN_W] != fv_rank_q[j*WIN_W+:WIN_W]);
            assert (u_win.win_older_q[i*WIN_N+j] ==
                    (fv_rank_q[i*WIN_W+:WIN_W] < fv_rank_q[j*WIN_W+:WIN_W]));
            if (fv_is_a[i] && fv_is_b[j]) assert (u_win.win_older_q[i*WIN_N+j]);
          end
        end
      end
    end
  end
`endif

endmodule
