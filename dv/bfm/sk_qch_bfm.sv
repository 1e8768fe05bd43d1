`include "sk_tb_defs.svh"
module sk_qch_bfm #(
    parameter int BANK = 0
) (
    input  logic clk,
    input  logic rst_n,
    input  logic reqn_set,
    output logic q_reqn,
    input  logic q_acceptn,
    input  logic q_deny,
    input  logic q_active
);

  // the level is set by the tb, which runs the handshakes
  assign q_reqn = reqn_set;

  // q-channel protocol
  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({q_acceptn, q_deny, q_active}))
  else `SK_ERR(("qch bank %0d: unknown output", BANK));
  a_deny_accept :
  assert property (@(posedge clk) disable iff (!rst_n) q_deny |-> q_acceptn)
  else `SK_ERR(("qch bank %0d: qdeny with qacceptn low", BANK));
  a_accept_fall :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(q_acceptn) |-> !q_reqn)
  else `SK_ERR(("qch bank %0d: qacceptn fell while qreqn high", BANK));
  a_accept_rise :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(q_acceptn) |-> q_reqn)
  else `SK_ERR(("qch bank %0d: qacceptn rose while qreqn low", BANK));
  a_deny_rise :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(q_deny) |-> !q_reqn)
  else `SK_ERR(("qch bank %0d: qdeny rose while qreqn high", BANK));
  a_deny_fall :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(q_deny) |-> q_reqn)
  else `SK_ERR(("qch bank %0d: qdeny fell while qreqn low", BANK));

  always @(posedge clk) begin
    if (tb.armed && !rst_n && (q_acceptn !== 1'b0 || q_deny !== 1'b0))
      `SK_ERR(("qch bank %0d: not stopped with qacceptn low in reset", BANK));
  end

endmodule
