module sk_dec_cmp_fv #(
    parameter DATA_W = 8,
    parameter ECC_T  = 2,
    parameter GF_M   = 5,
    parameter BANKS  = 2,
    parameter ROWS   = 4,
    parameter PORTS  = 1,
    parameter ID_W   = 2,
    parameter ADDR_W = 32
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
    checker_out_roots
);

  `include "sk_params.vh"

  localparam STATUS_W = 3;
  localparam COUNT_W = 2;

  // every input is free in every cycle: copies may finish, stay silent or disagree at will
  input logic clk;
  input logic rst_n;
  input logic cmp_in_valid;
  input logic [TAG_W-1:0] cmp_in_tag;
  input logic [FOLD_W-1:0] cmp_in_fold;
  input logic primary_fast_valid;
  input logic [DATA_W-1:0] primary_fast_data;
  input logic primary_out_valid;
  input logic [STATUS_W-1:0] primary_out_status;
  input logic [COUNT_W-1:0] primary_out_count;
  input logic [DATA_W-1:0] primary_out_data;
  input logic [STORED_W-1:0] primary_out_raw;
  input logic [SYN_W-1:0] primary_out_syndrome;
  input logic [ROOTS_W-1:0] primary_out_roots;
  input logic checker_fast_valid;
  input logic [DATA_W-1:0] checker_fast_data;
  input logic checker_out_valid;
  input logic [STATUS_W-1:0] checker_out_status;
  input logic [COUNT_W-1:0] checker_out_count;
  input logic [DATA_W-1:0] checker_out_data;
  input logic [SYN_W-1:0] checker_out_syndrome;
  input logic [ROOTS_W-1:0] checker_out_roots;

  logic ln_fast_valid;
  logic [DATA_W-1:0] ln_fast_data;
  logic [TAG_W-1:0] ln_fast_tag;
  logic [FOLD_W-1:0] ln_fast_fold;
  logic ln_fast_fault;
  logic ln_out_valid;
  logic [STATUS_W-1:0] ln_out_status;
  logic [COUNT_W-1:0] ln_out_count;
  logic [DATA_W-1:0] ln_out_data;
  logic [STORED_W-1:0] ln_out_raw;
  logic [SYN_W-1:0] ln_out_syndrome;
  logic [FOLD_W-1:0] ln_out_fold;
  logic [TAG_W-1:0] ln_out_tag;
  logic ln_out_fault;
  logic ln_out_fault_new;

  sk_dec_cmp #(
      .DATA_W(DATA_W),
      .ECC_T (ECC_T),
      .GF_M  (GF_M),
      .BANKS (BANKS),
      .ROWS  (ROWS),
      .PORTS (PORTS),
      .ID_W  (ID_W),
      .ADDR_W(ADDR_W),
      .LANE  (0)
  ) u_dut (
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

  // reset in the first cycle; later resets are free, so accesses can be cut off in flight
  logic fv_init_q;

  initial fv_init_q = 1'b1;

  always_ff @(posedge clk) fv_init_q <= 1'b0;

  always_comb begin
    if (fv_init_q) assume (!rst_n);
  end

  // accesses by age: slot k holds the access that entered k cycles ago
  logic [LANE_LAT:1] fv_valid_q;
  logic [TAG_W-1:0] fv_tag_q[1:LANE_LAT];
  logic [FOLD_W-1:0] fv_fold_q[1:LANE_LAT];

  // what each copy said about the access at its fast point and at its slow exit
  logic [LANE_LAT:LANE_FAST_LAT] fv_fast_hit_q;
  logic [LANE_LAT:LANE_FAST_LAT] fv_fast_differ_q;
  logic [DATA_W-1:0] fv_fast_data_q;
  logic fv_slow_differ_q;
  logic fv_slow_primary_q;
  logic [STATUS_W-1:0] fv_status_q;
  logic [COUNT_W-1:0] fv_count_q;
  logic [DATA_W-1:0] fv_data_q;
  logic [STORED_W-1:0] fv_raw_q;
  logic [SYN_W-1:0] fv_syndrome_q;

  wire fv_fast_point = fv_valid_q[DEC_FAST_LAT];
  wire fv_fast_hit = fv_fast_point && (primary_fast_valid || checker_fast_valid);
  wire fv_fast_differ = (primary_fast_valid != checker_fast_valid) ||
      (primary_fast_data != checker_fast_data);
  wire fv_slow_differ = !(primary_out_valid && checker_out_valid &&
      primary_out_status == checker_out_status && primary_out_count == checker_out_count &&
      primary_out_data == checker_out_data && primary_out_syndrome == checker_out_syndrome &&
      primary_out_roots == checker_out_roots);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fv_valid_q <= '0;
      fv_fast_hit_q <= '0;
    end else begin
      fv_valid_q <= {fv_valid_q[LANE_LAT-1:1], cmp_in_valid};
      fv_fast_hit_q <= {fv_fast_hit_q[LANE_LAT-1:LANE_FAST_LAT], fv_fast_hit};
    end
  end

  always_ff @(posedge clk) begin
    fv_tag_q[1]  <= cmp_in_tag;
    fv_fold_q[1] <= cmp_in_fold;
    for (int k = 2; k <= LANE_LAT; k++) begin
      fv_tag_q[k]  <= fv_tag_q[k-1];
      fv_fold_q[k] <= fv_fold_q[k-1];
    end
    fv_fast_differ_q <= {fv_fast_differ_q[LANE_LAT-1:LANE_FAST_LAT], fv_fast_differ};
    fv_fast_data_q <= primary_fast_data;
    fv_slow_differ_q <= fv_slow_differ;
    fv_slow_primary_q <= primary_out_valid;
    fv_status_q <= primary_out_status;
    fv_count_q <= primary_out_count;
    fv_data_q <= primary_out_data;
    fv_raw_q <= primary_out_raw;
    fv_syndrome_q <= primary_out_syndrome;
  end

  // the access at the slow exit was handed on at its fast point
  wire fv_done = fv_fast_hit_q[LANE_LAT];

  always_comb begin
    if (rst_n) begin
      // full output: every access exactly once, none lost when a copy is silent, no phantom
      assert (ln_out_valid == fv_valid_q[LANE_LAT]);
      if (ln_out_valid) begin
        assert (ln_out_tag == fv_tag_q[LANE_LAT]);
        assert (ln_out_fold == fv_fold_q[LANE_LAT]);
        assert (ln_out_raw == fv_raw_q);
        assert (ln_out_syndrome == fv_syndrome_q);
      end

      // fast output: at most once, only when a copy finished the access fast
      assert (ln_fast_valid == fv_fast_hit_q[LANE_FAST_LAT]);
      if (ln_fast_valid) begin
        assert (ln_fast_tag == fv_tag_q[LANE_FAST_LAT]);
        assert (ln_fast_fold == fv_fold_q[LANE_FAST_LAT]);
        assert (ln_fast_data == fv_fast_data_q);
        assert (ln_fast_fault == fv_fast_differ_q[LANE_FAST_LAT]);
      end

      // an access handed on fast: clean at the slow exit, carrying the fast point's verdict
      if (ln_out_valid && fv_done) begin
        assert (ln_out_fault == fv_fast_differ_q[LANE_LAT]);
        assert (!ln_out_fault_new);
        assert (ln_out_status == DEC_CLEAN);
        assert (ln_out_count == '0);
        assert (ln_out_data == fv_raw_q[DATA_W-1:0]);
      end

      // any other access: flagged exactly when the copies' slow results differ
      if (ln_out_valid && !fv_done) begin
        assert (ln_out_fault == fv_slow_differ_q);
        assert (ln_out_fault_new == fv_slow_differ_q);
        if (fv_slow_differ_q) begin
          assert (ln_out_status == DEC_UNCORR);
          assert (ln_out_count == '0);
          assert (ln_out_data == (fv_slow_primary_q ? fv_data_q : fv_raw_q[DATA_W-1:0]));
        end else begin
          assert (ln_out_status == fv_status_q);
          assert (ln_out_count == fv_count_q);
          assert (ln_out_data == fv_data_q);
        end
      end
    end
  end

`ifdef FV_COVER
  // traces the proof must admit: each kind of flag, and a silent copy
  always_comb begin
    if (rst_n) begin
      cover (ln_fast_valid && ln_fast_fault);
      cover (ln_fast_valid && !ln_fast_fault);
      cover (ln_out_valid && ln_out_fault && !ln_out_fault_new);
      cover (ln_out_valid && ln_out_fault_new && fv_slow_primary_q);
      cover (ln_out_valid && ln_out_fault_new && !fv_slow_primary_q);
      cover (ln_out_valid && !ln_out_fault && ln_out_status != DEC_CLEAN);
      cover (ln_out_valid && ln_fast_valid && ln_out_fault_new && ln_fast_fault);
    end
  end
`endif

endmodule
