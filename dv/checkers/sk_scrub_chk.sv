module sk_scrub_chk #(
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
    fill_start,
    fill_valid,
    fill_row,
    fill_done,
    exit_start,
    exit_done,
    bank_run,
    sc_req,
    sc_gnt,
    sc_acc_valid,
    sc_acc_bank,
    sc_acc_we,
    sc_acc_tag,
    sc_ln_valid,
    sc_ln_fault,
    sc_wb_valid,
    sc_wb_ready,
    sc_wb_pend,
    scrub_urgent,
    cfg_scrub_backlog,
    cfg_chirp_align,
    ch_window,
    sc_on,
    sc_late,
    sc_forced,
    sc_forced_clear,
    lock_valid,
    lock_word,
    rq_kind_q,
    pt_pos_q,
    pt_bank_q,
    pt_res_q,
    pt_visit,
    pt_credit_q,
    pt_commit_q,
    wbq_vld_q,
    wbq_push,
    ex_pend_q,
    ex_act_q,
    ex_res_q,
    exq_vld_q,
    en_valid_q
);

  `include "sk_params.vh"

  localparam EXQ_N = 4;
  localparam [ROW_W-1:0] LAST_ROW = {ROW_W{1'b1}};
  localparam [1:0] KIND_PATROL = 2'd0;

  // bound of the guaranteed slot: cycles in a row with a visit possible and none done
  localparam PROGRESS_MAX = 2;

  input logic clk;
  input logic rst_n;
  input logic [BANKS-1:0] fill_start;
  input logic [BANKS-1:0] fill_valid;
  input logic [BANKS*ROW_W-1:0] fill_row;
  input logic [BANKS-1:0] fill_done;
  input logic [BANKS-1:0] exit_start;
  input logic [BANKS-1:0] exit_done;
  input logic [BANKS-1:0] bank_run;
  input logic [BANKS-1:0] sc_req;
  input logic [BANKS-1:0] sc_gnt;
  input logic sc_acc_valid;
  input logic [BANK_W-1:0] sc_acc_bank;
  input logic sc_acc_we;
  input logic [TAG_W-1:0] sc_acc_tag;
  input logic sc_ln_valid;
  input logic sc_ln_fault;
  input logic sc_wb_valid;
  input logic sc_wb_ready;
  input logic [BANKS-1:0] sc_wb_pend;
  input logic scrub_urgent;
  input logic [15:0] cfg_scrub_backlog;
  input logic cfg_chirp_align;
  input logic ch_window;
  input logic sc_on;
  input logic sc_late;
  input logic [31:0] sc_forced;
  input logic sc_forced_clear;
  input logic [HAZ_N-1:0] lock_valid;
  input logic [HAZ_N*WORD_W-1:0] lock_word;
  input logic [1:0] rq_kind_q;
  input logic [WORD_W-1:0] pt_pos_q;
  input logic [BANK_W-1:0] pt_bank_q;
  input logic [$clog2(SC_WBQ_N):0] pt_res_q;
  input logic pt_visit;
  input logic [SC_CREDIT_W-1:0] pt_credit_q;
  input logic pt_commit_q;
  input logic [SC_WBQ_N-1:0] wbq_vld_q;
  input logic wbq_push;
  input logic [BANKS-1:0] ex_pend_q;
  input logic ex_act_q;
  input logic [$clog2(EXQ_N):0] ex_res_q;
  input logic [EXQ_N-1:0] exq_vld_q;
  input logic en_valid_q;

  logic [BANKS-1:0] chk_exit_open;
  logic chk_head_locked;
  logic chk_can_visit;
  int chk_idle_run;
  logic [SC_CREDIT_W-1:0] chk_lag;
  logic chk_at_lag;
  logic chk_patrol_req;
  logic chk_patrol_req_q;
  logic chk_align_q;
  logic chk_free_q;
  logic [SC_CREDIT_W-1:0] chk_lag_q;
  logic chk_forced_may;
  logic chk_forced_may_q;
  logic chk_forced_clear_q;
  logic [31:0] chk_forced_q;

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    // $past of this wire reads wrong in Verilator 5, so $past takes the slice
    wire [ROW_W-1:0] row = fill_row[bank*ROW_W+:ROW_W];

    // a fill is started only on a bank that is not filling
    a_start_idle :
    assert property (@(posedge clk) disable iff (!rst_n) fill_start[bank] |-> !fill_valid[bank]);

    a_first_row :
    assert property (@(posedge clk) disable iff (!rst_n)
        fill_start[bank] |=> fill_valid[bank] && row == 0);

    // one row a cycle, in order, to the last
    a_next_row :
    assert property (@(posedge clk) disable iff (!rst_n)
        fill_valid[bank] && row != LAST_ROW |=> fill_valid[bank] && row == $past(
        fill_row[bank*ROW_W+:ROW_W]
    ) + 1'b1);

    a_done_after_last :
    assert property (@(posedge clk) disable iff (!rst_n)
        fill_valid[bank] && row == LAST_ROW |=> fill_done[bank] && !fill_valid[bank]);

    a_done_only_after_last :
    assert property (@(posedge clk) disable iff (!rst_n) fill_done[bank] |-> $past(
        fill_valid[bank] && fill_row[bank*ROW_W+:ROW_W] == LAST_ROW
    ));

    // exit_done once per exit_start
    a_exit_done_once :
    assert property (@(posedge clk) disable iff (!rst_n) exit_done[bank] |-> chk_exit_open[bank]);
    a_exit_start_closed :
    assert property (@(posedge clk) disable iff (!rst_n)
        exit_start[bank] |-> !chk_exit_open[bank] || exit_done[bank]);

    // a patrol read is requested only at a bank that ran when it was chosen
    a_patrol_run :
    assert property (@(posedge clk) disable iff (!rst_n)
        sc_req[bank] && rq_kind_q == KIND_PATROL |-> $past(
        bank_run[bank]
    ));
  end

  // a queued write-back shows its bank as pending
  a_pend_queued :
  assert property (@(posedge clk) disable iff (!rst_n) sc_wb_valid |-> sc_wb_pend != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) chk_exit_open <= '0;
    else chk_exit_open <= (chk_exit_open & ~exit_done) | exit_start;
  end

  // requester handshake: one bank a cycle, accept only a granted bank requested last cycle,
  // no request of a bank in the cycle its grant arrives
  a_req_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(sc_req));
  a_acc_granted :
  assert property (@(posedge clk) disable iff (!rst_n) sc_acc_valid |-> sc_gnt[sc_acc_bank]);
  logic [BANKS-1:0] chk_req_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) chk_req_q <= '0;
    else chk_req_q <= sc_req;
  end
  a_acc_requested :
  assert property (@(posedge clk) disable iff (!rst_n) sc_acc_valid |-> chk_req_q[sc_acc_bank]);
  a_no_rerequest :
  assert property (@(posedge clk) disable iff (!rst_n) (sc_req & sc_gnt) == '0);
  a_tag_inj_clear :
  assert property (@(posedge clk) disable iff (!rst_n) sc_acc_valid |-> !sc_acc_tag[TAG_INJ]);
  a_exit_write_kind :
  assert property (@(posedge clk) disable iff (!rst_n) sc_acc_valid && sc_acc_we |-> !sc_acc_tag[0]);

  // queues never overflow, reservations stay within them
  a_wbq_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      wbq_push |-> !(&wbq_vld_q) || (sc_wb_valid && sc_wb_ready));
  a_wbq_res :
  assert property (@(posedge clk) disable iff (!rst_n) pt_res_q <= SC_WBQ_N && $countones(
      wbq_vld_q
  ) <= pt_res_q);
  a_exq_room :
  assert property (@(posedge clk) disable iff (!rst_n) en_valid_q |-> !(&exq_vld_q) || sc_acc_we);
  a_exq_res :
  assert property (@(posedge clk) disable iff (!rst_n) ex_res_q <= EXQ_N && $countones(
      exq_vld_q
  ) <= ex_res_q);
  // a word that the decoder copies disagree on is written nothing
  a_fault_no_wb :
  assert property (@(posedge clk) disable iff (!rst_n) sc_ln_valid && sc_ln_fault |-> !wbq_push);
  a_fault_no_exit_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      sc_ln_valid && sc_ln_fault |=> !en_valid_q);

  a_wb_ready_valid :
  assert property (@(posedge clk) disable iff (!rst_n) sc_wb_ready |-> sc_wb_valid);

  // urgent only with credits, and only while on
  a_urgent_credit :
  assert property (@(posedge clk) disable iff (!rst_n) scrub_urgent |-> sc_on && pt_credit_q != '0);
  a_late_on :
  assert property (@(posedge clk) disable iff (!rst_n) sc_late |=> !sc_late);

  // lag limit of the chirp alignment
  assign chk_lag = cfg_scrub_backlog != '0 ? cfg_scrub_backlog : SC_CREDIT_W'(SC_LAG_DEFAULT);
  assign chk_at_lag = pt_credit_q >= chk_lag;

  // progress: urgent, on, no exit pass, room for a read, the next word's bank running and
  // its word not locked, and with alignment on the window open or the credits at the lag limit;
  // the next visit spends a credit within PROGRESS_MAX + 1 cycles
  always_comb begin
    chk_head_locked = 1'b0;
    for (int h = 0; h < HAZ_N; h++)
    if (lock_valid[h] && lock_word[h*WORD_W+:WORD_W] == pt_pos_q) chk_head_locked = 1'b1;
    chk_can_visit = scrub_urgent && sc_on && !ex_act_q && ex_pend_q == '0 && exq_vld_q == '0 &&
        pt_res_q < SC_WBQ_N && bank_run[pt_bank_q] && !chk_head_locked &&
        (!cfg_chirp_align || ch_window || chk_at_lag);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) chk_idle_run <= 0;
    else if (chk_can_visit && !pt_visit) chk_idle_run <= chk_idle_run + 1;
    else chk_idle_run <= 0;
  end

  a_progress :
  assert property (@(posedge clk) disable iff (!rst_n) chk_idle_run <= PROGRESS_MAX);

  // A patrol read requested now and not in the last cycle is a new read, chosen in the last
  // cycle. The credit count of this cycle is the one after that cycle's earn and visit.
  assign chk_patrol_req = sc_req != '0 && rq_kind_q == KIND_PATROL;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_patrol_req_q <= 1'b0;
      chk_align_q      <= 1'b0;
      chk_free_q       <= 1'b0;
      chk_lag_q        <= '0;
    end else begin
      chk_patrol_req_q <= chk_patrol_req;
      chk_align_q      <= cfg_chirp_align;
      chk_free_q       <= ch_window || pt_commit_q;
      chk_lag_q        <= chk_lag;
    end
  end

  // with alignment on, a new read is chosen in the window, at the lag limit or after a lock wait
  a_align_new_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_patrol_req && !chk_patrol_req_q && chk_align_q |-> chk_free_q || pt_credit_q >= chk_lag_q);

  // forced reads: one more only at a patrol accept with alignment on and the window closed
  assign chk_forced_may = sc_acc_valid && !sc_acc_we && !sc_acc_tag[0] && cfg_chirp_align &&
      !ch_window;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_forced_may_q   <= 1'b0;
      chk_forced_clear_q <= 1'b0;
      chk_forced_q       <= '0;
    end else begin
      chk_forced_may_q   <= chk_forced_may;
      chk_forced_clear_q <= sc_forced_clear;
      chk_forced_q       <= sc_forced;
    end
  end

  a_forced_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      !chk_forced_clear_q && !chk_forced_may_q |-> sc_forced == chk_forced_q);
  a_forced_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      !chk_forced_clear_q && chk_forced_may_q |->
      sc_forced == chk_forced_q || sc_forced == chk_forced_q + 32'd1);
  a_forced_clear :
  assert property (@(posedge clk) disable iff (!rst_n) chk_forced_clear_q |-> sc_forced <= 32'd1);

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {fill_valid, fill_done, sc_req, sc_acc_valid, sc_wb_valid, scrub_urgent, exit_done, sc_late}
  ));

  cover property (@(posedge clk) disable iff (!rst_n) sc_acc_valid && sc_acc_we);
  cover property (@(posedge clk) disable iff (!rst_n) sc_acc_valid && scrub_urgent);
  cover property (@(posedge clk) disable iff (!rst_n) &wbq_vld_q);
  cover property (@(posedge clk) disable iff (!rst_n) |exit_done);
  cover property (@(posedge clk) disable iff (!rst_n) sc_late);
  cover property (@(posedge clk) disable iff (!rst_n)
      chk_patrol_req && !chk_patrol_req_q && chk_align_q && !chk_free_q);
  cover property (@(posedge clk) disable iff (!rst_n)
      chk_patrol_req && chk_patrol_req_q && chk_align_q && !ch_window && !chk_at_lag);

endmodule

bind sk_scrub sk_scrub_chk #(
    .DATA_W(DATA_W),
    .ECC_T (ECC_T),
    .GF_M  (GF_M),
    .BANKS (BANKS),
    .ROWS  (ROWS),
    .PORTS (PORTS),
    .ID_W  (ID_W),
    .ADDR_W(ADDR_W)
) u_scrub_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .fill_start       (fill_start),
    .fill_valid       (fill_valid),
    .fill_row         (fill_row),
    .fill_done        (fill_done),
    .exit_start       (exit_start),
    .exit_done        (exit_done),
    .bank_run         (bank_run),
    .sc_req           (sc_req),
    .sc_gnt           (sc_gnt),
    .sc_acc_valid     (sc_acc_valid),
    .sc_acc_bank      (sc_acc_bank),
    .sc_acc_we        (sc_acc_we),
    .sc_acc_tag       (sc_acc_tag),
    .sc_ln_valid      (sc_ln_valid),
    .sc_ln_fault      (sc_ln_fault),
    .sc_wb_valid      (sc_wb_valid),
    .sc_wb_ready      (sc_wb_ready),
    .sc_wb_pend       (sc_wb_pend),
    .scrub_urgent     (scrub_urgent),
    .cfg_scrub_backlog(cfg_scrub_backlog),
    .cfg_chirp_align  (cfg_chirp_align),
    .ch_window        (ch_window),
    .sc_on            (sc_on),
    .sc_late          (sc_late),
    .sc_forced        (sc_forced),
    .sc_forced_clear  (sc_forced_clear),
    .lock_valid       (lock_valid),
    .lock_word        (lock_word),
    .rq_kind_q        (rq_kind_q),
    .pt_pos_q         (pt_pos_q),
    .pt_bank_q        (pt_bank_q),
    .pt_res_q         (pt_res_q),
    .pt_visit         (pt_visit),
    .pt_credit_q      (pt_credit_q),
    .pt_commit_q      (pt_commit_q),
    .wbq_vld_q        (wbq_vld_q),
    .wbq_push         (wbq_push),
    .ex_pend_q        (ex_pend_q),
    .ex_act_q         (ex_act_q),
    .ex_res_q         (ex_res_q),
    .exq_vld_q        (exq_vld_q),
    .en_valid_q       (en_valid_q)
);
