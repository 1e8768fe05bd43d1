module sk_rmw_fv #(
    parameter DATA_W = 16,
    parameter ECC_T  = 2,
    parameter GF_M   = 5,
    parameter BANKS  = 2,
    parameter ROWS   = 8,
    parameter PORTS  = 1,
    parameter ID_W   = 2,
    parameter ADDR_W = 32
) (
    clk,
    rst_n,
    in_port_valid,
    in_port_word,
    in_port_data,
    in_port_strb,
    in_port_tag,
    in_scrub_valid,
    in_scrub_word,
    in_inj_valid,
    in_inj_word,
    in_inj_mask,
    in_rep_valid,
    in_rep_word,
    in_rep_spare,
    bank_run,
    lock_wait,
    xb_acc_valid,
    xb_acc_bank,
    rmw_gnt,
    rmw_ln_valid,
    rmw_ln_status,
    rmw_ln_data,
    rmw_ln_raw,
    rmw_ln_entry,
    rmw_ln_marks,
    rmw_ln_fault
);

  `include "sk_params.vh"
  `include "sk_hash.vh"

  input logic clk;
  input logic rst_n;
  input logic [PORTS-1:0] in_port_valid;
  input logic [PORTS*WORD_W-1:0] in_port_word;
  input logic [PORTS*DATA_W-1:0] in_port_data;
  input logic [PORTS*STRB_W-1:0] in_port_strb;
  input logic [PORTS*TAG_W-1:0] in_port_tag;
  input logic in_scrub_valid;
  input logic [WORD_W-1:0] in_scrub_word;
  input logic in_inj_valid;
  input logic [WORD_W-1:0] in_inj_word;
  input logic [STORED_W-1:0] in_inj_mask;
  input logic in_rep_valid;
  input logic [WORD_W-1:0] in_rep_word;
  input logic [TAG_SPARE_W-1:0] in_rep_spare;
  input logic [BANKS-1:0] bank_run;
  input logic [NREQ*HAZ_N-1:0] lock_wait;
  input logic [NREQ-1:0] xb_acc_valid;
  input logic [NREQ*BANK_W-1:0] xb_acc_bank;
  input logic [BANKS-1:0] rmw_gnt;
  input logic rmw_ln_valid;
  input logic [2:0] rmw_ln_status;
  input logic [DATA_W-1:0] rmw_ln_data;
  input logic [STORED_W-1:0] rmw_ln_raw;
  input logic [HAZ_W-1:0] rmw_ln_entry;
  // the lane tag's other bits, which the engine must ignore
  input logic [TAG_W-HAZ_W-1:0] rmw_ln_marks;
  input logic rmw_ln_fault;

  // every source sends the bank of its word with it
  logic [PORTS*BANK_W-1:0] in_port_bank;
  wire [BANK_W-1:0] in_scrub_bank = sk_bank_of(in_scrub_word);
  wire [BANK_W-1:0] in_inj_bank = sk_bank_of(in_inj_word);
  wire [BANK_W-1:0] in_rep_bank = sk_bank_of(in_rep_word);

  always_comb begin
    for (int p = 0; p < PORTS; p++)
      in_port_bank[p*BANK_W+:BANK_W] = sk_bank_of(in_port_word[p*WORD_W+:WORD_W]);
  end

  logic [PORTS-1:0] in_port_ready;
  logic in_scrub_ready;
  logic in_inj_ready;
  logic in_rep_ready;
  logic [HAZ_N-1:0] lock_valid;
  logic [HAZ_N*WORD_W-1:0] lock_word;
  logic [BANKS-1:0] rmw_req;
  logic rmw_acc_valid;
  logic [BANK_W-1:0] rmw_acc_bank;
  logic rmw_acc_we;
  logic [ROW_W-1:0] rmw_acc_row;
  logic [STORED_W-1:0] rmw_acc_code;
  logic [TAG_W-1:0] rmw_acc_tag;
  logic [PORTS-1:0] done_valid;
  logic [PORTS*TAG_W-1:0] done_tag;
  logic [PORTS-1:0] done_err;
  logic rep_done_valid;
  logic [RP_OUT_W-1:0] rep_done_outcome;
  logic [BANKS-1:0] haz_bank_busy;

  sk_rmw #(
      .DATA_W(DATA_W),
      .ECC_T (ECC_T),
      .GF_M  (GF_M),
      .BANKS (BANKS),
      .ROWS  (ROWS),
      .PORTS (PORTS),
      .ID_W  (ID_W),
      .ADDR_W(ADDR_W)
  ) u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .in_port_valid   (in_port_valid),
      .in_port_ready   (in_port_ready),
      .in_port_word    (in_port_word),
      .in_port_bank    (in_port_bank),
      .in_port_data    (in_port_data),
      .in_port_strb    (in_port_strb),
      .in_port_tag     (in_port_tag),
      .in_scrub_valid  (in_scrub_valid),
      .in_scrub_ready  (in_scrub_ready),
      .in_scrub_word   (in_scrub_word),
      .in_scrub_bank   (in_scrub_bank),
      .in_inj_valid    (in_inj_valid),
      .in_inj_ready    (in_inj_ready),
      .in_inj_word     (in_inj_word),
      .in_inj_bank     (in_inj_bank),
      .in_inj_mask     (in_inj_mask),
      .in_rep_valid    (in_rep_valid),
      .in_rep_ready    (in_rep_ready),
      .in_rep_word     (in_rep_word),
      .in_rep_bank     (in_rep_bank),
      .in_rep_spare    (in_rep_spare),
      .bank_run        (bank_run),
      .lock_valid      (lock_valid),
      .lock_word       (lock_word),
      .lock_wait       (lock_wait),
      .xb_acc_valid    (xb_acc_valid),
      .xb_acc_bank     (xb_acc_bank),
      .rmw_req         (rmw_req),
      .rmw_gnt         (rmw_gnt),
      .rmw_acc_valid   (rmw_acc_valid),
      .rmw_acc_bank    (rmw_acc_bank),
      .rmw_acc_we      (rmw_acc_we),
      .rmw_acc_row     (rmw_acc_row),
      .rmw_acc_code    (rmw_acc_code),
      .rmw_acc_tag     (rmw_acc_tag),
      .rmw_ln_valid    (rmw_ln_valid),
      .rmw_ln_status   (rmw_ln_status),
      .rmw_ln_data     (rmw_ln_data),
      .rmw_ln_raw      (rmw_ln_raw),
      .rmw_ln_tag      ({rmw_ln_marks, rmw_ln_entry}),
      .rmw_ln_fault    (rmw_ln_fault),
      .done_valid      (done_valid),
      .done_tag        (done_tag),
      .done_err        (done_err),
      .rep_done_valid  (rep_done_valid),
      .rep_done_outcome(rep_done_outcome),
      .haz_bank_busy   (haz_bank_busy)
  );

  // reset in the first cycle only
  logic fv_init_q;
  logic fv_live_q;

  always_ff @(posedge clk) begin
    fv_init_q <= 1'b0;
    fv_live_q <= rst_n;
  end

  initial fv_init_q = 1'b1;
  initial fv_live_q = 1'b0;

  always_comb begin
    if (fv_init_q) assume (!rst_n);
    else assume (rst_n);
  end

  // last cycle's ports
  logic [PORTS-1:0] past_port_valid_q;
  logic [PORTS*WORD_W-1:0] past_port_word_q;
  logic [PORTS*TAG_W-1:0] past_port_tag_q;
  logic past_scrub_fire_q;
  logic [WORD_W-1:0] past_scrub_word_q;
  logic past_rep_fire_q;
  logic [WORD_W-1:0] past_rep_word_q;
  logic past_inj_fire_q;
  logic [WORD_W-1:0] past_inj_word_q;
  logic past_give_up_q;
  logic past_rep_fault_q;
  logic [TAG_SPARE_W-1:0] past_rep_spare_q;
  logic [BANKS-1:0] past_req_q;
  logic [HAZ_N-1:0] past_lock_q;
  logic [HAZ_N*WORD_W-1:0] past_word_q;
  logic past_wr_acc_q;
  logic [HAZ_W-1:0] past_acc_entry_q;
  logic past_retire_q;
  logic [HAZ_W-1:0] past_ln_entry_q;

  wire [HAZ_W-1:0] acc_entry = rmw_acc_tag[HAZ_W-1:0];

`ifdef FV_HELP
  // entry kinds and tags of the table, joined to these wires by the proof script
  wire [HAZ_N*2-1:0] fv_ent_kind;
  wire [HAZ_N*TAG_W-1:0] fv_ent_tag;
  wire [HAZ_N-1:0] fv_ent_port;
`endif
  wire ln_retire_status = rmw_ln_status == DEC_CLEAN || rmw_ln_status == DEC_POISON;

  // The encode stage of the engine, joined to these wires by the proof script. A codeword compare
  // at the port would need the prover to learn the encoding of every stored entry, so the poison
  // of a twice-flagged word is checked where it is encoded; the bound checker compares the
  // written codeword itself.
  wire fv_s2_valid;
  wire [HAZ_W-1:0] fv_s2_idx;
  wire fv_s2_poison;

  // the intake sources that can be allocated and the one picked, joined to these wires by the
  // proof script; sources passed over while they could be allocated, and the times each has
  // been passed over since
  localparam FV_NSRC = PORTS + 3;
  wire [FV_NSRC-1:0] fv_src_ok;
  wire [FV_NSRC-1:0] fv_src_pick;
  logic [FV_NSRC-1:0] src_passed_q;
  logic [FV_NSRC*3-1:0] src_pass_n_q;

  always_ff @(posedge clk) begin
    past_port_valid_q <= in_port_valid;
    past_port_word_q  <= in_port_word;
    past_port_tag_q   <= in_port_tag;
    past_scrub_fire_q <= in_scrub_valid && in_scrub_ready;
    past_scrub_word_q <= in_scrub_word;
    past_rep_fire_q   <= in_rep_valid && in_rep_ready;
    past_rep_word_q   <= in_rep_word;
    past_inj_fire_q   <= in_inj_valid && in_inj_ready;
    past_inj_word_q   <= in_inj_word;
    past_give_up_q    <= give_up;
    past_rep_fault_q  <= give_up && ent_rep_q[rmw_ln_entry];
    past_rep_spare_q  <= in_rep_spare;
    past_req_q        <= rmw_req;
    past_lock_q       <= lock_valid;
    past_word_q       <= lock_word;
    past_wr_acc_q     <= rmw_acc_valid && rmw_acc_we;
    past_acc_entry_q  <= acc_entry;
    past_retire_q     <= rmw_ln_valid && ln_retire_status;
    past_ln_entry_q   <= rmw_ln_entry;
  end

  // entries as seen at the ports: kind and owner recorded when the lock appears, reads in flight
  logic [HAZ_N-1:0] ent_scrub_q;
  logic [HAZ_N-1:0] ent_port_q;
  logic [HAZ_N*TAG_W-1:0] ent_tag_q;
  logic [HAZ_N-1:0] ent_rd_pend_q;
  logic [HAZ_N-1:0] ent_rep_q;
  logic [HAZ_N*TAG_SPARE_W-1:0] ent_spare_q;
  logic [HAZ_N*RP_OUT_W-1:0] ent_out_q;
  logic [HAZ_N-1:0] ent_rep_open_q;
  // reads accepted and reads flagged by the decoder comparator since the lock, and the entry
  // whose repair retires now
  logic [HAZ_N-1:0] ent_inj_q;
  logic [HAZ_N*2-1:0] ent_rd_n_q;
  logic [HAZ_N*2-1:0] ent_flag_n_q;
  logic [HAZ_W-1:0] rep_entry_q;
  wire ln_flag = rmw_ln_valid && rmw_ln_fault && !ent_inj_q[rmw_ln_entry];
  wire give_up = ln_flag && ent_flag_n_q[rmw_ln_entry*2+:2] == 2'd1 && !ent_port_q[rmw_ln_entry];
  wire [1:0] acc_rd_n = ent_rd_n_q[acc_entry*2+:2];
  wire [1:0] acc_flag_n = ent_flag_n_q[acc_entry*2+:2];
  wire [RP_OUT_W-1:0] ln_out = (rmw_ln_status == DEC_CLEAN) ? RP_OUT_CLEAN :
      (rmw_ln_status == DEC_CORR) ? RP_OUT_CORR : RP_OUT_POISON;
  logic [HAZ_N-1:0] lock_rise;
  logic [HAZ_N-1:0] lock_fall;

  always_comb begin
    lock_rise = lock_valid & ~past_lock_q;
    lock_fall = past_lock_q & ~lock_valid;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ent_scrub_q    <= '0;
      ent_port_q     <= '0;
      ent_rd_pend_q  <= '0;
      ent_rep_q      <= '0;
      ent_rep_open_q <= '0;
      ent_inj_q      <= '0;
      ent_rd_n_q     <= '0;
      ent_flag_n_q   <= '0;
      rep_entry_q    <= '0;
      src_passed_q   <= '0;
      src_pass_n_q   <= '0;
    end else begin
      src_passed_q <= (src_passed_q | fv_src_ok) & ~fv_src_pick;
      for (int s = 0; s < FV_NSRC; s++) begin
        src_pass_n_q[s*3+:3] <= fv_src_pick[s] ? 3'd0 :
            src_pass_n_q[s*3+:3] + 3'(fv_src_ok[s] && src_pass_n_q[s*3+:3] != 3'd7);
      end
      if (rep_done_valid) ent_rep_open_q[rep_entry_q] <= 1'b0;
      rep_entry_q <= (give_up && ent_rep_q[rmw_ln_entry]) ? rmw_ln_entry : acc_entry;
      if (rmw_acc_valid && !rmw_acc_we && acc_rd_n != 2'd3)
        ent_rd_n_q[acc_entry*2+:2] <= acc_rd_n + 2'd1;
      if (ln_flag && ent_flag_n_q[rmw_ln_entry*2+:2] != 2'd3)
        ent_flag_n_q[rmw_ln_entry*2+:2] <= ent_flag_n_q[rmw_ln_entry*2+:2] + 2'd1;
      for (int h = 0; h < HAZ_N; h++) begin
        if (lock_rise[h]) begin
          ent_rep_q[h] <= past_rep_fire_q && past_rep_word_q == lock_word[h*WORD_W+:WORD_W];
          ent_rep_open_q[h] <= past_rep_fire_q && past_rep_word_q == lock_word[h*WORD_W+:WORD_W];
          ent_spare_q[h*TAG_SPARE_W+:TAG_SPARE_W] <= past_rep_spare_q;
          ent_scrub_q[h] <= past_scrub_fire_q && past_scrub_word_q == lock_word[h*WORD_W+:WORD_W];
          ent_port_q[h] <= past_port_valid_q[0] && in_port_ready[0] &&
              past_port_word_q[0+:WORD_W] == lock_word[h*WORD_W+:WORD_W];
          ent_tag_q[h*TAG_W+:TAG_W] <= past_port_tag_q[0+:TAG_W];
          ent_inj_q[h] <= past_inj_fire_q && past_inj_word_q == lock_word[h*WORD_W+:WORD_W];
          ent_rd_n_q[h*2+:2] <= 2'd0;
          ent_flag_n_q[h*2+:2] <= 2'd0;
        end
      end
      if (rmw_ln_valid) begin
        ent_rd_pend_q[rmw_ln_entry] <= 1'b0;
        ent_out_q[rmw_ln_entry*RP_OUT_W+:RP_OUT_W] <= ln_out;
      end
      if (rmw_acc_valid && !rmw_acc_we) ent_rd_pend_q[acc_entry] <= 1'b1;
    end
  end

  // input protocol: grants answer last cycle's request, and the lane returns each accepted read
  // once, with a decoder outcome code. A port offer may change in any cycle, as a window's does:
  // the ready answers the offer of the cycle before.
  always_comb begin
    if (fv_live_q) begin
      assume ((rmw_gnt & ~past_req_q) == '0);
      if (rmw_ln_valid) begin
        assume (ent_rd_pend_q[rmw_ln_entry]);
        assume (rmw_ln_status <= DEC_POISON);
      end
      // The repair unit hands off one repair at a time, so a repair that gives up after two
      // flagged reads never retires in the cycle another repair's write is accepted.
      if (give_up && ent_rep_q[rmw_ln_entry])
        assume (!(rmw_acc_valid && rmw_acc_we && ent_rep_q[acc_entry]));
    end else begin
      assume (rmw_gnt == '0);
      assume (!rmw_ln_valid);
    end
  end

  // properties
  logic [HAZ_N-1:0] scrub_hit;
  logic [HAZ_N-1:0] inj_hit;
  logic [HAZ_N-1:0] rep_hit;
  logic [TAG_W-1:0] acc_tag_exp;
  logic [HAZ_N-1:0] port_hit_past;
  logic [HAZ_N-1:0] port_hit;

  always_comb begin
    for (int h = 0; h < HAZ_N; h++) begin
      scrub_hit[h] = lock_valid[h] && lock_word[h*WORD_W+:WORD_W] == in_scrub_word;
      inj_hit[h] = lock_valid[h] && lock_word[h*WORD_W+:WORD_W] == in_inj_word;
      rep_hit[h] = lock_valid[h] && lock_word[h*WORD_W+:WORD_W] == in_rep_word;
      port_hit_past[h] = past_lock_q[h] && past_word_q[h*WORD_W+:WORD_W] == past_port_word_q[0+:WORD_W];
    end
    // the tag of an access: the entry, the repair mark on a repair's accesses, its spare on the
    // install write, and nothing else
    acc_tag_exp = '0;
    acc_tag_exp[HAZ_W-1:0] = acc_entry;
    acc_tag_exp[TAG_REPAIR] = ent_rep_q[acc_entry];
    // A loop selects the spare, because a variable part-select of stride 3 leaves undefined bits,
    // which the bit-level prover refuses.
    for (int h = 0; h < HAZ_N; h++) begin
      if (rmw_acc_we && ent_rep_q[h] && acc_entry == h)
        acc_tag_exp[TAG_SPARE+:TAG_SPARE_W] = ent_spare_q[h*TAG_SPARE_W+:TAG_SPARE_W];
    end
  end

  // The lock task proves the table properties; the response task takes them as proved and adds
  // the B properties.
`ifdef FV_RESP
  `define FV_LOCK_CHECK assume
`else
  `define FV_LOCK_CHECK assert
`endif

  always_ff @(posedge clk) begin
    if (rst_n && fv_live_q) begin
      // one entry per word
      for (int i = 0; i < HAZ_N; i++) begin
        for (int j = i + 1; j < HAZ_N; j++) begin
          if (lock_valid[i] && lock_valid[j])
            `FV_LOCK_CHECK (lock_word[i*WORD_W+:WORD_W] != lock_word[j*WORD_W+:WORD_W]);
        end
      end

      // a locked word gets no intake grant
      if (in_scrub_ready) a_scrub_unlocked : `FV_LOCK_CHECK (scrub_hit == '0);
      if (in_inj_ready) a_inj_unlocked : `FV_LOCK_CHECK (inj_hit == '0);
      if (in_rep_ready) a_rep_unlocked : `FV_LOCK_CHECK (rep_hit == '0);
      if (in_port_ready[0]) a_port_unlocked : `FV_LOCK_CHECK (port_hit_past == '0);

      for (int h = 0; h < HAZ_N; h++) begin
        // a lock holds its word
        if (lock_valid[h] && past_lock_q[h])
          `FV_LOCK_CHECK (lock_word[h*WORD_W+:WORD_W] == past_word_q[h*WORD_W+:WORD_W]);

        // released only in the cycle after its write was accepted, or after a scrub read that
        // needs no write
        if (lock_fall[h])
          `FV_LOCK_CHECK ((past_wr_acc_q && past_acc_entry_q == h) ||
              (past_retire_q && past_ln_entry_q == h && ent_scrub_q[h]) ||
              (past_give_up_q && past_ln_entry_q == h));

        // a flagged first read is followed by its second read before any release
        if (lock_fall[h])
          `FV_LOCK_CHECK (!(ent_flag_n_q[h*2+:2] == 2'd1 && ent_rd_n_q[h*2+:2] == 2'd1));
      end

      // bank accesses come from a locked entry, at its word
      if (rmw_acc_valid) begin
        a_acc_locked : `FV_LOCK_CHECK (lock_valid[acc_entry]);
        a_acc_word : `FV_LOCK_CHECK ({rmw_acc_row, rmw_acc_bank} ==
            {sk_row_of(lock_word[acc_entry*WORD_W+:WORD_W]), sk_bank_of(lock_word[acc_entry*WORD_W+:WORD_W])});
      end
      if (past_wr_acc_q) a_write_releases : `FV_LOCK_CHECK (!lock_valid[past_acc_entry_q]);

      // a repair entry's accesses carry the repair mark and its write the spare; it retires once,
      // in the cycle after its write, with its copy read's outcome
      if (rmw_acc_valid) a_acc_tag : `FV_LOCK_CHECK (rmw_acc_tag == acc_tag_exp);
      a_rep_done : `FV_LOCK_CHECK (rep_done_valid ==
          ((past_wr_acc_q && ent_rep_q[past_acc_entry_q]) ||
           past_rep_fault_q));
      if (rep_done_valid) begin
        a_rep_once : `FV_LOCK_CHECK (ent_rep_open_q[rep_entry_q]);
        a_rep_outcome : `FV_LOCK_CHECK (rep_done_outcome == (past_rep_fault_q ? RP_OUT_FAULT :
            ent_out_q[past_acc_entry_q*RP_OUT_W+:RP_OUT_W]));
      end

      // A flagged read is read exactly once more under the same lock, with no write between.
      // After the second flag a partial word is encoded as poison and answered SLVERR, and a
      // scrub or repair entry writes nothing.
      if (rmw_acc_valid && !rmw_acc_we)
        a_flag_reread : `FV_LOCK_CHECK (acc_rd_n == 2'd0 || (acc_rd_n == 2'd1 && acc_flag_n == 2'd1));
      if (rmw_acc_valid && rmw_acc_we)
        a_flag_no_write : `FV_LOCK_CHECK (!(acc_flag_n == 2'd1 && acc_rd_n == 2'd1));
      if (rmw_acc_valid && rmw_acc_we && acc_flag_n == 2'd2)
        a_flag_port : `FV_LOCK_CHECK (ent_port_q[acc_entry]);
      if (fv_s2_valid && ent_flag_n_q[fv_s2_idx*2+:2] == 2'd2)
        a_flag_poison : `FV_LOCK_CHECK (fv_s2_poison);
      if (done_valid[0] && ent_flag_n_q[past_acc_entry_q*2+:2] == 2'd2)
        a_flag_slverr : `FV_LOCK_CHECK (done_err[0]);
      // A source passed over is taken when it can next be allocated, unless another source
      // passed over can be allocated too. It then loses only to such a source, and no more than
      // PORTS + 2 times in all.
      a_pick_one : `FV_LOCK_CHECK ((fv_src_pick & (fv_src_pick - FV_NSRC'(1))) == '0);
      a_pick_any : `FV_LOCK_CHECK ((fv_src_pick != '0) == (fv_src_ok != '0));
      a_pick_ok : `FV_LOCK_CHECK ((fv_src_pick & ~fv_src_ok) == '0);
      for (int s = 0; s < FV_NSRC; s++) begin
        if (src_passed_q[s] && fv_src_ok[s] && (fv_src_ok & src_passed_q) == (FV_NSRC'(1) << s))
          `FV_LOCK_CHECK (fv_src_pick[s]);
        if (src_passed_q[s] && fv_src_ok[s])
          `FV_LOCK_CHECK ((fv_src_pick & src_passed_q) != '0);
        `FV_LOCK_CHECK (src_pass_n_q[s*3+:3] <= PORTS + 2);
      end
      if (in_rep_ready) a_rep_pick : `FV_LOCK_CHECK (fv_src_pick[PORTS+2]);
      if (in_scrub_ready) a_scrub_pick : `FV_LOCK_CHECK (fv_src_pick[PORTS]);
      if (in_inj_ready) a_inj_pick : `FV_LOCK_CHECK (fv_src_pick[PORTS+1]);
      for (int h = 0; h < HAZ_N; h++) begin
        if (lock_fall[h] && ent_rep_open_q[h])
          `FV_LOCK_CHECK (rep_done_valid && rep_entry_q == h);
      end

`ifdef FV_HELP
      // helper invariants for the induction: a locked entry's kind and tag are those the ports
      // saw at its hand-off
      for (int h = 0; h < HAZ_N; h++) begin
        if (lock_valid[h] && past_lock_q[h]) begin
          assert (ent_port_q[h] == (fv_ent_kind[h*2+:2] == 2'd0));
          assert (ent_rep_q[h] == (fv_ent_kind[h*2+:2] == 2'd3));
          if (ent_port_q[h])
            assert (fv_ent_tag[h*TAG_W+:TAG_W] == ent_tag_q[h*TAG_W+:TAG_W] && !fv_ent_port[h]);
        end
      end
`endif
`ifdef FV_RESP
      // B exactly when a partial word's write was accepted in the previous cycle, with its tag
      a_done_after_write : assert (done_valid[0] == (past_wr_acc_q && ent_port_q[past_acc_entry_q]));
      if (done_valid[0]) a_done_tag : assert (done_tag[0+:TAG_W] == ent_tag_q[past_acc_entry_q*TAG_W+:TAG_W]);
`endif
    end
  end

  // reachability of a partial write's B, a scrub retire and a port hand-off
  always_ff @(posedge clk) begin
    if (rst_n && fv_live_q) begin
      c_done : cover (done_valid[0]);
      c_retire : cover (|(lock_fall & ent_scrub_q) && !past_wr_acc_q);
      c_port : cover (in_port_ready[0] && lock_valid != '0);
      c_rep_done : cover (rep_done_valid && rep_done_outcome == RP_OUT_POISON);
      c_reread_pass : cover (rmw_ln_valid && !rmw_ln_fault && ent_rd_n_q[rmw_ln_entry*2+:2] == 2'd2);
      c_flag_poison : cover (done_valid[0] && done_err[0] &&
                             ent_flag_n_q[past_acc_entry_q*2+:2] == 2'd2);
      c_flag_scrub : cover (|(lock_fall & ent_scrub_q) && past_give_up_q);
      c_flag_rep : cover (rep_done_valid && rep_done_outcome == RP_OUT_FAULT);
      for (int h = 0; h < HAZ_N; h++) begin
        cover (in_rep_ready && lock_fall[h] && ent_port_q[h] &&
            past_word_q[h*WORD_W+:WORD_W] == in_rep_word);
      end
    end
  end

endmodule
