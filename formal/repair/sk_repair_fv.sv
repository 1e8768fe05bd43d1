module sk_repair_fv #(
    parameter DATA_W     = 16,
    parameter ECC_T      = 2,
    parameter GF_M       = 5,
    parameter BANKS      = 2,
    parameter ROWS       = 8,
    parameter PORTS      = 1,
    parameter ID_W       = 2,
    parameter ADDR_W     = 32,
    parameter SPARE_ROWS = 2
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
    rp_ready,
    rp_done_valid,
    rp_done_outcome,
    rs_dropped_clr,
    bk_map_valid,
    bk_map_row,
    bk_map_par
);

  `include "sk_params.vh"
  `include "sk_hash.vh"
  `include "sk_spare.vh"

  localparam PEND_N = REPAIR_PEND_N;
  localparam USED_W = 4;
  localparam CNT_W = 4;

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
  input logic rp_ready;
  input logic rp_done_valid;
  input logic [RP_OUT_W-1:0] rp_done_outcome;
  input logic rs_dropped_clr;
  input logic [MAP_N-1:0] bk_map_valid;
  input logic [MAP_N*ROW_W-1:0] bk_map_row;
  input logic [MAP_N-1:0] bk_map_par;

  logic rp_valid;
  logic [WORD_W-1:0] rp_word;
  logic [BANK_W-1:0] rp_bank;
  logic [TAG_SPARE_W-1:0] rp_spare;
  logic [BANKS-1:0] rp_bank_pend;
  logic [1:0] mk_valid;
  logic [2*FOLD_W-1:0] mk_fold;
  logic [1:0] mk_repaired;
  logic rs_refused;
  logic rs_valid;
  logic [RP_CODE_W-1:0] rs_code;
  logic rs_trigger;
  logic [FOLD_W-1:0] rs_fold;
  logic rs_busy;
  logic [CNT_W-1:0] rs_pend_n;
  logic rs_inflight;
  logic [15:0] rs_dropped;
  logic [BANKS*USED_W-1:0] rs_spares_used;
  logic [MAP_N-1:0] rs_map_valid;
  logic [MAP_N*ROW_W-1:0] rs_map_row;
  logic [MAP_N-1:0] rs_map_par;

  sk_repair #(
      .DATA_W    (DATA_W),
      .ECC_T     (ECC_T),
      .GF_M      (GF_M),
      .BANKS     (BANKS),
      .ROWS      (ROWS),
      .PORTS     (PORTS),
      .ID_W      (ID_W),
      .ADDR_W    (ADDR_W),
      .SPARE_ROWS(SPARE_ROWS)
  ) u_dut (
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
      .rs_map_par     (rs_map_par)
  );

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

  // reset in the first cycle only
  logic fv_init_q;
  logic fv_live_q;

  initial fv_init_q = 1'b1;
  initial fv_live_q = 1'b0;

  always_ff @(posedge clk) begin
    fv_init_q <= 1'b0;
    fv_live_q <= rst_n;
  end

  always_comb begin
    if (fv_init_q) begin
      assume (!rst_n);
    end else begin
      assume (rst_n);
    end
  end

  // APB writes are two cycles apart, and the intake retires only the repair it holds, with any
  // copy outcome (clean, corrected, poison, or flagged twice by the decoder comparator)
  logic cmd_last_q;

  always_ff @(posedge clk) begin
    if (!rst_n) cmd_last_q <= 1'b0;
    else cmd_last_q <= cmd_valid;
  end

  always_comb begin
    if (cmd_last_q) assume (!cmd_valid);
    if (rp_done_valid) assume (ok_done_held && fv_live_q);
  end

  // last cycle's values for the port rules
  logic take_q;
  logic [CNT_W-1:0] pend_n_q;
  logic [MAP_N-1:0] map_valid_q;
  logic [MAP_N*ROW_W-1:0] map_row_q;
  logic [MAP_N-1:0] map_par_q;
  logic [3:0] cmd_seen_q;
  logic [3:0][FOLD_W-1:0] cmd_fold_q;

  always_ff @(posedge clk) begin
    take_q      <= rp_valid && rp_ready;
    pend_n_q    <= rs_pend_n;
    map_valid_q <= bk_map_valid;
    map_row_q   <= bk_map_row;
    map_par_q   <= bk_map_par;
    if (!rst_n) cmd_seen_q <= '0;
    else cmd_seen_q <= {cmd_seen_q[2:0], cmd_valid};
    cmd_fold_q <= {cmd_fold_q[2:0], cmd_fold[FOLD_W-1:0]};
  end

  // a new pending entry takes the lowest slot that was free
  logic [PEND_N-1:0] slot_last_q;
  logic [PEND_N-1:0] slot_new;
  logic [PEND_N-1:0] slot_free;

  always_ff @(posedge clk) slot_last_q <= u_dut.pend_valid_q;

  always_comb begin
    slot_new  = u_dut.pend_valid_q & ~slot_last_q;
    slot_free = ~slot_last_q & (slot_last_q + 1'b1);
  end

  wire slot_ok = slot_new == '0 || slot_new == slot_free;

  // A retirement with code 9 gives its spare back: the bank's count drops by one in the next
  // cycle unless a check of that cycle reserves a spare of the same bank, and the spare can be
  // handed off again.
  logic fault_q;
  logic [BANK_W-1:0] fault_bank_q;
  logic fault_refill_q;
  logic [USED_W-1:0] fault_used_q;
  logic [MAP_N-1:0] freed_q;

  wire fault_done = rp_done_valid && rs_inflight && rp_done_outcome == RP_OUT_FAULT;

  always_ff @(posedge clk) begin
    fault_q        <= fault_done;
    fault_bank_q   <= u_shadow.fly_fold_q[BANK_W-1:0];
    fault_refill_q <= sh_check_accept && u_shadow.ck_bank == u_shadow.fly_fold_q[BANK_W-1:0];
    fault_used_q   <= rs_spares_used[u_shadow.fly_fold_q[BANK_W-1:0]*USED_W+:USED_W];
    if (!rst_n) freed_q <= '0;
    else if (fault_done)
      freed_q[int'(u_shadow.fly_fold_q[BANK_W-1:0])*SPARE_ROWS+int'(u_shadow.fly_spare_q)] <= 1'b1;
  end

  wire fault_frees = !fault_q ||
      rs_spares_used[fault_bank_q*USED_W+:USED_W] == fault_used_q - 1'b1 + USED_W'(fault_refill_q);
  wire fault_quiet = !fault_done || !mk_valid[0];
  wire pend_step_ok = rs_pend_n + CNT_W'(take_q) <= pend_n_q + 1'b1;
  wire cmd_seen_ok = !cmd_seen_q[3] || (rs_refused && rs_trigger && rs_fold == cmd_fold_q[3]) ||
      rs_pend_n + CNT_W'(take_q) == pend_n_q + 1'b1;

  always_ff @(posedge clk) begin
    if (rst_n && fv_live_q) begin
      // register views, results and marks against the shadow
      a_rs_valid : assert (rs_valid == ex_rs_valid);
      a_rs_code : assert (rs_code == ex_rs_code);
      a_rs_trigger : assert (rs_trigger == ex_rs_trigger);
      a_rs_fold : assert (rs_fold == ex_rs_fold);
      a_rs_refused : assert (rs_refused == ex_rs_refused);
      a_mk_valid : assert (mk_valid == ex_mk_valid);
      a_mk_retire :
      assert (!mk_valid[0] || (mk_repaired[0] && mk_fold[0+:FOLD_W] == ex_mk_fold[0+:FOLD_W]));
      a_mk_refuse :
      assert (!mk_valid[1] || (mk_repaired[1] == ex_mk_repaired[1] &&
                               mk_fold[FOLD_W+:FOLD_W] == ex_mk_fold[FOLD_W+:FOLD_W]));
      a_busy : assert (rs_busy == ex_busy);
      a_pend_n : assert (rs_pend_n == ex_pend_n);
      a_inflight : assert (rs_inflight == ex_inflight);
      a_dropped : assert (rs_dropped == ex_dropped);
      a_spares_used : assert (rs_spares_used == ex_spares_used);
      a_bank_pend : assert (rp_bank_pend == ex_bank_pend);

      // the hand-off
      a_offer_pend : assert (ok_offer_pend);
      a_offer_spare : assert (ok_offer_spare);
      a_offer_order : assert (ok_offer_order);
      a_offer_free : assert (ok_offer_free);
      a_offer_due : assert (!ex_offer_due || rp_valid);
      a_spare_fresh : assert (ok_spare_fresh);

      // request path rules
      a_cmd_free : assert (ok_cmd_free);
      a_cmd_seen : assert (cmd_seen_ok);
      a_age : assert (ok_age);
      a_pend_step : assert (pend_step_ok);
      for (int b = 0; b < BANKS; b++) begin
        assert (rs_spares_used[b*USED_W+:USED_W] <= USED_W'(SPARE_ROWS));
      end
      a_pend_limit : assert (rs_pend_n <= CNT_W'(PEND_N));
      a_slot_lowest : assert (slot_ok);

      // remap entries read from a registered copy
      // code 9: the spare is freed and the list is not marked; REPAIR_REFUSED follows the checks
      // alone (a_rs_refused)
      a_fault_frees : assert (fault_frees);
      a_fault_quiet : assert (fault_quiet);

      a_map_copy :
      assert (rs_map_valid == map_valid_q && rs_map_row == map_row_q && rs_map_par == map_par_q);
    end

    // the copy reads as the empty entries in the first cycle after reset
    if (rst_n && !fv_live_q && !fv_init_q)
      a_map_reset : assert (rs_map_valid == '0 && rs_map_row == '0 && rs_map_par == '0);
  end

  // every result code with each trigger that can record it, and the paths of the request
  always_ff @(posedge clk) begin
    if (rst_n && fv_live_q) begin
      c_copied_auto : cover (rs_valid && rs_code == RP_COPIED && !rs_trigger);
      c_copied_cmd : cover (rs_valid && rs_code == RP_COPIED && rs_trigger);
      c_corrected : cover (rs_valid && rs_code == RP_CORRECTED);
      c_poisoned : cover (rs_valid && rs_code == RP_POISONED);
      c_outside : cover (rs_valid && rs_code == RP_OUTSIDE && rs_trigger);
      c_installed_auto : cover (rs_valid && rs_code == RP_INSTALLED && !rs_trigger);
      c_installed_cmd : cover (rs_valid && rs_code == RP_INSTALLED && rs_trigger);
      c_queued : cover (rs_valid && rs_code == RP_QUEUED && rs_trigger);
      c_no_spare_auto : cover (rs_valid && rs_code == RP_NO_SPARE && !rs_trigger);
      c_no_spare_cmd : cover (rs_valid && rs_code == RP_NO_SPARE && rs_trigger);
      c_full : cover (rs_valid && rs_code == RP_FULL && rs_trigger);
      c_fault_auto : cover (rs_valid && rs_code == RP_FAULT && !rs_trigger);
      c_fault_cmd : cover (rs_valid && rs_code == RP_FAULT && rs_trigger);
      c_fault_reuse : cover (rp_valid && rp_ready &&
                             freed_q[int'(rp_bank)*SPARE_ROWS+int'(rp_spare)]);
      c_hold_drop : cover (|sh_hold_drop && rs_dropped == '0);
      c_hold_merge : cover (|sh_hold_merge);
      c_merge_installed : cover (sh_check_merge && u_shadow.ck_installed);
      c_merge_queued : cover (sh_check_merge && !u_shadow.ck_installed);
      c_check_drop : cover (sh_check_drop);
      c_pend_full : cover (rs_pend_n == CNT_W'(PEND_N));
      c_age_limit :
      cover (|(sh_pick_lane & u_shadow.hold_valid_q) &&
                           u_shadow.hold_age_q[u_shadow.pick_lane] == 8'(2 * LANES));
      c_mark_refused : cover (mk_valid[1] && !mk_repaired[1]);
      c_mark_repaired : cover (mk_valid[1] && mk_repaired[1]);
    end
  end

endmodule
