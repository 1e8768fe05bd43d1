module sk_repair #(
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
    rp_bank_pend,
    mk_valid,
    mk_fold,
    mk_repaired,
    rs_refused,
    rs_valid,
    rs_code,
    rs_trigger,
    rs_fold,
    rs_busy,
    rs_pend_n,
    rs_inflight,
    rs_dropped,
    rs_dropped_clr,
    rs_spares_used,
    bk_map_valid,
    bk_map_row,
    bk_map_par,
    rs_map_valid,
    rs_map_row,
    rs_map_par
);

  `include "sk_params.vh"
  `include "sk_hash.vh"
  `include "sk_spare.vh"

  // requests of a cycle: the lanes in source order, then the command
  localparam REQ_N = LANES + 1;
  localparam REQ_CMD = LANES;
  // result slots: the retirement, then the requests
  localparam MARK_N = LANES + 2;
  localparam PEND_N = REPAIR_PEND_N;
  localparam PEND_W = REPAIR_PEND_W;
  localparam CNT_W = 4;
  localparam DROP_W = 16;
  localparam [DROP_W-1:0] DROP_MAX = {DROP_W{1'b1}};
  localparam USED_W = 4;
  localparam TRIG_AUTO = 1'b0;
  localparam TRIG_CMD = 1'b1;

  input clk;
  input rst_n;

  // hard faults of the error log and the register command
  input [LANES-1:0] rq_valid;
  input [LANES*FOLD_W-1:0] rq_fold;
  input cmd_valid;
  input [RP_FOLD_W-1:0] cmd_fold;
  input cfg_repair_auto;
  input ij_unlocked;
  input [BANKS-1:0] bank_run;

  // repair offered to the rmw intake, and its retirement
  output rp_valid;
  input rp_ready;
  output [WORD_W-1:0] rp_word;
  output [BANK_W-1:0] rp_bank;
  output [TAG_SPARE_W-1:0] rp_spare;
  input rp_done_valid;
  input [RP_OUT_W-1:0] rp_done_outcome;
  output [BANKS-1:0] rp_bank_pend;

  // hard-fault list marks
  output [MARK_N-1:0] mk_valid;
  output [MARK_N*FOLD_W-1:0] mk_fold;
  output [MARK_N-1:0] mk_repaired;

  // register views
  output rs_refused;
  output rs_valid;
  output [RP_CODE_W-1:0] rs_code;
  output rs_trigger;
  output [FOLD_W-1:0] rs_fold;
  output rs_busy;
  output [CNT_W-1:0] rs_pend_n;
  output rs_inflight;
  output [DROP_W-1:0] rs_dropped;
  input rs_dropped_clr;
  output [BANKS*USED_W-1:0] rs_spares_used;

  // remap entries of every bank and their registered copy
  input [MAP_N-1:0] bk_map_valid;
  input [MAP_N*ROW_W-1:0] bk_map_row;
  input [MAP_N-1:0] bk_map_par;
  output [MAP_N-1:0] rs_map_valid;
  output [MAP_N*ROW_W-1:0] rs_map_row;
  output [MAP_N-1:0] rs_map_par;

  integer i;
  integer j;
  integer e;
  integer f;
  integer b;
  integer s;

  // spare record: reserved or installed, and the row of an installed spare
  reg [MAP_N-1:0] rec_used_q;
  reg [MAP_N-1:0] rec_installed_q;
  reg [MAP_N*ROW_W-1:0] rec_row_q;

  // pending set, with age matrix bit e*PEND_N+f set while entry e is older than entry f
  reg [PEND_N-1:0] pend_valid_q;
  reg [PEND_N*BANK_W-1:0] pend_bank_q;
  reg [PEND_N*ROW_W-1:0] pend_row_q;
  reg [PEND_N*SPARE_W-1:0] pend_spare_q;
  reg [PEND_N-1:0] pend_trigger_q;
  reg [PEND_N*PEND_N-1:0] pend_older_q;

  // registered offer to the rmw intake
  reg offer_valid_q;
  reg [PEND_W-1:0] offer_idx_q;
  reg [WORD_W-1:0] offer_word_q;
  reg [BANK_W-1:0] offer_bank_q;
  reg [SPARE_W-1:0] offer_spare_q;
  wire [FOLD_W-1:0] offer_fold = {offer_word_q[WORD_W-1:BANK_W], offer_bank_q};

  // repair in flight
  reg inflight_valid_q;
  reg [BANK_W-1:0] inflight_bank_q;
  reg [ROW_W-1:0] inflight_row_q;
  reg [SPARE_W-1:0] inflight_spare_q;
  reg inflight_trigger_q;
  wire [FOLD_W-1:0] inflight_fold = {inflight_row_q, inflight_bank_q};

  // stage r1: requests, command and configuration as registered
  reg [LANES-1:0] rq_lane_r1;
  reg rq_cmd_r1;
  reg rq_out_r1;
  reg rq_auto_r1;
  reg rq_unlocked_r1;
  reg [REQ_N*FOLD_W-1:0] rq_fold_r1;
  wire [REQ_N-1:0] rq_valid_r1;

  // r1 compares, with bit i*REQ_N+j for request i against request j
  reg [REQ_N-1:0] rq_installed_r1;
  reg [REQ_N-1:0] rq_pend_r1;
  reg [REQ_N-1:0] rq_inflight_r1;
  reg [REQ_N-1:0] rq_offer_r1;
  reg [REQ_N*REQ_N-1:0] rq_prev_r1;
  reg [REQ_N*REQ_N-1:0] rq_same_r1;
  reg [REQ_N*REQ_N-1:0] rq_bank_r1;
  reg [REQ_N*REQ_N-1:0] rq_prev_bank_r1;
  reg [REQ_N*SPARE_ROWS-1:0] rq_used_r1;
  reg [REQ_N-1:0] rq_fwd_r1;

  // stage r2, with the hand-off, retirement and accepts of the r1 cycle
  reg [REQ_N-1:0] rq_valid_r2;
  reg rq_out_r2;
  reg [REQ_N*FOLD_W-1:0] rq_fold_r2;
  reg [REQ_N-1:0] rq_installed_r2;
  reg [REQ_N-1:0] rq_pend_r2;
  reg [REQ_N-1:0] rq_inflight_r2;
  reg [REQ_N-1:0] rq_offer_r2;
  reg [REQ_N*REQ_N-1:0] rq_same_r2;
  reg [REQ_N*REQ_N-1:0] rq_bank_r2;
  reg [REQ_N*SPARE_ROWS-1:0] rq_used_r2;
  reg [REQ_N-1:0] rq_fwd_r2;
  reg rq_take_r2;
  reg rq_done_r2;

  // r2 checks
  reg [REQ_N-1:0] ck_installed_prior;
  reg [REQ_N-1:0] ck_installed;
  reg [REQ_N-1:0] ck_queued;
  reg [REQ_N-1:0] ck_candidate;
  reg [REQ_N-1:0] ck_spare_ok;
  reg [REQ_N*SPARE_W-1:0] ck_spare;
  reg [REQ_N-1:0] ck_fit;
  reg [REQ_N-1:0] ck_slot_ok;
  reg [REQ_N-1:0] ck_accept;
  reg [REQ_N-1:0] ck_merge;
  reg [REQ_N-1:0] ck_no_spare;
  reg [REQ_N-1:0] ck_full;
  reg [REQ_N-1:0] ck_refuse;
  reg [REQ_N*RP_CODE_W-1:0] ck_code;
  reg [REQ_N-1:0] ck_drop;
  reg [CNT_W-1:0] ck_count;
  reg [SPARE_ROWS-1:0] ck_used;
  reg [CNT_W-1:0] ck_free;
  reg [CNT_W-1:0] ck_fit_n;
  reg [REQ_N*CNT_W-1:0] ck_fit_pre;
  reg [PEND_N*CNT_W-1:0] pend_rank;
  wire [CNT_W-1:0] pend_free;
  reg [REQ_N-1:0] ck_repeat_accept;
  reg [REQ_N-1:0] ck_last;
  reg [REQ_N-1:0] ck_spent;
  reg ck_live;

  // next state
  wire done;
  wire take;
  reg [MAP_N-1:0] rec_used_d;
  reg [MAP_N-1:0] rec_installed_d;
  reg [PEND_N-1:0] pend_new;
  reg [PEND_N-1:0] pend_valid_d;
  reg [PEND_N*BANK_W-1:0] pend_bank_d;
  reg [PEND_N*ROW_W-1:0] pend_row_d;
  reg [PEND_N*SPARE_W-1:0] pend_spare_d;
  reg [PEND_N-1:0] pend_trigger_d;
  reg [PEND_N*PEND_N-1:0] pend_older_d;
  wire inflight_d;
  reg [BANKS-1:0] bank_pend_d;

  // pick of the oldest pending repair whose bank runs
  reg [PEND_N-1:0] pick_candidate;
  reg [PEND_N-1:0] pick_oh;
  reg [PEND_W-1:0] pick_idx;
  reg [BANK_W-1:0] pick_bank;
  reg [ROW_W-1:0] pick_row;
  reg [SPARE_W-1:0] pick_spare;

  // results of the cycle
  reg res_valid;
  reg [RP_CODE_W-1:0] res_code;
  reg res_trigger;
  reg [FOLD_W-1:0] res_fold;
  reg [MARK_N-1:0] mk_valid_d;
  reg [MARK_N*FOLD_W-1:0] mk_fold_d;
  reg [MARK_N-1:0] mk_repaired_d;
  reg [CNT_W-1:0] drop_n;
  reg [CNT_W-1:0] pend_n_d;
  reg [CNT_W-1:0] pend_n_accept;
  reg [BANKS*USED_W-1:0] used_n_d;

  // output registers
  reg [BANKS-1:0] bank_pend_q;
  reg [MARK_N-1:0] mk_valid_q;
  reg [MARK_N*FOLD_W-1:0] mk_fold_q;
  reg [MARK_N-1:0] mk_repaired_q;
  reg rs_refused_q;
  reg rs_valid_q;
  reg [RP_CODE_W-1:0] rs_code_q;
  reg rs_trigger_q;
  reg [FOLD_W-1:0] rs_fold_q;
  reg rs_busy_q;
  reg [CNT_W-1:0] pend_n_q;
  reg [CNT_W-1:0] drop_n_q;
  reg [DROP_W-1:0] rs_dropped_q;
  reg [BANKS*USED_W-1:0] rs_spares_used_q;
  reg [MAP_N-1:0] rs_map_valid_q;
  reg [MAP_N*ROW_W-1:0] rs_map_row_q;
  reg [MAP_N-1:0] rs_map_par_q;

  // record index of a bank's spare
  function automatic integer rp_map_idx;
    input [BANK_W-1:0] bank;
    input [SPARE_W-1:0] spare;
    begin
      rp_map_idx = bank * SPARE_ROWS + {{(32 - SPARE_W) {1'b0}}, spare};
    end
  endfunction

  // index of the k-th clear bit of a vector, counted from bit 0
  function automatic [SPARE_W-1:0] rp_nth_spare;
    input [SPARE_ROWS-1:0] used;
    input [CNT_W-1:0] k;
    reg [CNT_W-1:0] seen;
    integer n;
    begin
      rp_nth_spare = {SPARE_W{1'b0}};
      seen = {CNT_W{1'b0}};
      for (n = 0; n < SPARE_ROWS; n = n + 1) begin
        if (!used[n]) begin
          if (seen == k) rp_nth_spare = n[SPARE_W-1:0];
          seen = seen + 1'b1;
        end
      end
    end
  endfunction

  function automatic [CNT_W-1:0] rp_count_spares;
    input [SPARE_ROWS-1:0] vec;
    integer n;
    begin
      rp_count_spares = {CNT_W{1'b0}};
      for (n = 0; n < SPARE_ROWS; n = n + 1) begin
        rp_count_spares = rp_count_spares + {{(CNT_W - 1) {1'b0}}, vec[n]};
      end
    end
  endfunction

  // stage r1 registers: the lanes are kept apart from the enables, which are applied after
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rq_lane_r1     <= {LANES{1'b0}};
      rq_cmd_r1      <= 1'b0;
      rq_out_r1      <= 1'b0;
      rq_auto_r1     <= 1'b0;
      rq_unlocked_r1 <= 1'b0;
    end else begin
      rq_lane_r1     <= rq_valid;
      rq_cmd_r1      <= cmd_valid;
      rq_out_r1      <= |(cmd_fold >> FOLD_W);
      rq_auto_r1     <= cfg_repair_auto;
      rq_unlocked_r1 <= ij_unlocked;
    end
  end

  always @(posedge clk) begin
    rq_fold_r1 <= {cmd_fold[FOLD_W-1:0], rq_fold};
  end

  assign rq_valid_r1 = {rq_cmd_r1, rq_lane_r1 & {LANES{rq_auto_r1 & ~rq_unlocked_r1}}};

  // r1 compares with the record of the request's bank, the pending set, the repair in flight,
  // the offer, the requests now in r2 and the earlier requests of the cycle
  always @* begin
    for (i = 0; i < REQ_N; i = i + 1) begin
      rq_installed_r1[i] = 1'b0;
      for (s = 0; s < SPARE_ROWS; s = s + 1) begin
        if (rec_installed_q[rq_fold_r1[i*FOLD_W+:BANK_W]*SPARE_ROWS+s] &&
            rec_row_q[(rq_fold_r1[i*FOLD_W+:BANK_W]*SPARE_ROWS+s)*ROW_W+:ROW_W] ==
            rq_fold_r1[i*FOLD_W+BANK_W+:ROW_W])
          rq_installed_r1[i] = 1'b1;
      end
      rq_pend_r1[i] = 1'b0;
      for (e = 0; e < PEND_N; e = e + 1) begin
        if (pend_valid_q[e] &&
            {pend_row_q[e*ROW_W+:ROW_W], pend_bank_q[e*BANK_W+:BANK_W]} ==
            rq_fold_r1[i*FOLD_W+:FOLD_W])
          rq_pend_r1[i] = 1'b1;
      end
      rq_inflight_r1[i] = inflight_valid_q && inflight_fold == rq_fold_r1[i*FOLD_W+:FOLD_W];
      rq_offer_r1[i] = offer_fold == rq_fold_r1[i*FOLD_W+:FOLD_W];
      for (j = 0; j < REQ_N; j = j + 1) begin
        rq_prev_r1[i*REQ_N+j] = rq_fold_r2[j*FOLD_W+:FOLD_W] == rq_fold_r1[i*FOLD_W+:FOLD_W];
        rq_prev_bank_r1[i*REQ_N+j] =
            rq_fold_r2[j*FOLD_W+:BANK_W] == rq_fold_r1[i*FOLD_W+:BANK_W];
        rq_same_r1[i*REQ_N+j] = j < i && rq_valid_r1[j] &&
            rq_fold_r1[j*FOLD_W+:FOLD_W] == rq_fold_r1[i*FOLD_W+:FOLD_W];
        rq_bank_r1[i*REQ_N+j] = j < i &&
            rq_fold_r1[j*FOLD_W+:BANK_W] == rq_fold_r1[i*FOLD_W+:BANK_W];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rq_valid_r2 <= {REQ_N{1'b0}};
      rq_out_r2 <= 1'b0;
      rq_installed_r2 <= {REQ_N{1'b0}};
      rq_pend_r2 <= {REQ_N{1'b0}};
      rq_inflight_r2 <= {REQ_N{1'b0}};
      rq_offer_r2 <= {REQ_N{1'b0}};
      rq_same_r2 <= {REQ_N * REQ_N{1'b0}};
      rq_bank_r2 <= {REQ_N * REQ_N{1'b0}};
      rq_fwd_r2 <= {REQ_N{1'b0}};
      rq_take_r2 <= 1'b0;
      rq_done_r2 <= 1'b0;
    end else begin
      rq_valid_r2 <= rq_valid_r1;
      rq_out_r2 <= rq_out_r1;
      rq_installed_r2 <= rq_installed_r1;
      rq_pend_r2 <= rq_pend_r1;
      rq_inflight_r2 <= rq_inflight_r1;
      rq_offer_r2 <= rq_offer_r1;
      rq_same_r2 <= rq_same_r1;
      rq_bank_r2 <= rq_bank_r1;
      rq_fwd_r2 <= rq_fwd_r1;
      rq_take_r2 <= take;
      rq_done_r2 <= done;
    end
  end

  always @(posedge clk) begin
    rq_fold_r2 <= rq_fold_r1;
    rq_used_r2 <= rq_used_r1;
  end

  assign take = rp_valid & rp_ready;
  assign done = rp_done_valid & inflight_valid_q;

  // Stage r2 checks in source order. The r1 compares are brought up to this cycle: a repair
  // that retired in the r1 cycle or retires now is installed, the offer taken in the r1 cycle
  // is in flight, and the accepts of the r1 cycle are pending and hold their spares (both
  // forwarded at the end of the r1 cycle). A retirement of this cycle only turns a hit on the
  // repair in flight from queued into installed, so it stays off the accept path.
  always @* begin
    for (i = 0; i < REQ_N; i = i + 1) begin
      ck_installed_prior[i] = rq_installed_r2[i] || (rq_inflight_r2[i] && rq_done_r2);
      ck_installed[i] = ck_installed_prior[i] ||
          (done && (rq_take_r2 ? rq_offer_r2[i] : rq_inflight_r2[i] && !rq_done_r2));
      ck_queued[i] = rq_pend_r2[i] || (rq_inflight_r2[i] && !rq_done_r2) || rq_fwd_r2[i];
      ck_candidate[i] = rq_valid_r2[i] && !(i == REQ_CMD && rq_out_r2) &&
          !ck_installed_prior[i] && !ck_queued[i] && !(|rq_same_r2[i*REQ_N+:REQ_N]);
    end

    // A candidate is the first request of its address in the cycle, so the spares and slots
    // that earlier requests take are counted over candidates alone, without a serial chain:
    // the first free spares of a bank go to its first candidates, and the first free slots to
    // the first candidates that got a spare. The free counts come from the state, so only
    // the counts of earlier candidates are on the path.
    for (i = 0; i < REQ_N; i = i + 1) begin
      ck_count = {CNT_W{1'b0}};
      for (j = 0; j < i; j = j + 1) begin
        ck_count = ck_count + {{(CNT_W - 1) {1'b0}}, ck_candidate[j] & rq_bank_r2[i*REQ_N+j]};
      end
      ck_used = rq_used_r2[i*SPARE_ROWS+:SPARE_ROWS];
      ck_free = SPARE_ROWS[CNT_W-1:0] - rp_count_spares(ck_used);
      ck_spare_ok[i] = ck_count < ck_free;
      ck_last[i] = ck_count + 1'b1 == ck_free;
      ck_spent[i] = ck_free == {CNT_W{1'b0}};
      ck_spare[i*SPARE_W+:SPARE_W] = rp_nth_spare(ck_used, ck_count);
      ck_fit[i] = ck_candidate[i] & ck_spare_ok[i];
    end
    ck_fit_n = {CNT_W{1'b0}};
    for (i = 0; i < REQ_N; i = i + 1) begin
      ck_slot_ok[i] = ck_fit_n < pend_free;
      ck_fit_pre[i*CNT_W+:CNT_W] = ck_fit_n;
      ck_accept[i] = ck_fit[i] & ck_slot_ok[i];
      ck_fit_n = ck_fit_n + {{(CNT_W - 1) {1'b0}}, ck_fit[i]};
    end

    // The refusal reason counts only the spares that accepts took: the bank is out of spares
    // when an earlier accept of the cycle took its last one. A later request of an address
    // merges with an accepted first one and otherwise shares its reason.
    for (i = 0; i < REQ_N; i = i + 1) begin
      ck_repeat_accept[i] = 1'b0;
      for (j = 0; j < i; j = j + 1) begin
        ck_repeat_accept[i] = ck_repeat_accept[i] | (rq_same_r2[i*REQ_N+j] & ck_accept[j]);
        ck_spent[i] = ck_spent[i] | (rq_bank_r2[i*REQ_N+j] & ck_accept[j] & ck_last[j]);
      end
      ck_live = rq_valid_r2[i] && !(i == REQ_CMD && rq_out_r2) && !ck_installed[i];
      ck_merge[i] = ck_live && (ck_queued[i] || ck_repeat_accept[i]);
      ck_no_spare[i] = ck_live && !ck_merge[i] && ck_spent[i];
      ck_full[i] = ck_live && !ck_merge[i] && !ck_spent[i] && !ck_accept[i];
    end

    // outcome codes; an automatic request records only codes 5 and 7
    for (i = 0; i < REQ_N; i = i + 1) begin
      if (i == REQ_CMD && rq_out_r2) ck_code[i*RP_CODE_W+:RP_CODE_W] = RP_OUTSIDE;
      else if (ck_installed[i]) ck_code[i*RP_CODE_W+:RP_CODE_W] = RP_INSTALLED;
      else if (ck_merge[i]) ck_code[i*RP_CODE_W+:RP_CODE_W] = RP_QUEUED;
      else if (ck_no_spare[i]) ck_code[i*RP_CODE_W+:RP_CODE_W] = RP_NO_SPARE;
      else if (ck_full[i]) ck_code[i*RP_CODE_W+:RP_CODE_W] = RP_FULL;
      else ck_code[i*RP_CODE_W+:RP_CODE_W] = RP_NONE;
      if (i == REQ_CMD) begin
        ck_refuse[i] = rq_valid_r2[i] && !ck_accept[i];
        ck_drop[i]   = 1'b0;
      end else begin
        ck_refuse[i] = rq_valid_r2[i] && (ck_installed[i] || ck_no_spare[i]);
        ck_drop[i]   = ck_full[i];
      end
    end
  end

  // The accepts of this cycle are forwarded to the requests in r1 as registered inputs of their
  // checks, which keeps them off the start of the next check: an address accepted now is
  // pending, and the bank's used spares read from the record gain the spares taken now.
  always @* begin
    for (i = 0; i < REQ_N; i = i + 1) begin
      rq_fwd_r1[i] = |(rq_prev_r1[i*REQ_N+:REQ_N] & ck_accept);
      rq_used_r1[i*SPARE_ROWS+:SPARE_ROWS] =
          rec_used_q[rq_fold_r1[i*FOLD_W+:BANK_W]*SPARE_ROWS+:SPARE_ROWS];
      for (j = 0; j < REQ_N; j = j + 1) begin
        for (s = 0; s < SPARE_ROWS; s = s + 1) begin
          if (ck_accept[j] && rq_prev_bank_r1[i*REQ_N+j] &&
              ck_spare[j*SPARE_W+:SPARE_W] == s[SPARE_W-1:0])
            rq_used_r1[i*SPARE_ROWS+s] = 1'b1;
        end
      end
    end
  end

  // record: accepts reserve their spares, a retirement installs
  always @* begin
    rec_used_d = rec_used_q;
    rec_installed_d = rec_installed_q;
    for (i = 0; i < REQ_N; i = i + 1) begin
      if (ck_accept[i])
        rec_used_d[rp_map_idx(rq_fold_r2[i*FOLD_W+:BANK_W], ck_spare[i*SPARE_W+:SPARE_W])] = 1'b1;
    end
    if (done) rec_installed_d[rp_map_idx(inflight_bank_q, inflight_spare_q)] = 1'b1;
    for (b = 0; b < BANKS; b = b + 1) begin
      used_n_d[b*USED_W+:USED_W] = rp_count_spares(rec_used_d[b*SPARE_ROWS+:SPARE_ROWS]);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_used_q <= {MAP_N{1'b0}};
      rec_installed_q <= {MAP_N{1'b0}};
    end else begin
      rec_used_q <= rec_used_d;
      rec_installed_q <= rec_installed_d;
    end
  end

  // the row is read only once the spare is installed
  always @(posedge clk) begin
    if (done)
      rec_row_q[rp_map_idx(inflight_bank_q, inflight_spare_q)*ROW_W+:ROW_W] <= inflight_row_q;
  end

  // Pending set: accepts fill the free slots in slot order, so a lower slot written in the same
  // cycle holds an earlier request. The free slot of rank k among the free slots takes the fit
  // with k earlier fits, which is an accept, since the free slots number pend_free. The slot
  // side thus waits only for the fit counts. The entry offered is freed when the intake takes
  // it.
  always @* begin
    for (e = 0; e < PEND_N; e = e + 1) begin
      pend_rank[e*CNT_W+:CNT_W] = {CNT_W{1'b0}};
      for (f = 0; f < e; f = f + 1) begin
        pend_rank[e*CNT_W+:CNT_W] = pend_rank[e*CNT_W+:CNT_W] +
            {{(CNT_W - 1) {1'b0}}, ~pend_valid_q[f]};
      end
    end
    pend_new       = {PEND_N{1'b0}};
    pend_bank_d    = pend_bank_q;
    pend_row_d     = pend_row_q;
    pend_spare_d   = pend_spare_q;
    pend_trigger_d = pend_trigger_q;
    for (e = 0; e < PEND_N; e = e + 1) begin
      for (i = 0; i < REQ_N; i = i + 1) begin
        if (!pend_valid_q[e] && ck_fit[i] &&
            ck_fit_pre[i*CNT_W+:CNT_W] == pend_rank[e*CNT_W+:CNT_W]) begin
          pend_new[e] = 1'b1;
          pend_bank_d[e*BANK_W+:BANK_W] = rq_fold_r2[i*FOLD_W+:BANK_W];
          pend_row_d[e*ROW_W+:ROW_W] = rq_fold_r2[i*FOLD_W+BANK_W+:ROW_W];
          pend_spare_d[e*SPARE_W+:SPARE_W] = ck_spare[i*SPARE_W+:SPARE_W];
          pend_trigger_d[e] = (i == REQ_CMD) ? TRIG_CMD : TRIG_AUTO;
        end
      end
    end
    pend_valid_d = pend_valid_q | pend_new;
    if (take) pend_valid_d[offer_idx_q] = 1'b0;
    pend_older_d = pend_older_q;
    for (e = 0; e < PEND_N; e = e + 1) begin
      for (f = 0; f < PEND_N; f = f + 1) begin
        if (pend_new[e]) pend_older_d[e*PEND_N+f] = pend_new[f] && e < f;
        else if (pend_new[f]) pend_older_d[e*PEND_N+f] = 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_valid_q <= {PEND_N{1'b0}};
      pend_older_q <= {PEND_N * PEND_N{1'b0}};
    end else begin
      pend_valid_q <= pend_valid_d;
      pend_older_q <= pend_older_d;
    end
  end

  always @(posedge clk) begin
    pend_bank_q <= pend_bank_d;
    pend_row_q <= pend_row_d;
    pend_spare_q <= pend_spare_d;
    pend_trigger_q <= pend_trigger_d;
  end

  // oldest pending repair whose bank runs, offered from the next cycle while none is in flight
  always @* begin
    for (e = 0; e < PEND_N; e = e + 1) begin
      pick_candidate[e] = pend_valid_q[e] & bank_run[pend_bank_q[e*BANK_W+:BANK_W]];
    end
    for (e = 0; e < PEND_N; e = e + 1) begin
      pick_oh[e] = pick_candidate[e];
      for (f = 0; f < PEND_N; f = f + 1) begin
        if (f != e && pick_candidate[f] && pend_older_q[f*PEND_N+e]) pick_oh[e] = 1'b0;
      end
    end
    pick_idx   = {PEND_W{1'b0}};
    pick_bank  = {BANK_W{1'b0}};
    pick_row   = {ROW_W{1'b0}};
    pick_spare = {SPARE_W{1'b0}};
    for (e = 0; e < PEND_N; e = e + 1) begin
      if (pick_oh[e]) begin
        pick_idx   = pick_idx | e[PEND_W-1:0];
        pick_bank  = pick_bank | pend_bank_q[e*BANK_W+:BANK_W];
        pick_row   = pick_row | pend_row_q[e*ROW_W+:ROW_W];
        pick_spare = pick_spare | pend_spare_q[e*SPARE_W+:SPARE_W];
      end
    end
  end

  assign inflight_d = (inflight_valid_q & ~done) | take;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_valid_q    <= 1'b0;
      inflight_valid_q <= 1'b0;
    end else begin
      offer_valid_q    <= |pick_candidate & ~inflight_d;
      inflight_valid_q <= inflight_d;
    end
  end

  always @(posedge clk) begin
    offer_idx_q   <= pick_idx;
    offer_word_q  <= sk_word_of_fold({pick_row, pick_bank});
    offer_bank_q  <= pick_bank;
    offer_spare_q <= pick_spare;
    if (take) begin
      inflight_bank_q <= offer_bank_q;
      inflight_row_q <= offer_word_q[WORD_W-1:BANK_W];
      inflight_spare_q <= offer_spare_q;
      inflight_trigger_q <= pend_trigger_q[offer_idx_q];
    end
  end

  // the offer is withdrawn while its bank does not run
  assign rp_valid  = offer_valid_q & bank_run[offer_bank_q];
  assign rp_word   = offer_word_q;
  assign rp_bank   = offer_bank_q;
  assign rp_spare  = {{(TAG_SPARE_W - SPARE_W) {1'b0}}, offer_spare_q};

  // Pending count and banks with a repair pending or in flight, from the kept entries and the
  // accepts rather than through the slot writes. The accepts are the first fits up to the free
  // slots.
  assign pend_free = PEND_N[CNT_W-1:0] - pend_n_q;

  always @* begin
    pend_n_accept = (ck_fit_n < pend_free) ? ck_fit_n : pend_free;
    pend_n_d = pend_n_q + pend_n_accept - {{(CNT_W - 1) {1'b0}}, take};
    bank_pend_d = {BANKS{1'b0}};
    for (e = 0; e < PEND_N; e = e + 1) begin
      if (pend_valid_q[e] && !(take && offer_idx_q == e[PEND_W-1:0]))
        bank_pend_d[pend_bank_q[e*BANK_W+:BANK_W]] = 1'b1;
    end
    for (i = 0; i < REQ_N; i = i + 1) begin
      if (ck_accept[i]) bank_pend_d[rq_fold_r2[i*FOLD_W+:BANK_W]] = 1'b1;
    end
    if (take) bank_pend_d[offer_bank_q] = 1'b1;
    else if (inflight_valid_q && !done) bank_pend_d[inflight_bank_q] = 1'b1;
  end

  // Results of the cycle in order: the retirement, then refusals in check order. Marks go out
  // for every result of codes 1, 2, 3 and 5 (repaired) and 7 (refused).
  always @* begin
    res_valid = done;
    res_code  = RP_COPIED + {{(RP_CODE_W - RP_OUT_W) {1'b0}}, rp_done_outcome};
    if (rp_done_outcome > RP_OUT_POISON) res_code = RP_POISONED;
    res_trigger = inflight_trigger_q;
    res_fold = inflight_fold;
    mk_valid_d = {MARK_N{1'b0}};
    mk_repaired_d = {MARK_N{1'b0}};
    mk_valid_d[0] = done;
    mk_repaired_d[0] = 1'b1;
    mk_fold_d[0+:FOLD_W] = inflight_fold;
    drop_n = {CNT_W{1'b0}};
    for (i = 0; i < REQ_N; i = i + 1) begin
      if (ck_refuse[i]) begin
        res_valid = 1'b1;
        res_code = ck_code[i*RP_CODE_W+:RP_CODE_W];
        res_trigger = (i == REQ_CMD) ? TRIG_CMD : TRIG_AUTO;
        res_fold = rq_fold_r2[i*FOLD_W+:FOLD_W];
      end
      mk_valid_d[i+1] = rq_valid_r2[i] && (ck_code[i*RP_CODE_W+:RP_CODE_W] == RP_INSTALLED ||
          ck_code[i*RP_CODE_W+:RP_CODE_W] == RP_NO_SPARE);
      mk_repaired_d[i+1] = rq_valid_r2[i] && ck_code[i*RP_CODE_W+:RP_CODE_W] == RP_INSTALLED;
      mk_fold_d[(i+1)*FOLD_W+:FOLD_W] = rq_fold_r2[i*FOLD_W+:FOLD_W];
      drop_n = drop_n + {{(CNT_W - 1) {1'b0}}, ck_drop[i]};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_pend_q      <= {BANKS{1'b0}};
      mk_valid_q       <= {MARK_N{1'b0}};
      mk_repaired_q    <= {MARK_N{1'b0}};
      rs_refused_q     <= 1'b0;
      rs_valid_q       <= 1'b0;
      rs_code_q        <= RP_NONE;
      rs_trigger_q     <= TRIG_AUTO;
      rs_fold_q        <= {FOLD_W{1'b0}};
      rs_busy_q        <= 1'b0;
      pend_n_q         <= {CNT_W{1'b0}};
      drop_n_q         <= {CNT_W{1'b0}};
      rs_dropped_q     <= {DROP_W{1'b0}};
      rs_spares_used_q <= {BANKS * USED_W{1'b0}};
      rs_map_valid_q   <= {MAP_N{1'b0}};
      rs_map_row_q     <= {MAP_N * ROW_W{1'b0}};
      rs_map_par_q     <= {MAP_N{1'b0}};
    end else begin
      bank_pend_q   <= bank_pend_d;
      mk_valid_q    <= mk_valid_d;
      mk_repaired_q <= mk_repaired_d;
      rs_refused_q  <= |ck_refuse;
      if (res_valid) begin
        rs_valid_q   <= 1'b1;
        rs_code_q    <= res_code;
        rs_trigger_q <= res_trigger;
        rs_fold_q    <= res_fold;
      end
      // an entry taken from the pending set is in flight, so the kept set needs no update
      rs_busy_q <= cmd_valid || (|rq_valid && cfg_repair_auto && !ij_unlocked) || |rq_valid_r1 ||
          |pend_valid_q || |ck_accept || inflight_d;
      pend_n_q <= pend_n_d;
      // drops are added in the cycle after their check, and a clear keeps the drops it meets
      drop_n_q <= drop_n;
      if (rs_dropped_clr) rs_dropped_q <= {{(DROP_W - CNT_W) {1'b0}}, drop_n_q};
      else if (rs_dropped_q > DROP_MAX - {{(DROP_W - CNT_W) {1'b0}}, drop_n_q})
        rs_dropped_q <= DROP_MAX;
      else rs_dropped_q <= rs_dropped_q + {{(DROP_W - CNT_W) {1'b0}}, drop_n_q};
      rs_spares_used_q <= used_n_d;
      rs_map_valid_q   <= bk_map_valid;
      rs_map_row_q     <= bk_map_row;
      rs_map_par_q     <= bk_map_par;
    end
  end

  // mark addresses are read only with their valid bit
  always @(posedge clk) begin
    mk_fold_q <= mk_fold_d;
  end

  assign rp_bank_pend   = bank_pend_q;
  assign mk_valid       = mk_valid_q;
  assign mk_fold        = mk_fold_q;
  assign mk_repaired    = mk_repaired_q;
  assign rs_refused     = rs_refused_q;
  assign rs_valid       = rs_valid_q;
  assign rs_code        = rs_code_q;
  assign rs_trigger     = rs_trigger_q;
  assign rs_fold        = rs_fold_q;
  assign rs_busy        = rs_busy_q;
  assign rs_pend_n      = pend_n_q;
  assign rs_inflight    = inflight_valid_q;
  assign rs_dropped     = rs_dropped_q;
  assign rs_spares_used = rs_spares_used_q;
  assign rs_map_valid   = rs_map_valid_q;
  assign rs_map_row     = rs_map_row_q;
  assign rs_map_par     = rs_map_par_q;

endmodule
