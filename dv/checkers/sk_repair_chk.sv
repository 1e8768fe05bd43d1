module sk_repair_chk #(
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
    rs_map_par,
    pend_valid_q
);

  `include "sk_params.vh"
  /* verilator lint_off UNUSEDSIGNAL */
  `include "sk_hash.vh"
  /* verilator lint_on UNUSEDSIGNAL */
  `include "sk_spare.vh"

  localparam PEND_N = REPAIR_PEND_N;
  localparam USED_W = 4;
  localparam CNT_W = 4;
  localparam KNOWN_W = 25 + BANKS * (USED_W + 1) + CNT_W;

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
  input logic [BANKS-1:0] rp_bank_pend;
  input logic [1:0] mk_valid;
  input logic [2*FOLD_W-1:0] mk_fold;
  input logic [1:0] mk_repaired;
  input logic rs_refused;
  input logic rs_valid;
  input logic [RP_CODE_W-1:0] rs_code;
  input logic rs_trigger;
  input logic [FOLD_W-1:0] rs_fold;
  input logic rs_busy;
  input logic [CNT_W-1:0] rs_pend_n;
  input logic rs_inflight;
  input logic [15:0] rs_dropped;
  input logic rs_dropped_clr;
  input logic [BANKS*USED_W-1:0] rs_spares_used;
  input logic [MAP_N-1:0] bk_map_valid;
  input logic [MAP_N*ROW_W-1:0] bk_map_row;
  input logic [MAP_N-1:0] bk_map_par;
  input logic [MAP_N-1:0] rs_map_valid;
  input logic [MAP_N*ROW_W-1:0] rs_map_row;
  input logic [MAP_N-1:0] rs_map_par;
  input logic [PEND_N-1:0] pend_valid_q;

  logic ex_rs_valid;
  logic [RP_CODE_W-1:0] ex_rs_code;
  logic ex_rs_trigger;
  logic [FOLD_W-1:0] ex_rs_fold;
  logic ex_rs_refused;
  logic [1:0] ex_mk_valid;
  logic [2*FOLD_W-1:0] ex_mk_fold;
  logic [1:0] ex_mk_repaired;
  logic ex_busy;
  logic [CNT_W-1:0] ex_pend_n;
  logic ex_inflight;
  logic [15:0] ex_dropped;
  logic [BANKS*USED_W-1:0] ex_spares_used;
  logic [BANKS-1:0] ex_bank_pend;
  logic ex_offer_due;
  logic ok_offer_pend;
  logic ok_offer_spare;
  logic ok_offer_order;
  logic ok_offer_free;
  logic ok_spare_fresh;
  logic ok_done_held;
  logic ok_cmd_free;
  logic ok_age;
  logic sh_check_valid;
  logic sh_check_cmd;
  logic [RP_CODE_W-1:0] sh_check_code;
  logic sh_check_accept;
  logic sh_check_merge;
  logic sh_check_drop;
  logic sh_check_mark;
  logic [LANES-1:0] sh_hold_merge;
  logic [LANES-1:0] sh_hold_drop;
  logic [LANES-1:0] sh_pick_lane;

  sk_repair_shadow #(
      .DATA_W    (DATA_W),
      .ECC_T     (ECC_T),
      .GF_M      (GF_M),
      .BANKS     (BANKS),
      .ROWS      (ROWS),
      .PORTS     (PORTS),
      .ID_W      (ID_W),
      .ADDR_W    (ADDR_W),
      .SPARE_ROWS(SPARE_ROWS)
  ) u_shadow (
      .clk            (clk),
      .rst_n          (rst_n),
      .rq_valid       (rq_valid),
      .rq_fold        (rq_fold),
      .rq_spare       (rq_spare),
      .cmd_valid      (cmd_valid),
      .cmd_fold       (cmd_fold),
      .cfg_repair_auto(cfg_repair_auto),
      .ij_unlocked    (ij_unlocked),
      .bank_run       (bank_run),
      .rp_valid       (rp_valid),
      .rp_ready       (rp_ready),
      .rp_word        (rp_word),
      .rp_bank        (rp_bank),
      .rp_spare       (rp_spare),
      .rp_done_valid  (rp_done_valid),
      .rp_done_outcome(rp_done_outcome),
      .rs_dropped_clr (rs_dropped_clr),
      .ex_rs_valid    (ex_rs_valid),
      .ex_rs_code     (ex_rs_code),
      .ex_rs_trigger  (ex_rs_trigger),
      .ex_rs_fold     (ex_rs_fold),
      .ex_rs_refused  (ex_rs_refused),
      .ex_mk_valid    (ex_mk_valid),
      .ex_mk_fold     (ex_mk_fold),
      .ex_mk_repaired (ex_mk_repaired),
      .ex_busy        (ex_busy),
      .ex_pend_n      (ex_pend_n),
      .ex_inflight    (ex_inflight),
      .ex_dropped     (ex_dropped),
      .ex_spares_used (ex_spares_used),
      .ex_bank_pend   (ex_bank_pend),
      .ex_offer_due   (ex_offer_due),
      .ok_offer_pend  (ok_offer_pend),
      .ok_offer_spare (ok_offer_spare),
      .ok_offer_order (ok_offer_order),
      .ok_offer_free  (ok_offer_free),
      .ok_spare_fresh (ok_spare_fresh),
      .ok_done_held   (ok_done_held),
      .ok_cmd_free    (ok_cmd_free),
      .ok_age         (ok_age),
      .sh_check_valid (sh_check_valid),
      .sh_check_cmd   (sh_check_cmd),
      .sh_check_code  (sh_check_code),
      .sh_check_accept(sh_check_accept),
      .sh_check_merge (sh_check_merge),
      .sh_check_drop  (sh_check_drop),
      .sh_check_mark  (sh_check_mark),
      .sh_hold_merge  (sh_hold_merge),
      .sh_hold_drop   (sh_hold_drop),
      .sh_pick_lane   (sh_pick_lane)
  );

  // checks start in the first cycle after reset
  logic live_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) live_q <= 1'b0;
    else live_q <= 1'b1;
  end

  wire take = rp_valid && rp_ready;
  wire [KNOWN_W-1:0] known = {
    rp_valid,
    rp_bank_pend,
    mk_valid,
    mk_repaired,
    rs_refused,
    rs_valid,
    rs_busy,
    rs_pend_n,
    rs_inflight,
    rs_dropped,
    rs_spares_used
  };

  // register views, results and marks against the shadow
  a_rs_valid :
  assert property (@(posedge clk) disable iff (!rst_n) live_q |-> rs_valid == ex_rs_valid);
  a_rs_code :
  assert property (@(posedge clk) disable iff (!rst_n) live_q |-> rs_code == ex_rs_code);
  a_rs_trigger :
  assert property (@(posedge clk) disable iff (!rst_n) live_q |-> rs_trigger == ex_rs_trigger);
  a_rs_fold :
  assert property (@(posedge clk) disable iff (!rst_n) live_q |-> rs_fold == ex_rs_fold);
  a_rs_refused :
  assert property (@(posedge clk) disable iff (!rst_n) live_q |-> rs_refused == ex_rs_refused);
  a_mk_valid :
  assert property (@(posedge clk) disable iff (!rst_n) live_q |-> mk_valid == ex_mk_valid);
  a_mk_retire :
  assert property (@(posedge clk) disable iff (!rst_n)
                   mk_valid[0] |-> mk_repaired[0] && mk_fold[0+:FOLD_W] == ex_mk_fold[0+:FOLD_W]);
  a_mk_refuse :
  assert property (@(posedge clk) disable iff (!rst_n)
                   mk_valid[1] |-> mk_repaired[1] == ex_mk_repaired[1] &&
                   mk_fold[FOLD_W+:FOLD_W] == ex_mk_fold[FOLD_W+:FOLD_W]);
  a_busy :
  assert property (@(posedge clk) disable iff (!rst_n) live_q |-> rs_busy == ex_busy);
  a_pend_n :
  assert property (@(posedge clk) disable iff (!rst_n) live_q |-> rs_pend_n == ex_pend_n);
  a_inflight :
  assert property (@(posedge clk) disable iff (!rst_n) live_q |-> rs_inflight == ex_inflight);
  a_dropped :
  assert property (@(posedge clk) disable iff (!rst_n) live_q |-> rs_dropped == ex_dropped);
  a_spares_used :
  assert property (@(posedge clk) disable iff (!rst_n)
                   live_q |-> rs_spares_used == ex_spares_used);
  a_bank_pend :
  assert property (@(posedge clk) disable iff (!rst_n) live_q |-> rp_bank_pend == ex_bank_pend);

  // the hand-off
  a_offer_pend :
  assert property (@(posedge clk) disable iff (!rst_n) live_q |-> ok_offer_pend);
  a_offer_spare :
  assert property (@(posedge clk) disable iff (!rst_n) live_q |-> ok_offer_spare);
  a_offer_order :
  assert property (@(posedge clk) disable iff (!rst_n) live_q |-> ok_offer_order);
  a_offer_free :
  assert property (@(posedge clk) disable iff (!rst_n) live_q |-> ok_offer_free);
  a_offer_due :
  assert property (@(posedge clk) disable iff (!rst_n) live_q && ex_offer_due |-> rp_valid);
  a_spare_fresh :
  assert property (@(posedge clk) disable iff (!rst_n) live_q |-> ok_spare_fresh);
  a_done_held :
  assert property (@(posedge clk) disable iff (!rst_n) live_q |-> ok_done_held);

  // request path: a command is never dropped and has its outcome three cycles after it is
  // held, a held lane request is picked within 2 x LANES cycles, the pending set takes at most
  // one request a cycle at its lowest free slot, and no bank uses more spares than it has
  a_cmd_free :
  assert property (@(posedge clk) disable iff (!rst_n) live_q |-> ok_cmd_free);
  a_cmd_seen :
  assert property (@(posedge clk) disable iff (!rst_n)
                   cmd_valid |-> ##4
                   ((rs_refused && rs_trigger && rs_fold == $past(cmd_fold[FOLD_W-1:0], 4)) ||
                    rs_pend_n + CNT_W'($past(take)) == $past(rs_pend_n) + 1'b1));
  a_age :
  assert property (@(posedge clk) disable iff (!rst_n) live_q |-> ok_age);
  a_pend_step :
  assert property (@(posedge clk) disable iff (!rst_n)
                   live_q |=> rs_pend_n + CNT_W'($past(take)) <= $past(rs_pend_n) + 1'b1);
  a_pend_limit :
  assert property (@(posedge clk) disable iff (!rst_n) rs_pend_n <= CNT_W'(PEND_N));
  a_slot_lowest :
  assert property (@(posedge clk) disable iff (!rst_n)
                   live_q |=> (pend_valid_q & ~$past(pend_valid_q)) == '0 ||
                   (pend_valid_q & ~$past(pend_valid_q)) ==
                   (~$past(pend_valid_q) & ($past(pend_valid_q) + 1'b1)));
  for (genvar gb = 0; gb < BANKS; gb++) begin : g_bank
    a_used_limit :
    assert property (@(posedge clk) disable iff (!rst_n)
                     rs_spares_used[gb*USED_W+:USED_W] <= USED_W'(SPARE_ROWS));
  end

  // Code 9: the bank's count drops by one in the next cycle, unless a check of the retirement
  // cycle reserves a spare of the same bank, and the retirement marks no list entry.
  wire fault_done = rp_done_valid && rs_inflight && rp_done_outcome == RP_OUT_FAULT;
  wire [BANK_W-1:0] fault_bank = u_shadow.fly_fold_q[BANK_W-1:0];
  wire fault_refill = sh_check_accept && u_shadow.ck_bank == fault_bank;
  wire [USED_W-1:0] fault_used = rs_spares_used[fault_bank*USED_W+:USED_W];
  logic [BANK_W-1:0] fault_bank_q;
  logic [USED_W-1:0] fault_used_q;
  logic fault_refill_q;

  // the bank's count before the retirement, taken outside $past for Verilator
  always_ff @(posedge clk) begin
    fault_bank_q   <= fault_bank;
    fault_used_q   <= fault_used;
    fault_refill_q <= fault_refill;
  end

  a_fault_frees :
  assert property (@(posedge clk) disable iff (!rst_n)
                   fault_done |=> rs_spares_used[fault_bank_q*USED_W+:USED_W] ==
                   fault_used_q - 1'b1 + USED_W'(fault_refill_q));
  a_fault_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) fault_done |-> !mk_valid[0]);

  // remap entries read from a registered copy that starts empty, and control outputs known
  a_map_copy :
  assert property (@(posedge clk) disable iff (!rst_n)
                   live_q |=> rs_map_valid == $past(bk_map_valid) &&
                   rs_map_row == $past(bk_map_row) && rs_map_par == $past(bk_map_par));
  a_map_reset :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !live_q |-> rs_map_valid == '0 && rs_map_row == '0 && rs_map_par == '0);
  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(known));

  // coverage: every result with its trigger, copy outcomes by trigger, merges, drops, the bound
  localparam int RES_AUTO = 0;
  localparam int RES_CMD = 16;
  localparam int MERGE_HOLDER = 0;
  localparam int MERGE_QUEUED = 1;
  localparam int MERGE_INSTALLED = 2;
  localparam int DROP_HOLDER = 0;
  localparam int DROP_FULL = 1;
  localparam int WAIT_BOUND = 2 * LANES;

  // samples start after a clock edge in reset, not in the random state before the first reset
  bit cov_on = 1'b0;
  always @(posedge clk) if (!rst_n) cov_on <= 1'b1;

  covergroup cg_result with function sample (int res);
    cp_result: coverpoint res {
      bins auto_copied = {RES_AUTO + 1};
      bins auto_corrected = {RES_AUTO + 2};
      bins auto_poisoned = {RES_AUTO + 3};
      bins auto_installed = {RES_AUTO + 5};
      bins auto_no_spare = {RES_AUTO + 7};
      bins cmd_copied = {RES_CMD + 1};
      bins cmd_corrected = {RES_CMD + 2};
      bins cmd_poisoned = {RES_CMD + 3};
      bins cmd_outside = {RES_CMD + 4};
      bins cmd_installed = {RES_CMD + 5};
      bins cmd_queued = {RES_CMD + 6};
      bins cmd_no_spare = {RES_CMD + 7};
      bins cmd_full = {RES_CMD + 8};
      bins auto_fault = {RES_AUTO + 9};
      bins cmd_fault = {RES_CMD + 9};
    }
  endgroup

  covergroup cg_copy with function sample (int outcome, bit trigger);
    cp_outcome: coverpoint outcome {
      bins clean = {RP_OUT_CLEAN}; bins corrected = {RP_OUT_CORR}; bins poison = {RP_OUT_POISON};
      bins fault = {RP_OUT_FAULT};
    }
    cp_trigger: coverpoint trigger {bins hard_fault = {1'b0}; bins command = {1'b1};}
    x_outcome_trigger: cross cp_outcome, cp_trigger;
  endgroup

  covergroup cg_merge with function sample (int kind, bit mark);
    cp_kind: coverpoint kind {
      bins holder = {MERGE_HOLDER};
      bins queued = {MERGE_QUEUED};
      bins installed = {MERGE_INSTALLED};
    }
    cp_mark: coverpoint mark {bins macro = {1'b0}; bins spare = {1'b1};}
  endgroup

  covergroup cg_drop with function sample (int kind, bit saturated);
    cp_kind: coverpoint kind {bins holder = {DROP_HOLDER}; bins pending_full = {DROP_FULL};}
    cp_saturated: coverpoint saturated {bins saturated = {1'b1};}
  endgroup

  covergroup cg_wait with function sample (int age);
    cp_age: coverpoint age {bins first = {1}; bins waited = {[2 : WAIT_BOUND - 1]};
                            bins bound = {WAIT_BOUND};}
  endgroup

  cg_result cov_result = new;
  cg_copy   cov_copy = new;
  cg_merge  cov_merge = new;
  cg_drop   cov_drop = new;
  cg_wait   cov_wait = new;

  always @(posedge clk) begin
    if (rst_n && cov_on) begin
      if (rp_done_valid && ex_inflight) begin
        cov_result.sample((u_shadow.fly_trig_q ? RES_CMD : RES_AUTO) +
                          (rp_done_outcome == RP_OUT_FAULT ? int'(RP_FAULT) :
                                                             int'(rp_done_outcome) + 1));
        cov_copy.sample(int'(rp_done_outcome), u_shadow.fly_trig_q);
      end
      if (sh_check_valid && sh_check_code != RP_NONE)
        cov_result.sample((sh_check_cmd ? RES_CMD : RES_AUTO) + int'(sh_check_code));
      if (sh_check_merge)
        cov_merge.sample(u_shadow.ck_installed ? MERGE_INSTALLED : MERGE_QUEUED, sh_check_mark);
      for (int l = 0; l < LANES; l++) begin
        if (sh_hold_merge[l]) cov_merge.sample(MERGE_HOLDER, rq_spare[l]);
        if (sh_hold_drop[l]) cov_drop.sample(DROP_HOLDER, rs_dropped == 16'hFFFF);
        if (sh_pick_lane[l]) cov_wait.sample(int'(u_shadow.hold_age_q[l]));
      end
      if (sh_check_drop) cov_drop.sample(DROP_FULL, rs_dropped == 16'hFFFF);
    end
  end

endmodule

bind sk_repair sk_repair_chk #(
    .DATA_W    (DATA_W),
    .ECC_T     (ECC_T),
    .GF_M      (GF_M),
    .BANKS     (BANKS),
    .ROWS      (ROWS),
    .PORTS     (PORTS),
    .ID_W      (ID_W),
    .ADDR_W    (ADDR_W),
    .SPARE_ROWS(SPARE_ROWS)
) u_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .rq_valid       (rq_valid),
    .rq_fold        (rq_fold),
    .rq_spare       (rq_spare),
    .cmd_valid      (cmd_valid),
    .cmd_fold       (cmd_fold),
    .cfg_repair_auto(cfg_repair_auto),
    .ij_unlocked    (ij_unlocked),
    .bank_run       (bank_run),
    .rp_valid       (rp_valid),
    .rp_ready       (rp_ready),
    .rp_word        (rp_word),
    .rp_bank        (rp_bank),
    .rp_spare       (rp_spare),
    .rp_done_valid  (rp_done_valid),
    .rp_done_outcome(rp_done_outcome),
    .rp_bank_pend   (rp_bank_pend),
    .mk_valid       (mk_valid),
    .mk_fold        (mk_fold),
    .mk_repaired    (mk_repaired),
    .rs_refused     (rs_refused),
    .rs_valid       (rs_valid),
    .rs_code        (rs_code),
    .rs_trigger     (rs_trigger),
    .rs_fold        (rs_fold),
    .rs_busy        (rs_busy),
    .rs_pend_n      (rs_pend_n),
    .rs_inflight    (rs_inflight),
    .rs_dropped     (rs_dropped),
    .rs_dropped_clr (rs_dropped_clr),
    .rs_spares_used (rs_spares_used),
    .bk_map_valid   (bk_map_valid),
    .bk_map_row     (bk_map_row),
    .bk_map_par     (bk_map_par),
    .rs_map_valid   (rs_map_valid),
    .rs_map_row     (rs_map_row),
    .rs_map_par     (rs_map_par),
    .pend_valid_q   (pend_valid_q)
);
