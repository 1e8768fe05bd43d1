module sk_bch_loc #(
    parameter GF_M   = 9,
    parameter ECC_T  = 2,
    parameter DATA_W = 256,
    parameter FOLD_W = 17,
    parameter BLOCK  = 16,
    parameter BLOCKS = 1
) (
    input  wire                             clk,
    input  wire [           GF_M*ECC_T-1:0] loc_syn_s1,
    output wire [BLOCKS*GF_M*(ECC_T+1)-1:0] loc_base_s4,
    output wire                             loc_invalid_s4
);

  `include "sk_bch.vh"

  localparam LAMBDA_W = GF_M * (ECC_T + 1);

  wire [LAMBDA_W-1:0] loc_lambda_s3_next;

  wire [GF_M-1:0] loc_s1_s1;
  wire [GF_M-1:0] loc_s3_s1;
  wire [GF_M-1:0] loc_s1_square_s1;

  assign loc_s1_s1 = loc_syn_s1[GF_M-1:0];
  assign loc_s3_s1 = loc_syn_s1[2*GF_M-1:GF_M];
  assign loc_s1_square_s1 = bch_gf_mul_matrix(loc_s1_s1, BCH_SQUARE);

  reg [GF_M-1:0] loc_s1_s2;
  reg [GF_M-1:0] loc_s3_s2;
  reg [GF_M-1:0] loc_s1_square_s2;
  reg [GF_M-1:0] loc_s1_cube_s2;

  always @(posedge clk) begin
    loc_s1_s2 <= loc_s1_s1;
    loc_s3_s2 <= loc_s3_s1;
    loc_s1_square_s2 <= loc_s1_square_s1;
    loc_s1_cube_s2 <= bch_gf_mul(loc_s1_square_s1, loc_s1_s1);
  end

  generate
    if (ECC_T == 2) begin : g_t2
      // S1 + S1^2 x + (S3 + S1^3) x^2
      reg [3*GF_M-1:0] loc_lambda_s3;

      always @(posedge clk) begin
        loc_lambda_s3 <= {loc_s3_s2 ^ loc_s1_cube_s2, loc_s1_square_s2, loc_s1_s2};
      end

      assign loc_lambda_s3_next = loc_lambda_s3;
      assign loc_invalid_s4 = 1'b0;
    end else begin : g_t3
      // with D = S1^3 + S3: D + S1 D x + (S1^2 S3 + S5) x^2 + (D^2 + S1 (S1^2 S3 + S5)) x^3,
      // and S1 + S1^2 x when D is zero, which needs S5 = S1^5
      wire [GF_M-1:0] loc_s5_s1;
      assign loc_s5_s1 = loc_syn_s1[3*GF_M-1:2*GF_M];

      reg [GF_M-1:0] loc_s5_s2;
      reg [GF_M-1:0] loc_s1_square_s3_s2;
      reg [GF_M-1:0] loc_s1_fifth_s2;

      always @(posedge clk) begin
        loc_s5_s2 <= loc_s5_s1;
        loc_s1_square_s3_s2 <= bch_gf_mul(loc_s1_square_s1, loc_s3_s1);
        loc_s1_fifth_s2 <= bch_gf_mul(bch_gf_mul_matrix(loc_s1_square_s1, BCH_SQUARE), loc_s1_s1);
      end

      reg [GF_M-1:0] loc_s1_s3;
      reg [GF_M-1:0] loc_s1_square_s3;
      reg [GF_M-1:0] loc_d_s3;
      reg [GF_M-1:0] loc_l2_s3;
      reg loc_d_zero_s3;
      reg loc_fifth_ok_s3;

      always @(posedge clk) begin
        loc_s1_s3 <= loc_s1_s2;
        loc_s1_square_s3 <= loc_s1_square_s2;
        loc_d_s3 <= loc_s1_cube_s2 ^ loc_s3_s2;
        loc_l2_s3 <= loc_s1_square_s3_s2 ^ loc_s5_s2;
        loc_d_zero_s3 <= loc_s1_cube_s2 == loc_s3_s2;
        loc_fifth_ok_s3 <= loc_s1_fifth_s2 == loc_s5_s2;
      end

      reg loc_invalid_s4_q;

      assign loc_lambda_s3_next = loc_d_zero_s3 ? {{2 * GF_M{1'b0}}, loc_s1_square_s3, loc_s1_s3} : {
        bch_gf_mul_matrix(
          loc_d_s3, BCH_SQUARE
      ) ^ bch_gf_mul(
          loc_s1_s3, loc_l2_s3
      ), loc_l2_s3, bch_gf_mul(
          loc_s1_s3, loc_d_s3
      ), loc_d_s3};

      always @(posedge clk) begin
        loc_invalid_s4_q <= loc_d_zero_s3 & ~loc_fifth_ok_s3;
      end

      assign loc_invalid_s4 = loc_invalid_s4_q;
    end
  endgenerate

  // block bases lambda_k alpha^(-k jb), jb the first position of the block
  genvar block;
  genvar term;
  generate
    for (block = 0; block < BLOCKS; block = block + 1) begin : g_block
      wire [LAMBDA_W-1:0] loc_base_s3;
      reg  [LAMBDA_W-1:0] loc_base_copy_s4;
      assign loc_base_s3[GF_M-1:0] = loc_lambda_s3_next[GF_M-1:0];
      for (term = 1; term <= ECC_T; term = term + 1) begin : g_term
        localparam [255:0] MATRIX = sk_bch_const_matrix(
            GF_M, sk_bch_inv_pow_c(GF_M, term * block * BLOCK)
        );
        assign loc_base_s3[term*GF_M+:GF_M] = bch_gf_mul_matrix(
            loc_lambda_s3_next[term*GF_M+:GF_M], MATRIX
        );
      end
      always @(posedge clk) begin
        loc_base_copy_s4 <= loc_base_s3;
      end
      assign loc_base_s4[block*LAMBDA_W+:LAMBDA_W] = loc_base_copy_s4;
    end
  endgenerate

endmodule
