module sk_scrub #(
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
    sc_acc_row,
    sc_acc_code,
    sc_acc_tag,
    sc_ln_fast_valid,
    sc_ln_fast_tag,
    sc_ln_fast_fault,
    sc_ln_valid,
    sc_ln_status,
    sc_ln_data,
    sc_ln_raw,
    sc_ln_fold,
    sc_ln_tag,
    sc_ln_fault,
    sc_wb_valid,
    sc_wb_ready,
    sc_wb_word,
    sc_wb_bank,
    sc_wb_pend,
    scrub_urgent,
    cfg_scrub_enable,
    cfg_scrub_period,
    cfg_scrub_backlog,
    cfg_chirp_align,
    ch_window,
    sc_passes,
    sc_last_cycles,
    sc_pos,
    sc_on,
    sc_late,
    sc_forced,
    sc_forced_clear,
    lock_valid,
    lock_word,
    sc_lock_wait
);

  `include "sk_params.vh"
  `include "sk_hash.vh"

  input clk;
  input rst_n;

  // zero fill, one row counter per bank
  input [BANKS-1:0] fill_start;
  output [BANKS-1:0] fill_valid;
  output [BANKS*ROW_W-1:0] fill_row;
  output [BANKS-1:0] fill_done;

  // exit passes
  input [BANKS-1:0] exit_start;
  output [BANKS-1:0] exit_done;
  input [BANKS-1:0] bank_run;

  // crossbar requester
  output [BANKS-1:0] sc_req;
  input [BANKS-1:0] sc_gnt;
  output sc_acc_valid;
  output [BANK_W-1:0] sc_acc_bank;
  output sc_acc_we;
  output [ROW_W-1:0] sc_acc_row;
  output [STORED_W-1:0] sc_acc_code;
  output [TAG_W-1:0] sc_acc_tag;

  // scrub lane, fast path of clean words
  input sc_ln_fast_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  // only the kind bit of the tag is used
  input [TAG_W-1:0] sc_ln_fast_tag;
  /* verilator lint_on UNUSEDSIGNAL */
  input sc_ln_fast_fault;

  // scrub lane, full decoder output
  input sc_ln_valid;
  input [2:0] sc_ln_status;
  input [DATA_W-1:0] sc_ln_data;
  /* verilator lint_off UNUSEDSIGNAL */
  // only the data bits of the raw word and the kind bit of the tag are used
  input [STORED_W-1:0] sc_ln_raw;
  input [FOLD_W-1:0] sc_ln_fold;
  input [TAG_W-1:0] sc_ln_tag;
  /* verilator lint_on UNUSEDSIGNAL */
  input sc_ln_fault;

  // write-back requests to the rmw intake
  output sc_wb_valid;
  input sc_wb_ready;
  output [WORD_W-1:0] sc_wb_word;
  output [BANK_W-1:0] sc_wb_bank;
  output [BANKS-1:0] sc_wb_pend;

  // guaranteed slot
  output scrub_urgent;

  // configuration
  input cfg_scrub_enable;
  input [23:0] cfg_scrub_period;
  input [15:0] cfg_scrub_backlog;

  // chirp alignment
  input cfg_chirp_align;
  input ch_window;

  // patrol status
  output [31:0] sc_passes;
  output [31:0] sc_last_cycles;
  output [WORD_W-1:0] sc_pos;
  output sc_on;
  output sc_late;
  output [31:0] sc_forced;
  input sc_forced_clear;

  // hazard table broadcast and the patrol's wait on it
  input [HAZ_N-1:0] lock_valid;
  input [HAZ_N*WORD_W-1:0] lock_word;
  output [HAZ_N-1:0] sc_lock_wait;


  // exit write buffer depth, and pointer widths
  localparam EXQ_N = 4;
  localparam QP_W = $clog2(SC_WBQ_N);
  localparam XP_W = $clog2(EXQ_N);
  localparam CNT_W = QP_W + 1;
  localparam XCNT_W = XP_W + 1;

  localparam [ROW_W-1:0] LAST_ROW = {ROW_W{1'b1}};
  localparam [WORD_W-1:0] LAST_WORD = {WORD_W{1'b1}};
  localparam [SC_CREDIT_W-1:0] CREDIT_MAX = {SC_CREDIT_W{1'b1}};
  localparam [SC_CREDIT_W-1:0] LAG_DEFAULT = SC_LAG_DEFAULT[SC_CREDIT_W-1:0];
  localparam [CNT_W-1:0] WBQ_SLOTS = SC_WBQ_N;
  localparam [XCNT_W-1:0] EXQ_SLOTS = EXQ_N;

  // access kinds, the exit read is marked in tag bit 0
  localparam KIND_W = 2;
  localparam [KIND_W-1:0] KIND_PATROL = 2'd0;
  localparam [KIND_W-1:0] KIND_EXIT_RD = 2'd1;
  localparam [KIND_W-1:0] KIND_EXIT_WR = 2'd2;

  integer                       h;
  integer                       q;

  // request of this cycle, chosen last cycle
  reg                           rq_valid_q;
  reg     [         KIND_W-1:0] rq_kind_q;
  reg     [         BANK_W-1:0] rq_bank_q;
  reg     [          BANKS-1:0] rq_boh_q;
  reg     [          ROW_W-1:0] rq_row_q;
  reg     [           XP_W-1:0] rq_xidx_q;
  reg                           rq_on_q;
  reg                           rq_forced_q;

  // request made last cycle, whose grant arrives this cycle
  reg     [          BANKS-1:0] ls_boh_q;
  reg     [         KIND_W-1:0] ls_kind_q;
  reg     [         BANK_W-1:0] ls_bank_q;
  reg     [          ROW_W-1:0] ls_row_q;
  reg     [           XP_W-1:0] ls_xidx_q;
  reg                           ls_on_q;
  reg                           ls_forced_q;

  wire                          gnt_hit;
  wire                          acc_patrol;
  wire                          acc_exit_rd;
  wire                          acc_exit_wr;
  wire    [          BANKS-1:0] req_now;

  // patrol state
  reg                           pt_on_q;
  reg                           pt_first_q;
  reg     [         WORD_W-1:0] pt_pos_q;
  reg     [         BANK_W-1:0] pt_bank_q;
  reg     [         WORD_W-1:0] pt_next_q;
  reg     [         BANK_W-1:0] pt_nbank_q;
  reg     [    SC_CREDIT_W-1:0] pt_credit_q;
  reg                           pt_urgent_q;
  reg     [               23:0] pt_tick_q;
  reg     [               23:0] pt_pm1_q;
  reg     [               31:0] pt_cycles_q;
  reg     [           WORD_W:0] pt_earned_q;
  reg     [    SC_CREDIT_W-1:0] pt_over_q;
  reg                           pt_late_sent_q;
  reg                           pt_late_q;
  reg     [               31:0] pt_passes_q;
  reg     [               31:0] pt_last_q;
  reg                           pt_commit_q;
  reg                           pt_tick_zero_q;
  reg     [          CNT_W-1:0] pt_res_q;
  reg     [          HAZ_N-1:0] pt_wait_q;
  reg     [               31:0] pt_forced_q;

  wire                          pt_on_d;
  wire                          pt_turn_on;
  wire                          pt_earn;
  wire                          pt_visit_acc;
  wire                          pt_skip;
  wire                          pt_visit;
  wire                          pt_pass_end;
  wire                          pt_start;
  reg     [    SC_CREDIT_W-1:0] pt_credit_d;
  wire    [    SC_CREDIT_W-1:0] pt_credit_up;
  wire    [    SC_CREDIT_W-1:0] pt_credit_down;
  reg                           pt_credit_nz;
  reg                           pt_credit_ge;
  wire    [    SC_CREDIT_W-1:0] pt_lag;
  wire                          pt_urgent_on;
  wire                          pt_urgent_d;
  wire                          pt_held;
  wire                          pt_free;
  wire                          pt_keep;
  wire                          pt_late_hit;
  wire                          pt_forced_add;
  wire    [         WORD_W-1:0] pt_next_inc;
  wire    [         WORD_W-1:0] hd_word;
  wire    [         BANK_W-1:0] hd_bank;
  reg     [          HAZ_N-1:0] hd_lmatch;
  wire                          hd_locked;
  wire                          pt_want;
  wire    [          CNT_W-1:0] pt_res_base;
  wire    [          CNT_W-1:0] pt_res_pop;
  wire    [          CNT_W-1:0] pt_res_d;
  wire                          pt_room;
  wire                          pt_gate;
  wire                          pt_ok;
  wire    [          HAZ_N-1:0] pt_wait_d;

  // write-back queue
  reg     [       SC_WBQ_N-1:0] wbq_vld_q;
  reg     [           QP_W-1:0] wbq_wr_q;
  reg     [           QP_W-1:0] wbq_rd_q;
  reg     [SC_WBQ_N*WORD_W-1:0] wbq_word_q;
  reg     [ SC_WBQ_N*BANKS-1:0] wbq_boh_q;
  reg     [SC_WBQ_N*BANK_W-1:0] wbq_bank_q;
  wire                          wbq_push;
  wire                          wbq_pop;
  reg     [          BANKS-1:0] wbq_pend;

  // exit passes
  reg     [          BANKS-1:0] ex_pend_q;
  reg                           ex_act_q;
  reg     [         BANK_W-1:0] ex_bank_q;
  reg     [          BANKS-1:0] ex_boh_q;
  reg     [          ROW_W-1:0] ex_row_q;
  reg                           ex_rdall_q;
  reg     [         XCNT_W-1:0] ex_res_q;
  reg     [          BANKS-1:0] ex_done_q;
  reg     [          BANKS-1:0] ex_first;
  reg     [         BANK_W-1:0] ex_first_idx;
  wire                          ex_begin;
  wire                          ex_finish;
  wire    [          ROW_W-1:0] ex_row_d;
  wire                          ex_rdall_d;
  wire    [         XCNT_W-1:0] ex_res_d;
  wire                          xr_ok;
  wire                          xw_ok;

  // exit write buffer
  reg     [          EXQ_N-1:0] exq_vld_q;
  reg     [           XP_W-1:0] exq_wr_q;
  reg     [           XP_W-1:0] exq_rd_q;
  reg     [    EXQ_N*ROW_W-1:0] exq_row_q;
  reg     [ EXQ_N*STORED_W-1:0] exq_code_q;
  wire    [           XP_W-1:0] exq_rd_d;
  wire                          exq_any_d;

  // lane outcome and the exit encode stage
  wire                          ln_exit;
  wire                          ln_fix;
  wire                          ln_fast_patrol;
  wire                          ln_fast_exit;
  wire                          ln_poison;
  wire                          ln_drop;
  wire    [          ROW_W-1:0] ln_row;
  wire    [         WORD_W-1:0] ln_word;
  reg                           en_valid_q;
  reg                           en_poison_q;
  reg     [         DATA_W-1:0] en_data_q;
  reg     [         FOLD_W-1:0] en_fold_q;
  wire    [       STORED_W-1:0] en_code;

  // request selection
  reg                           sel_valid;
  reg     [         KIND_W-1:0] sel_kind;
  reg     [         BANK_W-1:0] sel_bank;
  reg     [          ROW_W-1:0] sel_row;
  reg     [          BANKS-1:0] sel_boh;
  wire                          sel_forced;

  // fill counters
  genvar bank;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_fill
      reg              fill_active_q;
      reg              fill_done_q;
      reg  [ROW_W-1:0] fill_row_q;

      wire             fill_last_row = fill_active_q && fill_row_q == LAST_ROW;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          fill_active_q <= 1'b0;
          fill_done_q   <= 1'b0;
          fill_row_q    <= {ROW_W{1'b0}};
        end else begin
          fill_done_q <= fill_last_row;
          if (fill_start[bank]) begin
            fill_active_q <= 1'b1;
            fill_row_q    <= {ROW_W{1'b0}};
          end else if (fill_active_q) begin
            fill_active_q <= !fill_last_row;
            fill_row_q    <= fill_row_q + 1'b1;
          end
        end
      end

      assign fill_valid[bank]            = fill_active_q;
      assign fill_row[bank*ROW_W+:ROW_W] = fill_row_q;
      assign fill_done[bank]             = fill_done_q;
    end
  endgenerate

  // accept of the grant for last cycle's request; nothing is requested in that cycle
  assign gnt_hit = |(sc_gnt & ls_boh_q);
  assign acc_patrol = gnt_hit && ls_kind_q == KIND_PATROL;
  assign acc_exit_rd = gnt_hit && ls_kind_q == KIND_EXIT_RD;
  assign acc_exit_wr = gnt_hit && ls_kind_q == KIND_EXIT_WR;
  assign req_now = rq_boh_q & {BANKS{rq_valid_q & ~gnt_hit}};

  assign sc_req = req_now;
  assign sc_acc_valid = gnt_hit;
  assign sc_acc_bank = ls_bank_q;
  assign sc_acc_we = ls_kind_q == KIND_EXIT_WR;
  assign sc_acc_row = ls_row_q;
  assign sc_acc_code = exq_code_q[ls_xidx_q*STORED_W+:STORED_W] & {STORED_W{sc_acc_we}};
  assign sc_acc_tag = {{(TAG_W - 1) {1'b0}}, ls_kind_q == KIND_EXIT_RD};

  // patrol on, pass start and credits
  assign pt_on_d = cfg_scrub_enable && cfg_scrub_period != 24'd0;
  assign pt_turn_on = pt_on_d & ~pt_on_q;
  assign pt_earn = pt_on_q && (pt_first_q || pt_tick_zero_q);

  // a read counts as a visit when it was requested and accepted with the patrol on
  assign pt_visit_acc = acc_patrol & ls_on_q & pt_on_q;
  assign pt_held = rq_valid_q && rq_kind_q == KIND_PATROL && !gnt_hit;
  assign pt_skip = pt_on_q && pt_credit_q != {SC_CREDIT_W{1'b0}} && !bank_run[pt_bank_q] &&
      !pt_held && !pt_visit_acc;
  assign pt_visit = pt_visit_acc | pt_skip;
  assign pt_forced_add = acc_patrol && ls_forced_q && cfg_chirp_align && !ch_window;
  assign pt_pass_end = pt_visit && pt_pos_q == LAST_WORD;
  assign pt_start = pt_turn_on | (pt_on_q & pt_on_d & pt_pass_end);

  // The lag limit is SCRUB_BACKLOG, or the default where that is zero. Without alignment its
  // compare is used only when SCRUB_BACKLOG is set, where the two are the same.
  assign pt_lag = (cfg_scrub_backlog != 16'd0) ? cfg_scrub_backlog : LAG_DEFAULT;

  // The earn and the visit arrive late, so the count, its zero test and its lag compare are made
  // for each step and the two only select.
  assign pt_credit_up = pt_credit_q + 1'b1;
  assign pt_credit_down = pt_credit_q - 1'b1;

  always @* begin
    if (!pt_on_q || !pt_on_d) begin
      pt_credit_d  = {SC_CREDIT_W{1'b0}};
      pt_credit_nz = 1'b0;
      pt_credit_ge = 1'b0;
    end else if (pt_earn && !pt_visit && pt_credit_q != CREDIT_MAX) begin
      pt_credit_d  = pt_credit_up;
      pt_credit_nz = 1'b1;
      pt_credit_ge = pt_credit_up >= pt_lag;
    end else if (!pt_earn && pt_visit) begin
      pt_credit_d  = pt_credit_down;
      pt_credit_nz = pt_credit_q != {{(SC_CREDIT_W - 1) {1'b0}}, 1'b1};
      pt_credit_ge = pt_credit_down >= pt_lag;
    end else begin
      pt_credit_d  = pt_credit_q;
      pt_credit_nz = pt_credit_q != {SC_CREDIT_W{1'b0}};
      pt_credit_ge = pt_credit_q >= pt_lag;
    end
  end

  // urgent from the lag limit until the credits are spent
  assign pt_urgent_on = cfg_chirp_align || cfg_scrub_backlog != 16'd0;
  assign pt_urgent_d = (pt_urgent_on && pt_credit_ge) || (pt_urgent_q && pt_credit_nz);

  // late at an earn past BANKS x ROWS credits, and with alignment past the lag limit beyond them
  assign pt_late_hit = pt_earn && pt_earned_q[WORD_W] && (!cfg_chirp_align || pt_over_q >= pt_lag);

  // next visit's word and bank, the following one kept ahead
  assign pt_next_inc = pt_next_q + 1'b1;
  assign hd_word = pt_visit ? pt_next_q : pt_pos_q;
  assign hd_bank = pt_visit ? pt_nbank_q : pt_bank_q;

  always @* begin
    for (h = 0; h < HAZ_N; h = h + 1) begin
      hd_lmatch[h] = lock_valid[h] && lock_word[h*WORD_W+:WORD_W] == hd_word;
    end
  end

  assign hd_locked = |hd_lmatch;

  // read slots: reads in flight and queued write-backs. a clean word frees its slot on the
  // decoder's fast path, ten cycles before its full outcome, so only reads that may still need a
  // write-back hold one
  assign pt_res_base = pt_res_q + {{(CNT_W - 1) {1'b0}}, acc_patrol} -
      {{(CNT_W - 1) {1'b0}}, ln_fast_patrol} -
      {{(CNT_W - 1) {1'b0}}, sc_ln_valid & ~ln_exit & (ln_poison | ln_drop)};
  assign pt_res_pop = pt_res_base - {{(CNT_W - 1) {1'b0}}, 1'b1};

  // the intake's take of a write-back arrives late, so it only picks between two counts
  assign pt_res_d = wbq_pop ? pt_res_pop : pt_res_base;
  assign pt_room = wbq_pop ? pt_res_pop < WBQ_SLOTS : pt_res_base < WBQ_SLOTS;

  // With alignment on, a new read outside the chirp window waits for the lag limit, and so does
  // a wait on a lock. The read requested in this cycle is chosen again whatever the window, so the
  // window never withdraws it.
  assign pt_free = !cfg_chirp_align || ch_window || pt_commit_q;
  assign pt_keep = pt_on_q && pt_on_d && pt_held && pt_credit_nz;

  // a word whose lock the patrol waited on is read even if the patrol stops, to end the bar
  assign pt_want = (pt_on_q && pt_on_d && !pt_turn_on) ?
      pt_credit_nz && (pt_free || pt_credit_ge) : pt_commit_q & ~pt_on_d;
  assign pt_gate = pt_want && bank_run[hd_bank];
  assign pt_ok = pt_room && (pt_want || pt_keep) && bank_run[hd_bank] && !hd_locked;
  assign pt_wait_d = hd_lmatch & {HAZ_N{pt_room & pt_gate}};

  // exit passes run one at a time, lowest bank first
  always @* begin
    ex_first = {BANKS{1'b0}};
    ex_first_idx = {BANK_W{1'b0}};
    for (q = BANKS - 1; q >= 0; q = q - 1) begin
      if (ex_pend_q[q]) begin
        ex_first = {BANKS{1'b0}};
        ex_first[q] = 1'b1;
        ex_first_idx = q[BANK_W-1:0];
      end
    end
  end

  assign ex_begin = !ex_act_q && |ex_pend_q;
  assign ex_finish = ex_act_q && ex_rdall_q && ex_res_q == {XCNT_W{1'b0}};
  assign ex_row_d = acc_exit_rd ? ex_row_q + 1'b1 : ex_row_q;
  assign ex_rdall_d = ex_rdall_q | (acc_exit_rd && ex_row_q == LAST_ROW);
  assign ex_res_d = ex_res_q + {{(XCNT_W - 1) {1'b0}}, acc_exit_rd} -
      {{(XCNT_W - 1) {1'b0}}, ln_fast_exit} -
      {{(XCNT_W - 1) {1'b0}}, sc_ln_valid & ln_exit & (ln_poison | ln_drop)} -
      {{(XCNT_W - 1) {1'b0}}, acc_exit_wr};
  assign xr_ok = ex_act_q && !ex_finish && !ex_rdall_d && ex_res_d < EXQ_SLOTS;

  // exit writes first, then exit reads, then the patrol
  assign exq_rd_d = acc_exit_wr ? exq_rd_q + 1'b1 : exq_rd_q;
  assign exq_any_d = |(exq_vld_q & ~({{(EXQ_N - 1) {1'b0}}, acc_exit_wr} << exq_rd_q));
  assign xw_ok = exq_any_d;

  always @* begin
    sel_valid = 1'b1;
    sel_kind  = KIND_PATROL;
    sel_bank  = hd_bank;
    sel_row   = sk_row_of(hd_word);
    if (xw_ok) begin
      sel_kind = KIND_EXIT_WR;
      sel_bank = ex_bank_q;
      sel_row  = exq_row_q[exq_rd_d*ROW_W+:ROW_W];
    end else if (xr_ok) begin
      sel_kind = KIND_EXIT_RD;
      sel_bank = ex_bank_q;
      sel_row  = ex_row_d;
    end else if (!pt_ok) begin
      sel_valid = 1'b0;
    end
    sel_boh = {BANKS{1'b0}};
    sel_boh[sel_bank] = sel_valid;
  end

  // forced bit, kept while the same read is chosen again
  assign sel_forced = pt_held ? rq_forced_q : !ch_window;

  // request registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rq_valid_q  <= 1'b0;
      rq_kind_q   <= KIND_PATROL;
      rq_bank_q   <= {BANK_W{1'b0}};
      rq_boh_q    <= {BANKS{1'b0}};
      rq_row_q    <= {ROW_W{1'b0}};
      rq_xidx_q   <= {XP_W{1'b0}};
      rq_on_q     <= 1'b0;
      rq_forced_q <= 1'b0;
      ls_boh_q    <= {BANKS{1'b0}};
      ls_kind_q   <= KIND_PATROL;
      ls_bank_q   <= {BANK_W{1'b0}};
      ls_row_q    <= {ROW_W{1'b0}};
      ls_xidx_q   <= {XP_W{1'b0}};
      ls_on_q     <= 1'b0;
      ls_forced_q <= 1'b0;
    end else begin
      rq_valid_q  <= sel_valid;
      rq_kind_q   <= sel_kind;
      rq_bank_q   <= sel_bank;
      rq_boh_q    <= sel_boh;
      rq_row_q    <= sel_row;
      rq_xidx_q   <= exq_rd_d;
      rq_on_q     <= pt_on_q & pt_on_d & ~pt_turn_on;
      rq_forced_q <= sel_forced;
      ls_boh_q    <= req_now;
      ls_kind_q   <= rq_kind_q;
      ls_bank_q   <= rq_bank_q;
      ls_row_q    <= rq_row_q;
      ls_xidx_q   <= rq_xidx_q;
      ls_on_q     <= rq_on_q & pt_on_q;
      ls_forced_q <= rq_forced_q;
    end
  end

  // patrol registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pt_on_q        <= 1'b0;
      pt_first_q     <= 1'b0;
      pt_pos_q       <= {WORD_W{1'b0}};
      pt_bank_q      <= {BANK_W{1'b0}};
      pt_next_q      <= {WORD_W{1'b0}};
      pt_nbank_q     <= {BANK_W{1'b0}};
      pt_credit_q    <= {SC_CREDIT_W{1'b0}};
      pt_urgent_q    <= 1'b0;
      pt_tick_q      <= 24'd0;
      pt_tick_zero_q <= 1'b1;
      pt_pm1_q       <= 24'd0;
      pt_cycles_q    <= 32'd0;
      pt_earned_q    <= {(WORD_W + 1) {1'b0}};
      pt_over_q      <= {SC_CREDIT_W{1'b0}};
      pt_late_sent_q <= 1'b0;
      pt_late_q      <= 1'b0;
      pt_passes_q    <= 32'd0;
      pt_last_q      <= 32'd0;
      pt_commit_q    <= 1'b0;
      pt_res_q       <= {CNT_W{1'b0}};
      pt_wait_q      <= {HAZ_N{1'b0}};
      pt_forced_q    <= 32'd0;
    end else begin
      pt_on_q     <= pt_on_d;
      pt_first_q  <= pt_start;
      pt_credit_q <= pt_credit_d;
      pt_urgent_q <= pt_urgent_d;
      pt_res_q    <= pt_res_d;
      pt_wait_q   <= pt_wait_d;
      pt_late_q   <= pt_late_hit && !pt_late_sent_q;
      pt_commit_q <= ~pt_turn_on & ((pt_commit_q & ~acc_patrol) | (pt_room & pt_gate & hd_locked));

      // word order, the bank of the following word computed a visit ahead
      if (pt_turn_on) begin
        pt_pos_q   <= {WORD_W{1'b0}};
        pt_bank_q  <= {BANK_W{1'b0}};
        pt_next_q  <= {{(WORD_W - 1) {1'b0}}, 1'b1};
        pt_nbank_q <= sk_bank_of({{(WORD_W - 1) {1'b0}}, 1'b1});
      end else if (pt_visit) begin
        pt_pos_q   <= pt_next_q;
        pt_bank_q  <= pt_nbank_q;
        pt_next_q  <= pt_next_inc;
        pt_nbank_q <= sk_bank_of(pt_next_inc);
      end

      // credit tick, pass cycles and credits earned in the pass
      if (pt_start) pt_pm1_q <= cfg_scrub_period - 1'b1;
      // the zero flag of the tick is kept in a flop, off the credit path
      if (pt_first_q || pt_tick_zero_q) begin
        pt_tick_q      <= pt_pm1_q;
        pt_tick_zero_q <= pt_pm1_q == 24'd0;
      end else begin
        pt_tick_q      <= pt_tick_q - 1'b1;
        pt_tick_zero_q <= pt_tick_q == 24'd1;
      end
      if (pt_start) begin
        pt_cycles_q    <= 32'd1;
        pt_earned_q    <= {(WORD_W + 1) {1'b0}};
        pt_over_q      <= {SC_CREDIT_W{1'b0}};
        pt_late_sent_q <= 1'b0;
      end else begin
        if (pt_cycles_q != 32'hffffffff) pt_cycles_q <= pt_cycles_q + 1'b1;
        if (pt_earn && !pt_earned_q[WORD_W]) pt_earned_q <= pt_earned_q + 1'b1;
        if (pt_earn && pt_earned_q[WORD_W] && pt_over_q != CREDIT_MAX)
          pt_over_q <= pt_over_q + 1'b1;
        if (pt_late_hit) pt_late_sent_q <= 1'b1;
      end

      // completed passes
      if (pt_on_q && pt_pass_end) begin
        pt_passes_q <= pt_passes_q + 1'b1;
        pt_last_q   <= pt_cycles_q;
      end

      // forced reads, the clear ahead of this cycle's accept
      if (sc_forced_clear) pt_forced_q <= {31'd0, pt_forced_add};
      else if (pt_forced_add && pt_forced_q != 32'hffffffff) pt_forced_q <= pt_forced_q + 1'b1;
    end
  end

  assign scrub_urgent = pt_urgent_q;
  assign sc_passes = pt_passes_q;
  assign sc_last_cycles = pt_last_q;
  assign sc_pos = pt_pos_q & {WORD_W{pt_on_q}};
  assign sc_on = pt_on_q;
  assign sc_late = pt_late_q;
  assign sc_forced = pt_forced_q;
  assign sc_lock_wait = pt_wait_q;

  // Lane outcome: corrected, uncorrectable and address-error words are written back. A word that
  // the decoder copies disagree on is written nothing, whatever its status, and frees its slot.
  assign ln_exit = sc_ln_tag[0];
  assign ln_fix = !sc_ln_fault && (sc_ln_status == DEC_CORR || sc_ln_status == DEC_UNCORR ||
      sc_ln_status == DEC_ADDRERR);
  assign ln_poison = !sc_ln_fault && sc_ln_status == DEC_POISON;
  assign ln_drop = sc_ln_fault;

  // A fast-path word has a zero syndrome, so its full outcome will be clean and it frees its
  // slot here. A flagged fast word keeps the slot until its full output, which carries the flag.
  assign ln_fast_patrol = sc_ln_fast_valid & ~sc_ln_fast_fault & ~sc_ln_fast_tag[0];
  assign ln_fast_exit = sc_ln_fast_valid & ~sc_ln_fast_fault & sc_ln_fast_tag[0];
  assign ln_row = sc_ln_fold[FOLD_W-1:BANK_W];
  assign ln_word = {ln_row, sc_ln_fold[BANK_W-1:0] ^ sk_bank_of({ln_row, {BANK_W{1'b0}}})};

  // patrol write-back queue
  assign wbq_push = sc_ln_valid & ~ln_exit & ln_fix;
  assign wbq_pop = sc_wb_valid & sc_wb_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wbq_vld_q  <= {SC_WBQ_N{1'b0}};
      wbq_wr_q   <= {QP_W{1'b0}};
      wbq_rd_q   <= {QP_W{1'b0}};
      wbq_word_q <= {SC_WBQ_N * WORD_W{1'b0}};
      wbq_boh_q  <= {SC_WBQ_N * BANKS{1'b0}};
      wbq_bank_q <= {SC_WBQ_N * BANK_W{1'b0}};
    end else begin
      if (wbq_pop) begin
        wbq_vld_q[wbq_rd_q] <= 1'b0;
        wbq_rd_q <= wbq_rd_q + 1'b1;
      end
      if (wbq_push) begin
        wbq_vld_q[wbq_wr_q] <= 1'b1;
        wbq_wr_q <= wbq_wr_q + 1'b1;
        wbq_word_q[wbq_wr_q*WORD_W+:WORD_W] <= ln_word;
        wbq_boh_q[wbq_wr_q*BANKS+:BANKS] <= {{(BANKS - 1) {1'b0}}, 1'b1} << sc_ln_fold[BANK_W-1:0];
        wbq_bank_q[wbq_wr_q*BANK_W+:BANK_W] <= sc_ln_fold[BANK_W-1:0];
      end
    end
  end

  always @* begin
    wbq_pend = {BANKS{1'b0}};
    for (q = 0; q < SC_WBQ_N; q = q + 1) begin
      if (wbq_vld_q[q]) wbq_pend = wbq_pend | wbq_boh_q[q*BANKS+:BANKS];
    end
  end

  assign sc_wb_valid = wbq_vld_q[wbq_rd_q];
  assign sc_wb_word  = wbq_word_q[wbq_rd_q*WORD_W+:WORD_W];
  assign sc_wb_bank  = wbq_bank_q[wbq_rd_q*BANK_W+:BANK_W];
  assign sc_wb_pend  = wbq_pend;

  // exit pass registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ex_pend_q  <= {BANKS{1'b0}};
      ex_act_q   <= 1'b0;
      ex_bank_q  <= {BANK_W{1'b0}};
      ex_boh_q   <= {BANKS{1'b0}};
      ex_row_q   <= {ROW_W{1'b0}};
      ex_rdall_q <= 1'b0;
      ex_res_q   <= {XCNT_W{1'b0}};
      ex_done_q  <= {BANKS{1'b0}};
    end else begin
      ex_pend_q <= (ex_pend_q & ~(ex_first &{BANKS{ex_begin}})) | exit_start;
      ex_res_q  <= ex_res_d;
      ex_done_q <= ex_boh_q & {BANKS{ex_finish}};
      if (ex_begin) begin
        ex_act_q   <= 1'b1;
        ex_bank_q  <= ex_first_idx;
        ex_boh_q   <= ex_first;
        ex_row_q   <= {ROW_W{1'b0}};
        ex_rdall_q <= 1'b0;
      end else begin
        if (ex_finish) ex_act_q <= 1'b0;
        ex_row_q   <= ex_row_d;
        ex_rdall_q <= ex_rdall_d;
      end
    end
  end

  assign exit_done = ex_done_q;

  // exit encode: corrected data, or poison over the raw data
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      en_valid_q  <= 1'b0;
      en_poison_q <= 1'b0;
    end else begin
      en_valid_q  <= sc_ln_valid & ln_exit & ln_fix;
      en_poison_q <= sc_ln_status != DEC_CORR;
    end
  end

  always @(posedge clk) begin
    en_data_q <= (sc_ln_status == DEC_CORR) ? sc_ln_data : sc_ln_raw[DATA_W-1:0];
    en_fold_q <= sc_ln_fold;
  end

  sk_bch_enc #(
      .GF_M  (GF_M),
      .ECC_T (ECC_T),
      .DATA_W(DATA_W),
      .FOLD_W(FOLD_W)
  ) u_exit_enc (
      .enc_data  (en_data_q),
      .enc_fold  (en_fold_q),
      .enc_poison(en_poison_q),
      .enc_code  (en_code)
  );

  // exit write buffer
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      exq_vld_q <= {EXQ_N{1'b0}};
      exq_wr_q  <= {XP_W{1'b0}};
      exq_rd_q  <= {XP_W{1'b0}};
      exq_row_q <= {EXQ_N * ROW_W{1'b0}};
    end else begin
      if (acc_exit_wr) begin
        exq_vld_q[exq_rd_q] <= 1'b0;
        exq_rd_q <= exq_rd_d;
      end
      if (en_valid_q) begin
        exq_vld_q[exq_wr_q] <= 1'b1;
        exq_wr_q <= exq_wr_q + 1'b1;
        exq_row_q[exq_wr_q*ROW_W+:ROW_W] <= en_fold_q[FOLD_W-1:BANK_W];
      end
    end
  end

  // codewords, no reset
  always @(posedge clk) begin
    if (en_valid_q) exq_code_q[exq_wr_q*STORED_W+:STORED_W] <= en_code;
  end

endmodule
