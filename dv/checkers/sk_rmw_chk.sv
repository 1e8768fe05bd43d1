module sk_rmw_chk #(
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
    in_port_valid,
    in_port_ready,
    in_port_word,
    in_port_bank,
    in_port_tag,
    in_scrub_valid,
    in_scrub_ready,
    in_scrub_word,
    in_scrub_bank,
    in_inj_valid,
    in_inj_ready,
    in_inj_word,
    in_inj_bank,
    in_rep_valid,
    in_rep_ready,
    in_rep_word,
    in_rep_bank,
    in_rep_spare,
    bank_run,
    lock_valid,
    lock_word,
    alloc_fire,
    alloc_word,
    rmw_req,
    rmw_gnt,
    rmw_acc_valid,
    rmw_acc_bank,
    rmw_acc_we,
    rmw_acc_row,
    rmw_acc_tag,
    rmw_acc_code,
    rmw_ln_valid,
    rmw_ln_status,
    rmw_ln_tag,
    rmw_ln_fault,
    done_valid,
    done_tag,
    done_err,
    rep_done_valid,
    rep_done_outcome,
    haz_bank_busy,
    ent_st_q,
    ent_word_q,
    ent_bank_q,
    ent_kind_q,
    ent_wait_q,
    ent_wait_in,
    ent_acc_at,
    ent_held,
    ent_free,
    alloc_oh,
    src_ok,
    src_pick,
    issue_valid,
    issue_idx,
    last_idx_q,
    dwr_valid_q,
    dwr_idx_q,
    lock_wait
);

  `include "sk_params.vh"
  /* verilator lint_off UNUSEDSIGNAL */
  `include "sk_hash.vh"
  /* verilator lint_on UNUSEDSIGNAL */

  localparam NSRC = PORTS + 3;
  localparam SRC_REP = PORTS + 2;
  localparam ST_W = 3;
  localparam KIND_W = 2;
  localparam [ST_W-1:0] ST_FREE = 3'd0;
  localparam [ST_W-1:0] ST_RREQ = 3'd1;
  localparam [ST_W-1:0] ST_RWAIT = 3'd2;
  localparam [ST_W-1:0] ST_MERGE = 3'd3;
  localparam [ST_W-1:0] ST_WREQ = 3'd4;
  localparam [ST_W-1:0] ST_REL = 3'd5;
  localparam [ST_W-1:0] ST_BAR = 3'd6;
  localparam [KIND_W-1:0] KIND_PART = 2'd0;
  localparam [KIND_W-1:0] KIND_REP = 2'd3;

  input logic clk;
  input logic rst_n;
  input logic [PORTS-1:0] in_port_valid;
  input logic [PORTS-1:0] in_port_ready;
  input logic [PORTS*WORD_W-1:0] in_port_word;
  input logic [PORTS*BANK_W-1:0] in_port_bank;
  input logic [PORTS*TAG_W-1:0] in_port_tag;
  input logic [NSRC-1:0] src_ok;
  input logic [NSRC-1:0] src_pick;
  input logic in_scrub_valid;
  input logic in_scrub_ready;
  input logic [WORD_W-1:0] in_scrub_word;
  input logic [BANK_W-1:0] in_scrub_bank;
  input logic in_inj_valid;
  input logic in_inj_ready;
  input logic [WORD_W-1:0] in_inj_word;
  input logic [BANK_W-1:0] in_inj_bank;
  input logic in_rep_valid;
  input logic in_rep_ready;
  input logic [WORD_W-1:0] in_rep_word;
  input logic [BANK_W-1:0] in_rep_bank;
  input logic [TAG_SPARE_W-1:0] in_rep_spare;
  input logic [BANKS-1:0] bank_run;
  input logic [HAZ_N-1:0] lock_valid;
  input logic [HAZ_N*WORD_W-1:0] lock_word;
  input logic alloc_fire;
  input logic [WORD_W-1:0] alloc_word;
  input logic [BANKS-1:0] rmw_req;
  input logic [BANKS-1:0] rmw_gnt;
  input logic rmw_acc_valid;
  input logic [BANK_W-1:0] rmw_acc_bank;
  input logic rmw_acc_we;
  input logic [ROW_W-1:0] rmw_acc_row;
  input logic [TAG_W-1:0] rmw_acc_tag;
  input logic [STORED_W-1:0] rmw_acc_code;
  input logic rmw_ln_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  // entry number in the low tag bits
  input logic [TAG_W-1:0] rmw_ln_tag;
  /* verilator lint_on UNUSEDSIGNAL */
  input logic [2:0] rmw_ln_status;
  input logic rmw_ln_fault;
  input logic [PORTS-1:0] done_valid;
  input logic [PORTS*TAG_W-1:0] done_tag;
  input logic [PORTS-1:0] done_err;
  input logic rep_done_valid;
  input logic [RP_OUT_W-1:0] rep_done_outcome;
  input logic [BANKS-1:0] haz_bank_busy;
  input logic [HAZ_N*ST_W-1:0] ent_st_q;
  input logic [HAZ_N*WORD_W-1:0] ent_word_q;
  input logic [HAZ_N*BANK_W-1:0] ent_bank_q;
  input logic [HAZ_N*KIND_W-1:0] ent_kind_q;
  input logic [HAZ_N*NREQ-1:0] ent_wait_q;
  input logic [HAZ_N*NREQ-1:0] ent_wait_in;
  input logic [HAZ_N*NREQ-1:0] ent_acc_at;
  input logic [HAZ_N-1:0] ent_held;
  input logic [HAZ_N-1:0] ent_free;
  input logic [HAZ_N-1:0] alloc_oh;
  input logic issue_valid;
  input logic [HAZ_W-1:0] issue_idx;
  input logic [HAZ_W-1:0] last_idx_q;
  input logic dwr_valid_q;
  input logic [HAZ_W-1:0] dwr_idx_q;
  input logic [NREQ*HAZ_N-1:0] lock_wait;

  logic [NSRC-1:0] chk_ready;
  logic [NSRC-1:0] chk_valid;
  logic [BANKS-1:0] chk_busy;
  logic [HAZ_N-1:0] chk_alloc_hit;
  logic [ST_W-1:0] chk_acc_st;
  logic [ST_W-1:0] chk_ln_st;
  logic [HAZ_N-1:0] chk_alloc_q;
  logic [PORTS-1:0] chk_port_q;
  logic chk_live;
  logic chk_acc_part;

  // entries as seen at the ports: owner and kind taken when the lock appears. A port's ready
  // answers the offer of the cycle before, and the window may offer another word with it.
  localparam PORT_W = (PORTS > 1) ? $clog2(PORTS) : 1;
  logic [HAZ_N-1:0] chk_lock_q;
  logic [HAZ_N*WORD_W-1:0] chk_word_q;
  logic [HAZ_N-1:0] chk_rise;
  logic [HAZ_N-1:0] chk_own_part_q;
  logic [HAZ_N-1:0] chk_own_scrub_q;
  logic [HAZ_N*PORT_W-1:0] chk_own_port_q;
  logic [HAZ_N*TAG_W-1:0] chk_own_tag_q;
  logic chk_scrub_fire_q;
  logic [WORD_W-1:0] chk_scrub_word_q;
  logic chk_wr_acc_q;
  logic chk_retire_q;
  logic [HAZ_W-1:0] chk_acc_idx_q;
  logic [HAZ_W-1:0] chk_ln_idx_q;
  logic [HAZ_N-1:0] chk_scrub_hit;
  logic [HAZ_N-1:0] chk_inj_hit;
  logic [PORTS-1:0] chk_port_locked;
  logic [PORTS-1:0] chk_port_locked_q;
  logic [PORTS-1:0] chk_port_valid_q;
  logic [PORTS*WORD_W-1:0] chk_port_word_q;
  logic [PORTS*TAG_W-1:0] chk_port_tag_q;

  // repair entries: spare taken at the hand-off, lane outcome of the copy read, retirement due
  logic chk_rep_fire_q;
  logic [WORD_W-1:0] chk_rep_word_q;
  logic [TAG_SPARE_W-1:0] chk_rep_spare_q;
  logic [HAZ_N-1:0] chk_own_rep_q;
  logic [HAZ_N*TAG_SPARE_W-1:0] chk_own_spare_q;
  logic [HAZ_N*RP_OUT_W-1:0] chk_out_q;
  logic [HAZ_N-1:0] chk_rep_open_q;
  logic [HAZ_N-1:0] chk_rep_hit;
  logic [TAG_W-1:0] chk_tag_free;
  logic [TAG_W-1:0] chk_tag_exp;
  logic [RP_OUT_W-1:0] chk_ln_out;
  logic [NSRC-1:0] chk_passed_q;
  logic [2:0] chk_pass_n_q[NSRC];
  wire [HAZ_W-1:0] chk_acc_idx = rmw_acc_tag[HAZ_W-1:0];
  wire [HAZ_W-1:0] chk_ln_idx = rmw_ln_tag[HAZ_W-1:0];

  // Reads flagged by the decoder comparator, per entry from its lock: reads accepted, flagged
  // outcomes (stored faults ignore the flag), and the retirement with no write after the second
  localparam [1:0] FLAG_ONCE = 2'd1;
  localparam [1:0] FLAG_TWICE = 2'd2;
  logic chk_inj_fire_q;
  logic [WORD_W-1:0] chk_inj_word_q;
  logic [HAZ_N-1:0] chk_own_inj_q;
  logic [HAZ_N*2-1:0] chk_rd_n_q;
  logic [HAZ_N*2-1:0] chk_flag_n_q;
  logic chk_flag;
  logic chk_give_up;
  logic chk_give_up_q;
  logic chk_rep_fault;
  logic chk_rep_fault_q;
  logic [HAZ_W-1:0] chk_rep_idx_q;
  logic [1:0] chk_acc_rd_n;
  logic [1:0] chk_acc_flag_n;
  logic [STORED_W-1:0] chk_poison_code;
  wire [WORD_W-1:0] chk_acc_word = lock_word[chk_acc_idx*WORD_W+:WORD_W];

  assign chk_flag = rmw_ln_valid && rmw_ln_fault && !chk_own_inj_q[chk_ln_idx];
  assign chk_give_up = chk_flag && chk_flag_n_q[chk_ln_idx*2+:2] == FLAG_ONCE &&
      !chk_own_part_q[chk_ln_idx];
  assign chk_rep_fault = chk_give_up && chk_own_rep_q[chk_ln_idx];
  assign chk_acc_rd_n = chk_rd_n_q[chk_acc_idx*2+:2];
  assign chk_acc_flag_n = chk_flag_n_q[chk_acc_idx*2+:2];

  // the poison codeword of the data written, at the entry's fold address
  sk_bch_enc #(
      .GF_M  (GF_M),
      .ECC_T (ECC_T),
      .DATA_W(DATA_W),
      .FOLD_W(FOLD_W)
  ) u_poison_enc (
      .enc_data  (rmw_acc_code[DATA_W-1:0]),
      .enc_fold  (sk_fold_of(chk_acc_word)),
      .enc_poison(1'b1),
      .enc_code  (chk_poison_code)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_live    <= 1'b0;
      chk_alloc_q <= '0;
      chk_port_q  <= '0;
    end else begin
      chk_live    <= 1'b1;
      chk_alloc_q <= alloc_fire ? alloc_oh : '0;
      chk_port_q  <= src_pick[PORTS-1:0];
    end
  end

  always_comb begin
    chk_rise = lock_valid & ~chk_lock_q;
    for (int h = 0; h < HAZ_N; h++) begin
      chk_scrub_hit[h] = lock_valid[h] && lock_word[h*WORD_W+:WORD_W] == in_scrub_word;
      chk_inj_hit[h] = lock_valid[h] && lock_word[h*WORD_W+:WORD_W] == in_inj_word;
      chk_rep_hit[h] = lock_valid[h] && lock_word[h*WORD_W+:WORD_W] == in_rep_word;
    end
    // tag bits that the engine may set, and those it must set for the accepted access
    chk_tag_free = '0;
    chk_tag_free[HAZ_W-1:0] = '1;
    chk_tag_free[TAG_REPAIR] = 1'b1;
    chk_tag_free[TAG_SPARE+:TAG_SPARE_W] = '1;
    chk_tag_exp = '0;
    chk_tag_exp[HAZ_W-1:0] = chk_acc_idx;
    chk_tag_exp[TAG_REPAIR] = chk_own_rep_q[chk_acc_idx];
    if (rmw_acc_we && chk_own_rep_q[chk_acc_idx])
      chk_tag_exp[TAG_SPARE+:TAG_SPARE_W] = chk_own_spare_q[chk_acc_idx*TAG_SPARE_W+:TAG_SPARE_W];
    chk_ln_out = (rmw_ln_status == DEC_CLEAN) ? RP_OUT_CLEAN :
        (rmw_ln_status == DEC_CORR) ? RP_OUT_CORR : RP_OUT_POISON;
    for (int p = 0; p < PORTS; p++) begin
      chk_port_locked[p] = 1'b0;
      for (int h = 0; h < HAZ_N; h++) begin
        if (lock_valid[h] && lock_word[h*WORD_W+:WORD_W] == in_port_word[p*WORD_W+:WORD_W])
          chk_port_locked[p] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_lock_q        <= '0;
      chk_own_part_q    <= '0;
      chk_own_scrub_q   <= '0;
      chk_scrub_fire_q  <= 1'b0;
      chk_wr_acc_q      <= 1'b0;
      chk_retire_q      <= 1'b0;
      chk_port_locked_q <= '0;
      chk_port_valid_q  <= '0;
      chk_rep_fire_q    <= 1'b0;
      chk_inj_fire_q    <= 1'b0;
      chk_give_up_q     <= 1'b0;
      chk_rep_fault_q   <= 1'b0;
      chk_own_inj_q     <= '0;
      chk_rd_n_q        <= '0;
      chk_flag_n_q      <= '0;
      chk_own_rep_q     <= '0;
      chk_rep_open_q    <= '0;
      chk_passed_q      <= '0;
      for (int s = 0; s < NSRC; s++) chk_pass_n_q[s] <= '0;
    end else begin
      chk_passed_q <= (chk_passed_q | src_ok) & ~src_pick;
      for (int s = 0; s < NSRC; s++) begin
        if (src_pick[s]) chk_pass_n_q[s] <= '0;
        else if (src_ok[s] && chk_pass_n_q[s] != 3'd7) chk_pass_n_q[s] <= chk_pass_n_q[s] + 3'd1;
      end
      chk_rep_fire_q  <= in_rep_valid && in_rep_ready;
      chk_rep_word_q  <= in_rep_word;
      chk_rep_spare_q <= in_rep_spare;
      chk_inj_fire_q  <= in_inj_valid && in_inj_ready;
      chk_inj_word_q  <= in_inj_word;
      chk_give_up_q   <= chk_give_up;
      chk_rep_fault_q <= chk_rep_fault;
      chk_rep_idx_q   <= chk_rep_fault ? chk_ln_idx : chk_acc_idx;
      if (rmw_ln_valid) chk_out_q[chk_ln_idx*RP_OUT_W+:RP_OUT_W] <= chk_ln_out;
      if (rep_done_valid) chk_rep_open_q[chk_rep_idx_q] <= 1'b0;
      if (rmw_acc_valid && !rmw_acc_we && chk_acc_rd_n != 2'd3)
        chk_rd_n_q[chk_acc_idx*2+:2] <= chk_acc_rd_n + 2'd1;
      if (chk_flag && chk_flag_n_q[chk_ln_idx*2+:2] != 2'd3)
        chk_flag_n_q[chk_ln_idx*2+:2] <= chk_flag_n_q[chk_ln_idx*2+:2] + 2'd1;
      chk_port_valid_q  <= in_port_valid;
      chk_port_word_q   <= in_port_word;
      chk_port_tag_q    <= in_port_tag;
      chk_lock_q        <= lock_valid;
      chk_word_q        <= lock_word;
      chk_scrub_fire_q  <= in_scrub_valid && in_scrub_ready;
      chk_scrub_word_q  <= in_scrub_word;
      chk_wr_acc_q      <= rmw_acc_valid && rmw_acc_we;
      chk_acc_idx_q     <= chk_acc_idx;
      chk_retire_q      <= rmw_ln_valid && (rmw_ln_status == DEC_CLEAN || rmw_ln_status == DEC_POISON);
      chk_ln_idx_q      <= chk_ln_idx;
      chk_port_locked_q <= chk_port_locked;
      for (int h = 0; h < HAZ_N; h++) begin
        if (chk_rise[h]) begin
          chk_own_scrub_q[h] <= chk_scrub_fire_q && chk_scrub_word_q == lock_word[h*WORD_W+:WORD_W];
          chk_own_rep_q[h] <= chk_rep_fire_q && chk_rep_word_q == lock_word[h*WORD_W+:WORD_W];
          chk_rep_open_q[h] <= chk_rep_fire_q && chk_rep_word_q == lock_word[h*WORD_W+:WORD_W];
          chk_own_spare_q[h*TAG_SPARE_W+:TAG_SPARE_W] <= chk_rep_spare_q;
          chk_own_part_q[h]  <= 1'b0;
          chk_own_inj_q[h] <= chk_inj_fire_q && chk_inj_word_q == lock_word[h*WORD_W+:WORD_W];
          chk_rd_n_q[h*2+:2] <= 2'd0;
          chk_flag_n_q[h*2+:2] <= 2'd0;
          for (int p = 0; p < PORTS; p++) begin
            if (chk_port_valid_q[p] && in_port_ready[p] &&
                chk_port_word_q[p*WORD_W+:WORD_W] == lock_word[h*WORD_W+:WORD_W]) begin
              chk_own_part_q[h] <= 1'b1;
              chk_own_port_q[h*PORT_W+:PORT_W] <= PORT_W'(p);
              chk_own_tag_q[h*TAG_W+:TAG_W] <= chk_port_tag_q[p*TAG_W+:TAG_W];
            end
          end
        end
      end
    end
  end

  always_comb begin
    chk_ready = src_pick;
    chk_valid = {in_rep_valid, in_inj_valid, in_scrub_valid, in_port_valid & ~in_port_ready};
    chk_busy  = '0;
    for (int h = 0; h < HAZ_N; h++) begin
      if (ent_st_q[h*ST_W+:ST_W] != ST_FREE) chk_busy[ent_bank_q[h*BANK_W+:BANK_W]] = 1'b1;
      chk_alloc_hit[h] = ent_held[h] && ent_word_q[h*WORD_W+:WORD_W] == alloc_word;
    end
    chk_acc_st = ent_st_q[rmw_acc_tag[HAZ_W-1:0]*ST_W+:ST_W];
    chk_ln_st = ent_st_q[rmw_ln_tag[HAZ_W-1:0]*ST_W+:ST_W];
    chk_acc_part = rmw_acc_valid && rmw_acc_we &&
        ent_kind_q[rmw_acc_tag[HAZ_W-1:0]*KIND_W+:KIND_W] == KIND_PART;
  end

  // a port's ready is its allocation of last cycle, and that port is not allocated again then;
  // the scrub and injection sources are answered in the allocation cycle
  assert property (@(posedge clk) disable iff (!rst_n) in_port_ready == chk_port_q);
  assert property (@(posedge clk) disable iff (!rst_n)
                   {in_rep_ready, in_inj_ready, in_scrub_ready} == src_pick[PORTS+:3]);

  // intake handshake: one source a cycle, only a valid one, only into a free slot
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(chk_ready));
  assert property (@(posedge clk) disable iff (!rst_n) (chk_ready & ~chk_valid) == '0);
  assert property (@(posedge clk) disable iff (!rst_n) alloc_fire == |chk_ready);
  assert property (@(posedge clk) disable iff (!rst_n) alloc_fire |-> $onehot(
      alloc_oh
  ) && (alloc_oh & ~ent_free) == '0);

  // a word is allocated only when no entry holds it (locked or barred) and its bank runs
  assert property (@(posedge clk) disable iff (!rst_n) alloc_fire |-> chk_alloc_hit == '0);
  assert property (@(posedge clk) disable iff (!rst_n) alloc_fire |-> bank_run[sk_bank_of(
      alloc_word
  )]);

  // a full table takes nothing
  assert property (@(posedge clk) disable iff (!rst_n) ent_free == '0 |-> !alloc_fire);

  // the allocation is locked from the next cycle
  assert property (@(posedge clk) disable iff (!rst_n) (chk_alloc_q & ~lock_valid) == '0);

  // one request a cycle, and never again for the entry whose grant arrives
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(rmw_req));
  assert property (@(posedge clk) disable iff (!rst_n) (rmw_req == '0) == !issue_valid);
  assert property (@(posedge clk) disable iff (!rst_n)
                   rmw_acc_valid && issue_valid |-> issue_idx != last_idx_q);

  // grants come for last cycle's request, and every grant is accepted
  assert property (@(posedge clk) disable iff (!rst_n) chk_live |-> (rmw_gnt & ~$past(
      rmw_req
  )) == '0);
  assert property (@(posedge clk) disable iff (!rst_n) (|rmw_gnt) == rmw_acc_valid);
  assert property (@(posedge clk) disable iff (!rst_n) rmw_acc_valid |-> rmw_gnt[rmw_acc_bank]);

  // the accepted access belongs to an entry waiting for it, with its word
  assert property (@(posedge clk) disable iff (!rst_n)
                   rmw_acc_valid |-> (rmw_acc_we ? chk_acc_st == ST_WREQ : chk_acc_st == ST_RREQ));
  assert property (@(posedge clk) disable iff (!rst_n)
                   rmw_acc_valid |-> rmw_acc_bank == ent_bank_q[rmw_acc_tag[HAZ_W-1:0]*BANK_W+:BANK_W]
                   && rmw_acc_row == ent_word_q[rmw_acc_tag[HAZ_W-1:0]*WORD_W+BANK_W+:ROW_W]);

  // a lane outcome belongs to an entry whose read was accepted
  assert property (@(posedge clk) disable iff (!rst_n) rmw_ln_valid |-> chk_ln_st == ST_RWAIT);

  // a partial word completes the cycle after its write
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(done_valid));
  assert property (@(posedge clk) disable iff (!rst_n) chk_live && |done_valid |-> $past(
      chk_acc_part
  ));

  // the same properties as the hazard table proof, at the ports: a locked word gets no intake
  // grant, an access comes from a locked entry, B follows exactly the accepted write of a partial
  // word and carries its tag
  // a source's bank is the hash of its word
  a_scrub_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
                   in_scrub_valid |-> in_scrub_bank == sk_bank_of(in_scrub_word));
  a_inj_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
                   in_inj_valid |-> in_inj_bank == sk_bank_of(in_inj_word));
  a_rep_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
                   in_rep_valid |-> in_rep_bank == sk_bank_of(in_rep_word));
  for (genvar gp = 0; gp < PORTS; gp++) begin : g_port_bank
    a_port_bank :
    assert property (@(posedge clk) disable iff (!rst_n)
                     in_port_valid[gp] |-> in_port_bank[gp*BANK_W+:BANK_W] ==
                     sk_bank_of(in_port_word[gp*WORD_W+:WORD_W]));
  end

  a_scrub_unlocked :
  assert property (@(posedge clk) disable iff (!rst_n) in_scrub_ready |-> chk_scrub_hit == '0);
  a_inj_unlocked :
  assert property (@(posedge clk) disable iff (!rst_n) in_inj_ready |-> chk_inj_hit == '0);
  a_rep_unlocked :
  assert property (@(posedge clk) disable iff (!rst_n) in_rep_ready |-> chk_rep_hit == '0);
  a_port_unlocked :
  assert property (@(posedge clk) disable iff (!rst_n)
                   chk_live |-> (in_port_ready & chk_port_locked_q) == '0);
  a_acc_locked :
  assert property (@(posedge clk) disable iff (!rst_n) rmw_acc_valid |-> lock_valid[chk_acc_idx]);
  a_done_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
                   chk_live |-> (|done_valid) == (chk_wr_acc_q && chk_own_part_q[chk_acc_idx_q]));
  a_done_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
                   chk_live && |done_valid |->
                       done_valid[chk_own_port_q[chk_acc_idx_q*PORT_W+:PORT_W]] &&
                       done_tag[chk_own_port_q[chk_acc_idx_q*PORT_W+:PORT_W]*TAG_W+:TAG_W] ==
                       chk_own_tag_q[chk_acc_idx_q*TAG_W+:TAG_W]);

  // Repair entries: both accesses carry the repair mark and the install write the entry's spare,
  // other accesses leave those bits zero. A repair retires exactly once, in the cycle after its
  // write is accepted and with its copy read's outcome, and writes no entry data.
  a_tag_bits :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rmw_acc_valid |-> (rmw_acc_tag & ~chk_tag_free) == '0);
  a_tag_repair :
  assert property (@(posedge clk) disable iff (!rst_n)
                   chk_live && rmw_acc_valid |-> rmw_acc_tag == chk_tag_exp);
  a_rep_done_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
                   chk_live |-> rep_done_valid == ((chk_wr_acc_q && chk_own_rep_q[chk_acc_idx_q]) ||
                                                   chk_rep_fault_q));
  a_rep_done_once :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rep_done_valid |-> chk_rep_open_q[chk_rep_idx_q]);
  a_rep_outcome :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rep_done_valid |-> rep_done_outcome == (chk_rep_fault_q ? RP_OUT_FAULT :
                       chk_out_q[chk_acc_idx_q*RP_OUT_W+:RP_OUT_W]));
  // repairs are handed off one at a time, so a retirement by write and one after two flagged
  // reads never meet
  a_rep_done_single :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !(chk_wr_acc_q && chk_own_rep_q[chk_acc_idx_q] && chk_rep_fault_q));

  // A flagged read is read once more under the same lock, and nothing else is accessed or
  // released before that second read. A second flagged read ends a partial word with a poison
  // write and SLVERR, and a scrub or repair entry with no write at all.
  a_flag_reread :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rmw_acc_valid && !rmw_acc_we |->
                       chk_acc_rd_n == 2'd0 || (chk_acc_rd_n == 2'd1 && chk_acc_flag_n == FLAG_ONCE));
  a_flag_no_write :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rmw_acc_valid && rmw_acc_we |->
                       !(chk_acc_flag_n == FLAG_ONCE && chk_acc_rd_n == 2'd1));
  a_flag_poison :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rmw_acc_valid && rmw_acc_we && chk_acc_flag_n == FLAG_TWICE |->
                       chk_own_part_q[chk_acc_idx] && rmw_acc_code == chk_poison_code);
  a_flag_slverr :
  assert property (@(posedge clk) disable iff (!rst_n)
                   chk_live && |done_valid && chk_flag_n_q[chk_acc_idx_q*2+:2] == FLAG_TWICE |->
                       (done_valid & done_err) != '0);
  // A source passed over is taken when it can next be allocated, unless another source passed
  // over can be allocated too. It then loses only to such a source, and at most PORTS + 2 times
  // in all, which bounds its wait.
  for (genvar gs = 0; gs < NSRC; gs++) begin : g_first
    a_first_turn :
    assert property (@(posedge clk) disable iff (!rst_n)
                     chk_passed_q[gs] && src_ok[gs] && (src_ok & chk_passed_q) == (NSRC'(1) << gs)
                     |-> src_pick[gs]);
    a_first_ahead :
    assert property (@(posedge clk) disable iff (!rst_n)
                     chk_passed_q[gs] && src_ok[gs] |-> (src_pick & chk_passed_q) != '0);
    a_first_bound :
    assert property (@(posedge clk) disable iff (!rst_n) chk_pass_n_q[gs] <= 3'(PORTS + 2));
  end
  a_rep_no_data :
  assert property (@(posedge clk) disable iff (!rst_n)
                   dwr_valid_q |-> ent_kind_q[dwr_idx_q*KIND_W+:KIND_W] != KIND_REP);

  // busy banks and lock broadcast follow the entries
  assert property (@(posedge clk) disable iff (!rst_n) haz_bank_busy == chk_busy);
  assert property (@(posedge clk) disable iff (!rst_n) lock_word == ent_word_q);
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {chk_ready, lock_valid, alloc_fire, rmw_req, rmw_acc_valid, done_valid, rep_done_valid,
       haz_bank_busy}
  ));

  generate
    for (genvar gi = 0; gi < HAZ_N; gi++) begin : g_entry
      // exclusive ownership: no two entries hold one word
      for (genvar gj = gi + 1; gj < HAZ_N; gj++) begin : g_pair
        assert property (@(posedge clk) disable iff (!rst_n)
                         ent_held[gi] && ent_held[gj] |->
                             ent_word_q[gi*WORD_W+:WORD_W] != ent_word_q[gj*WORD_W+:WORD_W]);
      end

      // legal state steps
      assert property (@(posedge clk) disable iff (!rst_n)
                       ent_st_q[gi*ST_W+:ST_W] == ST_RREQ |=> ent_st_q[gi*ST_W+:ST_W] inside {
                           ST_RREQ, ST_RWAIT});
      assert property (@(posedge clk) disable iff (!rst_n)
                       ent_st_q[gi*ST_W+:ST_W] == ST_RWAIT |=> ent_st_q[gi*ST_W+:ST_W] inside {
                           ST_RWAIT, ST_MERGE, ST_REL, ST_RREQ});
      assert property (@(posedge clk) disable iff (!rst_n)
                       ent_st_q[gi*ST_W+:ST_W] == ST_MERGE |=> ent_st_q[gi*ST_W+:ST_W] inside {
                           ST_MERGE, ST_WREQ});
      assert property (@(posedge clk) disable iff (!rst_n)
                       ent_st_q[gi*ST_W+:ST_W] == ST_WREQ |=> ent_st_q[gi*ST_W+:ST_W] inside {
                           ST_WREQ, ST_REL});
      assert property (@(posedge clk) disable iff (!rst_n)
                       ent_st_q[gi*ST_W+:ST_W] == ST_BAR |=> ent_st_q[gi*ST_W+:ST_W] inside {
                           ST_BAR, ST_FREE});
      assert property (@(posedge clk) disable iff (!rst_n)
                       ent_st_q[gi*ST_W+:ST_W] == ST_FREE |=> ent_st_q[gi*ST_W+:ST_W] inside {
                           ST_FREE, ST_RREQ});
      assert property (@(posedge clk) disable iff (!rst_n) ent_st_q[gi*ST_W+:ST_W] <= ST_BAR);

      // the lock is held through the write accept and released in the next cycle
      assert property (@(posedge clk) disable iff (!rst_n)
                       rmw_acc_valid && rmw_acc_we && rmw_acc_tag[HAZ_W-1:0] == gi |->
                           lock_valid[gi] ##1 !lock_valid[gi]);
      assert property (@(posedge clk) disable iff (!rst_n)
                       lock_valid[gi] ##1 !lock_valid[gi] |-> ent_st_q[gi*ST_W+:ST_W] == ST_REL);

      // released only after its write was accepted, or after a scrub read that needs no write,
      // and a lock holds its word
      assert property (@(posedge clk) disable iff (!rst_n)
                       chk_live && chk_lock_q[gi] && !lock_valid[gi] |->
                           (chk_wr_acc_q && chk_acc_idx_q == gi) ||
                           (chk_retire_q && chk_ln_idx_q == gi && chk_own_scrub_q[gi]) ||
                           (chk_give_up_q && chk_ln_idx_q == gi));
      assert property (@(posedge clk) disable iff (!rst_n)
                       chk_live && chk_lock_q[gi] && !lock_valid[gi] |->
                           !(chk_flag_n_q[gi*2+:2] == FLAG_ONCE && chk_rd_n_q[gi*2+:2] == 2'd1));
      assert property (@(posedge clk) disable iff (!rst_n)
                       chk_lock_q[gi] && lock_valid[gi] |->
                           lock_word[gi*WORD_W+:WORD_W] == chk_word_q[gi*WORD_W+:WORD_W]);

      // a repair entry's lock ends with its retirement
      assert property (@(posedge clk) disable iff (!rst_n)
                       chk_live && chk_lock_q[gi] && !lock_valid[gi] && chk_rep_open_q[gi] |->
                           rep_done_valid && chk_rep_idx_q == gi);

      // the bar: waiters are those of the release cycle, cleared only by accepts at the bank
      assert property (@(posedge clk) disable iff (!rst_n)
                       ent_st_q[gi*ST_W+:ST_W] == ST_REL |=> ent_wait_q[gi*NREQ+:NREQ] == $past(
          ent_wait_in[gi*NREQ+:NREQ] & ~ent_acc_at[gi*NREQ+:NREQ]
      ));
      assert property (@(posedge clk) disable iff (!rst_n)
                       ent_st_q[gi*ST_W+:ST_W] == ST_BAR |=> ent_wait_q[gi*NREQ+:NREQ] == $past(
          ent_wait_q[gi*NREQ+:NREQ] & ~ent_acc_at[gi*NREQ+:NREQ]
      ));
      assert property (@(posedge clk) disable iff (!rst_n)
                       ent_st_q[gi*ST_W+:ST_W] == ST_BAR |-> ent_wait_q[gi*NREQ+:NREQ] != '0);
      assert property (@(posedge clk) disable iff (!rst_n)
                       ent_st_q[gi*ST_W+:ST_W] == ST_BAR |-> ent_wait_q[gi*NREQ+REQ_RMW] == 1'b0);
      assert property (@(posedge clk) disable iff (!rst_n)
                       ent_st_q[gi*ST_W+:ST_W] == ST_BAR |-> ent_held[gi] && !lock_valid[gi]);
    end
  endgenerate

  cover property (@(posedge clk) disable iff (!rst_n) ent_free == '0);
  cover property (@(posedge clk) disable iff (!rst_n) ent_held[0] && ent_st_q[0+:ST_W] == ST_BAR);
  cover property (@(posedge clk) disable iff (!rst_n) alloc_fire && $countones(chk_valid) > 2);
  cover property (@(posedge clk) disable iff (!rst_n) rmw_acc_valid && issue_valid);
  cover property (@(posedge clk) disable iff (!rst_n) $countones(
      lock_valid & ~ent_held
  ) == 0 && |lock_valid);

  // lock hits by requester kind: a crossbar requester newly waiting on a locked word, or an
  // intake source newly held off because its word is in the table
  localparam [KIND_W-1:0] KIND_SCRUB = 2'd1;
  localparam [KIND_W-1:0] KIND_INJ = 2'd2;
  localparam int HIT_PORT_READ = 0;
  localparam int HIT_PORT_WRITE = 1;
  localparam int HIT_PATROL_READ = 2;
  localparam int HIT_PARTIAL = 3;
  localparam int HIT_WRITE_BACK = 4;
  localparam int HIT_INJECT = 5;
  localparam int HIT_REPAIR = 6;

  // samples start after a clock edge in reset, not in the random state before the first reset
  bit cov_on = 1'b0;
  always @(posedge clk) if (!rst_n) cov_on <= 1'b1;

  covergroup cg_lock_hit with function sample (int kind);
    cp_kind: coverpoint kind {
      bins port_read = {HIT_PORT_READ}; bins port_write = {HIT_PORT_WRITE};
      bins patrol_read = {HIT_PATROL_READ}; bins partial_write = {HIT_PARTIAL};
      bins patrol_write_back = {HIT_WRITE_BACK}; bins stored_fault = {HIT_INJECT};
      bins repair = {HIT_REPAIR};
    }
  endgroup

  // corner cases: a patrol write-back and a partial write of one word meeting at the engine, a
  // corrected read inside a partial write, a stored fault on a word that already holds an error
  covergroup cg_scrub_wb_race with function sample (bit hit);
    cp_scrub_wb_race: coverpoint hit {bins hit = {1'b1};}
  endgroup
  covergroup cg_rmw_corrected with function sample (bit hit);
    cp_rmw_corrected: coverpoint hit {bins hit = {1'b1};}
  endgroup
  covergroup cg_inj_on_error with function sample (bit hit);
    cp_inj_on_error: coverpoint hit {bins hit = {1'b1};}
  endgroup

  // repair entries by the outcome of their copy read
  covergroup cg_rep_outcome with function sample (logic [2:0] status);
    cp_rep_outcome: coverpoint status {
      bins clean = {DEC_CLEAN}; bins corrected = {DEC_CORR}; bins uncorrectable = {DEC_UNCORR};
      bins address_error = {DEC_ADDRERR}; bins poison = {DEC_POISON};
    }
  endgroup

  // reads flagged by the decoder comparator, by entry kind: a first flag, a second flag, and a
  // second read that passed; a stored fault ignores the flag and never reads twice
  localparam int FLAG_FIRST = 1;
  localparam int FLAG_SECOND = 2;
  localparam int FLAG_PASSED = 3;
  covergroup cg_flag with function sample (logic [KIND_W-1:0] kind, int nth);
    cp_kind: coverpoint kind {
      bins partial_write = {KIND_PART}; bins patrol_write_back = {KIND_SCRUB};
      bins stored_fault = {KIND_INJ}; bins repair = {KIND_REP};
    }
    cp_nth: coverpoint nth {
      bins first = {FLAG_FIRST}; bins second = {FLAG_SECOND}; bins passed = {FLAG_PASSED};
    }
    x_kind_nth: cross cp_kind, cp_nth{
      ignore_bins stored_once = binsof (cp_kind.stored_fault) && binsof (cp_nth) intersect {
        FLAG_SECOND, FLAG_PASSED
      };
    }
  endgroup

  cg_flag          cov_flag = new;
  cg_lock_hit      cov_lock_hit = new;
  cg_rep_outcome   cov_rep_outcome = new;
  cg_scrub_wb_race cov_scrub_wb_race = new;
  cg_rmw_corrected cov_rmw_corrected = new;
  cg_inj_on_error  cov_inj_on_error = new;

  // intake sources: ports, then the scrubber, injection and repair
  logic [NSRC*WORD_W-1:0] cov_src_word;
  logic [NSRC-1:0] cov_src_valid;
  logic [NSRC-1:0] cov_src_held;
  logic [NREQ-1:0] cov_wait;
  logic [NSRC-1:0] cov_src_held_q;
  logic [NREQ-1:0] cov_wait_q;

  always_comb begin
    cov_src_word  = {in_rep_word, in_inj_word, in_scrub_word, in_port_word};
    cov_src_valid = {in_rep_valid, in_inj_valid, in_scrub_valid, in_port_valid};
    for (int r = 0; r < NREQ; r++) cov_wait[r] = |lock_wait[r*HAZ_N+:HAZ_N];
    cov_src_held = '0;
    for (int i = 0; i < NSRC; i++) begin
      for (int h = 0; h < HAZ_N; h++) begin
        if (cov_src_valid[i] && ent_held[h] &&
            ent_word_q[h*WORD_W+:WORD_W] == cov_src_word[i*WORD_W+:WORD_W])
          cov_src_held[i] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cov_wait_q     <= '0;
      cov_src_held_q <= '0;
    end else begin
      cov_wait_q     <= cov_wait;
      cov_src_held_q <= cov_src_held;
    end
  end

  always @(posedge clk) begin
    if (rst_n && cov_on) begin
      bit race;
      int entry;
      for (int r = 0; r < NREQ; r++) begin
        if (cov_wait[r] && !cov_wait_q[r]) begin
          if (r < PORTS) cov_lock_hit.sample(HIT_PORT_READ);
          else if (r < 2 * PORTS) cov_lock_hit.sample(HIT_PORT_WRITE);
          else if (r == REQ_SCRUB) cov_lock_hit.sample(HIT_PATROL_READ);
        end
      end
      for (int i = 0; i < NSRC; i++) begin
        if (cov_src_held[i] && !cov_src_held_q[i]) begin
          if (i < PORTS) cov_lock_hit.sample(HIT_PARTIAL);
          else if (i == PORTS) cov_lock_hit.sample(HIT_WRITE_BACK);
          else if (i == PORTS + 1) cov_lock_hit.sample(HIT_INJECT);
          else cov_lock_hit.sample(HIT_REPAIR);
        end
      end

      // the two on one word: both at the intake, or one in the table and the other at the intake
      race = 1'b0;
      for (int p = 0; p < PORTS; p++) begin
        if (in_port_valid[p] && in_scrub_valid && in_port_word[p*WORD_W+:WORD_W] == in_scrub_word)
          race = 1'b1;
      end
      for (int h = 0; h < HAZ_N; h++) begin
        if (ent_st_q[h*ST_W+:ST_W] != ST_FREE) begin
          if (ent_kind_q[h*KIND_W+:KIND_W] == KIND_PART && in_scrub_valid &&
              ent_word_q[h*WORD_W+:WORD_W] == in_scrub_word)
            race = 1'b1;
          for (int p = 0; p < PORTS; p++) begin
            if (ent_kind_q[h*KIND_W+:KIND_W] == KIND_SCRUB && in_port_valid[p] &&
                ent_word_q[h*WORD_W+:WORD_W] == in_port_word[p*WORD_W+:WORD_W])
              race = 1'b1;
          end
        end
      end
      if (race) cov_scrub_wb_race.sample(1'b1);

      entry = int'(rmw_ln_tag[HAZ_W-1:0]);
      if (rmw_ln_valid && rmw_ln_status == DEC_CORR &&
          ent_kind_q[entry*KIND_W+:KIND_W] == KIND_PART)
        cov_rmw_corrected.sample(1'b1);
      if (rmw_ln_valid && rmw_ln_status != DEC_CLEAN && ent_kind_q[entry*KIND_W+:KIND_W] == KIND_INJ)
        cov_inj_on_error.sample(1'b1);
      if (rmw_ln_valid && ent_kind_q[entry*KIND_W+:KIND_W] == KIND_REP)
        cov_rep_outcome.sample(rmw_ln_status);
      if (rmw_ln_valid && rmw_ln_fault)
        cov_flag.sample(ent_kind_q[entry*KIND_W+:KIND_W],
                        chk_flag_n_q[entry*2+:2] == 2'd0 ? FLAG_FIRST : FLAG_SECOND);
      else if (rmw_ln_valid && chk_rd_n_q[entry*2+:2] == 2'd2)
        cov_flag.sample(ent_kind_q[entry*KIND_W+:KIND_W], FLAG_PASSED);
    end
  end

endmodule

bind sk_rmw sk_rmw_chk #(
    .DATA_W(DATA_W),
    .ECC_T (ECC_T),
    .GF_M  (GF_M),
    .BANKS (BANKS),
    .ROWS  (ROWS),
    .PORTS (PORTS),
    .ID_W  (ID_W),
    .ADDR_W(ADDR_W)
) u_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .in_port_valid   (in_port_valid),
    .in_port_ready   (in_port_ready),
    .in_port_word    (in_port_word),
    .in_port_bank    (in_port_bank),
    .in_port_tag     (in_port_tag),
    .in_scrub_valid  (in_scrub_valid),
    .in_scrub_ready  (in_scrub_ready),
    .in_scrub_word   (in_scrub_word),
    .in_scrub_bank   (in_scrub_bank),
    .in_inj_valid    (in_inj_valid),
    .in_inj_ready    (in_inj_ready),
    .in_inj_word     (in_inj_word),
    .in_inj_bank     (in_inj_bank),
    .in_rep_valid    (in_rep_valid),
    .in_rep_ready    (in_rep_ready),
    .in_rep_word     (in_rep_word),
    .in_rep_bank     (in_rep_bank),
    .in_rep_spare    (in_rep_spare),
    .bank_run        (bank_run),
    .lock_valid      (lock_valid),
    .lock_word       (lock_word),
    .alloc_fire      (alloc_fire),
    .alloc_word      (alloc_word),
    .rmw_req         (rmw_req),
    .rmw_gnt         (rmw_gnt),
    .rmw_acc_valid   (rmw_acc_valid),
    .rmw_acc_bank    (rmw_acc_bank),
    .rmw_acc_we      (rmw_acc_we),
    .rmw_acc_row     (rmw_acc_row),
    .rmw_acc_tag     (rmw_acc_tag),
    .rmw_acc_code    (rmw_acc_code),
    .rmw_ln_valid    (rmw_ln_valid),
    .rmw_ln_status   (rmw_ln_status),
    .rmw_ln_tag      (rmw_ln_tag),
    .rmw_ln_fault    (rmw_ln_fault),
    .done_valid      (done_valid),
    .done_tag        (done_tag),
    .done_err        (done_err),
    .rep_done_valid  (rep_done_valid),
    .rep_done_outcome(rep_done_outcome),
    .haz_bank_busy   (haz_bank_busy),
    .ent_st_q        (ent_st_q),
    .ent_word_q      (ent_word_q),
    .ent_bank_q      (ent_bank_q),
    .ent_kind_q      (ent_kind_q),
    .ent_wait_q      (ent_wait_q),
    .ent_wait_in     (ent_wait_in),
    .ent_acc_at      (ent_acc_at),
    .ent_held        (ent_held),
    .ent_free        (ent_free),
    .alloc_oh        (alloc_oh),
    .src_ok          (src_ok),
    .src_pick        (src_pick),
    .issue_valid     (issue_valid),
    .issue_idx       (issue_idx),
    .last_idx_q      (last_idx_q),
    .dwr_valid_q     (dwr_valid_q),
    .dwr_idx_q       (dwr_idx_q),
    .lock_wait       (lock_wait)
);
