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

  // list mark ports: the retirement, then the check
  localparam MARK_N = 2;
  localparam MARK_DONE = 0;
  localparam MARK_CHECK = 1;
  localparam PEND_N = REPAIR_PEND_N;
  localparam PEND_W = REPAIR_PEND_W;
  localparam CNT_W = 4;
  localparam DROP_W = 16;
  localparam [DROP_W-1:0] DROP_MAX = {DROP_W{1'b1}};
  // holder drops and the check drop of one cycle
  localparam DROPN_W = $clog2(LANES + 2);
  localparam USED_W = 4;
  localparam TRIG_AUTO = 1'b0;
  localparam TRIG_CMD = 1'b1;

  input clk;
  input rst_n;

  // hard faults of the error log and the register command
  input [LANES-1:0] rq_valid;
  input [LANES*FOLD_W-1:0] rq_fold;
  input [LANES-1:0] rq_spare;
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

  integer l;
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
  reg [CNT_W-1:0] pend_n;

  // registered offer to the rmw intake
  reg offer_valid_q;
  reg [PEND_W-1:0] offer_idx_q;
  reg [WORD_W-1:0] offer_word_q;
  reg [BANK_W-1:0] offer_bank_q;
  reg [SPARE_W-1:0] offer_spare_q;

  // repair in flight
  reg inflight_valid_q;
  reg [BANK_W-1:0] inflight_bank_q;
  reg [ROW_W-1:0] inflight_row_q;
  reg [SPARE_W-1:0] inflight_spare_q;
  reg inflight_trigger_q;
  wire [FOLD_W-1:0] inflight_fold = {inflight_row_q, inflight_bank_q};

  // lane holders, round-robin mask of the lanes after the one picked last, command holder
  reg [LANES-1:0] hold_valid_q;
  reg [LANES*FOLD_W-1:0] hold_fold_q;
  reg [LANES-1:0] hold_spare_q;
  reg [LANES-1:0] hold_after_q;
  reg cmd_hold_q;
  reg cmd_out_q;
  reg [FOLD_W-1:0] cmd_fold_q;

  // hard faults of this cycle at their holders
  wire [LANES-1:0] hf_valid;
  reg [LANES-1:0] hf_same;
  reg [LANES-1:0] hf_hold;
  reg [LANES-1:0] hf_drop;
  reg [LANES-1:0] hold_valid_d;
  wire cmd_out;

  // pick
  wire [LANES-1:0] pick_after;
  reg [LANES-1:0] pick_lane;
  wire pick_valid;
  reg [FOLD_W-1:0] pick_fold;
  reg pick_spare;
  reg [LANES-1:0] pick_above;

  // stage one: the picked request
  reg rq_valid_s1;
  reg rq_cmd_s1;
  reg rq_out_s1;
  reg [FOLD_W-1:0] rq_fold_s1;
  reg rq_spare_s1;
  wire [BANK_W-1:0] rq_bank_s1 = rq_fold_s1[BANK_W-1:0];
  wire [ROW_W-1:0] rq_row_s1 = rq_fold_s1[FOLD_W-1:BANK_W];

  // stage one compares
  reg ck_installed_s1;
  reg ck_pend_s1;
  wire ck_inflight_s1;
  wire ck_prev_fold_s1;
  wire ck_prev_bank_s1;
  wire ck_fault_bank_s1;
  reg [SPARE_ROWS-1:0] ck_used_s1;

  // stage two: the check, with the accept, hand-off and retirement of stage one's cycle applied
  reg rq_valid_s2;
  reg rq_cmd_s2;
  reg rq_out_s2;
  reg [FOLD_W-1:0] rq_fold_s2;
  reg rq_spare_s2;
  reg rq_installed_s2;
  reg rq_queued_s2;
  reg [SPARE_ROWS-1:0] rq_used_s2;
  wire [BANK_W-1:0] rq_bank_s2 = rq_fold_s2[BANK_W-1:0];

  // check outcome
  wire ck_live;
  wire ck_installed;
  wire ck_no_spare;
  wire ck_full;
  wire ck_accept;
  wire ck_refuse;
  wire ck_drop;
  reg [RP_CODE_W-1:0] ck_code;
  reg [SPARE_W-1:0] ck_spare;
  reg [PEND_N-1:0] ck_slot;

  // next state
  wire done;
  wire done_fault;
  wire done_installs;
  wire take;
  wire inflight_d;
  reg [MAP_N-1:0] rec_used_d;
  reg [PEND_N-1:0] pend_valid_d;
  reg [PEND_N*PEND_N-1:0] pend_older_d;
  reg [BANKS-1:0] bank_pend_d;
  reg [BANKS*USED_W-1:0] used_n_d;
  reg [DROPN_W-1:0] drop_n;
  wire busy_d;

  // pick of the oldest pending repair whose bank runs
  reg [PEND_N-1:0] offer_candidate;
  wire [PEND_N-1:0] offer_oh;
  reg [PEND_W-1:0] offer_idx;
  reg [BANK_W-1:0] offer_bank;
  reg [ROW_W-1:0] offer_row;
  reg [SPARE_W-1:0] offer_spare;
  wire offer_new;

  // results of the cycle
  reg res_valid;
  reg [RP_CODE_W-1:0] res_code;
  reg res_trigger;
  reg [FOLD_W-1:0] res_fold;
  wire [RP_CODE_W-1:0] done_code;

  // output registers
  reg [BANKS-1:0] bank_pend_q;
  reg rs_refused_q;
  reg rs_valid_q;
  reg [RP_CODE_W-1:0] rs_code_q;
  reg rs_trigger_q;
  reg [FOLD_W-1:0] rs_fold_q;
  reg rs_busy_q;
  reg [DROPN_W-1:0] drop_n_q;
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

  function automatic [BANKS-1:0] rp_bank_oh;
    input [BANK_W-1:0] bank;
    integer n;
    begin
      for (n = 0; n < BANKS; n = n + 1) begin
        rp_bank_oh[n] = bank == n[BANK_W-1:0];
      end
    end
  endfunction

  assign take = rp_valid & rp_ready;
  assign done = rp_done_valid & inflight_valid_q;

  // a copy read flagged twice by the decoder comparator installs nothing and frees its spare
  assign done_fault = done && rp_done_outcome == RP_OUT_FAULT;
  assign done_installs = done && !done_fault;

  // hard faults meet their holders: merge, hold or drop, with AUTO and the lock of this cycle
  assign hf_valid = rq_valid & {LANES{cfg_repair_auto & ~ij_unlocked}};

  always @* begin
    for (l = 0; l < LANES; l = l + 1) begin
      hf_same[l] = hold_valid_q[l] && hold_fold_q[l*FOLD_W+:FOLD_W] == rq_fold[l*FOLD_W+:FOLD_W];
      hf_hold[l] = hf_valid[l] && !hf_same[l] && (!hold_valid_q[l] || pick_lane[l]);
      hf_drop[l] = hf_valid[l] && !hf_same[l] && hold_valid_q[l] && !pick_lane[l];
      hold_valid_d[l] = hf_hold[l] || (hold_valid_q[l] && !pick_lane[l]);
    end
  end

  assign cmd_out = |(cmd_fold >> FOLD_W);

  // pick: the command first, then the first lane after the one picked last, wrapping around
  assign pick_after = hold_valid_q & hold_after_q;
  assign pick_valid = cmd_hold_q || |hold_valid_q;

  always @* begin
    pick_lane  = {LANES{1'b0}};
    pick_above = {LANES{1'b0}};
    if (!cmd_hold_q) begin
      for (l = LANES - 1; l >= 0; l = l - 1) begin
        if (pick_after != {LANES{1'b0}} ? pick_after[l] : hold_valid_q[l]) begin
          pick_lane = {LANES{1'b0}};
          pick_lane[l] = 1'b1;
        end
      end
    end
    for (l = 1; l < LANES; l = l + 1) begin
      pick_above[l] = pick_above[l-1] | pick_lane[l-1];
    end
  end

  always @* begin
    pick_fold  = cmd_fold_q;
    pick_spare = 1'b0;
    if (!cmd_hold_q) begin
      pick_fold = {FOLD_W{1'b0}};
      for (l = 0; l < LANES; l = l + 1) begin
        if (pick_lane[l]) begin
          pick_fold  = pick_fold | hold_fold_q[l*FOLD_W+:FOLD_W];
          pick_spare = hold_spare_q[l] | (hf_valid[l] & hf_same[l] & rq_spare[l]);
        end
      end
    end
  end

  // holders; APB writes are at least two cycles apart, so the command holder is always picked
  // in the cycle after it fills
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_valid_q <= {LANES{1'b0}};
      hold_after_q <= {LANES{1'b0}};
      cmd_hold_q   <= 1'b0;
    end else begin
      hold_valid_q <= hold_valid_d;
      if (!cmd_hold_q && |hold_valid_q) hold_after_q <= pick_above;
      cmd_hold_q <= cmd_valid;
    end
  end

  always @(posedge clk) begin
    for (l = 0; l < LANES; l = l + 1) begin
      if (hf_hold[l]) begin
        hold_fold_q[l*FOLD_W+:FOLD_W] <= rq_fold[l*FOLD_W+:FOLD_W];
        hold_spare_q[l] <= rq_spare[l];
      end else if (hf_valid[l] && hf_same[l]) begin
        hold_spare_q[l] <= hold_spare_q[l] | rq_spare[l];
      end
    end
    if (cmd_valid) begin
      cmd_fold_q <= cmd_fold[FOLD_W-1:0];
      cmd_out_q  <= cmd_out;
    end
  end

  // stage one registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rq_valid_s1 <= 1'b0;
    end else begin
      rq_valid_s1 <= pick_valid;
    end
  end

  always @(posedge clk) begin
    rq_cmd_s1   <= cmd_hold_q;
    rq_out_s1   <= cmd_hold_q & cmd_out_q;
    rq_fold_s1  <= pick_fold;
    rq_spare_s1 <= pick_spare;
  end

  // stage one compares with the record of the request's bank, the pending set and the repair in
  // flight, and with the request now in stage two
  always @* begin
    ck_installed_s1 = 1'b0;
    for (s = 0; s < SPARE_ROWS; s = s + 1) begin
      if (rec_installed_q[rq_bank_s1*SPARE_ROWS+s] &&
          rec_row_q[(rq_bank_s1*SPARE_ROWS+s)*ROW_W+:ROW_W] == rq_row_s1)
        ck_installed_s1 = 1'b1;
    end
    ck_used_s1 = rec_used_q[rq_bank_s1*SPARE_ROWS+:SPARE_ROWS];
    ck_pend_s1 = 1'b0;
    for (e = 0; e < PEND_N; e = e + 1) begin
      if (pend_valid_q[e] &&
          {pend_row_q[e*ROW_W+:ROW_W], pend_bank_q[e*BANK_W+:BANK_W]} == rq_fold_s1)
        ck_pend_s1 = 1'b1;
    end
  end

  assign ck_inflight_s1   = inflight_valid_q && inflight_fold == rq_fold_s1;
  assign ck_prev_fold_s1  = rq_fold_s2 == rq_fold_s1;
  assign ck_prev_bank_s1  = rq_bank_s2 == rq_bank_s1;
  assign ck_fault_bank_s1 = inflight_bank_q == rq_bank_s1;

  // Stage two sees every accept, hand-off and retirement before its own cycle, so those of the
  // stage one cycle are applied on the way in. A hand-off moves a repair from pending to in
  // flight and changes no check. A retirement turns a hit on the repair in flight from queued
  // into installed, or, after two flagged copy reads, into neither, with its spare unused.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rq_valid_s2 <= 1'b0;
    end else begin
      rq_valid_s2 <= rq_valid_s1;
    end
  end

  always @(posedge clk) begin
    rq_cmd_s2       <= rq_cmd_s1;
    rq_out_s2       <= rq_out_s1;
    rq_fold_s2      <= rq_fold_s1;
    rq_spare_s2     <= rq_spare_s1;
    rq_installed_s2 <= ck_installed_s1 || (ck_inflight_s1 && done_installs);
    rq_queued_s2    <= ck_pend_s1 || (ck_inflight_s1 && !done) || (ck_accept && ck_prev_fold_s1);
    for (s = 0; s < SPARE_ROWS; s = s + 1) begin
      rq_used_s2[s] <= (ck_used_s1[s] && !(done_fault && ck_fault_bank_s1 &&
          inflight_spare_q == s[SPARE_W-1:0])) ||
          (ck_accept && ck_prev_bank_s1 && ck_spare == s[SPARE_W-1:0]);
    end
  end

  // stage two check, first condition that holds decides
  assign ck_live = rq_valid_s2 && !rq_out_s2;
  assign ck_installed = ck_live && rq_installed_s2;
  assign ck_no_spare = ck_live && !rq_installed_s2 && !rq_queued_s2 && &rq_used_s2;
  assign ck_full = ck_live && !rq_installed_s2 && !rq_queued_s2 && !(&rq_used_s2) && &pend_valid_q;
  assign ck_accept    = ck_live && !rq_installed_s2 && !rq_queued_s2 && !(&rq_used_s2) &&
      !(&pend_valid_q);

  // an automatic request records only codes 5 (with the served-by-spare mark) and 7
  assign ck_refuse = rq_cmd_s2 ? rq_valid_s2 && !ck_accept :
      (ck_installed && rq_spare_s2) || ck_no_spare;
  assign ck_drop = !rq_cmd_s2 && ck_full;

  always @* begin
    if (rq_out_s2) ck_code = RP_OUTSIDE;
    else if (rq_installed_s2) ck_code = RP_INSTALLED;
    else if (rq_queued_s2) ck_code = RP_QUEUED;
    else if (&rq_used_s2) ck_code = RP_NO_SPARE;
    else ck_code = RP_FULL;
  end

  // lowest unused spare of the bank and lowest free pending slot
  always @* begin
    ck_spare = {SPARE_W{1'b0}};
    for (s = SPARE_ROWS - 1; s >= 0; s = s - 1) begin
      if (!rq_used_s2[s]) ck_spare = s[SPARE_W-1:0];
    end
    ck_slot = {PEND_N{1'b0}};
    for (e = PEND_N - 1; e >= 0; e = e - 1) begin
      if (!pend_valid_q[e]) begin
        ck_slot = {PEND_N{1'b0}};
        ck_slot[e] = 1'b1;
      end
    end
  end

  // record: an accept reserves its spare, a retirement installs or gives its spare back
  always @* begin
    rec_used_d = rec_used_q;
    if (done_fault) rec_used_d[rp_map_idx(inflight_bank_q, inflight_spare_q)] = 1'b0;
    if (ck_accept) rec_used_d[rp_map_idx(rq_bank_s2, ck_spare)] = 1'b1;
    for (b = 0; b < BANKS; b = b + 1) begin
      used_n_d[b*USED_W+:USED_W] = rp_count_spares(rec_used_d[b*SPARE_ROWS+:SPARE_ROWS]);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_used_q      <= {MAP_N{1'b0}};
      rec_installed_q <= {MAP_N{1'b0}};
    end else begin
      rec_used_q <= rec_used_d;
      if (done_installs) rec_installed_q[rp_map_idx(inflight_bank_q, inflight_spare_q)] <= 1'b1;
    end
  end

  // the row is read only once the spare is installed
  always @(posedge clk) begin
    if (done_installs)
      rec_row_q[rp_map_idx(inflight_bank_q, inflight_spare_q)*ROW_W+:ROW_W] <= inflight_row_q;
  end

  // pending set: an accept takes the lowest free slot as the youngest entry, a hand-off frees one
  always @* begin
    pend_valid_d = pend_valid_q | (ck_slot & {PEND_N{ck_accept}});
    if (take) pend_valid_d[offer_idx_q] = 1'b0;
    pend_older_d = pend_older_q;
    if (ck_accept) begin
      for (e = 0; e < PEND_N; e = e + 1) begin
        for (f = 0; f < PEND_N; f = f + 1) begin
          if (ck_slot[e]) pend_older_d[e*PEND_N+f] = 1'b0;
          else if (ck_slot[f]) pend_older_d[e*PEND_N+f] = 1'b1;
        end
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

  // pending count for REPAIR_STATUS, whose only load is the registered read multiplexer
  always @* begin
    pend_n = {CNT_W{1'b0}};
    for (e = 0; e < PEND_N; e = e + 1) begin
      pend_n = pend_n + {{(CNT_W - 1) {1'b0}}, pend_valid_q[e]};
    end
  end

  always @(posedge clk) begin
    for (e = 0; e < PEND_N; e = e + 1) begin
      if (ck_accept && ck_slot[e]) begin
        pend_bank_q[e*BANK_W+:BANK_W]    <= rq_bank_s2;
        pend_row_q[e*ROW_W+:ROW_W]       <= rq_fold_s2[FOLD_W-1:BANK_W];
        pend_spare_q[e*SPARE_W+:SPARE_W] <= ck_spare;
        pend_trigger_q[e]                <= rq_cmd_s2 ? TRIG_CMD : TRIG_AUTO;
      end
    end
  end

  // Oldest pending repair whose bank runs, offered from the next cycle while none is in flight.
  // A request accepted now is the youngest, so it is offered only when no other entry can be.
  always @* begin
    for (e = 0; e < PEND_N; e = e + 1) begin
      offer_candidate[e] = pend_valid_q[e] & bank_run[pend_bank_q[e*BANK_W+:BANK_W]];
    end
  end

  sk_oldest #(
      .WIDTH(PEND_N)
  ) u_offer_oldest (
      .age_set   (offer_candidate),
      .age_older (pend_older_q),
      .age_oldest(offer_oh)
  );

  always @* begin
    offer_idx   = {PEND_W{1'b0}};
    offer_bank  = {BANK_W{1'b0}};
    offer_row   = {ROW_W{1'b0}};
    offer_spare = {SPARE_W{1'b0}};
    if (|offer_candidate) begin
      for (e = 0; e < PEND_N; e = e + 1) begin
        if (offer_oh[e]) begin
          offer_idx   = offer_idx | e[PEND_W-1:0];
          offer_bank  = offer_bank | pend_bank_q[e*BANK_W+:BANK_W];
          offer_row   = offer_row | pend_row_q[e*ROW_W+:ROW_W];
          offer_spare = offer_spare | pend_spare_q[e*SPARE_W+:SPARE_W];
        end
      end
    end else begin
      for (e = 0; e < PEND_N; e = e + 1) begin
        if (ck_slot[e]) offer_idx = offer_idx | e[PEND_W-1:0];
      end
      offer_bank  = rq_bank_s2;
      offer_row   = rq_fold_s2[FOLD_W-1:BANK_W];
      offer_spare = ck_spare;
    end
  end

  assign offer_new  = ck_accept & bank_run[rq_bank_s2];

  assign inflight_d = (inflight_valid_q & ~done) | take;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_valid_q    <= 1'b0;
      inflight_valid_q <= 1'b0;
    end else begin
      offer_valid_q    <= (|offer_candidate | offer_new) & ~inflight_d;
      inflight_valid_q <= inflight_d;
    end
  end

  always @(posedge clk) begin
    offer_idx_q   <= offer_idx;
    offer_word_q  <= sk_word_of_fold({offer_row, offer_bank});
    offer_bank_q  <= offer_bank;
    offer_spare_q <= offer_spare;
    if (take) begin
      inflight_bank_q    <= offer_bank_q;
      inflight_row_q     <= offer_word_q[WORD_W-1:BANK_W];
      inflight_spare_q   <= offer_spare_q;
      inflight_trigger_q <= pend_trigger_q[offer_idx_q];
    end
  end

  // the offer is withdrawn while its bank does not run
  assign rp_valid = offer_valid_q & bank_run[offer_bank_q];
  assign rp_word  = offer_word_q;
  assign rp_bank  = offer_bank_q;
  assign rp_spare = {{(TAG_SPARE_W - SPARE_W) {1'b0}}, offer_spare_q};

  // Work of each bank in the next cycle: held, in stage one or two, pending or in flight. A held
  // request moves to stage one when picked, so every held request counts, and of this cycle's
  // hard faults only those held. A command for a row outside the build names no word.
  always @* begin
    bank_pend_d = {BANKS{1'b0}};
    for (l = 0; l < LANES; l = l + 1) begin
      if (hold_valid_q[l]) bank_pend_d = bank_pend_d | rp_bank_oh(hold_fold_q[l*FOLD_W+:BANK_W]);
      if (hf_hold[l]) bank_pend_d = bank_pend_d | rp_bank_oh(rq_fold[l*FOLD_W+:BANK_W]);
    end
    if (cmd_valid && !cmd_out) bank_pend_d = bank_pend_d | rp_bank_oh(cmd_fold[BANK_W-1:0]);
    if (cmd_hold_q && !cmd_out_q) bank_pend_d = bank_pend_d | rp_bank_oh(cmd_fold_q[BANK_W-1:0]);
    if (rq_valid_s1 && !rq_out_s1) bank_pend_d = bank_pend_d | rp_bank_oh(rq_bank_s1);
    if (ck_accept) bank_pend_d = bank_pend_d | rp_bank_oh(rq_bank_s2);
    for (e = 0; e < PEND_N; e = e + 1) begin
      if (pend_valid_q[e] && !(take && offer_idx_q == e[PEND_W-1:0]))
        bank_pend_d = bank_pend_d | rp_bank_oh(pend_bank_q[e*BANK_W+:BANK_W]);
    end
    if (take) bank_pend_d = bank_pend_d | rp_bank_oh(offer_bank_q);
    else if (inflight_valid_q && !done) bank_pend_d = bank_pend_d | rp_bank_oh(inflight_bank_q);
  end

  assign busy_d = |hold_valid_d || cmd_valid || pick_valid || rq_valid_s1 || |pend_valid_d ||
      inflight_d;

  // drops at the holders and at the check, added to the count in the next cycle
  always @* begin
    drop_n = {DROPN_W{1'b0}};
    for (l = 0; l < LANES; l = l + 1) begin
      drop_n = drop_n + {{(DROPN_W - 1) {1'b0}}, hf_drop[l]};
    end
    drop_n = drop_n + {{(DROPN_W - 1) {1'b0}}, ck_drop};
  end

  // results of the cycle: the retirement, then the refusal, which the registers keep
  assign done_code = done_fault ? RP_FAULT :
      RP_COPIED + {{(RP_CODE_W - RP_OUT_W) {1'b0}}, rp_done_outcome};

  always @* begin
    res_valid   = done;
    res_code    = done_code;
    res_trigger = inflight_trigger_q;
    res_fold    = inflight_fold;
    if (ck_refuse) begin
      res_valid   = 1'b1;
      res_code    = ck_code;
      res_trigger = rq_cmd_s2 ? TRIG_CMD : TRIG_AUTO;
      res_fold    = rq_fold_s2;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_pend_q      <= {BANKS{1'b0}};
      rs_refused_q     <= 1'b0;
      rs_valid_q       <= 1'b0;
      rs_code_q        <= RP_NONE;
      rs_trigger_q     <= TRIG_AUTO;
      rs_fold_q        <= {FOLD_W{1'b0}};
      rs_busy_q        <= 1'b0;
      drop_n_q         <= {DROPN_W{1'b0}};
      rs_dropped_q     <= {DROP_W{1'b0}};
      rs_spares_used_q <= {BANKS * USED_W{1'b0}};
      rs_map_valid_q   <= {MAP_N{1'b0}};
      rs_map_row_q     <= {MAP_N * ROW_W{1'b0}};
      rs_map_par_q     <= {MAP_N{1'b0}};
    end else begin
      bank_pend_q  <= bank_pend_d;
      rs_refused_q <= ck_refuse;
      if (res_valid) begin
        rs_valid_q   <= 1'b1;
        rs_code_q    <= res_code;
        rs_trigger_q <= res_trigger;
        rs_fold_q    <= res_fold;
      end
      rs_busy_q <= busy_d;
      // a clear keeps the drops it meets
      drop_n_q  <= drop_n;
      if (rs_dropped_clr) rs_dropped_q <= {{(DROP_W - DROPN_W) {1'b0}}, drop_n_q};
      else if (rs_dropped_q > DROP_MAX - {{(DROP_W - DROPN_W) {1'b0}}, drop_n_q})
        rs_dropped_q <= DROP_MAX;
      else rs_dropped_q <= rs_dropped_q + {{(DROP_W - DROPN_W) {1'b0}}, drop_n_q};
      rs_spares_used_q <= used_n_d;
      rs_map_valid_q   <= bk_map_valid;
      rs_map_row_q     <= bk_map_row;
      rs_map_par_q     <= bk_map_par;
    end
  end

  // List marks in the cycle the result is recorded, so they reach the entries made before it. An
  // installed address is marked repaired also when an automatic request merges with it silently.
  assign mk_valid[MARK_DONE]                = done_installs;
  assign mk_repaired[MARK_DONE]             = 1'b1;
  assign mk_fold[MARK_DONE*FOLD_W+:FOLD_W]  = inflight_fold;
  assign mk_valid[MARK_CHECK]               = ck_installed || ck_no_spare;
  assign mk_repaired[MARK_CHECK]            = ck_installed;
  assign mk_fold[MARK_CHECK*FOLD_W+:FOLD_W] = rq_fold_s2;

  assign rp_bank_pend                       = bank_pend_q;
  assign rs_refused                         = rs_refused_q;
  assign rs_valid                           = rs_valid_q;
  assign rs_code                            = rs_code_q;
  assign rs_trigger                         = rs_trigger_q;
  assign rs_fold                            = rs_fold_q;
  assign rs_busy                            = rs_busy_q;
  assign rs_pend_n                          = pend_n;
  assign rs_inflight                        = inflight_valid_q;
  assign rs_dropped                         = rs_dropped_q;
  assign rs_spares_used                     = rs_spares_used_q;
  assign rs_map_valid                       = rs_map_valid_q;
  assign rs_map_row                         = rs_map_row_q;
  assign rs_map_par                         = rs_map_par_q;

endmodule
