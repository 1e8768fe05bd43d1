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
    rs_spares_used,
    rec_used_q,
    rec_installed_q,
    rec_row_q,
    pend_valid_q,
    pend_bank_q,
    pend_row_q,
    pend_spare_q,
    pend_older_q,
    offer_idx_q,
    inflight_valid_q,
    inflight_bank_q,
    inflight_row_q,
    inflight_spare_q,
    inflight_trigger_q,
    rq_valid_s2,
    rq_cmd_s2,
    rq_fold_s2,
    ck_accept,
    ck_spare,
    ck_refuse,
    ck_code,
    ck_drop
);

  `include "sk_params.vh"
  /* verilator lint_off UNUSEDSIGNAL */
  `include "sk_hash.vh"
  /* verilator lint_on UNUSEDSIGNAL */
  `include "sk_spare.vh"

  localparam REQ_N = LANES + 1;
  localparam MARK_N = 2;
  localparam PEND_N = REPAIR_PEND_N;
  localparam PEND_W = REPAIR_PEND_W;
  localparam USED_W = 4;
  localparam CNT_W = 4;
  // control outputs checked for unknown values
  localparam KNOWN_W = 21 + 2 * MARK_N + BANKS * (USED_W + 1) + CNT_W;

  input logic clk;
  input logic rst_n;
  input logic [LANES-1:0] rq_valid;
  input logic [LANES*FOLD_W-1:0] rq_fold;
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
  input logic [MARK_N-1:0] mk_valid;
  input logic [MARK_N*FOLD_W-1:0] mk_fold;
  input logic [MARK_N-1:0] mk_repaired;
  input logic rs_refused;
  input logic rs_valid;
  input logic [RP_CODE_W-1:0] rs_code;
  input logic rs_trigger;
  input logic [FOLD_W-1:0] rs_fold;
  input logic rs_busy;
  input logic [CNT_W-1:0] rs_pend_n;
  input logic rs_inflight;
  input logic [15:0] rs_dropped;
  input logic [BANKS*USED_W-1:0] rs_spares_used;
  input logic [MAP_N-1:0] rec_used_q;
  input logic [MAP_N-1:0] rec_installed_q;
  input logic [MAP_N*ROW_W-1:0] rec_row_q;
  input logic [PEND_N-1:0] pend_valid_q;
  input logic [PEND_N*BANK_W-1:0] pend_bank_q;
  input logic [PEND_N*ROW_W-1:0] pend_row_q;
  input logic [PEND_N*SPARE_W-1:0] pend_spare_q;
  input logic [PEND_N*PEND_N-1:0] pend_older_q;
  input logic [PEND_W-1:0] offer_idx_q;
  input logic inflight_valid_q;
  input logic [BANK_W-1:0] inflight_bank_q;
  input logic [ROW_W-1:0] inflight_row_q;
  input logic [SPARE_W-1:0] inflight_spare_q;
  input logic inflight_trigger_q;
  input logic rq_valid_s2;
  input logic rq_cmd_s2;
  input logic [FOLD_W-1:0] rq_fold_s2;
  input logic ck_accept;
  input logic [SPARE_W-1:0] ck_spare;
  input logic ck_refuse;
  input logic [RP_CODE_W-1:0] ck_code;
  input logic ck_drop;

  wire take = rp_valid && rp_ready;
  wire done = rp_done_valid && rs_inflight;
  wire [ROW_W-1:0] offer_row = sk_row_of(rp_word);
  wire [BANK_W-1:0] offer_hash = sk_bank_of(rp_word);

  // holders of each spare, spares counted per bank
  logic [MAP_N*CNT_W-1:0] held_n;
  logic [BANKS*CNT_W-1:0] used_n;
  logic [MAP_N-1:0] acc_twice;
  logic addr_twice;
  logic inst_queued;
  logic row_twice;
  logic older_bad;

  always_comb begin
    held_n = '0;
    for (int e = 0; e < PEND_N; e++) begin
      if (pend_valid_q[e]) begin
        int m;
        m = pend_bank_q[e*BANK_W+:BANK_W] * SPARE_ROWS + pend_spare_q[e*SPARE_W+:SPARE_W];
        held_n[m*CNT_W+:CNT_W] += 1;
      end
    end
    if (inflight_valid_q) begin
      held_n[(inflight_bank_q*SPARE_ROWS+inflight_spare_q)*CNT_W+:CNT_W] += 1;
    end
    for (int b = 0; b < BANKS; b++) begin
      used_n[b*CNT_W+:CNT_W] = '0;
      for (int s = 0; s < SPARE_ROWS; s++) begin
        used_n[b*CNT_W+:CNT_W] += CNT_W'(rec_installed_q[b*SPARE_ROWS+s]) +
            held_n[(b*SPARE_ROWS+s)*CNT_W+:CNT_W];
      end
    end

    // the accept takes an unused spare
    acc_twice = '0;
    if (ck_accept) begin
      int m;
      m = rq_fold_s2[BANK_W-1:0] * SPARE_ROWS + ck_spare;
      if (rec_used_q[m] || ck_spare >= SPARE_ROWS) acc_twice[m] = 1'b1;
    end

    // addresses: pending entries and the repair in flight distinct and not installed, no row
    // installed twice in a bank
    addr_twice  = 1'b0;
    inst_queued = 1'b0;
    for (int e = 0; e < PEND_N; e++) begin
      if (pend_valid_q[e]) begin
        for (int f = e + 1; f < PEND_N; f++) begin
          if (pend_valid_q[f] && pend_bank_q[e*BANK_W+:BANK_W] == pend_bank_q[f*BANK_W+:BANK_W] &&
              pend_row_q[e*ROW_W+:ROW_W] == pend_row_q[f*ROW_W+:ROW_W])
            addr_twice = 1'b1;
        end
        if (inflight_valid_q && pend_bank_q[e*BANK_W+:BANK_W] == inflight_bank_q &&
            pend_row_q[e*ROW_W+:ROW_W] == inflight_row_q)
          addr_twice = 1'b1;
        for (int s = 0; s < SPARE_ROWS; s++) begin
          int m;
          m = pend_bank_q[e*BANK_W+:BANK_W] * SPARE_ROWS + s;
          if (rec_installed_q[m] && rec_row_q[m*ROW_W+:ROW_W] == pend_row_q[e*ROW_W+:ROW_W])
            inst_queued = 1'b1;
        end
      end
    end
    for (int s = 0; s < SPARE_ROWS; s++) begin
      int m;
      m = inflight_bank_q * SPARE_ROWS + s;
      if (inflight_valid_q && rec_installed_q[m] && rec_row_q[m*ROW_W+:ROW_W] == inflight_row_q)
        inst_queued = 1'b1;
    end
    row_twice = 1'b0;
    for (int b = 0; b < BANKS; b++) begin
      for (int s = 0; s < SPARE_ROWS; s++) begin
        for (int t = s + 1; t < SPARE_ROWS; t++) begin
          if (rec_installed_q[b*SPARE_ROWS+s] && rec_installed_q[b*SPARE_ROWS+t] &&
              rec_row_q[(b*SPARE_ROWS+s)*ROW_W+:ROW_W] == rec_row_q[(b*SPARE_ROWS+t)*ROW_W+:ROW_W])
            row_twice = 1'b1;
        end
      end
    end

    // the age matrix orders every two pending entries one way
    older_bad = 1'b0;
    for (int e = 0; e < PEND_N; e++) begin
      for (int f = e + 1; f < PEND_N; f++) begin
        if (pend_valid_q[e] && pend_valid_q[f] &&
            pend_older_q[e*PEND_N+f] == pend_older_q[f*PEND_N+e])
          older_bad = 1'b1;
      end
    end
  end

  // spares and addresses handed to the intake since reset, and last cycle's values
  bit given[int];
  bit sent[int];
  bit spare_given;
  bit addr_sent;
  logic live_q;
  logic inflight_q;
  logic take_q;
  logic retire_q;
  logic [RP_CODE_W-1:0] retire_code_q;

  // the address the intake holds
  logic [FOLD_W-1:0] held_fold_q;

  wire [31:0] take_spare = int'(rp_bank) * SPARE_ROWS + int'(rp_spare);
  wire [31:0] take_addr = int'({offer_row, rp_bank});
  wire [CNT_W-1:0] pend_count = CNT_W'($countones(pend_valid_q));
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

  always_comb begin
    spare_given = given.exists(take_spare);
    addr_sent   = sent.exists(take_addr);
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      given.delete();
      sent.delete();
      live_q <= 1'b0;
      inflight_q <= 1'b0;
      take_q <= 1'b0;
      retire_q <= 1'b0;
    end else begin
      if (take) begin
        given[take_spare] = 1'b1;
        sent[take_addr]   = 1'b1;
        held_fold_q <= FOLD_W'(take_addr);
      end
      live_q <= 1'b1;
      inflight_q <= rs_inflight;
      take_q <= take;
      retire_q <= done && !ck_refuse;
      retire_code_q <= RP_COPIED + RP_CODE_W'(rp_done_outcome);
    end
  end

  // no spare given out twice: the intake gets each spare once, every reserved spare has
  // exactly one holder and an installed one none, and an accept takes an unused spare
  a_spare_once :
  assert property (@(posedge clk) disable iff (!rst_n)
                   take |-> !spare_given && rp_spare < SPARE_ROWS);
  a_acc_spare :
  assert property (@(posedge clk) disable iff (!rst_n) acc_twice == '0);
  a_inst_used :
  assert property (@(posedge clk) disable iff (!rst_n) (rec_installed_q & ~rec_used_q) == '0);
  for (genvar gm = 0; gm < MAP_N; gm++) begin : g_spare
    a_spare_holder :
    assert property (@(posedge clk) disable iff (!rst_n)
                     held_n[gm*CNT_W+:CNT_W] == CNT_W'(rec_used_q[gm] && !rec_installed_q[gm]));
  end

  // no address queued twice, none queued while installed, no row installed twice in a bank,
  // and the intake gets each address once
  a_addr_once :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> !addr_sent);
  a_addr_apart :
  assert property (@(posedge clk) disable iff (!rst_n) !addr_twice);
  a_inst_not_queued :
  assert property (@(posedge clk) disable iff (!rst_n) !inst_queued);
  a_row_once :
  assert property (@(posedge clk) disable iff (!rst_n) !row_twice);

  // pending set: count within its size, ages ordered
  a_pend_count :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rs_pend_n == pend_count && rs_pend_n <= PEND_N);
  a_older :
  assert property (@(posedge clk) disable iff (!rst_n) !older_bad);

  // at most one repair in flight: nothing offered while one is, it starts only by a take and
  // ends only by its retirement, and a retirement comes only for it
  a_one_inflight :
  assert property (@(posedge clk) disable iff (!rst_n) rp_valid |-> !rs_inflight);
  a_inflight_take :
  assert property (@(posedge clk) disable iff (!rst_n)
                   live_q && rs_inflight && !inflight_q |-> take_q);
  a_inflight_until_done :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rs_inflight && !rp_done_valid |=> rs_inflight);
  a_done_inflight :
  assert property (@(posedge clk) disable iff (!rst_n) rp_done_valid |-> rs_inflight);

  // the offer: a running bank, the word of a pending address by the inverse hash
  a_offer_run :
  assert property (@(posedge clk) disable iff (!rst_n) rp_valid |-> bank_run[rp_bank]);
  a_offer_pend :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rp_valid |-> pend_valid_q[offer_idx_q] && offer_hash == rp_bank &&
                   pend_bank_q[offer_idx_q*BANK_W+:BANK_W] == rp_bank &&
                   pend_row_q[offer_idx_q*ROW_W+:ROW_W] == offer_row &&
                   TAG_SPARE_W'(pend_spare_q[offer_idx_q*SPARE_W+:SPARE_W]) == rp_spare);

  // spares used never above SPARE_ROWS: the installed spares of a bank and those held by its
  // pending repairs and the one in flight, as counted for the registers
  for (genvar gb = 0; gb < BANKS; gb++) begin : g_bank
    a_used_limit :
    assert property (@(posedge clk) disable iff (!rst_n) used_n[gb*CNT_W+:CNT_W] <= SPARE_ROWS);
    a_used_count :
    assert property (@(posedge clk) disable iff (!rst_n)
                     rs_spares_used[gb*USED_W+:USED_W] == used_n[gb*CNT_W+:CNT_W]);
  end

  // results: a refusal pulses rs_refused and is recorded, a retirement alone records its copy
  // outcome, and the retirement marks its own address repaired
  a_refused :
  assert property (@(posedge clk) disable iff (!rst_n) ck_refuse |=> rs_refused && rs_valid);
  a_retire_code :
  assert property (@(posedge clk) disable iff (!rst_n)
                   retire_q |-> rs_valid && rs_code == retire_code_q);
  a_mark_retire :
  assert property (@(posedge clk) disable iff (!rst_n)
                   mk_valid[0] |-> done && mk_repaired[0] && mk_fold[0+:FOLD_W] == held_fold_q);

  a_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
                   pend_valid_q != '0 || inflight_valid_q || rq_valid_s2 |-> rs_busy);
  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(known));

  // coverage: every legal result with its trigger, the copy outcome by trigger, drops
  localparam int RES_AUTO = 0;
  localparam int RES_CMD = 16;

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
    }
  endgroup

  covergroup cg_copy with function sample (int outcome, bit trigger);
    cp_outcome: coverpoint outcome {
      bins clean = {RP_OUT_CLEAN}; bins corrected = {RP_OUT_CORR}; bins poison = {RP_OUT_POISON};
    }
    cp_trigger: coverpoint trigger {bins hard_fault = {1'b0}; bins command = {1'b1};}
    x_outcome_trigger: cross cp_outcome, cp_trigger;
  endgroup

  covergroup cg_drop with function sample (int n, bit saturated);
    cp_drops: coverpoint n {bins one = {1}; bins several = {[2 : REQ_N]};}
    cp_saturated: coverpoint saturated {bins saturated = {1'b1};}
  endgroup

  cg_result cov_result = new;
  cg_copy   cov_copy = new;
  cg_drop   cov_drop = new;

  always @(posedge clk) begin
    if (rst_n && cov_on) begin
      int code;
      if (done) begin
        code = int'(rp_done_outcome) + 1;
        cov_result.sample((inflight_trigger_q ? RES_CMD : RES_AUTO) + code);
        cov_copy.sample(int'(rp_done_outcome), inflight_trigger_q);
      end
      if (ck_refuse) cov_result.sample((rq_cmd_s2 ? RES_CMD : RES_AUTO) + int'(ck_code));
      if (ck_drop) cov_drop.sample(1, rs_dropped == 16'hFFFF);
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
    .clk               (clk),
    .rst_n             (rst_n),
    .rq_valid          (rq_valid),
    .rq_fold           (rq_fold),
    .cmd_valid         (cmd_valid),
    .cmd_fold          (cmd_fold),
    .cfg_repair_auto   (cfg_repair_auto),
    .ij_unlocked       (ij_unlocked),
    .bank_run          (bank_run),
    .rp_valid          (rp_valid),
    .rp_ready          (rp_ready),
    .rp_word           (rp_word),
    .rp_bank           (rp_bank),
    .rp_spare          (rp_spare),
    .rp_done_valid     (rp_done_valid),
    .rp_done_outcome   (rp_done_outcome),
    .rp_bank_pend      (rp_bank_pend),
    .mk_valid          (mk_valid),
    .mk_fold           (mk_fold),
    .mk_repaired       (mk_repaired),
    .rs_refused        (rs_refused),
    .rs_valid          (rs_valid),
    .rs_code           (rs_code),
    .rs_trigger        (rs_trigger),
    .rs_fold           (rs_fold),
    .rs_busy           (rs_busy),
    .rs_pend_n         (rs_pend_n),
    .rs_inflight       (rs_inflight),
    .rs_dropped        (rs_dropped),
    .rs_spares_used    (rs_spares_used),
    .rec_used_q        (rec_used_q),
    .rec_installed_q   (rec_installed_q),
    .rec_row_q         (rec_row_q),
    .pend_valid_q      (pend_valid_q),
    .pend_bank_q       (pend_bank_q),
    .pend_row_q        (pend_row_q),
    .pend_spare_q      (pend_spare_q),
    .pend_older_q      (pend_older_q),
    .offer_idx_q       (offer_idx_q),
    .inflight_valid_q  (inflight_valid_q),
    .inflight_bank_q   (inflight_bank_q),
    .inflight_row_q    (inflight_row_q),
    .inflight_spare_q  (inflight_spare_q),
    .inflight_trigger_q(inflight_trigger_q),
    .rq_valid_s2       (rq_valid_s2),
    .rq_cmd_s2         (rq_cmd_s2),
    .rq_fold_s2        (rq_fold_s2),
    .ck_accept         (ck_accept),
    .ck_spare          (ck_spare),
    .ck_refuse         (ck_refuse),
    .ck_code           (ck_code),
    .ck_drop           (ck_drop)
);
