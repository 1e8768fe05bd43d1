module sk_pwr_chk #(
    parameter ST_W         = 4,
    parameter LANE_LAT     = 9,
    parameter ST_STOPPED   = 0,
    parameter ST_FILL      = 1,
    parameter ST_FILL_DENY = 2,
    parameter ST_RUN       = 3,
    parameter ST_DRAIN     = 4,
    parameter ST_RUN_DENY  = 5,
    parameter ST_RETAINED  = 6,
    parameter ST_EXIT      = 7,
    parameter ST_EXIT_DENY = 8
) (
    input            clk,
    input            rst_n,
    input            qreqn_seen,
    input            q_acceptn,
    input            q_deny,
    input            q_active,
    input            pwr_waiting,
    input            pwr_haz_busy,
    input            pwr_wb_pend,
    input            pwr_exit_mode,
    input            pwr_run,
    input            pwr_acc_hold,
    input            pwr_clk_en,
    input            pwr_retained,
    input            pwr_in_pass,
    input            pwr_fill_start,
    input            pwr_fill_done,
    input            pwr_exit_start,
    input            pwr_exit_done,
    input [ST_W-1:0] state_q
);

  // the specification's drain length
  localparam int DRAIN_CYCLES = LANE_LAT + 10;

  wire st_stopped = state_q == ST_STOPPED;
  wire st_fill = state_q == ST_FILL || state_q == ST_FILL_DENY;
  wire st_run = state_q == ST_RUN || state_q == ST_RUN_DENY;
  wire st_drain = state_q == ST_DRAIN;
  wire st_retained = state_q == ST_RETAINED;
  wire st_exit = state_q == ST_EXIT || state_q == ST_EXIT_DENY;
  wire st_gated = st_stopped || st_retained;
  wire st_denying = state_q == ST_FILL_DENY || state_q == ST_RUN_DENY || state_q == ST_EXIT_DENY;
  wire deny_cond = pwr_haz_busy || pwr_wb_pend || pwr_waiting || q_active;

  // consecutive drain cycles up to the previous cycle, and previous-cycle values
  int  drain_len;
  reg  was_drain;
  reg  was_gated;
  reg  was_deny_cond;
  reg  was_exit_mode;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_len     <= 0;
      was_drain     <= 1'b0;
      was_gated     <= 1'b1;
      was_deny_cond <= 1'b0;
      was_exit_mode <= 1'b0;
    end else begin
      if (st_drain) drain_len <= (drain_len < DRAIN_CYCLES) ? drain_len + 1 : drain_len;
      else drain_len <= 0;
      was_drain     <= st_drain;
      was_gated     <= st_gated;
      was_deny_cond <= deny_cond;
      was_exit_mode <= pwr_exit_mode;
    end
  end

  // state transitions of the specification's table, deny reasons, and the corner case of a
  // retention request while a write-back (a partial write's or the patrol's) is pending
  localparam int TR_W = 2 * ST_W;

  // the state parameters are as wide as the state, so the codes are built from int casts
  function automatic logic [TR_W-1:0] tr(input int from, input int to);
    return TR_W'((from << ST_W) | to);
  endfunction

  // samples start after a clock edge in reset, not in the random state before the first reset
  bit cov_on = 1'b0;
  always @(posedge clk) if (!rst_n) cov_on <= 1'b1;

  covergroup cg_qch_trans with function sample (logic [TR_W-1:0] trans);
    cp_trans: coverpoint trans {
      bins stopped_fill = {(int'(ST_STOPPED) << ST_W) | int'(ST_FILL)};
      bins fill_run = {(int'(ST_FILL) << ST_W) | int'(ST_RUN)};
      bins fill_fill_deny = {(int'(ST_FILL) << ST_W) | int'(ST_FILL_DENY)};
      bins fill_deny_fill = {(int'(ST_FILL_DENY) << ST_W) | int'(ST_FILL)};
      bins fill_deny_run_deny = {(int'(ST_FILL_DENY) << ST_W) | int'(ST_RUN_DENY)};
      bins run_drain = {(int'(ST_RUN) << ST_W) | int'(ST_DRAIN)};
      bins drain_run = {(int'(ST_DRAIN) << ST_W) | int'(ST_RUN)};
      bins drain_run_deny = {(int'(ST_DRAIN) << ST_W) | int'(ST_RUN_DENY)};
      bins drain_retained = {(int'(ST_DRAIN) << ST_W) | int'(ST_RETAINED)};
      bins run_deny_run = {(int'(ST_RUN_DENY) << ST_W) | int'(ST_RUN)};
      bins retained_exit = {(int'(ST_RETAINED) << ST_W) | int'(ST_EXIT)};
      bins retained_fill = {(int'(ST_RETAINED) << ST_W) | int'(ST_FILL)};
      bins exit_run = {(int'(ST_EXIT) << ST_W) | int'(ST_RUN)};
      bins exit_exit_deny = {(int'(ST_EXIT) << ST_W) | int'(ST_EXIT_DENY)};
      bins exit_deny_exit = {(int'(ST_EXIT_DENY) << ST_W) | int'(ST_EXIT)};
      bins exit_deny_run_deny = {(int'(ST_EXIT_DENY) << ST_W) | int'(ST_RUN_DENY)};
    }
  endgroup

  localparam int WHY_RMW = 0;
  localparam int WHY_WB = 1;
  localparam int WHY_ACTIVE = 2;
  localparam int WHY_FILL = 3;
  localparam int WHY_EXIT = 4;

  covergroup cg_qch_deny with function sample (int why);
    cp_deny: coverpoint why {
      bins rmw_entry = {WHY_RMW}; bins wb_queued = {WHY_WB}; bins qactive = {WHY_ACTIVE};
      bins in_fill = {WHY_FILL}; bins in_exit_pass = {WHY_EXIT};
    }
  endgroup

  covergroup cg_qch_wb_pending with function sample (bit hit);
    cp_qch_wb_pending: coverpoint hit {bins hit = {1'b1};}
  endgroup

  cg_qch_trans      cov_trans = new;
  cg_qch_deny       cov_deny = new;
  cg_qch_wb_pending cov_wb_pending = new;

  reg [ST_W-1:0] cov_prev_q;
  reg            cov_haz_q;
  reg            cov_wb_q;
  reg            cov_active_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cov_prev_q   <= ST_W'(ST_STOPPED);
      cov_haz_q    <= 1'b0;
      cov_wb_q     <= 1'b0;
      cov_active_q <= 1'b0;
    end else begin
      cov_prev_q   <= state_q;
      cov_haz_q    <= pwr_haz_busy;
      cov_wb_q     <= pwr_wb_pend;
      cov_active_q <= q_active;
    end
  end

  always @(posedge clk) begin
    if (rst_n && cov_on && cov_prev_q != state_q) begin
      cov_trans.sample(tr(int'(cov_prev_q), int'(state_q)));
      if (cov_prev_q == ST_W'(ST_DRAIN) && state_q == ST_W'(ST_RUN_DENY)) begin
        if (cov_haz_q || pwr_haz_busy) cov_deny.sample(WHY_RMW);
        if (cov_wb_q || pwr_wb_pend) cov_deny.sample(WHY_WB);
        if (cov_active_q || q_active) cov_deny.sample(WHY_ACTIVE);
      end
      if (cov_prev_q == ST_W'(ST_FILL) && state_q == ST_W'(ST_FILL_DENY)) cov_deny.sample(WHY_FILL);
      if (cov_prev_q == ST_W'(ST_EXIT) && state_q == ST_W'(ST_EXIT_DENY)) cov_deny.sample(WHY_EXIT);
    end
    if (rst_n && cov_on && st_drain && (pwr_wb_pend || pwr_haz_busy)) cov_wb_pending.sample(1'b1);
  end

  a_state_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      st_stopped || st_fill || st_run || st_drain || st_retained || st_exit);

  // handshake
  a_deny_accepted :
  assert property (@(posedge clk) disable iff (!rst_n) q_deny |-> q_acceptn);

  a_accept_after_drain :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      q_acceptn
  ) |-> was_drain && drain_len >= DRAIN_CYCLES && !was_deny_cond);

  a_accept_on_request :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(q_acceptn) |-> $past(qreqn_seen));

  a_deny_on_request_low :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(q_deny) |-> $past(!qreqn_seen));

  a_deny_until_request_high :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(q_deny) |-> $past(qreqn_seen));

  a_drain_deny :
  assert property (@(posedge clk) disable iff (!rst_n)
      was_drain && state_q == ST_RUN_DENY |-> drain_len >= DRAIN_CYCLES && was_deny_cond);

  a_active_follows :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 q_active == $past(pwr_waiting));

  // outputs against the state
  a_accept_state :
  assert property (@(posedge clk) disable iff (!rst_n) q_acceptn == !st_gated);

  a_deny_state :
  assert property (@(posedge clk) disable iff (!rst_n) q_deny == st_denying);

  a_clock_gated_state :
  assert property (@(posedge clk) disable iff (!rst_n) pwr_clk_en == !st_gated);

  a_run_state :
  assert property (@(posedge clk) disable iff (!rst_n) pwr_run == st_run);

  a_hold_state :
  assert property (@(posedge clk) disable iff (!rst_n)
      pwr_acc_hold == (st_drain && drain_len >= DRAIN_CYCLES - 3));

  a_retained_state :
  assert property (@(posedge clk) disable iff (!rst_n) pwr_retained == st_retained);

  a_pass_state :
  assert property (@(posedge clk) disable iff (!rst_n) pwr_in_pass == (st_fill || st_exit));

  // transitions
  a_drain_on_request :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_q == ST_RUN && !qreqn_seen |=> st_drain);

  a_withdraw :
  assert property (@(posedge clk) disable iff (!rst_n) st_drain && qreqn_seen |=> state_q == ST_RUN);

  a_drain_waits :
  assert property (@(posedge clk) disable iff (!rst_n)
      st_drain && !qreqn_seen && drain_len < DRAIN_CYCLES - 1 |=> st_drain);

  a_exit_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      st_retained && qreqn_seen |=> state_q == (was_exit_mode ? ST_FILL : ST_EXIT));

  a_fill_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      pwr_fill_start == (state_q == ST_FILL && was_gated));

  a_exit_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      pwr_exit_start == (state_q == ST_EXIT && was_gated));

  a_fill_done_when_filling :
  assert property (@(posedge clk) disable iff (!rst_n) pwr_fill_done |-> st_fill);

  a_exit_done_when_exiting :
  assert property (@(posedge clk) disable iff (!rst_n) pwr_exit_done |-> st_exit);

  a_pass_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      (st_fill && pwr_fill_done) || (st_exit && pwr_exit_done) |=> st_run);

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        q_acceptn,
        q_deny,
        q_active,
        pwr_run,
        pwr_acc_hold,
        pwr_clk_en,
        pwr_retained,
        pwr_in_pass,
        pwr_fill_start,
        pwr_exit_start,
        state_q
      }
  ));

endmodule

// bank inputs against the power state, at the top
module sk_pwr_top_chk #(
    parameter BANKS    = 16,
    parameter BANK_W   = 4,
    parameter FOLD_W   = 17,
    parameter LANES    = 6,
    parameter LANE_RMW = 4
) (
    input                    clk,
    input                    rst_n,
    input [       BANKS-1:0] q_acceptn,
    input [       BANKS-1:0] bank_retained,
    input [       BANKS-1:0] bank_clk_en,
    input [       BANKS-1:0] bk_in_valid,
    input [       BANKS-1:0] fill_valid,
    input [       BANKS-1:0] haz_bank_busy,
    input [       LANES-1:0] rq_valid,
    input [LANES*FOLD_W-1:0] rq_fold
);

  // The drain length counts on this: the table entry of an rmw read, which the deny test sees,
  // is still there when the read's hard fault reaches the repair unit, a cycle before it is held.
  wire [BANK_W-1:0] rmw_hard_bank = rq_fold[LANE_RMW*FOLD_W+:BANK_W];

  a_rmw_hard_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rq_valid[LANE_RMW] |-> haz_bank_busy[rmw_hard_bank]);

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    // qacceptn is low exactly in stopped and retained
    a_no_access_gated :
    assert property (@(posedge clk) disable iff (!rst_n)
        (bk_in_valid[b] || fill_valid[b]) |-> q_acceptn[b] && !bank_retained[b]);

    a_access_clocked :
    assert property (@(posedge clk) disable iff (!rst_n)
        (bk_in_valid[b] || fill_valid[b]) |-> bank_clk_en[b] ##1 bank_clk_en[b]);
  end

endmodule

bind sk_pwr sk_pwr_chk #(
    .ST_W        (ST_W),
    .LANE_LAT    (LANE_LAT),
    .ST_STOPPED  (ST_STOPPED),
    .ST_FILL     (ST_FILL),
    .ST_FILL_DENY(ST_FILL_DENY),
    .ST_RUN      (ST_RUN),
    .ST_DRAIN    (ST_DRAIN),
    .ST_RUN_DENY (ST_RUN_DENY),
    .ST_RETAINED (ST_RETAINED),
    .ST_EXIT     (ST_EXIT),
    .ST_EXIT_DENY(ST_EXIT_DENY)
) u_pwr_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .qreqn_seen    (pwr_qreqn_seen),
    .q_acceptn     (q_acceptn),
    .q_deny        (q_deny),
    .q_active      (q_active),
    .pwr_waiting   (pwr_waiting),
    .pwr_haz_busy  (pwr_haz_busy),
    .pwr_wb_pend   (pwr_wb_pend),
    .pwr_exit_mode (pwr_exit_mode),
    .pwr_run       (pwr_run),
    .pwr_acc_hold  (pwr_acc_hold),
    .pwr_clk_en    (pwr_clk_en),
    .pwr_retained  (pwr_retained),
    .pwr_in_pass   (pwr_in_pass),
    .pwr_fill_start(pwr_fill_start),
    .pwr_fill_done (pwr_fill_done),
    .pwr_exit_start(pwr_exit_start),
    .pwr_exit_done (pwr_exit_done),
    .state_q       (pwr_state_q)
);

bind sk_ecc_top sk_pwr_top_chk #(
    .BANKS   (BANKS),
    .BANK_W  (BANK_W),
    .FOLD_W  (FOLD_W),
    .LANES   (LANES),
    .LANE_RMW(LANE_RMW)
) u_pwr_top_chk (
    .clk          (clk),
    .rst_n        (top_rst_n),
    .q_acceptn    (q_acceptn),
    .bank_retained(bank_retained),
    .bank_clk_en  (bank_clk_en),
    .bk_in_valid  (bk_in_valid),
    .fill_valid   (fill_valid),
    .haz_bank_busy(haz_bank_busy),
    .rq_valid     (rq_valid),
    .rq_fold      (rq_fold)
);
