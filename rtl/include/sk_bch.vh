// codec geometry and bch arithmetic, included after the codec parameter list
/* verilator lint_off UNUSEDPARAM */
localparam BCH_CHECK_W = GF_M * ECC_T;
localparam BCH_STORED_W = DATA_W + BCH_CHECK_W + 1;
localparam BCH_SYN_W = BCH_CHECK_W + 1;
localparam BCH_MSG_W = DATA_W + FOLD_W;
localparam BCH_N = BCH_CHECK_W + DATA_W + FOLD_W;
localparam BCH_VEC_W = BCH_STORED_W + FOLD_W;
localparam BCH_DATA_POS = BCH_CHECK_W;
localparam BCH_FOLD_POS = BCH_CHECK_W + DATA_W;
localparam BCH_PARITY_BIT = DATA_W + BCH_CHECK_W;

// outcome codes, same numbers as sk_params.vh
localparam BCH_CLEAN = 3'd0;
localparam BCH_CORR = 3'd1;
localparam BCH_UNCORR = 3'd2;
localparam BCH_ADDRERR = 3'd3;
localparam BCH_POISON = 3'd4;
`include "sk_bch_stages.vh"

localparam integer BCH_PRIM_VALUE = sk_bch_prim(GF_M);
localparam [GF_M:0] BCH_PRIM = BCH_PRIM_VALUE[GF_M:0];
localparam [255:0] BCH_SQUARE = sk_bch_square_matrix(GF_M);
/* verilator lint_on UNUSEDPARAM */

// elaboration helpers keep field elements in integers, of which only the low bits are used
/* verilator lint_off UNUSEDSIGNAL */
// the codec stage modules each include this file, and the linter reports every function here as
// hiding its own declaration
/* verilator lint_off VARHIDDEN */

// primitive polynomial with its x^m term
function integer sk_bch_prim(input integer gf_m);
  begin
    case (gf_m)
      5: sk_bch_prim = 'h25;
      6: sk_bch_prim = 'h43;
      9: sk_bch_prim = 'h211;
      default: sk_bch_prim = 0;
    endcase
  end
endfunction

function integer sk_bch_mul_c(input integer gf_m, input integer a, input integer b);
  integer i;
  integer acc;
  integer shifted;
  begin
    acc = 0;
    shifted = a;
    for (i = 0; i < gf_m; i = i + 1) begin
      if (b[i]) acc = acc ^ shifted;
      shifted = shifted << 1;
      if (shifted[gf_m]) shifted = shifted ^ sk_bch_prim(gf_m);
    end
    sk_bch_mul_c = acc;
  end
endfunction

// alpha^e for any e >= 0
function integer sk_bch_pow_c(input integer gf_m, input integer e);
  integer i;
  integer result;
  integer base;
  integer rest;
  begin
    result = 1;
    base   = 2;
    rest   = e % ((1 << gf_m) - 1);
    for (i = 0; i < 16; i = i + 1) begin
      if (rest[i]) result = sk_bch_mul_c(gf_m, result, base);
      base = sk_bch_mul_c(gf_m, base, base);
    end
    sk_bch_pow_c = result;
  end
endfunction

// alpha^(-e)
function integer sk_bch_inv_pow_c(input integer gf_m, input integer e);
  integer order;
  begin
    order = (1 << gf_m) - 1;
    sk_bch_inv_pow_c = sk_bch_pow_c(gf_m, (order - (e % order)) % order);
  end
endfunction

// minimal polynomial of alpha^s as a binary polynomial
function [63:0] sk_bch_minpoly(input integer gf_m, input integer s);
  reg [255:0] poly;
  reg [255:0] next;
  integer i;
  integer k;
  integer degree;
  integer conj;
  integer order;
  integer coefficient;
  integer product;
  integer beta;
  begin
    order  = (1 << gf_m) - 1;
    poly   = 256'd1;
    degree = 0;
    conj   = s % order;
    for (k = 0; k < gf_m; k = k + 1) begin
      if (k == 0 || conj != s % order) begin
        // multiply by (x + alpha^conj), coefficients 16 bits apart
        beta = sk_bch_pow_c(gf_m, conj);
        next = 256'd0;
        for (i = 0; i <= degree + 1; i = i + 1) begin
          if (i > 0) next[i*16+:16] = poly[(i-1)*16+:16];
          if (i <= degree) begin
            coefficient = {16'd0, poly[i*16+:16]};
            product = sk_bch_mul_c(gf_m, coefficient, beta);
            next[i*16+:16] = next[i*16+:16] ^ product[15:0];
          end
        end
        poly   = next;
        degree = degree + 1;
      end
      if (k == 0 || conj != s % order) conj = (conj * 2) % order;
    end
    sk_bch_minpoly = 64'd0;
    for (i = 0; i <= degree; i = i + 1) sk_bch_minpoly[i] = poly[i*16];
  end
endfunction

function integer sk_bch_poly_degree(input [63:0] poly);
  integer i;
  begin
    sk_bch_poly_degree = 0;
    for (i = 0; i < 64; i = i + 1) if (poly[i]) sk_bch_poly_degree = i;
  end
endfunction

function [63:0] sk_bch_poly_mul(input [63:0] a, input [63:0] b);
  integer i;
  begin
    sk_bch_poly_mul = 64'd0;
    for (i = 0; i < 64; i = i + 1) if (b[i]) sk_bch_poly_mul = sk_bch_poly_mul ^ (a << i);
  end
endfunction

// g(x) as the product of the distinct minimal polynomials of alpha, alpha^3, alpha^5
function [63:0] sk_bch_gen_poly(input integer gf_m, input integer ecc_t);
  integer s;
  begin
    sk_bch_gen_poly = 64'd1;
    for (s = 0; s < ecc_t; s = s + 1)
    sk_bch_gen_poly = sk_bch_poly_mul(sk_bch_gen_poly, sk_bch_minpoly(gf_m, 2 * s + 1));
  end
endfunction

// encoder row b over the message {fold, data}: check bit b, or parity for b = check_w
function [511:0] sk_bch_enc_row(input integer gf_m, input integer ecc_t, input integer data_w,
                                input integer fold_w, input integer b);
  reg [63:0] gen;
  reg [63:0] rem;
  integer check_w;
  integer k;
  begin
    check_w = gf_m * ecc_t;
    gen = sk_bch_gen_poly(gf_m, ecc_t);
    gen[check_w] = 1'b0;
    rem = gen;
    sk_bch_enc_row = 512'd0;
    for (k = 0; k < data_w + fold_w; k = k + 1) begin
      if (b < check_w) sk_bch_enc_row[k] = rem[b];
      else sk_bch_enc_row[k] = ~(^rem[63:0]);
      rem = rem << 1;
      if (rem[check_w]) begin
        rem[check_w] = 1'b0;
        rem = rem ^ gen;
      end
    end
  end
endfunction

// code position of a decoder input bit, input vector {fold, stored}, -1 for the parity bit
function integer sk_bch_pos_of(input integer gf_m, input integer ecc_t, input integer data_w,
                               input integer index);
  integer check_w;
  begin
    check_w = gf_m * ecc_t;
    if (index < data_w) sk_bch_pos_of = check_w + index;
    else if (index < data_w + check_w) sk_bch_pos_of = index - data_w;
    else if (index == data_w + check_w) sk_bch_pos_of = -1;
    else sk_bch_pos_of = index - 1;
  end
endfunction

// syndrome row b over {fold, stored}: bit b mod m of S_(2(b/m)+1), parity syndrome for b = check_w
function [511:0] sk_bch_syn_row(input integer gf_m, input integer ecc_t, input integer data_w,
                                input integer fold_w, input integer b);
  integer check_w;
  integer index;
  integer pos;
  integer step;
  integer power;
  begin
    check_w = gf_m * ecc_t;
    sk_bch_syn_row = 512'd0;
    if (b == check_w) begin
      for (index = 0; index < data_w + check_w + 1 + fold_w; index = index + 1)
      sk_bch_syn_row[index] = 1'b1;
    end else begin
      step  = sk_bch_pow_c(gf_m, 2 * (b / gf_m) + 1);
      power = 1;
      for (pos = 0; pos < check_w + data_w + fold_w; pos = pos + 1) begin
        if (pos < check_w) index = data_w + pos;
        else if (pos < check_w + data_w) index = pos - check_w;
        else index = pos + 1;
        sk_bch_syn_row[index] = power[b%gf_m];
        power = sk_bch_mul_c(gf_m, power, step);
      end
    end
  end
endfunction

// syndrome of a stored pattern read at fold address zero
function [63:0] sk_bch_pattern_syn(input integer gf_m, input integer ecc_t, input integer data_w,
                                   input [511:0] pattern);
  integer b;
  begin
    sk_bch_pattern_syn = 64'd0;
    for (b = 0; b <= gf_m * ecc_t; b = b + 1)
    sk_bch_pattern_syn[b] = ^(pattern & sk_bch_syn_row(gf_m, ecc_t, data_w, 0, b));
  end
endfunction

// signal arithmetic in GF(2^GF_M)
function [GF_M-1:0] bch_gf_mul(input [GF_M-1:0] a, input [GF_M-1:0] b);
  reg [GF_M-1:0] shifted;
  integer i;
  begin
    bch_gf_mul = {GF_M{1'b0}};
    shifted = a;
    for (i = 0; i < GF_M; i = i + 1) begin
      bch_gf_mul = bch_gf_mul ^ (shifted & {GF_M{b[i]}});
      shifted = {shifted[GF_M-2:0], 1'b0} ^ (BCH_PRIM[GF_M-1:0] & {GF_M{shifted[GF_M-1]}});
    end
  end
endfunction

// constant multiplication matrix, column i is c * alpha^i
function [255:0] sk_bch_const_matrix(input integer gf_m, input integer c);
  integer i;
  integer column;
  begin
    sk_bch_const_matrix = 256'd0;
    column = c;
    for (i = 0; i < gf_m; i = i + 1) begin
      sk_bch_const_matrix[i*16+:16] = column[15:0];
      column = sk_bch_mul_c(gf_m, column, 2);
    end
  end
endfunction

// squaring matrix, column i is alpha^(2i)
function [255:0] sk_bch_square_matrix(input integer gf_m);
  integer i;
  integer column;
  begin
    sk_bch_square_matrix = 256'd0;
    for (i = 0; i < gf_m; i = i + 1) begin
      column = sk_bch_pow_c(gf_m, 2 * i);
      sk_bch_square_matrix[i*16+:16] = column[15:0];
    end
  end
endfunction

/* verilator lint_on UNUSEDSIGNAL */

// product with a constant matrix, linear in a
function [GF_M-1:0] bch_gf_mul_matrix(input [GF_M-1:0] a, input [255:0] matrix);
  integer i;
  begin
    bch_gf_mul_matrix = {GF_M{1'b0}};
    for (i = 0; i < GF_M; i = i + 1)
    bch_gf_mul_matrix = bch_gf_mul_matrix ^ (matrix[i*16+:GF_M] & {GF_M{a[i]}});
  end
endfunction
/* verilator lint_on VARHIDDEN */
