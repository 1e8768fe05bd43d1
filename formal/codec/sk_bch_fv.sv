module sk_bch_fv #(
    parameter GF_M   = 5,
    parameter ECC_T  = 2,
    parameter DATA_W = 16,
    parameter FOLD_W = 4
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic                                  fv_valid,
    input logic [                    DATA_W-1:0] fv_data,
    input logic [                    FOLD_W-1:0] fv_fold,
    input logic                                  fv_poison,
    input logic [DATA_W+GF_M*ECC_T+1+FOLD_W-1:0] fv_error
);

  `include "sk_bch.vh"
  `include "sk_bch_tables.vh"

  localparam TAG_W = 1;
  localparam ERR_W = BCH_STORED_W + FOLD_W;
  localparam AGE_W = 4;
  localparam [AGE_W-1:0] AGE_FULL = BCH_DEC_LAT;

  // encode, flip, decode
  logic [DATA_W-1:0] fv_word_data;
  logic [FOLD_W-1:0] fv_word_fold;
  logic [BCH_STORED_W-1:0] fv_code;
  logic dec_fast_valid;
  logic [DATA_W-1:0] dec_fast_data;
  logic [TAG_W-1:0] dec_fast_tag;
  logic dec_out_valid;
  logic [2:0] dec_out_status;
  logic [1:0] dec_out_count;
  logic [DATA_W-1:0] dec_out_data;
  logic [BCH_STORED_W-1:0] dec_out_raw;
  logic [BCH_SYN_W-1:0] dec_out_syndrome;
  logic [FOLD_W-1:0] dec_out_fold;
  logic [TAG_W-1:0] dec_out_tag;
  logic [BCH_CHECK_W+FOLD_W-1:0] dec_out_roots;

  assign fv_word_data = fv_data;
  assign fv_word_fold = fv_fold;

  sk_bch_enc #(
      .GF_M  (GF_M),
      .ECC_T (ECC_T),
      .DATA_W(DATA_W),
      .FOLD_W(FOLD_W)
  ) u_enc (
      .enc_data  (fv_word_data),
      .enc_fold  (fv_word_fold),
      .enc_poison(fv_poison),
      .enc_code  (fv_code)
  );

  sk_bch_dec #(
      .GF_M  (GF_M),
      .ECC_T (ECC_T),
      .DATA_W(DATA_W),
      .FOLD_W(FOLD_W),
      .TAG_W (TAG_W)
  ) u_dec (
      .clk             (clk),
      .rst_n           (rst_n),
      .dec_in_valid    (fv_valid),
      .dec_in_code     (fv_code ^ fv_error[BCH_STORED_W-1:0]),
      .dec_in_fold     (fv_word_fold ^ fv_error[ERR_W-1:BCH_STORED_W]),
      .dec_in_tag      (1'b0),
      .dec_fast_valid  (dec_fast_valid),
      .dec_fast_data   (dec_fast_data),
      .dec_fast_tag    (dec_fast_tag),
      .dec_out_valid   (dec_out_valid),
      .dec_out_status  (dec_out_status),
      .dec_out_count   (dec_out_count),
      .dec_out_data    (dec_out_data),
      .dec_out_raw     (dec_out_raw),
      .dec_out_syndrome(dec_out_syndrome),
      .dec_out_fold    (dec_out_fold),
      .dec_out_tag     (dec_out_tag),
      .dec_out_roots   (dec_out_roots)
  );

  // inputs delayed to the decoder output
  logic [BCH_DEC_LAT-1:0] fv_valid_q;
  logic [DATA_W-1:0] fv_data_q[BCH_DEC_LAT];
  logic [BCH_DEC_LAT-1:0] fv_poison_q;
  logic [ERR_W-1:0] fv_error_q[BCH_DEC_LAT];
  logic [AGE_W-1:0] fv_age;

`ifdef FORMAL
  initial fv_age = '0;
`endif

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) fv_age <= '0;
    else if (fv_age != AGE_FULL) fv_age <= fv_age + 1'b1;
  end

  always_ff @(posedge clk) begin
    fv_valid_q <= {fv_valid_q[BCH_DEC_LAT-2:0], fv_valid};
    fv_poison_q <= {fv_poison_q[BCH_DEC_LAT-2:0], fv_poison};
    fv_data_q[0] <= fv_word_data;
    fv_error_q[0] <= fv_error;
    for (int stage = 1; stage < BCH_DEC_LAT; stage++) begin
      fv_data_q[stage]  <= fv_data_q[stage-1];
      fv_error_q[stage] <= fv_error_q[stage-1];
    end
  end

  // properties of the word that entered DEC_LAT cycles ago
  logic fv_check;
  logic [DATA_W-1:0] fv_sent;
  logic fv_was_poison;
  logic [ERR_W-1:0] fv_flips;
  logic fv_fold_flip;
  int fv_weight;

  assign fv_check = rst_n && fv_age == AGE_FULL && fv_valid_q[BCH_DEC_LAT-1];
  assign fv_sent = fv_data_q[BCH_DEC_LAT-1];
  assign fv_was_poison = fv_poison_q[BCH_DEC_LAT-1];
  assign fv_flips = fv_error_q[BCH_DEC_LAT-1];
  assign fv_fold_flip = |fv_flips[ERR_W-1:BCH_STORED_W];
  assign fv_weight = $countones(fv_flips);

`ifdef FORMAL
  // the syndrome of every encoded and flipped word is that of the flips, proved apart by
  // sk_bch_lemma_fv, and taken here so that the solver need not rediscover it
  localparam [511:0] POISON = sk_poison_pattern(GF_M, ECC_T, DATA_W);
  logic [BCH_SYN_W-1:0] fv_word_syn;
  logic [BCH_SYN_W-1:0] fv_error_syn;

  sk_bch_syn #(
      .GF_M  (GF_M),
      .ECC_T (ECC_T),
      .DATA_W(DATA_W),
      .FOLD_W(FOLD_W)
  ) u_word_syn (
      .syn_code (fv_code ^ fv_error[BCH_STORED_W-1:0]),
      .syn_fold (fv_word_fold ^ fv_error[ERR_W-1:BCH_STORED_W]),
      .syn_value(fv_word_syn)
  );

  sk_bch_syn #(
      .GF_M  (GF_M),
      .ECC_T (ECC_T),
      .DATA_W(DATA_W),
      .FOLD_W(FOLD_W)
  ) u_error_syn (
      .syn_code (fv_error[BCH_STORED_W-1:0] ^ (POISON[BCH_STORED_W-1:0] & {BCH_STORED_W{fv_poison}})),
      .syn_fold(fv_error[ERR_W-1:BCH_STORED_W]),
      .syn_value(fv_error_syn)
  );

  always_comb begin
    m_syndrome : assume (fv_word_syn == fv_error_syn);
    m_data : assume (fv_code[DATA_W-1:0] == fv_word_data);
  end

  // checked in the step itself, so that depth DEC_LAT + 1 reaches the first word
  always_comb begin
    if (fv_check) begin
      a_valid : assert (dec_out_valid);
      if (!fv_was_poison && fv_weight == 0) begin
        a_clean : assert (dec_out_status == BCH_CLEAN && dec_out_data == fv_sent);
      end
      if (!fv_was_poison && fv_weight >= 1 && fv_weight <= ECC_T && !fv_fold_flip) begin
        a_corrected :
        assert (dec_out_status == BCH_CORR && dec_out_count == fv_weight && dec_out_data == fv_sent);
      end
      if (!fv_was_poison && fv_weight >= 1 && fv_weight <= ECC_T && fv_fold_flip) begin
        a_address : assert (dec_out_status == BCH_ADDRERR);
      end
      if (!fv_was_poison && fv_weight == ECC_T + 1) begin
        a_detected : assert (dec_out_status == BCH_UNCORR);
      end
      if (fv_was_poison && fv_weight == 0) begin
        a_poison : assert (dec_out_status == BCH_POISON);
      end
      if (fv_was_poison && fv_weight == 1) begin
        a_poison_upset : assert (dec_out_status == BCH_UNCORR);
      end
    end
  end
`endif

endmodule
