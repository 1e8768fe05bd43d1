module sk_bch_dec #(
    parameter GF_M   = 9,
    parameter ECC_T  = 2,
    parameter DATA_W = 256,
    parameter FOLD_W = 17,
    parameter TAG_W  = 8
) (
    input  wire                           clk,
    input  wire                           rst_n,
    input  wire                           dec_in_valid,
    input  wire [DATA_W+GF_M*ECC_T+1-1:0] dec_in_code,
    input  wire [             FOLD_W-1:0] dec_in_fold,
    input  wire [              TAG_W-1:0] dec_in_tag,
    output wire                           dec_fast_valid,
    output wire [             DATA_W-1:0] dec_fast_data,
    output wire [              TAG_W-1:0] dec_fast_tag,
    output wire                           dec_out_valid,
    output wire [                    2:0] dec_out_status,
    output wire [                    1:0] dec_out_count,
    output wire [             DATA_W-1:0] dec_out_data,
    output wire [DATA_W+GF_M*ECC_T+1-1:0] dec_out_raw,
    output wire [       GF_M*ECC_T+1-1:0] dec_out_syndrome,
    output wire [             FOLD_W-1:0] dec_out_fold,
    output wire [              TAG_W-1:0] dec_out_tag,
    output wire [  GF_M*ECC_T+FOLD_W-1:0] dec_out_roots
);

  `include "sk_bch.vh"
  `include "sk_bch_tables.vh"

  // stage numbers of the slow path
  localparam ST_SYN = BCH_ST_SYN;
  localparam ST_CHIEN = BCH_ST_CHIEN;
  localparam ST_GROUP = BCH_ST_GROUP;
  localparam ST_COUNT = BCH_ST_COUNT;
  localparam ST_DECIDE = BCH_ST_DECIDE;

  localparam [63:0] POISON_SYN_FULL = sk_bch_pattern_syn(
      GF_M, ECC_T, DATA_W, sk_poison_pattern(GF_M, ECC_T, DATA_W)
  );
  localparam [BCH_SYN_W-1:0] POISON_SYN = POISON_SYN_FULL[BCH_SYN_W-1:0];
  localparam CARRY_W = BCH_STORED_W + FOLD_W + TAG_W + BCH_SYN_W;
  localparam LAMBDA_W = GF_M * (ECC_T + 1);
  localparam CHIEN_BLOCK = 16;
  localparam CHIEN_BLOCKS = (BCH_N + CHIEN_BLOCK - 1) / CHIEN_BLOCK;
  localparam GROUP_BITS = 32;
  localparam GROUPS = (BCH_N + GROUP_BITS - 1) / GROUP_BITS;
  localparam ROOTS_W = BCH_CHECK_W + FOLD_W;
  localparam integer FIXES_LIMIT = ECC_T;
  localparam [2:0] MAX_FIXES = FIXES_LIMIT[2:0];

  // g(x) must have degree CHECK_W, else elaboration stops on a missing module
  generate
    if (sk_bch_poly_degree(sk_bch_gen_poly(GF_M, ECC_T)) != BCH_CHECK_W) begin : g_bad_field
      sk_bch_generator_degree_mismatch u_stop ();
    end
  endgenerate

  // syndrome stage
  wire [BCH_SYN_W-1:0] dec_syn_in;

  sk_bch_syn #(
      .GF_M  (GF_M),
      .ECC_T (ECC_T),
      .DATA_W(DATA_W),
      .FOLD_W(FOLD_W)
  ) u_syn (
      .syn_code (dec_in_code),
      .syn_fold (dec_in_fold),
      .syn_value(dec_syn_in)
  );

  wire dec_zero_in;
  assign dec_zero_in = ~|dec_syn_in;

  reg dec_fast_valid_q;
  reg [DATA_W-1:0] dec_fast_data_q;
  reg [TAG_W-1:0] dec_fast_tag_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) dec_fast_valid_q <= 1'b0;
    else dec_fast_valid_q <= dec_in_valid & dec_zero_in;
  end

  always @(posedge clk) begin
    dec_fast_data_q <= dec_in_code[DATA_W-1:0];
    dec_fast_tag_q  <= dec_in_tag;
  end

  assign dec_fast_valid = dec_fast_valid_q;
  assign dec_fast_data  = dec_fast_data_q;
  assign dec_fast_tag   = dec_fast_tag_q;

  // word, fold, tag and syndrome carried to the output
  reg [BCH_DEC_LAT:ST_SYN] dec_valid_q;
  reg [CARRY_W-1:0] dec_carry_q[ST_SYN:BCH_DEC_LAT];
  integer stage;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) dec_valid_q <= {BCH_DEC_LAT{1'b0}};
    else dec_valid_q <= {dec_valid_q[BCH_DEC_LAT-1:ST_SYN], dec_in_valid};
  end

  always @(posedge clk) begin
    dec_carry_q[ST_SYN] <= {dec_syn_in, dec_in_tag, dec_in_fold, dec_in_code};
    for (stage = ST_SYN + 1; stage <= BCH_DEC_LAT; stage = stage + 1)
    dec_carry_q[stage] <= dec_carry_q[stage-1];
  end

  wire [BCH_SYN_W-1:0] dec_syn_s1;
  assign dec_syn_s1 = dec_carry_q[ST_SYN][CARRY_W-1-:BCH_SYN_W];

  // flags: all zero, poison, bch part zero, parity syndrome
  reg [3:0] dec_flag_q[ST_SYN+1:ST_DECIDE-1];
  always @(posedge clk) begin
    dec_flag_q[ST_SYN+1] <= {
      ~|dec_syn_s1, dec_syn_s1 == POISON_SYN, ~|dec_syn_s1[BCH_CHECK_W-1:0], dec_syn_s1[BCH_CHECK_W]
    };
    for (stage = ST_SYN + 2; stage < ST_DECIDE; stage = stage + 1)
    dec_flag_q[stage] <= dec_flag_q[stage-1];
  end

  // locator, lambda(x) = lambda_0 + lambda_1 x + ... scaled so that no divide is needed,
  // registered as one base per chien block, block 0 holds lambda itself
  wire [CHIEN_BLOCKS*LAMBDA_W-1:0] dec_base_s4;
  wire dec_invalid_s4;

  sk_bch_loc #(
      .GF_M  (GF_M),
      .ECC_T (ECC_T),
      .DATA_W(DATA_W),
      .FOLD_W(FOLD_W),
      .BLOCK (CHIEN_BLOCK),
      .BLOCKS(CHIEN_BLOCKS)
  ) u_loc (
      .clk           (clk),
      .loc_syn_s1    (dec_syn_s1[BCH_CHECK_W-1:0]),
      .loc_base_s4   (dec_base_s4),
      .loc_invalid_s4(dec_invalid_s4)
  );

  // chien search and locator degree
  wire [BCH_N-1:0] dec_root_in;
  reg [BCH_N-1:0] dec_root_s5;
  reg [1:0] dec_degree_q[ST_CHIEN:ST_DECIDE-1];
  reg dec_invalid_q[ST_CHIEN:ST_DECIDE-1];
  reg [1:0] dec_degree_next;
  integer term;

  sk_bch_chien #(
      .GF_M  (GF_M),
      .ECC_T (ECC_T),
      .DATA_W(DATA_W),
      .FOLD_W(FOLD_W),
      .BLOCK (CHIEN_BLOCK),
      .BLOCKS(CHIEN_BLOCKS)
  ) u_chien (
      .chien_base(dec_base_s4),
      .chien_root(dec_root_in)
  );

  always @* begin
    dec_degree_next = 2'd0;
    for (term = 1; term <= ECC_T; term = term + 1)
    if (|dec_base_s4[term*GF_M+:GF_M]) dec_degree_next = term[1:0];
  end

  always @(posedge clk) begin
    dec_root_s5 <= dec_root_in;
    dec_degree_q[ST_CHIEN] <= dec_degree_next;
    dec_invalid_q[ST_CHIEN] <= dec_invalid_s4;
    for (stage = ST_CHIEN + 1; stage < ST_DECIDE; stage = stage + 1) begin
      dec_degree_q[stage]  <= dec_degree_q[stage-1];
      dec_invalid_q[stage] <= dec_invalid_q[stage-1];
    end
  end

  // root count, saturated at 4, in two steps
  wire [3*GROUPS-1:0] dec_group_in;
  reg [3*GROUPS-1:0] dec_group_s6;
  reg dec_fold_root_s6;
  reg [DATA_W-1:0] dec_fix_s6;
  wire [2:0] dec_roots_in;
  reg [2:0] dec_roots_s7;
  reg dec_fold_root_s7;
  reg [DATA_W-1:0] dec_fixed_s7;
  // roots outside the data, at check-bit and fold positions
  reg [ROOTS_W-1:0] dec_outside_s6;
  reg [ROOTS_W-1:0] dec_outside_s7;

  genvar group;
  generate
    for (group = 0; group < GROUPS; group = group + 1) begin : g_group
      localparam LOW = group * GROUP_BITS;
      localparam SIZE = (BCH_N - LOW < GROUP_BITS) ? BCH_N - LOW : GROUP_BITS;
      wire [3*SIZE-1:0] group_leaf;
      genvar leaf;
      for (leaf = 0; leaf < SIZE; leaf = leaf + 1) begin : g_leaf
        assign group_leaf[3*leaf+:3] = {2'b00, dec_root_s5[LOW+leaf]};
      end
      sk_bch_satsum #(
          .COUNT(SIZE)
      ) u_sum (
          .sum_in (group_leaf),
          .sum_out(dec_group_in[3*group+:3])
      );
    end
  endgenerate

  always @(posedge clk) begin
    dec_group_s6 <= dec_group_in;
    dec_fold_root_s6 <= |dec_root_s5[BCH_N-1:BCH_FOLD_POS];
    dec_fix_s6 <= dec_root_s5[BCH_FOLD_POS-1:BCH_DATA_POS];
    dec_outside_s6 <= {dec_root_s5[BCH_N-1:BCH_FOLD_POS], dec_root_s5[BCH_CHECK_W-1:0]};
  end

  sk_bch_satsum #(
      .COUNT(GROUPS)
  ) u_total (
      .sum_in (dec_group_s6),
      .sum_out(dec_roots_in)
  );

  always @(posedge clk) begin
    dec_roots_s7 <= dec_roots_in;
    dec_fold_root_s7 <= dec_fold_root_s6;
    dec_fixed_s7 <= dec_carry_q[ST_GROUP][DATA_W-1:0] ^ dec_fix_s6;
    dec_outside_s7 <= dec_outside_s6;
  end

  // outcome
  wire dec_zero_s7;
  wire dec_poison_s7;
  wire dec_bch_zero_s7;
  wire dec_parity_s7;
  wire dec_parity_err_s7;
  wire [2:0] dec_fixes_s7;
  wire dec_decodable_s7;
  reg [2:0] dec_status_next;
  reg [1:0] dec_count_next;
  reg dec_use_fixed_next;

  assign {dec_zero_s7, dec_poison_s7, dec_bch_zero_s7, dec_parity_s7} = dec_flag_q[ST_COUNT];
  assign dec_parity_err_s7 = dec_parity_s7 ^ dec_degree_q[ST_COUNT][0];
  assign dec_fixes_s7 = {1'b0, dec_degree_q[ST_COUNT]} + {2'b00, dec_parity_err_s7};
  assign dec_decodable_s7 = ~dec_invalid_q[ST_COUNT] & (dec_degree_q[ST_COUNT] != 2'd0) &
      (dec_roots_s7 == {1'b0, dec_degree_q[ST_COUNT]}) & (dec_fixes_s7 <= MAX_FIXES);

  always @* begin
    dec_use_fixed_next = 1'b0;
    dec_count_next = 2'd0;
    if (dec_zero_s7) begin
      dec_status_next = BCH_CLEAN;
    end else if (dec_poison_s7) begin
      dec_status_next = BCH_POISON;
    end else if (dec_bch_zero_s7) begin
      // parity bit alone
      dec_status_next = BCH_CORR;
      dec_count_next  = 2'd1;
    end else if (dec_decodable_s7 && dec_fold_root_s7) begin
      dec_status_next = BCH_ADDRERR;
    end else if (dec_decodable_s7) begin
      dec_status_next = BCH_CORR;
      dec_count_next = dec_fixes_s7[1:0];
      dec_use_fixed_next = 1'b1;
    end else begin
      dec_status_next = BCH_UNCORR;
    end
  end

  // decision register, the full output
  reg [2:0] dec_status_q;
  reg [1:0] dec_count_q;
  reg [DATA_W-1:0] dec_data_q;
  reg [ROOTS_W-1:0] dec_outside_q;

  always @(posedge clk) begin
    dec_status_q <= dec_status_next;
    dec_count_q <= dec_count_next;
    dec_data_q <= dec_use_fixed_next ? dec_fixed_s7 : dec_carry_q[ST_COUNT][DATA_W-1:0];
    dec_outside_q <= dec_outside_s7;
  end

  assign dec_out_valid = dec_valid_q[BCH_DEC_LAT];
  assign dec_out_status = dec_status_q;
  assign dec_out_count = dec_count_q;
  assign dec_out_data = dec_data_q;
  assign {dec_out_syndrome, dec_out_tag, dec_out_fold, dec_out_raw} = dec_carry_q[BCH_DEC_LAT];
  assign dec_out_roots = dec_outside_q;

endmodule
