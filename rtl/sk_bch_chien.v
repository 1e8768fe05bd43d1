module sk_bch_chien #(
    parameter GF_M   = 9,
    parameter ECC_T  = 2,
    parameter DATA_W = 256,
    parameter FOLD_W = 17,
    parameter BLOCK  = 16,
    parameter BLOCKS = 1
) (
    input wire [BLOCKS*GF_M*(ECC_T+1)-1:0] chien_base,
    output wire [GF_M*ECC_T+DATA_W+FOLD_W-1:0] chien_root
);

  `include "sk_bch.vh"

  // lambda(alpha^-j) for every code position j = jb + i, from the base of its block
  genvar pos;
  genvar term;
  generate
    for (pos = 0; pos < BCH_N; pos = pos + 1) begin : g_pos
      localparam BASE = (pos / BLOCK) * GF_M * (ECC_T + 1);
      localparam OFFSET = pos - (pos / BLOCK) * BLOCK;
      wire [GF_M*(ECC_T+1)-1:0] chien_sum;
      assign chien_sum[GF_M-1:0] = chien_base[BASE+:GF_M];
      for (term = 1; term <= ECC_T; term = term + 1) begin : g_term
        localparam [255:0] MATRIX = sk_bch_const_matrix(
            GF_M, sk_bch_inv_pow_c(GF_M, term * OFFSET)
        );
        assign chien_sum[term*GF_M+:GF_M] = chien_sum[(term-1)*GF_M+:GF_M] ^ bch_gf_mul_matrix(
            chien_base[BASE+term*GF_M+:GF_M], MATRIX
        );
      end
      assign chien_root[pos] = ~|chien_sum[ECC_T*GF_M+:GF_M];
    end
  endgenerate

endmodule
