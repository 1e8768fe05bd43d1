module sk_bch_fv_chk #(
    parameter GF_M   = 5,
    parameter ECC_T  = 2,
    parameter DATA_W = 16,
    parameter FOLD_W = 4
) (
    input logic              clk,
    input logic              rst_n,
    input logic              fv_check,
    input logic              fv_was_poison,
    input int                fv_weight,
    input logic              fv_fold_flip,
    input logic [DATA_W-1:0] fv_sent,
    input logic              dec_out_valid,
    input logic [       2:0] dec_out_status,
    input logic [       1:0] dec_out_count,
    input logic [DATA_W-1:0] dec_out_data
);

  `include "sk_bch.vh"

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // the proof's properties of encode, flip and decode
  a_valid :
  assert property (fv_check |-> dec_out_valid);
  a_clean :
  assert property (fv_check && !fv_was_poison && fv_weight == 0 |->
      dec_out_status == BCH_CLEAN && dec_out_data == fv_sent);
  a_corrected :
  assert property (fv_check && !fv_was_poison && fv_weight >= 1 && fv_weight <= ECC_T &&
      !fv_fold_flip |->
      dec_out_status == BCH_CORR && dec_out_count == fv_weight && dec_out_data == fv_sent);
  a_address :
  assert property (fv_check && !fv_was_poison && fv_weight >= 1 && fv_weight <= ECC_T &&
      fv_fold_flip |-> dec_out_status == BCH_ADDRERR);
  a_detected :
  assert property (fv_check && !fv_was_poison && fv_weight == ECC_T + 1 |->
      dec_out_status == BCH_UNCORR);
  a_poison :
  assert property (fv_check && fv_was_poison && fv_weight == 0 |-> dec_out_status == BCH_POISON);
  a_poison_upset :
  assert property (fv_check && fv_was_poison && fv_weight == 1 |-> dec_out_status == BCH_UNCORR);

endmodule
