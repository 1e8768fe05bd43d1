module sk_bch_enc #(
    parameter GF_M   = 9,
    parameter ECC_T  = 2,
    parameter DATA_W = 256,
    parameter FOLD_W = 17
) (
    input  wire [             DATA_W-1:0] enc_data,
    input  wire [             FOLD_W-1:0] enc_fold,
    input  wire                           enc_poison,
    output wire [DATA_W+GF_M*ECC_T+1-1:0] enc_code
);

  `include "sk_bch.vh"
  `include "sk_bch_tables.vh"

  localparam [511:0] POISON = sk_poison_pattern(GF_M, ECC_T, DATA_W);

  wire [BCH_MSG_W-1:0] enc_message;
  wire [BCH_CHECK_W:0] enc_check;
  wire [BCH_STORED_W-1:0] enc_plain;

  assign enc_message = {enc_fold, enc_data};

  // check bits, then parity over message and checks
  genvar row;
  generate
    for (row = 0; row <= BCH_CHECK_W; row = row + 1) begin : g_row
      localparam [511:0] MASK = sk_bch_enc_row(GF_M, ECC_T, DATA_W, FOLD_W, row);
      assign enc_check[row] = ^(enc_message & MASK[BCH_MSG_W-1:0]);
    end
  endgenerate

  // g(x) must have degree CHECK_W, else elaboration stops on a missing module
  generate
    if (sk_bch_poly_degree(sk_bch_gen_poly(GF_M, ECC_T)) != BCH_CHECK_W) begin : g_bad_field
      sk_bch_generator_degree_mismatch u_stop ();
    end
  endgenerate

  assign enc_plain = {enc_check, enc_data};
  assign enc_code  = enc_plain ^ (POISON[BCH_STORED_W-1:0] & {BCH_STORED_W{enc_poison}});

endmodule
