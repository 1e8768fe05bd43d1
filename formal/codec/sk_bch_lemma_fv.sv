module sk_bch_lemma_fv #(
    parameter GF_M   = 5,
    parameter ECC_T  = 2,
    parameter DATA_W = 16,
    parameter FOLD_W = 4
) (
    input  logic [                    DATA_W-1:0] fv_data,
    input  logic [                    FOLD_W-1:0] fv_fold,
    input  logic                                  fv_poison,
    input  logic [DATA_W+GF_M*ECC_T+1+FOLD_W-1:0] fv_error,
    output logic                                  fv_bad
);

  `include "sk_bch.vh"
  `include "sk_bch_tables.vh"

  localparam ERR_W = BCH_STORED_W + FOLD_W;
  localparam [511:0] POISON = sk_poison_pattern(GF_M, ECC_T, DATA_W);

  logic [BCH_STORED_W-1:0] fv_code;
  logic [BCH_SYN_W-1:0] fv_word_syn;
  logic [BCH_SYN_W-1:0] fv_error_syn;

  sk_bch_enc #(
      .GF_M  (GF_M),
      .ECC_T (ECC_T),
      .DATA_W(DATA_W),
      .FOLD_W(FOLD_W)
  ) u_enc (
      .enc_data  (fv_data),
      .enc_fold  (fv_fold),
      .enc_poison(fv_poison),
      .enc_code  (fv_code)
  );

  // syndrome of the flipped word, as the decoder computes it
  sk_bch_syn #(
      .GF_M  (GF_M),
      .ECC_T (ECC_T),
      .DATA_W(DATA_W),
      .FOLD_W(FOLD_W)
  ) u_word_syn (
      .syn_code (fv_code ^ fv_error[BCH_STORED_W-1:0]),
      .syn_fold (fv_fold ^ fv_error[ERR_W-1:BCH_STORED_W]),
      .syn_value(fv_word_syn)
  );

  // syndrome of the flips and the poison pattern alone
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

  assign fv_bad = (fv_word_syn != fv_error_syn) || (fv_code[DATA_W-1:0] != fv_data);

endmodule
