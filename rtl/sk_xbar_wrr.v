module sk_xbar_wrr #(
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
    wrr_req,
    wrr_weight,
    wrr_urgent,
    wrr_acc,
    wrr_gnt
);

  `include "sk_params.vh"

  localparam WT_W = 4;
  localparam WT_MAX = (1 << WT_W) - 1;

  input clk;
  input rst_n;

  // requests of this bank and the weight registers
  input [NREQ-1:0] wrr_req;
  input [NREQ*WT_W-1:0] wrr_weight;
  input wrr_urgent;

  // the registered grant was accepted this cycle
  input wrr_acc;
  output [NREQ-1:0] wrr_gnt;

  integer                 r;

  reg     [     NREQ-1:0] wrr_gnt_q;
  reg                     wrr_new_q;
  reg                     wrr_ovr_q;
  reg     [NREQ*WT_W-1:0] wrr_used_q;
  reg     [     NREQ-1:0] wrr_start_q;

  reg     [NREQ*WT_W-1:0] weight_eff;
  reg     [     NREQ-1:0] credit;
  reg     [     NREQ-1:0] after_gnt;
  wire    [     NREQ-1:0] start_eff;
  wire                    gnt_any;
  wire                    pend_new;
  wire                    pend_norm;

  wire    [     NREQ-1:0] cand;
  wire    [     NREQ-1:0] cand_hi;
  wire    [     NREQ-1:0] req_hi;
  wire    [     NREQ-1:0] pick_cand_hi;
  wire    [     NREQ-1:0] pick_cand;
  wire    [     NREQ-1:0] pick_req_hi;
  wire    [     NREQ-1:0] pick_req;
  wire                    override;
  wire                    round_end;
  reg     [     NREQ-1:0] gnt_d;
  reg     [NREQ*WT_W-1:0] used_d;

  // lowest set bit
  function [NREQ-1:0] sk_first;
    input [NREQ-1:0] vec;
    reg seen;
    integer k;
    begin
      seen = 1'b0;
      for (k = 0; k < NREQ; k = k + 1) begin
        sk_first[k] = vec[k] & ~seen;
        seen = seen | vec[k];
      end
    end
  endfunction

  // a weight of 0 counts as 1
  always @* begin
    for (r = 0; r < NREQ; r = r + 1) begin
      weight_eff[r*WT_W+:WT_W] = (wrr_weight[r*WT_W+:WT_W] == {WT_W{1'b0}}) ?
          {{(WT_W - 1) {1'b0}}, 1'b1} : wrr_weight[r*WT_W+:WT_W];
    end
  end

  // state as it will be if the registered grant is accepted
  assign gnt_any   = |wrr_gnt_q;
  assign pend_new  = gnt_any & wrr_new_q;
  assign pend_norm = gnt_any & ~wrr_new_q & ~wrr_ovr_q;

  always @* begin
    after_gnt[0] = 1'b0;
    for (r = 1; r < NREQ; r = r + 1) begin
      after_gnt[r] = after_gnt[r-1] | wrr_gnt_q[r-1];
    end
    for (r = 0; r < NREQ; r = r + 1) begin
      if (pend_new) credit[r] = ~wrr_gnt_q[r] | (weight_eff[r*WT_W+:WT_W] > 1);
      else if (pend_norm && wrr_gnt_q[r])
        credit[r] = wrr_used_q[r*WT_W+:WT_W] < (weight_eff[r*WT_W+:WT_W] - 1'b1);
      else credit[r] = wrr_used_q[r*WT_W+:WT_W] < weight_eff[r*WT_W+:WT_W];
    end
  end

  assign start_eff = pend_new ? after_gnt : wrr_start_q;

  // round-robin pick among requesters with credit left in the round
  assign cand = wrr_req & credit;
  assign cand_hi = cand & start_eff;
  assign req_hi = wrr_req & start_eff;
  assign pick_cand_hi = sk_first(cand_hi);
  assign pick_cand = sk_first(cand);
  assign pick_req_hi = sk_first(req_hi);
  assign pick_req = sk_first(wrr_req);

  // the scrubber's guaranteed slot wins and leaves the round untouched
  assign override = wrr_urgent & wrr_req[REQ_SCRUB];
  assign round_end = ~override & ~|cand;

  always @* begin
    if (override) begin
      gnt_d = {NREQ{1'b0}};
      gnt_d[REQ_SCRUB] = 1'b1;
    end else if (|cand_hi) gnt_d = pick_cand_hi;
    else if (|cand) gnt_d = pick_cand;
    else if (|req_hi) gnt_d = pick_req_hi;
    else gnt_d = pick_req;
  end

  // commit the round state when the grant is accepted
  always @* begin
    for (r = 0; r < NREQ; r = r + 1) begin
      if (wrr_new_q) used_d[r*WT_W+:WT_W] = {{(WT_W - 1) {1'b0}}, wrr_gnt_q[r]};
      else if (!wrr_ovr_q && wrr_gnt_q[r] && wrr_used_q[r*WT_W+:WT_W] != WT_MAX[WT_W-1:0])
        used_d[r*WT_W+:WT_W] = wrr_used_q[r*WT_W+:WT_W] + 1'b1;
      else used_d[r*WT_W+:WT_W] = wrr_used_q[r*WT_W+:WT_W];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wrr_gnt_q   <= {NREQ{1'b0}};
      wrr_new_q   <= 1'b0;
      wrr_ovr_q   <= 1'b0;
      wrr_used_q  <= {NREQ * WT_W{1'b0}};
      wrr_start_q <= {NREQ{1'b1}};
    end else begin
      wrr_gnt_q <= gnt_d;
      wrr_new_q <= round_end;
      wrr_ovr_q <= override;
      if (wrr_acc && gnt_any) begin
        wrr_used_q <= used_d;
        if (wrr_new_q) wrr_start_q <= after_gnt;
      end
    end
  end

  assign wrr_gnt = wrr_gnt_q;

endmodule
