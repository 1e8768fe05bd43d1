module sk_bch_dec_chk #(
    parameter GF_M   = 9,
    parameter ECC_T  = 2,
    parameter DATA_W = 256,
    parameter FOLD_W = 17,
    parameter TAG_W  = 12
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           dec_in_valid,
    input logic [DATA_W+GF_M*ECC_T+1-1:0] dec_in_code,
    input logic [             FOLD_W-1:0] dec_in_fold,
    input logic [              TAG_W-1:0] dec_in_tag,
    input logic                           dec_fast_valid,
    input logic [             DATA_W-1:0] dec_fast_data,
    input logic [              TAG_W-1:0] dec_fast_tag,
    input logic                           dec_out_valid,
    input logic [                    2:0] dec_out_status,
    input logic [                    1:0] dec_out_count,
    input logic [             DATA_W-1:0] dec_out_data,
    input logic [DATA_W+GF_M*ECC_T+1-1:0] dec_out_raw,
    input logic [       GF_M*ECC_T+1-1:0] dec_out_syndrome,
    input logic [             FOLD_W-1:0] dec_out_fold,
    input logic [              TAG_W-1:0] dec_out_tag
);

  `include "sk_bch.vh"
  `include "sk_bch_tables.vh"

  localparam [BCH_SYN_W-1:0] POISON_SYN = BCH_SYN_W'(sk_bch_pattern_syn(
      GF_M, ECC_T, DATA_W, sk_poison_pattern(GF_M, ECC_T, DATA_W)
  ));

  // re-encode the decoded data at the output
  logic [BCH_STORED_W-1:0] chk_reencoded;

  sk_bch_enc #(
      .GF_M  (GF_M),
      .ECC_T (ECC_T),
      .DATA_W(DATA_W),
      .FOLD_W(FOLD_W)
  ) u_reencode (
      .enc_data  (dec_out_data),
      .enc_fold  (dec_out_fold),
      .enc_poison(1'b0),
      .enc_code  (chk_reencoded)
  );

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // fixed latency both ways
  a_out_latency :
  assert property (dec_in_valid |-> ##BCH_DEC_LAT dec_out_valid);
  a_out_cause :
  assert property (dec_out_valid |-> $past(dec_in_valid, BCH_DEC_LAT));
  a_fast_cause :
  assert property (dec_fast_valid |-> $past(dec_in_valid));

  // payload carried unchanged
  a_out_raw :
  assert property (dec_out_valid |-> dec_out_raw == $past(dec_in_code, BCH_DEC_LAT));
  a_out_fold :
  assert property (dec_out_valid |-> dec_out_fold == $past(dec_in_fold, BCH_DEC_LAT));
  a_out_tag :
  assert property (dec_out_valid |-> dec_out_tag == $past(dec_in_tag, BCH_DEC_LAT));
  a_fast_payload :
  assert property (dec_fast_valid |-> dec_fast_data == $past(
      dec_in_code[DATA_W-1:0]
  ) && dec_fast_tag == $past(
      dec_in_tag
  ));

  // fast path exactly for a zero syndrome, and the full path agrees later
  a_fast_clean :
  assert property (dec_fast_valid |->
      ##(BCH_DEC_LAT - BCH_FAST_LAT) dec_out_valid && dec_out_status == BCH_CLEAN);
  a_clean_fast :
  assert property (dec_out_valid && dec_out_status == BCH_CLEAN |-> $past(
      dec_fast_valid, BCH_DEC_LAT - BCH_FAST_LAT
  ));

  // outcome consistency
  a_status_code :
  assert property (dec_out_valid |-> dec_out_status <= BCH_POISON);
  a_clean_syndrome :
  assert property (dec_out_valid |-> (dec_out_status == BCH_CLEAN) == (dec_out_syndrome == '0));
  a_poison_syndrome :
  assert property (dec_out_valid |->
      (dec_out_status == BCH_POISON) == (dec_out_syndrome == POISON_SYN));
  a_count_corrected :
  assert property (dec_out_valid && dec_out_status == BCH_CORR |->
      dec_out_count >= 1 && dec_out_count <= ECC_T);
  a_count_other :
  assert property (dec_out_valid && dec_out_status != BCH_CORR |-> dec_out_count == 0);
  a_raw_data :
  assert property (dec_out_valid && dec_out_status != BCH_CORR |->
      dec_out_data == dec_out_raw[DATA_W-1:0]);
  // a correction lands on a codeword exactly count bits away
  a_corrected_distance :
  assert property (dec_out_valid && dec_out_status == BCH_CORR |-> $countones(
      chk_reencoded ^ dec_out_raw
  ) == dec_out_count);
  a_clean_codeword :
  assert property (dec_out_valid && dec_out_status == BCH_CLEAN |-> chk_reencoded == dec_out_raw);

endmodule
