// gf(2^GF_M) arithmetic, bch encoder and syndromes from the interface specification

localparam int GF_N = (1 << GF_M) - 1;
localparam int M_CHECK = GF_M * ECC_T;
localparam int M_NPOS = M_CHECK + DATA_W + M_FOLD_W;
localparam int M_SYN_W = M_CHECK + 1;

int gf_exp[0:1023];
int gf_log[0:1023];
logic [63:0] gf_gen;

function automatic int gf_prim();
  case (GF_M)
    5: return 'h25;
    6: return 'h43;
    9: return 'h211;
    default: return 0;
  endcase
endfunction

function automatic int gf_mul(input int a, input int b);
  if (a == 0 || b == 0) return 0;
  return gf_exp[(gf_log[a]+gf_log[b])%GF_N];
endfunction

// alpha^e for any e >= 0
function automatic int gf_pow_alpha(input longint e);
  return gf_exp[e%GF_N];
endfunction

// generator polynomial as the product of the minimal polynomials of alpha^1, alpha^3 (alpha^5)
function automatic void gf_init();
  int v;
  int coef[0:63];
  int deg;
  int done[0:1023];
  logic [63:0] mpoly;
  logic [63:0] prod;
  int c;
  if (gf_prim() == 0) $fatal(1, "model: no primitive polynomial for GF_M %0d", GF_M);
  v = 1;
  for (int i = 0; i < GF_N; i++) begin
    gf_exp[i] = v;
    gf_log[v] = i;
    v = v << 1;
    if (v & (1 << GF_M)) v = v ^ gf_prim();
  end
  gf_exp[GF_N] = 1;
  for (int i = 0; i <= GF_N; i++) done[i] = 0;
  gf_gen = 64'h1;
  for (int r = 0; r < ECC_T; r++) begin
    int i;
    i = 2 * r + 1;
    if (done[i]) continue;
    // minimal polynomial of alpha^i over its cyclotomic coset
    for (int k = 0; k < 64; k++) coef[k] = 0;
    coef[0] = 1;
    deg = 0;
    c = i;
    do begin
      int root;
      done[c] = 1;
      root = gf_exp[c];
      // multiply by (x + root)
      for (int k = deg + 1; k >= 1; k--) coef[k] = coef[k-1] ^ gf_mul(coef[k], root);
      coef[0] = gf_mul(coef[0], root);
      deg++;
      c = (c * 2) % GF_N;
    end while (c != i);
    mpoly = '0;
    for (int k = 0; k <= deg; k++) begin
      if (coef[k] > 1) $fatal(1, "model: minimal polynomial not binary");
      mpoly[k] = coef[k][0];
    end
    // binary product
    prod = '0;
    for (int k = 0; k < 64; k++) if (mpoly[k]) prod = prod ^ (gf_gen << k);
    gf_gen = prod;
  end
  for (int k = M_CHECK + 1; k < 64; k++)
  if (gf_gen[k]) $fatal(1, "model: generator degree above %0d", M_CHECK);
  if (!gf_gen[M_CHECK]) $fatal(1, "model: generator degree below %0d", M_CHECK);
endfunction

// stored word {p, c, d} from data and fold address
function automatic logic [M_STORED_W-1:0] gf_encode(input logic [DATA_W-1:0] data,
                                                    input logic [M_FOLD_W-1:0] fold);
  logic [   M_CHECK-1:0] r;
  logic                  fb;
  logic                  p;
  logic [M_STORED_W-1:0] word;
  r = '0;
  for (int b = DATA_W + M_FOLD_W - 1; b >= 0; b--) begin
    logic mb;
    mb = (b >= DATA_W) ? fold[b-DATA_W] : data[b];
    fb = mb ^ r[M_CHECK-1];
    r  = r << 1;
    if (fb) r = r ^ gf_gen[M_CHECK-1:0];
  end
  p = (^data) ^ (^fold) ^ (^r);
  word = {p, r, data};
  return word;
endfunction

// code position of logical stored bit i, -1 for the parity bit
function automatic int gf_pos_of_stored(input int i);
  if (i < DATA_W) return M_CHECK + i;
  if (i < DATA_W + M_CHECK) return i - DATA_W;
  return -1;
endfunction

// syndrome {parity, S(2t-1), ..., S3, S1} of stored-bit errors and fold-address errors
function automatic logic [M_SYN_W-1:0] gf_syndrome(input logic [M_STORED_W-1:0] err,
                                                   input logic [M_FOLD_W-1:0] ferr);
  int s[0:3];
  int par;
  logic [M_SYN_W-1:0] syn;
  for (int r = 0; r < 4; r++) s[r] = 0;
  par = 0;
  for (int i = 0; i < M_STORED_W; i++) begin
    if (err[i]) begin
      int pos;
      par = par ^ 1;
      pos = gf_pos_of_stored(i);
      if (pos >= 0)
        for (int r = 0; r < ECC_T; r++) s[r] = s[r] ^ gf_pow_alpha(longint'(2 * r + 1) * pos);
    end
  end
  for (int k = 0; k < M_FOLD_W; k++) begin
    if (ferr[k]) begin
      int pos;
      par = par ^ 1;
      pos = M_CHECK + DATA_W + k;
      for (int r = 0; r < ECC_T; r++) s[r] = s[r] ^ gf_pow_alpha(longint'(2 * r + 1) * pos);
    end
  end
  syn = '0;
  for (int r = 0; r < ECC_T; r++) syn[r*GF_M+:GF_M] = s[r][GF_M-1:0];
  syn[M_SYN_W-1] = par[0];
  return syn;
endfunction
