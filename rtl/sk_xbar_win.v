module sk_xbar_win #(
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
    /* verilator lint_on UNUSEDPARAM */
    parameter PAY_W  = DATA_W + DATA_W / 8
) (
    clk,
    rst_n,
    win_push_valid,
    win_push_ready,
    win_push_word,
    win_push_we,
    win_push_partial,
    win_push_payload,
    win_push_tag,
    lock_valid,
    lock_word,
    bank_run,
    win_req,
    win_head,
    win_gnt,
    win_acc_valid,
    win_acc_bank,
    win_acc_we,
    win_acc_row,
    win_acc_code,
    win_acc_tag,
    win_rmw_valid,
    win_rmw_ready,
    win_rmw_word,
    win_rmw_bank,
    win_rmw_data,
    win_rmw_strb,
    win_rmw_tag,
    win_pend,
    win_lock_wait
);

  `include "sk_params.vh"
  /* verilator lint_off UNUSEDSIGNAL */
  // sk_row_of is not called here
  `include "sk_hash.vh"
  /* verilator lint_on UNUSEDSIGNAL */

  input clk;
  input rst_n;

  // push from the stream
  input win_push_valid;
  output win_push_ready;
  input [WORD_W-1:0] win_push_word;
  input win_push_we;
  input win_push_partial;
  input [PAY_W-1:0] win_push_payload;
  input [TAG_W-1:0] win_push_tag;

  // hazard table and bank state
  input [HAZ_N-1:0] lock_valid;
  input [HAZ_N*WORD_W-1:0] lock_word;
  input [BANKS-1:0] bank_run;

  // request and registered grant
  output [BANKS-1:0] win_req;
  output [BANKS-1:0] win_head;
  input [BANKS-1:0] win_gnt;

  // accepted access
  output win_acc_valid;
  output [BANK_W-1:0] win_acc_bank;
  output win_acc_we;
  output [ROW_W-1:0] win_acc_row;
  output [STORED_W-1:0] win_acc_code;
  output [TAG_W-1:0] win_acc_tag;

  // partial word to the rmw intake
  output win_rmw_valid;
  input win_rmw_ready;
  output [WORD_W-1:0] win_rmw_word;
  output [BANK_W-1:0] win_rmw_bank;
  output [DATA_W-1:0] win_rmw_data;
  output [STRB_W-1:0] win_rmw_strb;
  output [TAG_W-1:0] win_rmw_tag;

  // pending banks and lock waits
  output [BANKS-1:0] win_pend;
  output [HAZ_N-1:0] win_lock_wait;

  localparam PART_W = DATA_W + STRB_W;
  localparam PAD_A = (PAY_W > STORED_W) ? PAY_W : STORED_W;
  localparam PAD_W = (PAD_A > PART_W) ? PAD_A : PART_W;

  integer                    i;
  integer                    j;
  integer                    h;

  // entry state
  reg     [       WIN_N-1:0] win_vld_q;
  reg     [WIN_N*WORD_W-1:0] win_word_q;
  reg     [WIN_N*BANK_W-1:0] win_bank_q;
  reg     [ WIN_N*BANKS-1:0] win_boh_q;
  reg     [       WIN_N-1:0] win_we_q;
  reg     [       WIN_N-1:0] win_part_q;
  reg     [ WIN_N*PAY_W-1:0] win_pay_q;
  reg     [ WIN_N*TAG_W-1:0] win_tag_q;
  // bit i*WIN_N+j: entry i is older than entry j
  reg     [ WIN_N*WIN_N-1:0] win_older_q;

  // registered eligibility
  reg     [       WIN_N-1:0] win_pelig_q;
  reg     [       BANKS-1:0] win_ebank_q;
  reg     [       BANKS-1:0] win_sbank_q;
  reg     [       BANKS-1:0] win_head_q;
  reg     [       WIN_N-1:0] win_first_q;
  reg     [       HAZ_N-1:0] win_wait_q;

  // registered rmw offer, and the entry offered last cycle
  reg     [       WIN_N-1:0] win_roh_q;
  reg     [      WORD_W-1:0] win_rword_q;
  reg     [      BANK_W-1:0] win_rbank_q;
  reg     [       WIN_N-1:0] win_off_q;

  // push slot
  reg     [       WIN_N-1:0] push_oh;
  wire                       push_fire;
  wire    [      BANK_W-1:0] push_bank;
  reg     [       BANKS-1:0] push_boh;
  reg     [       BANKS-1:0] acc_boh;

  // accept and handoff
  reg     [       WIN_N-1:0] held;
  wire    [       WIN_N-1:0] acc_oh;
  wire    [       WIN_N-1:0] rmw_oh;
  reg     [       WIN_N-1:0] keep;

  // next state
  reg     [       WIN_N-1:0] nxt_vld;
  reg     [WIN_N*WORD_W-1:0] nxt_word;
  reg     [ WIN_N*BANKS-1:0] nxt_boh;
  reg     [       WIN_N-1:0] nxt_part;
  reg     [ WIN_N*WIN_N-1:0] nxt_older;
  reg     [ WIN_N*WIN_N-1:0] cur_blk;
  reg     [       WIN_N-1:0] cur_block;
  reg     [       WIN_N-1:0] cur_block2;
  wire    [       WIN_N-1:0] roh_d;
  reg     [      WORD_W-1:0] rword_d;
  reg     [      BANK_W-1:0] rbank_d;
  reg     [       WIN_N-1:0] cur_run;
  reg     [       WIN_N-1:0] cur_free;
  reg     [       WIN_N-1:0] elig_d;
  reg     [       WIN_N-1:0] sec_d;
  reg     [       WIN_N-1:0] pelig_d;
  reg     [       BANKS-1:0] ebank_d;
  reg     [       BANKS-1:0] sbank_d;
  wire    [       WIN_N-1:0] head_oh;
  reg     [      BANK_W-1:0] head_bank;
  reg     [       BANKS-1:0] head_d;
  reg     [       HAZ_N-1:0] wait_d;

  // lock compare
  reg     [ WIN_N*HAZ_N-1:0] cur_lmatch;

  // output muxes
  /* verilator lint_off UNUSEDSIGNAL */
  // payload padding above the fields in use
  reg     [       PAD_W-1:0] acc_pay;
  reg     [       PAD_W-1:0] rmw_pay;
  /* verilator lint_on UNUSEDSIGNAL */
  reg     [      BANK_W-1:0] acc_bank;
  reg     [       ROW_W-1:0] acc_row;
  reg     [       TAG_W-1:0] acc_tag;
  reg                        acc_we;
  reg     [       TAG_W-1:0] rmw_tag;
  reg     [       BANKS-1:0] pend;

  // push into the lowest free entry
  always @* begin
    push_oh = {WIN_N{1'b0}};
    for (i = WIN_N - 1; i >= 0; i = i - 1) begin
      if (!win_vld_q[i]) begin
        push_oh = {WIN_N{1'b0}};
        push_oh[i] = 1'b1;
      end
    end
  end

  assign win_push_ready = ~&win_vld_q;
  assign push_fire = win_push_valid & win_push_ready;
  assign push_bank = sk_bank_of(win_push_word);

  always @* begin
    push_boh = {BANKS{1'b0}};
    push_boh[push_bank] = 1'b1;
  end

  // the grant of a bank goes to the oldest entry of that bank; the oldest holder is accepted
  always @* begin
    for (i = 0; i < WIN_N; i = i + 1) begin
      held[i] = win_first_q[i] & |(win_gnt & win_boh_q[i*BANKS+:BANKS]);
    end
  end

  sk_oldest #(
      .WIDTH(WIN_N)
  ) u_acc_oldest (
      .age_set   (held),
      .age_older (win_older_q),
      .age_oldest(acc_oh)
  );

  always @* begin
    acc_boh = {BANKS{1'b0}};
    for (i = 0; i < WIN_N; i = i + 1) begin
      if (acc_oh[i]) acc_boh = acc_boh | win_boh_q[i*BANKS+:BANKS];
    end
  end

  // the offer is the oldest partial entry with no older entry of its bank, registered. The
  // ready is registered in the intake, so it removes the entry offered last cycle.
  assign win_rmw_valid = |win_pelig_q;
  assign rmw_oh        = win_roh_q;

  always @* begin
    for (i = 0; i < WIN_N; i = i + 1) begin
      keep[i] = win_vld_q[i] & ~acc_oh[i] & ~(win_off_q[i] & win_rmw_ready);
    end
  end

  // requests: a bank whose oldest entry is eligible without a grant, or whose oldest entry is
  // accepted now while the second entry of the bank can follow it. A dropped grant is asked
  // for again from the next cycle only.
  assign win_req  = win_ebank_q & (~win_gnt | (win_sbank_q & acc_boh));
  assign win_head = win_head_q;

  // hazard-table compare on the stored words
  always @* begin
    for (i = 0; i < WIN_N; i = i + 1) begin
      for (h = 0; h < HAZ_N; h = h + 1) begin
        cur_lmatch[i*HAZ_N+h] = lock_valid[h] &
            (win_word_q[i*WORD_W+:WORD_W] == lock_word[h*WORD_W+:WORD_W]);
      end
    end
  end

  // next window state; the free slot takes the pushed fields whether or not the push fires,
  // so that only the valid bit waits for the push handshake. The registered bits below are
  // computed for kept entries only. A pushed entry gets its bits one cycle later from its own
  // registers, which keeps the push path off the eligibility flops.
  always @* begin
    for (i = 0; i < WIN_N; i = i + 1) begin
      if (push_oh[i]) begin
        nxt_vld[i] = push_fire;
        nxt_word[i*WORD_W+:WORD_W] = win_push_word;
        nxt_boh[i*BANKS+:BANKS] = push_boh;
        nxt_part[i] = win_push_partial;
      end else begin
        nxt_vld[i] = keep[i];
        nxt_word[i*WORD_W+:WORD_W] = win_word_q[i*WORD_W+:WORD_W];
        nxt_boh[i*BANKS+:BANKS] = win_boh_q[i*BANKS+:BANKS];
        nxt_part[i] = win_part_q[i];
      end
    end

    // the pushed entry is the youngest
    for (i = 0; i < WIN_N; i = i + 1) begin
      for (j = 0; j < WIN_N; j = j + 1) begin
        if (push_oh[j]) nxt_older[i*WIN_N+j] = (i != j);
        else if (push_oh[i]) nxt_older[i*WIN_N+j] = 1'b0;
        else nxt_older[i*WIN_N+j] = win_older_q[i*WIN_N+j];
      end
    end
  end

  // order blocks among the kept entries: one older entry of the bank, and two or more
  always @* begin
    for (i = 0; i < WIN_N; i = i + 1) begin
      for (j = 0; j < WIN_N; j = j + 1) begin
        cur_blk[j*WIN_N+i] = keep[j] && (j != i) && win_older_q[j*WIN_N+i] &&
            |(win_boh_q[i*BANKS+:BANKS] & win_boh_q[j*BANKS+:BANKS]);
      end
    end
    for (i = 0; i < WIN_N; i = i + 1) begin
      cur_block[i] = 1'b0;
      for (j = 0; j < WIN_N; j = j + 1) begin
        if (cur_blk[j*WIN_N+i]) cur_block[i] = 1'b1;
      end
    end
    for (i = 0; i < WIN_N; i = i + 1) begin
      cur_block2[i] = 1'b0;
      for (j = 0; j < WIN_N; j = j + 1) begin
        if (cur_blk[j*WIN_N+i] && cur_block[j]) cur_block2[i] = 1'b1;
      end
    end
    pelig_d = keep & win_part_q & ~cur_block;
  end

  sk_oldest #(
      .WIDTH(WIN_N)
  ) u_rmw_oldest (
      .age_set   (pelig_d),
      .age_older (win_older_q),
      .age_oldest(roh_d)
  );

  always @* begin
    rword_d = {WORD_W{1'b0}};
    rbank_d = {BANK_W{1'b0}};
    for (i = 0; i < WIN_N; i = i + 1) begin
      if (roh_d[i]) begin
        rword_d = rword_d | win_word_q[i*WORD_W+:WORD_W];
        rbank_d = rbank_d | win_bank_q[i*BANK_W+:BANK_W];
      end
    end
  end

  // eligibility for the next cycle
  always @* begin
    for (i = 0; i < WIN_N; i = i + 1) begin
      cur_run[i]  = |(win_boh_q[i*BANKS+:BANKS] & bank_run);
      cur_free[i] = keep[i] & ~win_part_q[i] & cur_run[i] & ~|cur_lmatch[i*HAZ_N+:HAZ_N];
      elig_d[i]   = cur_free[i] & ~cur_block[i];
      // second entry of its bank, behind exactly one older entry
      sec_d[i]    = cur_free[i] & cur_block[i] & ~cur_block2[i];
    end

    // the older entry of a second entry is the oldest of the bank, so the second bit is this
    // bank bit with the bank's eligible bit, taken together in the request
    ebank_d = {BANKS{1'b0}};
    sbank_d = {BANKS{1'b0}};
    for (i = 0; i < WIN_N; i = i + 1) begin
      if (elig_d[i]) ebank_d = ebank_d | win_boh_q[i*BANKS+:BANKS];
      if (sec_d[i]) sbank_d = sbank_d | win_boh_q[i*BANKS+:BANKS];
    end

    wait_d = {HAZ_N{1'b0}};
    for (i = 0; i < WIN_N; i = i + 1) begin
      if (keep[i] && !win_part_q[i] && !cur_block[i] && cur_run[i])
        wait_d = wait_d | cur_lmatch[i*HAZ_N+:HAZ_N];
    end
  end

  // head bank: the bank of the oldest eligible entry. It is taken from the bank numbers, not the
  // one-hot banks, to keep load off the one-hot flops that start the accept path.
  sk_oldest #(
      .WIDTH(WIN_N)
  ) u_head_oldest (
      .age_set   (elig_d),
      .age_older (win_older_q),
      .age_oldest(head_oh)
  );

  always @* begin
    head_bank = {BANK_W{1'b0}};
    for (i = 0; i < WIN_N; i = i + 1) begin
      if (head_oh[i]) head_bank = head_bank | win_bank_q[i*BANK_W+:BANK_W];
    end
    head_d = {BANKS{1'b0}};
    head_d[head_bank] = |head_oh;
  end

  // control registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_vld_q   <= {WIN_N{1'b0}};
      win_part_q  <= {WIN_N{1'b0}};
      win_we_q    <= {WIN_N{1'b0}};
      win_bank_q  <= {WIN_N * BANK_W{1'b0}};
      win_boh_q   <= {WIN_N * BANKS{1'b0}};
      win_word_q  <= {WIN_N * WORD_W{1'b0}};
      win_older_q <= {WIN_N * WIN_N{1'b0}};
      win_pelig_q <= {WIN_N{1'b0}};
      win_ebank_q <= {BANKS{1'b0}};
      win_sbank_q <= {BANKS{1'b0}};
      win_head_q  <= {BANKS{1'b0}};
      win_first_q <= {WIN_N{1'b0}};
      win_wait_q  <= {HAZ_N{1'b0}};
      win_roh_q   <= {WIN_N{1'b0}};
      win_rword_q <= {WORD_W{1'b0}};
      win_rbank_q <= {BANK_W{1'b0}};
      win_off_q   <= {WIN_N{1'b0}};
    end else begin
      win_vld_q   <= nxt_vld;
      win_part_q  <= nxt_part;
      win_boh_q   <= nxt_boh;
      win_word_q  <= nxt_word;
      win_older_q <= nxt_older;
      win_pelig_q <= pelig_d;
      win_ebank_q <= ebank_d;
      win_sbank_q <= sbank_d;
      win_head_q  <= head_d;
      win_first_q <= keep & ~cur_block;
      win_wait_q  <= wait_d;
      win_roh_q   <= roh_d;
      win_rword_q <= rword_d;
      win_rbank_q <= rbank_d;
      win_off_q   <= win_roh_q;
      for (i = 0; i < WIN_N; i = i + 1) begin
        if (push_fire && push_oh[i]) begin
          win_we_q[i] <= win_push_we;
          win_bank_q[i*BANK_W+:BANK_W] <= push_bank;
        end
      end
    end
  end

  // entry payload, no reset
  always @(posedge clk) begin
    for (i = 0; i < WIN_N; i = i + 1) begin
      if (push_fire && push_oh[i]) begin
        win_pay_q[i*PAY_W+:PAY_W] <= win_push_payload;
        win_tag_q[i*TAG_W+:TAG_W] <= win_push_tag;
      end
    end
  end

  // accepted access mux
  always @* begin
    acc_pay  = {PAD_W{1'b0}};
    acc_bank = {BANK_W{1'b0}};
    acc_row  = {ROW_W{1'b0}};
    acc_tag  = {TAG_W{1'b0}};
    acc_we   = 1'b0;
    for (i = 0; i < WIN_N; i = i + 1) begin
      if (acc_oh[i]) begin
        acc_pay[PAY_W-1:0] = acc_pay[PAY_W-1:0] | win_pay_q[i*PAY_W+:PAY_W];
        acc_bank = acc_bank | win_bank_q[i*BANK_W+:BANK_W];
        acc_row = acc_row | win_word_q[i*WORD_W+BANK_W+:ROW_W];
        acc_tag = acc_tag | win_tag_q[i*TAG_W+:TAG_W];
        acc_we = acc_we | win_we_q[i];
      end
    end
  end

  assign win_acc_valid = |held;
  assign win_acc_bank  = acc_bank;
  assign win_acc_we    = acc_we;
  assign win_acc_row   = acc_row;
  assign win_acc_code  = acc_pay[STORED_W-1:0];
  assign win_acc_tag   = acc_tag;

  // rmw offer mux
  always @* begin
    rmw_pay = {PAD_W{1'b0}};
    rmw_tag = {TAG_W{1'b0}};
    for (i = 0; i < WIN_N; i = i + 1) begin
      if (rmw_oh[i]) begin
        rmw_pay[PAY_W-1:0] = rmw_pay[PAY_W-1:0] | win_pay_q[i*PAY_W+:PAY_W];
        rmw_tag = rmw_tag | win_tag_q[i*TAG_W+:TAG_W];
      end
    end
  end

  assign win_rmw_word = win_rword_q;
  assign win_rmw_bank = win_rbank_q;
  assign win_rmw_data = rmw_pay[DATA_W-1:0];
  assign win_rmw_strb = rmw_pay[DATA_W+:STRB_W];
  assign win_rmw_tag  = rmw_tag;

  // pending banks
  always @* begin
    pend = {BANKS{1'b0}};
    for (i = 0; i < WIN_N; i = i + 1) begin
      if (win_vld_q[i]) pend = pend | win_boh_q[i*BANKS+:BANKS];
    end
  end

  assign win_pend      = pend;
  assign win_lock_wait = win_wait_q;

endmodule
