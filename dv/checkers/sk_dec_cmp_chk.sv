module sk_dec_cmp_chk #(
    parameter DATA_W = 256,
    parameter ECC_T  = 2,
    parameter GF_M   = 9,
    parameter BANKS  = 16,
    parameter ROWS   = 33554432 / (BANKS * DATA_W),
    parameter PORTS  = 4,
    /* verilator lint_off UNUSEDPARAM */
    // top parameter set, kept on every module
    parameter ID_W   = 6,
    parameter ADDR_W = 32,
    /* verilator lint_on UNUSEDPARAM */
    parameter LANE   = 0
) (
    clk,
    rst_n,
    cmp_in_valid,
    cmp_in_tag,
    cmp_in_fold,
    primary_fast_valid,
    primary_fast_data,
    primary_out_valid,
    primary_out_status,
    primary_out_count,
    primary_out_data,
    primary_out_raw,
    primary_out_syndrome,
    primary_out_roots,
    checker_fast_valid,
    checker_fast_data,
    checker_out_valid,
    checker_out_status,
    checker_out_count,
    checker_out_data,
    checker_out_syndrome,
    checker_out_roots,
    ln_fast_valid,
    ln_fast_data,
    ln_fast_tag,
    ln_fast_fold,
    ln_fast_fault,
    ln_out_valid,
    ln_out_status,
    ln_out_count,
    ln_out_data,
    ln_out_raw,
    ln_out_syndrome,
    ln_out_fold,
    ln_out_tag,
    ln_out_fault,
    ln_out_fault_new
);

  `include "sk_params.vh"

  input logic clk;
  input logic rst_n;
  input logic cmp_in_valid;
  input logic [TAG_W-1:0] cmp_in_tag;
  input logic [FOLD_W-1:0] cmp_in_fold;
  input logic primary_fast_valid;
  input logic [DATA_W-1:0] primary_fast_data;
  input logic primary_out_valid;
  input logic [2:0] primary_out_status;
  input logic [1:0] primary_out_count;
  input logic [DATA_W-1:0] primary_out_data;
  input logic [STORED_W-1:0] primary_out_raw;
  input logic [SYN_W-1:0] primary_out_syndrome;
  input logic [ROOTS_W-1:0] primary_out_roots;
  input logic checker_fast_valid;
  input logic [DATA_W-1:0] checker_fast_data;
  input logic checker_out_valid;
  input logic [2:0] checker_out_status;
  input logic [1:0] checker_out_count;
  input logic [DATA_W-1:0] checker_out_data;
  input logic [SYN_W-1:0] checker_out_syndrome;
  input logic [ROOTS_W-1:0] checker_out_roots;
  input logic ln_fast_valid;
  input logic [DATA_W-1:0] ln_fast_data;
  input logic [TAG_W-1:0] ln_fast_tag;
  input logic [FOLD_W-1:0] ln_fast_fold;
  input logic ln_fast_fault;
  input logic ln_out_valid;
  input logic [2:0] ln_out_status;
  input logic [1:0] ln_out_count;
  input logic [DATA_W-1:0] ln_out_data;
  input logic [STORED_W-1:0] ln_out_raw;
  input logic [SYN_W-1:0] ln_out_syndrome;
  input logic [FOLD_W-1:0] ln_out_fold;
  input logic [TAG_W-1:0] ln_out_tag;
  input logic ln_out_fault;
  input logic ln_out_fault_new;

  // kinds of disagreement between the copies
  localparam int KIND_PATH = 0;
  localparam int KIND_OUTCOME = 1;
  localparam int KIND_DATA = 2;
  localparam int KIND_COUNT = 3;
  localparam int KIND_POSITIONS = 4;
  localparam int KIND_SYNDROME = 5;
  localparam int KINDS = 6;

  // cycles since reset, so that a look back never reaches before it
  int chk_age;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) chk_age <= 0;
    else if (chk_age < LANE_LAT) chk_age <= chk_age + 1;
  end

  // what the copies show at the fast point and at the slow exit, whatever the token
  logic chk_fast_any;
  logic [KINDS-1:0] chk_fast_kind;
  logic [KINDS-1:0] chk_slow_kind;

  always_comb begin
    chk_fast_any = primary_fast_valid || checker_fast_valid;
    chk_fast_kind = '0;
    chk_fast_kind[KIND_PATH] = primary_fast_valid != checker_fast_valid;
    chk_fast_kind[KIND_DATA] = primary_fast_data != checker_fast_data;
    chk_slow_kind = '0;
    chk_slow_kind[KIND_PATH] = !primary_out_valid || !checker_out_valid;
    chk_slow_kind[KIND_OUTCOME] = primary_out_status != checker_out_status;
    chk_slow_kind[KIND_DATA] = primary_out_data != checker_out_data;
    chk_slow_kind[KIND_COUNT] = primary_out_count != checker_out_count;
    chk_slow_kind[KIND_POSITIONS] = primary_out_roots != checker_out_roots;
    chk_slow_kind[KIND_SYNDROME] = primary_out_syndrome != checker_out_syndrome;
  end

  // every access leaves on the full output exactly once, LANE_LAT cycles after the lane input
  assert property (@(posedge clk) disable iff (!rst_n)
                   chk_age >= LANE_LAT |-> ln_out_valid == $past(cmp_in_valid, LANE_LAT));
  assert property (@(posedge clk) disable iff (!rst_n) ln_out_valid |-> chk_age >= LANE_LAT);
  assert property (@(posedge clk) disable iff (!rst_n)
                   ln_out_valid |->
                       ln_out_tag == $past(cmp_in_tag, LANE_LAT) &&
                       ln_out_fold == $past(cmp_in_fold, LANE_LAT));

  // at most once on the fast output, when either copy finished the access fast
  assert property (@(posedge clk) disable iff (!rst_n)
                   chk_age >= LANE_FAST_LAT |->
                       ln_fast_valid == ($past(cmp_in_valid, LANE_FAST_LAT) && $past(chk_fast_any)));
  assert property (@(posedge clk) disable iff (!rst_n) ln_fast_valid |-> chk_age >= LANE_FAST_LAT);
  assert property (@(posedge clk) disable iff (!rst_n)
                   ln_fast_valid |->
                       ln_fast_tag == $past(cmp_in_tag, LANE_FAST_LAT) &&
                       ln_fast_fold == $past(cmp_in_fold, LANE_FAST_LAT) &&
                       ln_fast_data == $past(primary_fast_data) &&
                       ln_fast_fault == $past(|chk_fast_kind));

  // a fast hand-on decides the fault, and the slow exit then carries it as a clean word
  assert property (@(posedge clk) disable iff (!rst_n)
                   ln_out_valid && $past(chk_fast_any, DEC_LAT) |->
                       ln_out_status == DEC_CLEAN && ln_out_count == 2'd0 &&
                       ln_out_fault == $past(|chk_fast_kind, DEC_LAT) && !ln_out_fault_new &&
                       ln_out_data == $past(primary_out_raw[DATA_W-1:0]));

  // otherwise the slow results are compared
  assert property (@(posedge clk) disable iff (!rst_n)
                   ln_out_valid && !$past(chk_fast_any, DEC_LAT) |->
                       ln_out_fault == $past(|chk_slow_kind) &&
                       ln_out_fault_new == $past(|chk_slow_kind));
  assert property (@(posedge clk) disable iff (!rst_n)
                   ln_out_valid && !$past(chk_fast_any, DEC_LAT) && !$past(|chk_slow_kind) |->
                       ln_out_status == $past(primary_out_status) &&
                       ln_out_count == $past(primary_out_count) &&
                       ln_out_data == $past(primary_out_data));
  assert property (@(posedge clk) disable iff (!rst_n)
                   ln_out_valid && !$past(chk_fast_any, DEC_LAT) && $past(|chk_slow_kind) |->
                       ln_out_status == DEC_UNCORR && ln_out_count == 2'd0 &&
                       ln_out_data == ($past(primary_out_valid) ? $past(primary_out_data) :
                                                                  $past(primary_out_raw[DATA_W-1:0])));
  assert property (@(posedge clk) disable iff (!rst_n)
                   ln_out_valid |->
                       ln_out_raw == $past(primary_out_raw) &&
                       ln_out_syndrome == $past(primary_out_syndrome));

  // a flag is always new or carried, never both
  assert property (@(posedge clk) disable iff (!rst_n) ln_out_fault_new |-> ln_out_fault);

  // disagreements by lane, kind and point, taken when the lane flags them
  logic [KINDS-1:0] chk_fast_kind_q;
  logic [KINDS-1:0] chk_slow_kind_q;

  always_ff @(posedge clk) begin
    chk_fast_kind_q <= chk_fast_kind;
    chk_slow_kind_q <= chk_slow_kind;
  end

  covergroup cg_disagree with function sample (int lane, int kind, bit slow);
    cp_lane: coverpoint lane {bins lane[] = {[0 : LANES - 1]};}
    cp_kind: coverpoint kind {
      bins path = {KIND_PATH}; bins outcome = {KIND_OUTCOME}; bins data = {KIND_DATA};
      bins count = {KIND_COUNT}; bins positions = {KIND_POSITIONS}; bins syndrome = {KIND_SYNDROME};
    }
    cp_point: coverpoint slow {bins fast = {1'b0}; bins slow = {1'b1};}
    x_lane_kind: cross cp_lane, cp_kind;
  endgroup

  cg_disagree cov_disagree = new;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int k = 0; k < KINDS; k++) begin
        if (ln_fast_valid && ln_fast_fault && chk_fast_kind_q[k]) cov_disagree.sample(LANE, k, 1'b0);
        if (ln_out_valid && ln_out_fault_new && chk_slow_kind_q[k]) cov_disagree.sample(LANE, k, 1'b1);
      end
    end
  end

  cover property (@(posedge clk) disable iff (!rst_n) ln_fast_valid && ln_fast_fault);
  cover property (@(posedge clk) disable iff (!rst_n) ln_out_valid && ln_out_fault_new);
  cover property (@(posedge clk) disable iff (!rst_n)
                  ln_out_valid && ln_out_fault && !ln_out_fault_new);

endmodule

bind sk_dec_cmp sk_dec_cmp_chk #(
    .DATA_W(DATA_W),
    .ECC_T (ECC_T),
    .GF_M  (GF_M),
    .BANKS (BANKS),
    .ROWS  (ROWS),
    .PORTS (PORTS),
    .ID_W  (ID_W),
    .ADDR_W(ADDR_W),
    .LANE  (LANE)
) u_cmp_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .cmp_in_valid        (cmp_in_valid),
    .cmp_in_tag          (cmp_in_tag),
    .cmp_in_fold         (cmp_in_fold),
    .primary_fast_valid  (primary_fast_valid),
    .primary_fast_data   (primary_fast_data),
    .primary_out_valid   (primary_out_valid),
    .primary_out_status  (primary_out_status),
    .primary_out_count   (primary_out_count),
    .primary_out_data    (primary_out_data),
    .primary_out_raw     (primary_out_raw),
    .primary_out_syndrome(primary_out_syndrome),
    .primary_out_roots   (primary_out_roots),
    .checker_fast_valid  (checker_fast_valid),
    .checker_fast_data   (checker_fast_data),
    .checker_out_valid   (checker_out_valid),
    .checker_out_status  (checker_out_status),
    .checker_out_count   (checker_out_count),
    .checker_out_data    (checker_out_data),
    .checker_out_syndrome(checker_out_syndrome),
    .checker_out_roots   (checker_out_roots),
    .ln_fast_valid       (ln_fast_valid),
    .ln_fast_data        (ln_fast_data),
    .ln_fast_tag         (ln_fast_tag),
    .ln_fast_fold        (ln_fast_fold),
    .ln_fast_fault       (ln_fast_fault),
    .ln_out_valid        (ln_out_valid),
    .ln_out_status       (ln_out_status),
    .ln_out_count        (ln_out_count),
    .ln_out_data         (ln_out_data),
    .ln_out_raw          (ln_out_raw),
    .ln_out_syndrome     (ln_out_syndrome),
    .ln_out_fold         (ln_out_fold),
    .ln_out_tag          (ln_out_tag),
    .ln_out_fault        (ln_out_fault),
    .ln_out_fault_new    (ln_out_fault_new)
);
