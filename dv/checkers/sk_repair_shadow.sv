module sk_repair_shadow #(
    parameter DATA_W     = 256,
    parameter ECC_T      = 2,
    parameter GF_M       = 9,
    parameter BANKS      = 16,
    parameter ROWS       = 33554432 / (BANKS * DATA_W),
    parameter PORTS      = 4,
    /* verilator lint_off UNUSEDPARAM */
    // top parameter set, kept on every module
    parameter ID_W       = 6,
    parameter ADDR_W     = 32,
    /* verilator lint_on UNUSEDPARAM */
    parameter SPARE_ROWS = 4
) (
    clk,
    rst_n,
    rq_valid,
    rq_fold,
    rq_spare,
    cmd_valid,
    cmd_fold,
    cfg_repair_auto,
    ij_unlocked,
    bank_run,
    rp_valid,
    rp_ready,
    rp_word,
    rp_bank,
    rp_spare,
    rp_done_valid,
    rp_done_outcome,
    rs_dropped_clr,
    ex_rs_valid,
    ex_rs_code,
    ex_rs_trigger,
    ex_rs_fold,
    ex_rs_refused,
    ex_mk_valid,
    ex_mk_fold,
    ex_mk_repaired,
    ex_busy,
    ex_pend_n,
    ex_inflight,
    ex_dropped,
    ex_spares_used,
    ex_bank_pend,
    ex_offer_due,
    ok_offer_pend,
    ok_offer_spare,
    ok_offer_order,
    ok_offer_free,
    ok_spare_fresh,
    ok_done_held,
    ok_cmd_free,
    ok_age,
    sh_check_valid,
    sh_check_cmd,
    sh_check_code,
    sh_check_accept,
    sh_check_merge,
    sh_check_drop,
    sh_check_mark,
    sh_hold_merge,
    sh_hold_drop,
    sh_pick_lane
);

  `include "sk_params.vh"
  `include "sk_hash.vh"
  `include "sk_spare.vh"

  localparam PEND_N = REPAIR_PEND_N;
  localparam CNT_W = 4;
  localparam USED_W = 4;
  localparam DROP_W = 16;
  localparam [DROP_W-1:0] DROP_MAX = {DROP_W{1'b1}};
  localparam AGE_W = 8;
  localparam LANE_W = $clog2(LANES);
  localparam [LANE_W-1:0] LANE_LAST = LANE_W'(LANES - 1);
  localparam [AGE_W-1:0] AGE_LIMIT = AGE_W'(2 * LANES);

  input logic clk;
  input logic rst_n;
  input logic [LANES-1:0] rq_valid;
  input logic [LANES*FOLD_W-1:0] rq_fold;
  input logic [LANES-1:0] rq_spare;
  input logic cmd_valid;
  input logic [RP_FOLD_W-1:0] cmd_fold;
  input logic cfg_repair_auto;
  input logic ij_unlocked;
  input logic [BANKS-1:0] bank_run;
  input logic rp_valid;
  input logic rp_ready;
  input logic [WORD_W-1:0] rp_word;
  input logic [BANK_W-1:0] rp_bank;
  input logic [TAG_SPARE_W-1:0] rp_spare;
  input logic rp_done_valid;
  input logic [RP_OUT_W-1:0] rp_done_outcome;
  input logic rs_dropped_clr;

  // register views and marks as the specification gives them
  output logic ex_rs_valid;
  output logic [RP_CODE_W-1:0] ex_rs_code;
  output logic ex_rs_trigger;
  output logic [FOLD_W-1:0] ex_rs_fold;
  output logic ex_rs_refused;
  output logic [1:0] ex_mk_valid;
  output logic [2*FOLD_W-1:0] ex_mk_fold;
  output logic [1:0] ex_mk_repaired;
  output logic ex_busy;
  output logic [CNT_W-1:0] ex_pend_n;
  output logic ex_inflight;
  output logic [DROP_W-1:0] ex_dropped;
  output logic [BANKS*USED_W-1:0] ex_spares_used;
  output logic [BANKS-1:0] ex_bank_pend;
  output logic ex_offer_due;

  // rules of the hand-off and of the environment
  output logic ok_offer_pend;
  output logic ok_offer_spare;
  output logic ok_offer_order;
  output logic ok_offer_free;
  output logic ok_spare_fresh;
  output logic ok_done_held;
  output logic ok_cmd_free;
  output logic ok_age;

  // what the request path does this cycle, for coverage
  output logic sh_check_valid;
  output logic sh_check_cmd;
  output logic [RP_CODE_W-1:0] sh_check_code;
  output logic sh_check_accept;
  output logic sh_check_merge;
  output logic sh_check_drop;
  output logic sh_check_mark;
  output logic [LANES-1:0] sh_hold_merge;
  output logic [LANES-1:0] sh_hold_drop;
  output logic [LANES-1:0] sh_pick_lane;

  // holders
  logic [LANES-1:0] hold_valid_q;
  logic [LANES-1:0][FOLD_W-1:0] hold_fold_q;
  logic [LANES-1:0] hold_mark_q;
  logic [LANES-1:0][AGE_W-1:0] hold_age_q;
  logic cmd_held_q;
  logic cmd_out_q;
  logic [FOLD_W-1:0] cmd_fold_q;
  logic [LANE_W-1:0] last_q;

  // the two check stages
  logic [1:0] st_valid_q;
  logic [1:0] st_cmd_q;
  logic [1:0] st_out_q;
  logic [1:0] st_mark_q;
  logic [1:0][FOLD_W-1:0] st_fold_q;

  // pending set, oldest first, and the repair in flight
  logic [CNT_W-1:0] pend_n_q;
  logic [PEND_N-1:0][FOLD_W-1:0] pend_fold_q;
  logic [PEND_N-1:0][SPARE_W-1:0] pend_spare_q;
  logic [PEND_N-1:0] pend_trig_q;
  logic fly_valid_q;
  logic [FOLD_W-1:0] fly_fold_q;
  logic [SPARE_W-1:0] fly_spare_q;
  logic fly_trig_q;

  // spare record: reserved or installed spares, installed spares with their rows, spares handed
  // off and not given back
  logic [MAP_N-1:0] used_q;
  logic [MAP_N-1:0] inst_q;
  logic [MAP_N-1:0][ROW_W-1:0] inst_row_q;
  logic [MAP_N-1:0] given_q;
  logic [BANKS-1:0] run_last_q;
  logic accept_last_q;
  logic fly_last_q;

  // results
  logic res_valid_q;
  logic [RP_CODE_W-1:0] res_code_q;
  logic res_trig_q;
  logic [FOLD_W-1:0] res_fold_q;
  logic refused_q;
  logic [DROP_W-1:0] dropped_q;

  logic auto_on;
  logic [LANES-1:0] hold_fault;
  logic [LANES-1:0] hold_same;
  logic [LANES-1:0] hold_new;
  logic [LANES-1:0] pick_oh;
  logic pick_cmd;
  logic pick_valid;
  logic [LANE_W-1:0] pick_lane;
  logic pick_out;
  logic pick_mark;
  logic [FOLD_W-1:0] pick_fold;

  logic [FOLD_W-1:0] ck_fold;
  logic [BANK_W-1:0] ck_bank;
  logic ck_installed;
  logic ck_queued;
  logic ck_no_spare;
  logic ck_full;
  logic ck_refuse;
  logic [SPARE_W-1:0] ck_spare;

  logic take;
  logic done;
  logic done_fault;
  logic [FOLD_W-1:0] offer_fold;
  logic offer_found;
  logic [CNT_W-1:0] offer_idx;
  logic [CNT_W-1:0] pend_kept;
  logic [CNT_W+1:0] drop_n;
  logic [CNT_W+1:0] drop_last_q;
  logic [DROP_W:0] drop_sum;

  assign auto_on = cfg_repair_auto && !ij_unlocked;
  assign take = rp_valid && rp_ready;
  assign done = rp_done_valid && fly_valid_q;
  assign done_fault = done && rp_done_outcome == RP_OUT_FAULT;

  // pick: the command first, then the lanes round robin after the last lane picked
  always_comb begin
    logic [LANE_W:0] idx;
    pick_cmd   = cmd_held_q;
    pick_oh    = '0;
    pick_valid = cmd_held_q;
    pick_lane  = last_q;
    for (int n = 1; n <= LANES; n++) begin
      idx = {1'b0, last_q} + (LANE_W + 1)'(n);
      if (idx >= (LANE_W + 1)'(LANES)) idx = idx - (LANE_W + 1)'(LANES);
      if (!pick_valid && hold_valid_q[idx[LANE_W-1:0]]) begin
        pick_valid = 1'b1;
        pick_lane = idx[LANE_W-1:0];
        pick_oh[idx[LANE_W-1:0]] = 1'b1;
      end
    end
  end

  // Holders. A hard fault merged into a request picked in its cycle still adds its mark, which
  // travels with the picked request.
  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      hold_fault[l] = rq_valid[l] && auto_on;
      hold_same[l] = hold_valid_q[l] && hold_fold_q[l] == rq_fold[l*FOLD_W+:FOLD_W];
      sh_hold_merge[l] = hold_fault[l] && hold_same[l];
      hold_new[l] = hold_fault[l] && !hold_same[l] && (!hold_valid_q[l] || pick_oh[l]);
      sh_hold_drop[l] = hold_fault[l] && !hold_same[l] && hold_valid_q[l] && !pick_oh[l];
    end
    sh_pick_lane = pick_oh;
    if (pick_cmd) begin
      pick_out  = cmd_out_q;
      pick_fold = cmd_fold_q;
      pick_mark = 1'b0;
    end else begin
      pick_out  = 1'b0;
      pick_fold = hold_fold_q[pick_lane];
      pick_mark = hold_mark_q[pick_lane] || (sh_hold_merge[pick_lane] && rq_spare[pick_lane]);
    end
  end

  // the check in stage two, against the state that the cycles before left
  always_comb begin
    ck_fold = st_fold_q[1];
    ck_bank = ck_fold[BANK_W-1:0];
    ck_installed = 1'b0;
    for (int s = 0; s < SPARE_ROWS; s++) begin
      if (inst_q[int'(ck_bank)*SPARE_ROWS+s] &&
          inst_row_q[int'(ck_bank)*SPARE_ROWS+s] == ck_fold[FOLD_W-1:BANK_W])
        ck_installed = 1'b1;
    end
    ck_queued = fly_valid_q && fly_fold_q == ck_fold;
    for (int e = 0; e < PEND_N; e++) begin
      if (CNT_W'(e) < pend_n_q && pend_fold_q[e] == ck_fold) ck_queued = 1'b1;
    end
    ck_no_spare = 1'b1;
    ck_spare    = '0;
    for (int s = SPARE_ROWS - 1; s >= 0; s--) begin
      if (!used_q[int'(ck_bank)*SPARE_ROWS+s]) begin
        ck_no_spare = 1'b0;
        ck_spare    = SPARE_W'(s);
      end
    end
    ck_full         = pend_n_q >= CNT_W'(PEND_N);

    sh_check_valid  = st_valid_q[1];
    sh_check_cmd    = st_cmd_q[1];
    sh_check_mark   = st_mark_q[1];
    sh_check_code   = RP_NONE;
    sh_check_accept = 1'b0;
    sh_check_merge  = 1'b0;
    sh_check_drop   = 1'b0;
    ck_refuse       = 1'b0;
    if (st_valid_q[1]) begin
      if (st_cmd_q[1] && st_out_q[1]) begin
        sh_check_code = RP_OUTSIDE;
        ck_refuse = 1'b1;
      end else if (ck_installed) begin
        if (st_cmd_q[1] || st_mark_q[1]) begin
          sh_check_code = RP_INSTALLED;
          ck_refuse = 1'b1;
        end else begin
          sh_check_merge = 1'b1;
        end
      end else if (ck_queued) begin
        if (st_cmd_q[1]) begin
          sh_check_code = RP_QUEUED;
          ck_refuse = 1'b1;
        end else begin
          sh_check_merge = 1'b1;
        end
      end else if (ck_no_spare) begin
        sh_check_code = RP_NO_SPARE;
        ck_refuse = 1'b1;
      end else if (ck_full) begin
        if (st_cmd_q[1]) begin
          sh_check_code = RP_FULL;
          ck_refuse = 1'b1;
        end else begin
          sh_check_drop = 1'b1;
        end
      end else begin
        sh_check_accept = 1'b1;
      end
    end
  end

  // the hand-off: the offer names a pending repair with its spare, the oldest whose bank runs
  // now and ran last cycle, while none is in flight
  always_comb begin
    offer_fold  = {sk_row_of(rp_word), rp_bank};
    offer_found = 1'b0;
    offer_idx   = '0;
    for (int e = PEND_N - 1; e >= 0; e--) begin
      if (CNT_W'(e) < pend_n_q && pend_fold_q[e] == offer_fold) begin
        offer_found = 1'b1;
        offer_idx   = CNT_W'(e);
      end
    end
    ok_offer_pend = !rp_valid ||
        (offer_found && sk_bank_of(rp_word) == rp_bank && bank_run[rp_bank]);
    ok_offer_spare = !rp_valid || !offer_found ||
        rp_spare == TAG_SPARE_W'(pend_spare_q[int'(offer_idx)]);
    ok_offer_order = 1'b1;
    for (int e = 0; e < PEND_N; e++) begin
      if (rp_valid && offer_found && CNT_W'(e) < offer_idx &&
          bank_run[pend_fold_q[e][BANK_W-1:0]] && run_last_q[pend_fold_q[e][BANK_W-1:0]])
        ok_offer_order = 1'b0;
    end
    ok_offer_free = !rp_valid || !fly_valid_q;
    ok_spare_fresh = !take || (rp_spare < TAG_SPARE_W'(SPARE_ROWS) &&
                               !given_q[int'(rp_bank)*SPARE_ROWS+int'(rp_spare)]);
    ok_done_held = !rp_done_valid || fly_valid_q;
    ok_cmd_free = !cmd_valid || !cmd_held_q;
    ok_age = 1'b1;
    for (int l = 0; l < LANES; l++) begin
      if (hold_valid_q[l] && hold_age_q[l] > AGE_LIMIT) ok_age = 1'b0;
    end

    // A repair pending last cycle and now, with its bank running in both and the banks
    // unchanged, is offered unless one was in flight in either cycle. Without a hand-off last
    // cycle the entries pending then are the first ones now.
    ex_offer_due = 1'b0;
    for (int e = 0; e < PEND_N; e++) begin
      if (CNT_W'(e) + CNT_W'(accept_last_q) < pend_n_q && bank_run[pend_fold_q[e][BANK_W-1:0]])
        ex_offer_due = 1'b1;
    end
    ex_offer_due = ex_offer_due && bank_run == run_last_q && !fly_valid_q && !fly_last_q;
  end

  // A drop in cycle t is counted in t + 1, after a clear of that cycle, and read from t + 2.
  always_comb begin
    drop_n = (CNT_W + 2)'(sh_check_drop);
    for (int l = 0; l < LANES; l++) drop_n = drop_n + (CNT_W + 2)'(sh_hold_drop[l]);
    drop_sum = (rs_dropped_clr ? '0 : {1'b0, dropped_q}) + (DROP_W + 1)'(drop_last_q);
  end

  assign pend_kept = pend_n_q - CNT_W'(take && offer_found);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_valid_q  <= '0;
      hold_fold_q   <= '0;
      hold_mark_q   <= '0;
      hold_age_q    <= '0;
      cmd_held_q    <= 1'b0;
      cmd_out_q     <= 1'b0;
      cmd_fold_q    <= '0;
      last_q        <= LANE_LAST;
      st_valid_q    <= '0;
      st_cmd_q      <= '0;
      st_out_q      <= '0;
      st_mark_q     <= '0;
      st_fold_q     <= '0;
      pend_n_q      <= '0;
      pend_fold_q   <= '0;
      pend_spare_q  <= '0;
      pend_trig_q   <= '0;
      fly_valid_q   <= 1'b0;
      fly_fold_q    <= '0;
      fly_spare_q   <= '0;
      fly_trig_q    <= 1'b0;
      used_q        <= '0;
      inst_q        <= '0;
      inst_row_q    <= '0;
      given_q       <= '0;
      run_last_q    <= '0;
      accept_last_q <= 1'b0;
      fly_last_q    <= 1'b0;
      res_valid_q   <= 1'b0;
      res_code_q    <= RP_NONE;
      res_trig_q    <= 1'b0;
      res_fold_q    <= '0;
      refused_q     <= 1'b0;
      dropped_q     <= '0;
      drop_last_q   <= '0;
    end else begin
      // holders and the command
      for (int l = 0; l < LANES; l++) begin
        if (hold_new[l]) begin
          hold_valid_q[l] <= 1'b1;
          hold_fold_q[l]  <= rq_fold[l*FOLD_W+:FOLD_W];
          hold_mark_q[l]  <= rq_spare[l];
          hold_age_q[l]   <= AGE_W'(1);
        end else if (pick_oh[l]) begin
          hold_valid_q[l] <= 1'b0;
          hold_age_q[l]   <= '0;
        end else if (hold_valid_q[l]) begin
          hold_mark_q[l] <= hold_mark_q[l] || (sh_hold_merge[l] && rq_spare[l]);
          if (hold_age_q[l] != '1) hold_age_q[l] <= hold_age_q[l] + 1'b1;
        end
      end
      cmd_held_q <= cmd_valid;
      cmd_out_q  <= |(cmd_fold >> FOLD_W);
      cmd_fold_q <= cmd_fold[FOLD_W-1:0];
      if (!pick_cmd && pick_valid) last_q <= pick_lane;

      // check stages
      st_valid_q <= {st_valid_q[0], pick_valid};
      st_cmd_q   <= {st_cmd_q[0], pick_cmd};
      st_out_q   <= {st_out_q[0], pick_out};
      st_mark_q  <= {st_mark_q[0], pick_mark};
      st_fold_q  <= {st_fold_q[0], pick_fold};

      // pending set: the hand-off leaves, the accept joins at the end
      for (int e = 0; e < PEND_N; e++) begin
        if (take && offer_found && CNT_W'(e) >= offer_idx && e + 1 < PEND_N) begin
          pend_fold_q[e]  <= pend_fold_q[e+1];
          pend_spare_q[e] <= pend_spare_q[e+1];
          pend_trig_q[e]  <= pend_trig_q[e+1];
        end
        if (sh_check_accept && CNT_W'(e) == pend_kept) begin
          pend_fold_q[e]  <= ck_fold;
          pend_spare_q[e] <= ck_spare;
          pend_trig_q[e]  <= st_cmd_q[1];
        end
      end
      pend_n_q <= pend_kept + CNT_W'(sh_check_accept);

      // in flight and the record
      if (take && offer_found) begin
        fly_valid_q <= 1'b1;
        fly_fold_q  <= offer_fold;
        fly_spare_q <= pend_spare_q[int'(offer_idx)];
        fly_trig_q  <= pend_trig_q[int'(offer_idx)];
      end else if (done) begin
        fly_valid_q <= 1'b0;
      end
      // a retirement after two flagged copy reads gives its spare back and installs nothing
      if (sh_check_accept) used_q[int'(ck_bank)*SPARE_ROWS+int'(ck_spare)] <= 1'b1;
      if (done_fault) begin
        used_q[int'(fly_fold_q[BANK_W-1:0])*SPARE_ROWS+int'(fly_spare_q)]  <= 1'b0;
        given_q[int'(fly_fold_q[BANK_W-1:0])*SPARE_ROWS+int'(fly_spare_q)] <= 1'b0;
      end
      if (done && !done_fault) begin
        inst_q[int'(fly_fold_q[BANK_W-1:0])*SPARE_ROWS+int'(fly_spare_q)] <= 1'b1;
        inst_row_q[int'(fly_fold_q[BANK_W-1:0])*SPARE_ROWS+int'(fly_spare_q)] <=
            fly_fold_q[FOLD_W-1:BANK_W];
      end
      if (take && rp_spare < TAG_SPARE_W'(SPARE_ROWS))
        given_q[int'(rp_bank)*SPARE_ROWS+int'(rp_spare)] <= 1'b1;
      run_last_q <= bank_run;
      accept_last_q <= sh_check_accept;
      fly_last_q <= fly_valid_q;

      // results: the retirement, then the refusal
      if (ck_refuse) begin
        res_valid_q <= 1'b1;
        res_code_q  <= sh_check_code;
        res_trig_q  <= st_cmd_q[1];
        res_fold_q  <= ck_fold;
      end else if (done) begin
        res_valid_q <= 1'b1;
        res_code_q  <= (rp_done_outcome == RP_OUT_CLEAN) ? RP_COPIED :
            (rp_done_outcome == RP_OUT_CORR) ? RP_CORRECTED :
            (rp_done_outcome == RP_OUT_POISON) ? RP_POISONED : RP_FAULT;
        res_trig_q <= fly_trig_q;
        res_fold_q <= fly_fold_q;
      end
      refused_q   <= ck_refuse;
      drop_last_q <= drop_n;
      dropped_q   <= drop_sum[DROP_W] ? DROP_MAX : drop_sum[DROP_W-1:0];
    end
  end

  // state views
  always_comb begin
    ex_rs_valid = res_valid_q;
    ex_rs_code = res_code_q;
    ex_rs_trigger = res_trig_q;
    ex_rs_fold = res_fold_q;
    ex_rs_refused = refused_q;

    // List marks go out in the cycle of the retirement or the check. A silent merge with an
    // installed address marks the list as code 5 does, with no result, and code 9 marks nothing.
    ex_mk_valid[0] = done && !done_fault;
    ex_mk_repaired[0] = 1'b1;
    ex_mk_valid[1] = (ck_refuse && (sh_check_code == RP_INSTALLED ||
                                    sh_check_code == RP_NO_SPARE)) ||
        (sh_check_merge && ck_installed);
    ex_mk_repaired[1] = sh_check_code == RP_INSTALLED || ck_installed;
    ex_mk_fold = {ck_fold, fly_fold_q};
    ex_pend_n = pend_n_q;
    ex_inflight = fly_valid_q;
    ex_dropped = dropped_q;
    ex_busy = |hold_valid_q || cmd_held_q || |st_valid_q || pend_n_q != '0 || fly_valid_q;
    for (int b = 0; b < BANKS; b++) begin
      ex_spares_used[b*USED_W+:USED_W] = '0;
      for (int s = 0; s < SPARE_ROWS; s++)
        ex_spares_used[b*USED_W+:USED_W] += USED_W'(used_q[b*SPARE_ROWS+s]);
    end

    // a request is work for its bank from the cycle it is held to its check, and an accepted
    // one until its repair retires; a command for a row outside the build is for no bank
    ex_bank_pend = '0;
    for (int l = 0; l < LANES; l++) begin
      if (hold_valid_q[l]) ex_bank_pend[hold_fold_q[l][BANK_W-1:0]] = 1'b1;
    end
    if (cmd_held_q && !cmd_out_q) ex_bank_pend[cmd_fold_q[BANK_W-1:0]] = 1'b1;
    for (int k = 0; k < 2; k++) begin
      if (st_valid_q[k] && !(st_cmd_q[k] && st_out_q[k]))
        ex_bank_pend[st_fold_q[k][BANK_W-1:0]] = 1'b1;
    end
    for (int e = 0; e < PEND_N; e++) begin
      if (CNT_W'(e) < pend_n_q) ex_bank_pend[pend_fold_q[e][BANK_W-1:0]] = 1'b1;
    end
    if (fly_valid_q) ex_bank_pend[fly_fold_q[BANK_W-1:0]] = 1'b1;
  end

endmodule
