module sk_pwr_chk #(
    parameter ST_W = 4
) (
    input            clk,
    input            rst_n,
    input            qreqn_seen,
    input            q_acceptn,
    input            q_deny,
    input            q_active,
    input            pwr_waiting,
    input            pwr_run,
    input            pwr_clk_en,
    input            pwr_fill_start,
    input            pwr_fill_done,
    input [ST_W-1:0] state_q
);

  localparam [ST_W-1:0] ST_FILL = 4'd1;
  localparam [ST_W-1:0] ST_DENY_FILL = 4'd3;
  localparam [ST_W-1:0] ST_LAST = 4'd4;

  a_state_legal :
  assert property (@(posedge clk) disable iff (!rst_n) state_q <= ST_LAST);

  // q-channel outputs
  a_deny_accepted :
  assert property (@(posedge clk) disable iff (!rst_n) q_deny |-> q_acceptn);

  a_accept_on_request :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(q_acceptn) |-> $past(qreqn_seen));

  // no retention entry in this release
  a_accept_stays :
  assert property (@(posedge clk) disable iff (!rst_n) !$fell(q_acceptn));

  a_deny_on_request_low :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(q_deny) |-> !$past(qreqn_seen));

  a_deny_until_request_high :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(q_deny) |-> $past(qreqn_seen));

  a_active_follows :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 q_active == $past(pwr_waiting));

  // bank side
  a_clock_with_accept :
  assert property (@(posedge clk) disable iff (!rst_n) pwr_clk_en == q_acceptn);

  a_run_clocked :
  assert property (@(posedge clk) disable iff (!rst_n) pwr_run |-> pwr_clk_en);

  a_fill_start_on_exit :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 pwr_fill_start == $rose(q_acceptn));

  a_fill_done_when_filling :
  assert property (@(posedge clk) disable iff (!rst_n)
      pwr_fill_done |-> (state_q == ST_FILL || state_q == ST_DENY_FILL));

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {q_acceptn, q_deny, q_active, pwr_run, pwr_clk_en, pwr_fill_start}
  ));

endmodule

bind sk_pwr sk_pwr_chk #(
    .ST_W(ST_W)
) u_pwr_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .qreqn_seen    (pwr_qreqn_seen),
    .q_acceptn     (q_acceptn),
    .q_deny        (q_deny),
    .q_active      (q_active),
    .pwr_waiting   (pwr_waiting),
    .pwr_run       (pwr_run),
    .pwr_clk_en    (pwr_clk_en),
    .pwr_fill_start(pwr_fill_start),
    .pwr_fill_done (pwr_fill_done),
    .state_q       (pwr_state_q)
);
