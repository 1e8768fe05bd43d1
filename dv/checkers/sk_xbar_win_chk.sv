module sk_xbar_win_chk #(
    parameter DATA_W = 256,
    parameter ECC_T  = 2,
    parameter GF_M   = 9,
    parameter BANKS  = 16,
    parameter ROWS   = 33554432 / (BANKS * DATA_W),
    parameter PORTS  = 4,
    /* verilator lint_off UNUSEDPARAM */
    // top parameter set, kept on every module
    parameter ID_W   = 6,
    parameter ADDR_W = 32,
    parameter PAY_W  = DATA_W + DATA_W / 8
    /* verilator lint_on UNUSEDPARAM */
) (
    clk,
    rst_n,
    win_push_ready,
    lock_valid,
    lock_word,
    bank_run,
    win_req,
    win_head,
    win_gnt,
    win_acc_valid,
    win_acc_bank,
    win_acc_row,
    win_rmw_valid,
    win_rmw_ready,
    win_pend,
    win_lock_wait,
    win_vld_q,
    win_word_q,
    win_boh_q,
    win_bank_q,
    win_part_q,
    win_older_q,
    win_pelig_q,
    win_ebank_q,
    win_sbank_q,
    win_first_q,
    win_off_q,
    acc_oh,
    rmw_oh,
    push_oh,
    push_fire
);

  `include "sk_params.vh"

  input logic clk;
  input logic rst_n;
  input logic win_push_ready;
  input logic [HAZ_N-1:0] lock_valid;
  input logic [HAZ_N*WORD_W-1:0] lock_word;
  input logic [BANKS-1:0] bank_run;
  input logic [BANKS-1:0] win_req;
  input logic [BANKS-1:0] win_head;
  input logic [BANKS-1:0] win_gnt;
  input logic win_acc_valid;
  input logic [BANK_W-1:0] win_acc_bank;
  input logic [ROW_W-1:0] win_acc_row;
  input logic win_rmw_valid;
  input logic win_rmw_ready;
  input logic [BANKS-1:0] win_pend;
  input logic [HAZ_N-1:0] win_lock_wait;
  input logic [WIN_N-1:0] win_vld_q;
  input logic [WIN_N*WORD_W-1:0] win_word_q;
  input logic [WIN_N*BANKS-1:0] win_boh_q;
  input logic [WIN_N*BANK_W-1:0] win_bank_q;
  input logic [WIN_N-1:0] win_part_q;
  input logic [WIN_N*WIN_N-1:0] win_older_q;
  input logic [WIN_N-1:0] win_pelig_q;
  input logic [BANKS-1:0] win_ebank_q;
  input logic [BANKS-1:0] win_sbank_q;
  input logic [WIN_N-1:0] win_first_q;
  input logic [WIN_N-1:0] win_off_q;
  input logic [WIN_N-1:0] acc_oh;
  input logic [WIN_N-1:0] rmw_oh;
  input logic [WIN_N-1:0] push_oh;
  input logic push_fire;

  // inputs of the last two cycles
  logic [HAZ_N-1:0] chk_lock_v1;
  logic [HAZ_N*WORD_W-1:0] chk_lock_w1;
  logic [BANKS-1:0] chk_run1;
  logic [HAZ_N-1:0] chk_lock_v2;
  logic [HAZ_N*WORD_W-1:0] chk_lock_w2;
  logic [WIN_N-1:0] chk_new;
  logic [BANKS-1:0] chk_run2;
  logic [BANKS-1:0] chk_req1;
  logic chk_live;

  logic [WIN_N-1:0] chk_block;
  logic [WIN_N-1:0] chk_second;
  logic [BANKS-1:0] chk_sbank;
  logic [WIN_N-1:0] chk_locked1;
  logic [WIN_N-1:0] chk_locked2;
  logic [WIN_N-1:0] chk_run_ok1;
  logic [WIN_N-1:0] chk_run_ok2;
  logic [WIN_N-1:0] chk_elig;
  logic [WIN_N-1:0] chk_pelig;
  logic [BANKS-1:0] chk_ebank;
  logic [BANKS-1:0] chk_head;
  logic [HAZ_N-1:0] chk_wait;
  logic [BANKS-1:0] chk_pend;
  logic [WIN_N-1:0] chk_held;
  logic [BANKS-1:0] chk_acc_boh;
  logic [3:0] chk_count;

  // push serial of every entry, kept apart from the window's age matrix
  logic [31:0] chk_pushes;
  logic [31:0] chk_serial[WIN_N];
  logic [WIN_N-1:0] chk_leave;
  logic [WIN_N-1:0] chk_jumps;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_lock_v1 <= '0;
      chk_run1    <= '0;
      chk_lock_v2 <= '0;
      chk_new     <= '0;
      chk_run2    <= '0;
      chk_req1    <= '0;
      chk_live    <= 1'b0;
    end else begin
      chk_lock_v1 <= lock_valid;
      chk_run1    <= bank_run;
      chk_lock_v2 <= chk_lock_v1;
      chk_new     <= push_fire ? push_oh : '0;
      chk_run2    <= chk_run1;
      chk_req1    <= win_req;
      chk_live    <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_pushes <= '0;
    end else if (push_fire) begin
      chk_pushes <= chk_pushes + 1;
      for (int i = 0; i < WIN_N; i++) begin
        if (push_oh[i]) chk_serial[i] <= chk_pushes;
      end
    end
  end

  // an entry leaving by a bank access or by the hand-off to the rmw intake jumps an entry of
  // its bank pushed before it
  always_comb begin
    for (int i = 0; i < WIN_N; i++) begin
      chk_leave[i] = acc_oh[i] || (win_off_q[i] && win_rmw_ready);
      chk_jumps[i] = 1'b0;
      for (int j = 0; j < WIN_N; j++) begin
        if (j != i && win_vld_q[j] && chk_serial[j] < chk_serial[i] &&
            win_bank_q[j*BANK_W+:BANK_W] == win_bank_q[i*BANK_W+:BANK_W])
          chk_jumps[i] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    chk_lock_w1 <= lock_word;
    chk_lock_w2 <= chk_lock_w1;
  end

  // the eligibility rule, from the present entries and last cycle's inputs. The word the
  // intake allocates is seen through the table one cycle later, and an entry pushed last
  // cycle has no bits yet.
  always_comb begin
    chk_ebank = '0;
    chk_sbank = '0;
    chk_wait  = '0;
    chk_pend  = '0;
    for (int i = 0; i < WIN_N; i++) begin
      chk_block[i] = 1'b0;
      for (int j = 0; j < WIN_N; j++) begin
        if (j != i && win_vld_q[j] && win_older_q[j*WIN_N+i] &&
            win_bank_q[j*BANK_W+:BANK_W] == win_bank_q[i*BANK_W+:BANK_W])
          chk_block[i] = 1'b1;
      end
      chk_locked1[i] = 1'b0;
      chk_locked2[i] = 1'b0;
      for (int h = 0; h < HAZ_N; h++) begin
        if (chk_lock_v1[h] && chk_lock_w1[h*WORD_W+:WORD_W] == win_word_q[i*WORD_W+:WORD_W])
          chk_locked1[i] = 1'b1;
        if (chk_lock_v2[h] && chk_lock_w2[h*WORD_W+:WORD_W] == win_word_q[i*WORD_W+:WORD_W])
          chk_locked2[i] = 1'b1;
      end
      chk_run_ok1[i] = chk_run1[win_bank_q[i*BANK_W+:BANK_W]];
      chk_run_ok2[i] = chk_run2[win_bank_q[i*BANK_W+:BANK_W]];
      chk_elig[i] = win_vld_q[i] && !chk_new[i] && !win_part_q[i] && !chk_block[i] &&
          !chk_locked1[i] && chk_run_ok1[i];
      chk_pelig[i] = win_vld_q[i] && !chk_new[i] && win_part_q[i] && !chk_block[i];
      if (chk_elig[i]) chk_ebank[win_bank_q[i*BANK_W+:BANK_W]] = 1'b1;
      if (win_vld_q[i]) chk_pend[win_bank_q[i*BANK_W+:BANK_W]] = 1'b1;
      for (int h = 0; h < HAZ_N; h++) begin
        if (win_vld_q[i] && !chk_new[i] && !win_part_q[i] && !chk_block[i] && chk_run_ok1[i] &&
            chk_lock_v1[h] && chk_lock_w1[h*WORD_W+:WORD_W] == win_word_q[i*WORD_W+:WORD_W])
          chk_wait[h] = 1'b1;
      end
    end
    // second entry: a bank access behind exactly one older entry of its bank, which is eligible
    for (int i = 0; i < WIN_N; i++) begin
      int n_older;
      bit older_ok;
      n_older  = 0;
      older_ok = 1'b0;
      for (int j = 0; j < WIN_N; j++) begin
        if (j != i && win_vld_q[j] && win_older_q[j*WIN_N+i] &&
            win_bank_q[j*BANK_W+:BANK_W] == win_bank_q[i*BANK_W+:BANK_W]) begin
          n_older++;
          older_ok = chk_elig[j];
        end
      end
      chk_second[i] = win_vld_q[i] && !chk_new[i] && !win_part_q[i] && !chk_locked1[i] &&
          chk_run_ok1[i] && n_older == 1 && older_ok;
      if (chk_second[i]) chk_sbank[win_bank_q[i*BANK_W+:BANK_W]] = 1'b1;
      chk_held[i] = win_vld_q[i] && !chk_block[i] && win_gnt[win_bank_q[i*BANK_W+:BANK_W]];
    end
    chk_acc_boh = '0;
    for (int i = 0; i < WIN_N; i++) begin
      if (acc_oh[i]) chk_acc_boh[win_bank_q[i*BANK_W+:BANK_W]] = 1'b1;
    end
    chk_count = 4'($countones(win_vld_q));

    // head bank: the oldest eligible entry's
    chk_head  = '0;
    for (int i = 0; i < WIN_N; i++) begin
      bit oldest;
      oldest = chk_elig[i];
      for (int j = 0; j < WIN_N; j++) begin
        if (j != i && chk_elig[j] && win_older_q[j*WIN_N+i]) oldest = 1'b0;
      end
      if (oldest) chk_head[win_bank_q[i*BANK_W+:BANK_W]] = 1'b1;
    end
  end

  // eligibility registers equal their definition one cycle later
  assert property (@(posedge clk) disable iff (!rst_n) win_pelig_q == chk_pelig);
  assert property (@(posedge clk) disable iff (!rst_n) win_ebank_q == chk_ebank);
  assert property (@(posedge clk) disable iff (!rst_n) (win_sbank_q & win_ebank_q) == chk_sbank);
  assert property (@(posedge clk) disable iff (!rst_n)
                   win_first_q == (win_vld_q & ~chk_new & ~chk_block));
  assert property (@(posedge clk) disable iff (!rst_n) win_lock_wait == chk_wait);
  assert property (@(posedge clk) disable iff (!rst_n) win_head == chk_head);
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(win_head));

  // outputs derived from the entries
  assert property (@(posedge clk) disable iff (!rst_n) win_pend == chk_pend);
  assert property (@(posedge clk) disable iff (!rst_n) win_push_ready == !(&win_vld_q));
  assert property (@(posedge clk) disable iff (!rst_n) win_rmw_valid == |win_pelig_q);
  // a held grant is followed only on the bank accepted now; a dropped grant is not asked for
  assert property (@(posedge clk) disable iff (!rst_n)
                   win_req == ((chk_ebank & ~win_gnt) | (chk_sbank & win_gnt & chk_acc_boh)));
  assert property (@(posedge clk) disable iff (!rst_n) (win_gnt & ~chk_acc_boh & win_req) == '0);
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {win_req, win_acc_valid, win_rmw_valid, win_push_ready}
  ));

  // no request to a bank that was stopped last cycle
  assert property (@(posedge clk) disable iff (!rst_n) (win_req & ~chk_run1) == '0);

  // no grant for a bank that was stopped when the request was decided
  assert property (@(posedge clk) disable iff (!rst_n) chk_live |-> (win_gnt & ~chk_run2) == '0);

  // accept only of a registered grant for a bank requested last cycle
  assert property (@(posedge clk) disable iff (!rst_n)
                   win_acc_valid |-> win_gnt[win_acc_bank] && chk_req1[win_acc_bank]);
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(acc_oh));
  assert property (@(posedge clk) disable iff (!rst_n) win_acc_valid == |acc_oh);
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(rmw_oh));
  assert property (@(posedge clk) disable iff (!rst_n) win_rmw_valid == |rmw_oh);
  assert property (@(posedge clk) disable iff (!rst_n) push_fire |-> $onehot(
      push_oh
  ) && (push_oh & win_vld_q) == '0);

  // no entry lost or duplicated
  assert property (@(posedge clk) disable iff (!rst_n) chk_live |-> chk_count == $past(
      chk_count
  ) + 4'($past(
      push_fire
  )) - 4'($past(
      win_acc_valid
  )) - 4'($past(
      win_rmw_ready
  )));

  // the registered ready removes the entry offered last cycle, still valid and partial
  assert property (@(posedge clk) disable iff (!rst_n) chk_live |-> win_off_q == $past(rmw_oh));
  assert property (@(posedge clk) disable iff (!rst_n) win_rmw_ready |-> $onehot(
      win_off_q
  ) && (win_off_q & ~win_vld_q) == '0 && (win_off_q & ~win_part_q) == '0);

  generate
    for (genvar gi = 0; gi < WIN_N; gi++) begin : g_entry
      // age order is a strict total order over valid entries
      for (genvar gj = 0; gj < WIN_N; gj++) begin : g_pair
        if (gj != gi) begin : g_ne
          assert property (@(posedge clk) disable iff (!rst_n)
                           win_vld_q[gi] && win_vld_q[gj] |->
                               win_older_q[gi*WIN_N+gj] != win_older_q[gj*WIN_N+gi]);
          assert property (@(posedge clk) disable iff (!rst_n)
                           push_fire && push_oh[gi] && win_vld_q[gj]
                               |=> win_older_q[gj*WIN_N+gi]);
        end
      end

      // an entry that is not removed stays, with its word, bank and kind
      assert property (@(posedge clk) disable iff (!rst_n)
                       win_vld_q[gi] && !acc_oh[gi] && !(win_off_q[gi] && win_rmw_ready) |=>
                           win_vld_q[gi] && $stable(
          win_word_q[gi*WORD_W+:WORD_W]
      ) && $stable(
          win_bank_q[gi*BANK_W+:BANK_W]
      ) && $stable(
          win_boh_q[gi*BANKS+:BANKS]
      ) && $stable(
          win_part_q[gi]
      ));

      // per bank, entries leave in push order, and an access carries its own row
      assert property (@(posedge clk) disable iff (!rst_n) chk_leave[gi] |-> !chk_jumps[gi]);
      assert property (@(posedge clk) disable iff (!rst_n)
                       win_rmw_valid && rmw_oh[gi] && !win_rmw_ready |-> !chk_jumps[gi]);
      assert property (@(posedge clk) disable iff (!rst_n)
                       acc_oh[gi] |-> win_acc_row == win_word_q[gi*WORD_W+BANK_W+:ROW_W]);

      // a grant is held by the oldest entry of its bank, a bank access
      assert property (@(posedge clk) disable iff (!rst_n) chk_held[gi] |-> !win_part_q[gi]);

      // the accepted entry: valid, a bank access, holding a grant, oldest of its bank and
      // oldest of the granted ones
      assert property (@(posedge clk) disable iff (!rst_n)
                       acc_oh[gi] |-> win_vld_q[gi] && !win_part_q[gi] && chk_held[gi] &&
                           !chk_block[gi] && win_acc_bank == win_bank_q[gi*BANK_W+:BANK_W]);
      for (genvar gj = 0; gj < WIN_N; gj++) begin : g_old
        if (gj != gi) begin : g_ne
          assert property (@(posedge clk) disable iff (!rst_n)
                           acc_oh[gi] && chk_held[gj] |-> !win_older_q[gj*WIN_N+gi]);
        end
      end

      // no access to a word in the table two cycles ago, nor to a bank stopped then
      assert property (@(posedge clk) disable iff (!rst_n)
                       acc_oh[gi] |-> !chk_locked2[gi] && chk_run_ok2[gi]);

      // the partial word offered to the rmw intake is the oldest with no older entry of its bank
      assert property (@(posedge clk) disable iff (!rst_n)
                       rmw_oh[gi] |-> win_vld_q[gi] && win_part_q[gi] && !chk_block[gi]);
    end
  endgenerate

  cover property (@(posedge clk) disable iff (!rst_n) win_acc_valid && win_rmw_valid && win_rmw_ready);
  cover property (@(posedge clk) disable iff (!rst_n) win_acc_valid && $countones(win_gnt) > 1);
  cover property (@(posedge clk) disable iff (!rst_n) |win_lock_wait);
  cover property (@(posedge clk) disable iff (!rst_n) &win_vld_q && push_fire == 1'b0);
  cover property (@(posedge clk) disable iff (!rst_n) win_acc_valid && |(win_req & win_gnt));
  cover property (@(posedge clk) disable iff (!rst_n) win_rmw_valid && win_rmw_ready);

endmodule

bind sk_xbar_win sk_xbar_win_chk #(
    .DATA_W(DATA_W),
    .ECC_T (ECC_T),
    .GF_M  (GF_M),
    .BANKS (BANKS),
    .ROWS  (ROWS),
    .PORTS (PORTS),
    .ID_W  (ID_W),
    .ADDR_W(ADDR_W),
    .PAY_W (PAY_W)
) u_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .win_push_ready(win_push_ready),
    .lock_valid    (lock_valid),
    .lock_word     (lock_word),
    .bank_run      (bank_run),
    .win_req       (win_req),
    .win_head      (win_head),
    .win_gnt       (win_gnt),
    .win_acc_valid (win_acc_valid),
    .win_acc_bank  (win_acc_bank),
    .win_acc_row   (win_acc_row),
    .win_rmw_valid (win_rmw_valid),
    .win_rmw_ready (win_rmw_ready),
    .win_pend      (win_pend),
    .win_lock_wait (win_lock_wait),
    .win_vld_q     (win_vld_q),
    .win_word_q    (win_word_q),
    .win_boh_q     (win_boh_q),
    .win_bank_q    (win_bank_q),
    .win_part_q    (win_part_q),
    .win_older_q   (win_older_q),
    .win_pelig_q   (win_pelig_q),
    .win_ebank_q   (win_ebank_q),
    .win_sbank_q   (win_sbank_q),
    .win_first_q   (win_first_q),
    .win_off_q     (win_off_q),
    .acc_oh        (acc_oh),
    .rmw_oh        (rmw_oh),
    .push_oh       (push_oh),
    .push_fire     (push_fire)
);
