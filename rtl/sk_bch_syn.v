module sk_bch_syn #(
    parameter GF_M   = 9,
    parameter ECC_T  = 2,
    parameter DATA_W = 256,
    parameter FOLD_W = 17
) (
    input  wire [DATA_W+GF_M*ECC_T+1-1:0] syn_code,
    input  wire [             FOLD_W-1:0] syn_fold,
    output wire [       GF_M*ECC_T+1-1:0] syn_value
);

  `include "sk_bch.vh"

  wire [BCH_VEC_W-1:0] syn_vector;

  assign syn_vector = {syn_fold, syn_code};

  genvar row;
  generate
    for (row = 0; row < BCH_SYN_W; row = row + 1) begin : g_row
      localparam [511:0] MASK = sk_bch_syn_row(GF_M, ECC_T, DATA_W, FOLD_W, row);
      assign syn_value[row] = ^(syn_vector & MASK[BCH_VEC_W-1:0]);
    end
  endgenerate

endmodule
