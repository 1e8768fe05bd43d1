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
    wrr_head,
    wrr_weight,
    wrr_urgent,
    wrr_acc,
    wrr_gnt
);

  `include "sk_params.vh"

  localparam WT_W = 4;

  input clk;
  input rst_n;

  // requests of this bank, its head requesters and the weight registers
  input [NREQ-1:0] wrr_req;
  input [NREQ-1:0] wrr_head;
  input [NREQ*WT_W-1:0] wrr_weight;
  input wrr_urgent;

  // the registered grant was accepted this cycle
  input wrr_acc;
  output [NREQ-1:0] wrr_gnt;

  integer            r;

  reg     [NREQ-1:0] wrr_gnt_q;
  reg                wrr_ovr_q;
  reg     [WT_W-1:0] wrr_used_q;
  reg     [NREQ-1:0] wrr_start_q;

  reg     [WT_W-1:0] gnt_weight;
  reg     [NREQ-1:0] after_gnt;
  wire    [NREQ-1:0] start_first;
  wire               gnt_at_start;
  wire               pend;
  wire    [  WT_W:0] used_inc;
  wire               used_done;
  wire    [NREQ-1:0] start_upd;
  wire    [WT_W-1:0] used_upd;
  wire    [NREQ-1:0] start_eff;

  wire    [NREQ-1:0] req_head;
  wire    [NREQ-1:0] pool;
  wire    [NREQ-1:0] pool_hi;
  wire               override;
  reg     [NREQ-1:0] gnt_d;
  wire    [NREQ-1:0] first_hi;
  wire    [NREQ-1:0] first_all;

  // lowest set bit of each pool
  sk_lowest #(
      .WIDTH(NREQ)
  ) u_first_hi (
      .lowest_set (pool_hi),
      .lowest_pick(first_hi)
  );

  sk_lowest #(
      .WIDTH(NREQ)
  ) u_first_all (
      .lowest_set (pool),
      .lowest_pick(first_all)
  );

  // weight of the granted requester, 0 counting as 1
  always @* begin
    gnt_weight = {WT_W{1'b0}};
    for (r = 0; r < NREQ; r = r + 1) begin
      if (wrr_gnt_q[r]) gnt_weight = gnt_weight | wrr_weight[r*WT_W+:WT_W];
    end
    if (gnt_weight == {WT_W{1'b0}}) gnt_weight = {{(WT_W - 1) {1'b0}}, 1'b1};
  end

  // pointer and count as they will be if the registered grant is accepted
  always @* begin
    after_gnt[0] = 1'b0;
    for (r = 1; r < NREQ; r = r + 1) begin
      after_gnt[r] = after_gnt[r-1] | wrr_gnt_q[r-1];
    end
  end

  assign pend = |wrr_gnt_q & ~wrr_ovr_q;
  assign start_first = wrr_start_q & ~{wrr_start_q[NREQ-2:0], 1'b0};
  assign gnt_at_start = |(wrr_gnt_q & start_first);
  assign used_inc = (gnt_at_start ? {1'b0, wrr_used_q} : {(WT_W + 1) {1'b0}}) + 1'b1;
  assign used_done = used_inc >= {1'b0, gnt_weight};
  assign start_upd = used_done ? after_gnt : (after_gnt | wrr_gnt_q);
  assign used_upd = used_done ? {WT_W{1'b0}} : used_inc[WT_W-1:0];
  assign start_eff = pend ? start_upd : wrr_start_q;

  // head requesters first, then the first from the pointer
  assign req_head = wrr_req & wrr_head;
  assign pool = |req_head ? req_head : wrr_req;
  assign pool_hi = pool & start_eff;

  // the scrubber's guaranteed slot wins and leaves pointer and count untouched
  assign override = wrr_urgent & wrr_req[REQ_SCRUB];

  always @* begin
    if (override) begin
      gnt_d = {NREQ{1'b0}};
      gnt_d[REQ_SCRUB] = 1'b1;
    end else if (|pool_hi) gnt_d = first_hi;
    else gnt_d = first_all;
  end

  // commit when the grant is accepted; a declined grant leaves the pointer on its requester
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wrr_gnt_q   <= {NREQ{1'b0}};
      wrr_ovr_q   <= 1'b0;
      wrr_used_q  <= {WT_W{1'b0}};
      wrr_start_q <= {NREQ{1'b1}};
    end else begin
      wrr_gnt_q <= gnt_d;
      wrr_ovr_q <= override;
      if (wrr_acc && pend) begin
        wrr_used_q  <= used_upd;
        wrr_start_q <= start_upd;
      end
    end
  end

  assign wrr_gnt = wrr_gnt_q;

endmodule
