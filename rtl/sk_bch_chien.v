module sk_bch_chien #(
    parameter GF_M   = 9,
    parameter ECC_T  = 2,
    parameter DATA_W = 256,
    parameter FOLD_W = 17,
    parameter COPIES = 1
) (
    input wire [COPIES*GF_M*(ECC_T+1)-1:0] chien_lambda,
    output wire [GF_M*ECC_T+DATA_W+FOLD_W-1:0] chien_root
);

  `include "sk_bch.vh"

  // lambda(alpha^-j) for every code position j
  genvar pos;
  genvar term;
  generate
    for (pos = 0; pos < BCH_N; pos = pos + 1) begin : g_pos
      localparam BASE = (pos * COPIES / BCH_N) * GF_M * (ECC_T + 1);
      wire [GF_M*(ECC_T+1)-1:0] chien_sum;
      assign chien_sum[GF_M-1:0] = chien_lambda[BASE+:GF_M];
      for (term = 1; term <= ECC_T; term = term + 1) begin : g_term
        localparam [255:0] MATRIX = sk_bch_const_matrix(GF_M, sk_bch_inv_pow_c(GF_M, term * pos));
        assign chien_sum[term*GF_M+:GF_M] = chien_sum[(term-1)*GF_M+:GF_M] ^ bch_gf_mul_matrix(
            chien_lambda[BASE+term*GF_M+:GF_M], MATRIX
        );
      end
      assign chien_root[pos] = ~|chien_sum[ECC_T*GF_M+:GF_M];
    end
  endgenerate

endmodule
