module sk_inject #(
    parameter DATA_W = 256,
    parameter ECC_T  = 2,
    parameter GF_M   = 9,
    parameter BANKS  = 16,
    parameter ROWS   = 33554432 / (BANKS * DATA_W),
    parameter PORTS  = 4,
    /* verilator lint_off UNUSEDPARAM */
    // top parameter set, kept on every module
    parameter ID_W   = 6,
    parameter ADDR_W = 32
    /* verilator lint_on UNUSEDPARAM */
) (
    clk,
    rst_n,
    inj_strap,
    ij_apb_wr,
    ij_wr_en,
    ij_wr_addr,
    ij_wdata,
    ij_wstrb,
    ij_rd_addr,
    ij_rd_data,
    ij_rd_map,
    ij_rd_ro,
    ij_unlocked,
    bk_in_valid,
    bk_in_src,
    bk_in_row,
    bk_out_valid,
    bk_out_src,
    bk_out_row,
    inj_valid,
    inj_ready,
    inj_word,
    inj_bank,
    inj_mask,
    ln_flip_en,
    ln_flip_rep,
    ln_chk_rep,
    ln_flip_code,
    ln_flip_fold,
    bk_addr_flip_en,
    bk_addr_flip
);

  `include "sk_params.vh"
  `include "sk_regs_map.vh"
  /* verilator lint_off UNUSEDSIGNAL */
  // only the bank hash is called here
  `include "sk_hash.vh"
  /* verilator lint_on UNUSEDSIGNAL */

  input clk;
  input rst_n;

  // synchronized strap
  input inj_strap;

  // register window, access phase of a completed apb write
  input ij_apb_wr;
  input ij_wr_en;
  input [IJ_IDX_W-1:0] ij_wr_addr;
  input [RG_DATA_W-1:0] ij_wdata;
  input [RG_STRB_W-1:0] ij_wstrb;

  // register window, setup-phase read
  input [IJ_IDX_W-1:0] ij_rd_addr;
  output reg [RG_DATA_W-1:0] ij_rd_data;
  output ij_rd_map;
  output ij_rd_ro;
  output ij_unlocked;

  // accesses at the bank inputs, before the address flip
  input [BANKS-1:0] bk_in_valid;
  input [BANKS*REQ_W-1:0] bk_in_src;
  input [BANKS*ROW_W-1:0] bk_in_row;

  // reads at the bank outputs, a cycle before the lane input
  input [BANKS-1:0] bk_out_valid;
  input [BANKS*REQ_W-1:0] bk_out_src;
  input [BANKS*ROW_W-1:0] bk_out_row;

  // stored faults to the rmw intake
  output inj_valid;
  input inj_ready;
  output [WORD_W-1:0] inj_word;
  output [BANK_W-1:0] inj_bank;
  output [STORED_W-1:0] inj_mask;

  // read-return faults, aligned with the lane input register; the checker copy of a lane takes
  // its own enables, which a self-test sets alone
  output [LANES-1:0] ln_flip_en;
  output [LANES*FLIP_REP-1:0] ln_flip_rep;
  output [LANES*FLIP_REP-1:0] ln_chk_rep;
  output [STORED_W-1:0] ln_flip_code;
  output [FOLD_W-1:0] ln_flip_fold;

  // address faults at the bank inputs
  output [BANKS-1:0] bk_addr_flip_en;
  output [ROW_W-1:0] bk_addr_flip;

  // INJ_CTRL fields
  localparam CT_KIND = 0;
  localparam CT_EVERY = 2;
  localparam CT_LFSR = 3;
  localparam CT_BITS = 4;
  localparam CT_REGION = 8;
  localparam CT_PORTS = 16;
  localparam CT_ENGINE = 20;
  localparam CT_SCRUB = 21;
  localparam CT_ARM = 31;
  localparam KIND_W = 2;
  localparam BITS_W = 3;
  localparam REGION_W = 3;
  localparam PSEL_W = 4;
  localparam [KIND_W-1:0] KIND_STORED = 2'd0;
  localparam [KIND_W-1:0] KIND_RETURN = 2'd1;
  localparam [KIND_W-1:0] KIND_ADDR = 2'd2;
  localparam [KIND_W-1:0] KIND_SELF = 2'd3;

  // draw regions and their sizes
  localparam [REGION_W-1:0] REGION_DATA = 3'd1;
  localparam [REGION_W-1:0] REGION_CHECK = 3'd2;
  localparam [REGION_W-1:0] REGION_PARITY = 3'd3;
  localparam [REGION_W-1:0] REGION_FOLD = 3'd4;
  localparam CAND_W = $clog2(STORED_W);
  localparam POS_W = CAND_W + 1;
  localparam [POS_W-1:0] SIZE_ANY = STORED_W[POS_W-1:0];
  localparam [POS_W-1:0] SIZE_DATA = DATA_W[POS_W-1:0];
  localparam [POS_W-1:0] SIZE_CHECK = CHECK_W[POS_W-1:0];
  localparam [POS_W-1:0] SIZE_PARITY = 1;
  localparam [POS_W-1:0] SIZE_FOLD = FOLD_W[POS_W-1:0];
  localparam [POS_W-1:0] BASE_CHECK = DATA_W[POS_W-1:0];
  localparam BASE_PARITY_N = DATA_W + CHECK_W;
  localparam [POS_W-1:0] BASE_PARITY = BASE_PARITY_N[POS_W-1:0];
  localparam LOW_ANY_N = (1 << $clog2(STORED_W)) - 1;
  localparam [CAND_W-1:0] LOW_ANY = LOW_ANY_N[CAND_W-1:0];
  localparam LOW_DATA_N = (1 << $clog2(DATA_W)) - 1;
  localparam [CAND_W-1:0] LOW_DATA = LOW_DATA_N[CAND_W-1:0];
  localparam LOW_CHECK_N = (1 << $clog2(CHECK_W)) - 1;
  localparam [CAND_W-1:0] LOW_CHECK = LOW_CHECK_N[CAND_W-1:0];
  localparam LOW_FOLD_N = (1 << $clog2(FOLD_W)) - 1;
  localparam [CAND_W-1:0] LOW_FOLD = LOW_FOLD_N[CAND_W-1:0];
  localparam DRAW_W = 3;
  localparam DRAW_MAX_N = ECC_T + 1;
  localparam [DRAW_W-1:0] DRAW_MAX = DRAW_MAX_N[DRAW_W-1:0];

  // counters and views
  localparam NTH_W = 16;
  localparam LFSR_W = 16;
  localparam MASK_VIEW_W = INJ_MASK_N * RG_DATA_W;
  localparam SRC_N = 1 << REQ_W;
  localparam ROW_LO = BANK_W;
  localparam [RG_DATA_W-1:0] FIRED_MAX = {RG_DATA_W{1'b1}};

  integer b;
  integer p;
  integer l;
  integer k;

  // count of a new draw, from the fields as they stand
  function [DRAW_W-1:0] ij_draw_count;
    input [BITS_W-1:0] bits;
    input [REGION_W-1:0] region;
    reg [POS_W-1:0] size;
    begin
      case (region)
        REGION_DATA: size = SIZE_DATA;
        REGION_CHECK: size = SIZE_CHECK;
        REGION_PARITY: size = SIZE_PARITY;
        REGION_FOLD: size = SIZE_FOLD;
        default: size = SIZE_ANY;
      endcase
      ij_draw_count = (bits == {BITS_W{1'b0}}) ? {{(DRAW_W - 1) {1'b0}}, 1'b1} : bits;
      if (ij_draw_count > DRAW_MAX) ij_draw_count = DRAW_MAX;
      if ({{(POS_W - DRAW_W) {1'b0}}, ij_draw_count} > size) ij_draw_count = size[DRAW_W-1:0];
    end
  endfunction

  // unlock sequence and control fields
  reg ij_unlocked_q;
  reg ij_key1_q;
  reg ij_armed_q;
  reg [KIND_W-1:0] ij_kind_q;
  reg ij_every_q;
  reg ij_lfsr_q;
  reg [BITS_W-1:0] ij_bits_q;
  reg [REGION_W-1:0] ij_region_q;
  reg [PSEL_W-1:0] ij_ports_q;
  reg ij_engine_q;
  reg ij_scrub_q;
  reg [FOLD_W-1:0] ij_match_q;
  reg [FOLD_W-1:0] ij_mmask_q;
  reg [NTH_W-1:0] ij_nth_q;
  reg [LFSR_W-1:0] ij_seed_q;
  reg [ROW_W-1:0] ij_row_flip_q;
  reg [FOLD_W-1:0] ij_fold_flip_q;
  reg [STORED_W-1:0] ij_mask_q;

  // trigger, draw and pending fault
  reg [NTH_W-1:0] ij_count_q;
  reg [LFSR_W-1:0] ij_lfsr_s_q;
  reg ij_drawing_q;
  reg [DRAW_W-1:0] ij_left_q;
  reg [REGION_W-1:0] ij_draw_region_q;
  reg ij_pend_q;
  reg [LANES-1:0] ij_ln_en_q;
  // The lane enable would drive every flipped bit of its lane. It is kept in one copy for each
  // group of bits, apart through synthesis, so that no flop loads a whole lane. The primary
  // copies serve read-return faults of the port lanes, the checker copies every lane.
  (* keep = "true" *)
  reg [PORTS*FLIP_REP-1:0] ij_ln_rep_q;
  (* keep = "true" *)
  reg [LANES*FLIP_REP-1:0] ij_chk_rep_q;
  reg [RG_DATA_W-1:0] ij_fired_q;
  reg ij_last_valid_q;
  reg [KIND_W-1:0] ij_last_kind_q;
  reg [FOLD_W-1:0] ij_last_fold_q;

  // fault payload, valid with its flag
  reg [WORD_W-1:0] ij_pend_word_q;
  reg [FOLD_W-1:0] ij_pend_fold_q;
  reg [STORED_W-1:0] ij_fire_mask_q;
  reg [FOLD_W-1:0] ij_fire_fold_q;

  // gates decided a cycle ahead, so the bank input path sees flops only
  reg ij_go_st_q;
  reg ij_go_rr_q;
  reg ij_go_ad_q;
  reg ij_none_keep_q;
  reg ij_none_new_q;
  reg ij_step_keep_q;
  reg ij_step_new_q;
  reg ij_step_arm_q;
  reg ij_zero_keep_q;
  reg ij_zero_new_q;
  reg ij_fn_arm_q;
  reg ij_fn_nth_q;
  reg [SRC_N-1:0] ij_req_sel_q;
  reg [SRC_N-1:0] ij_out_sel_q;
  reg [BANKS-1:0] ij_bank_ok_q;

  // bank input event of the previous cycle, booked a cycle late
  reg ij_lt_cnt_q;
  reg ij_lt_fire_q;
  reg ij_lt_st_q;
  reg ij_lt_ad_q;
  reg ij_lt_disarm_q;
  reg ij_lt_draw_q;

  // the matching access's bank and row are registered unpicked, since the crossbar grant that
  // selects them arrives late; the pick and the fold follow in the next cycle
  reg [BANKS-1:0] ij_lt_hit_q;
  reg [ROW_W-1:0] ij_ad_flip_q;
  reg [BANKS*ROW_W-1:0] ij_lt_row_q;
  reg [BANKS-1:0] ij_lt_lower;
  reg [FOLD_W-1:0] ij_lt_fold;

  // address fault enable per bank, picked and gated in the match cycle
  reg [BANKS-1:0] ij_ad_en_q;

  // next state
  reg ij_unlocked_d;
  reg ij_key1_d;
  reg ij_armed_d;
  reg [KIND_W-1:0] ij_kind_d;
  reg ij_every_d;
  reg ij_lfsr_d;
  reg [BITS_W-1:0] ij_bits_d;
  reg [REGION_W-1:0] ij_region_d;
  reg [PSEL_W-1:0] ij_ports_d;
  reg ij_engine_d;
  reg ij_scrub_d;
  reg [FOLD_W-1:0] ij_match_d;
  reg [FOLD_W-1:0] ij_mmask_d;
  reg [NTH_W-1:0] ij_nth_d;
  reg [LFSR_W-1:0] ij_seed_d;
  reg [ROW_W-1:0] ij_row_flip_d;
  reg [FOLD_W-1:0] ij_fold_flip_d;
  reg [NTH_W-1:0] ij_count_d;
  reg [LFSR_W-1:0] ij_lfsr_s_d;
  reg ij_drawing_d;
  reg [DRAW_W-1:0] ij_left_d;
  reg [REGION_W-1:0] ij_draw_region_d;
  reg ij_pend_d;
  reg [RG_DATA_W-1:0] ij_fired_d;
  reg ij_last_valid_d;
  reg [KIND_W-1:0] ij_last_kind_d;
  reg [FOLD_W-1:0] ij_last_fold_d;
  reg ij_go_d;
  reg [RG_DATA_W-1:0] ij_fired_up1;
  reg [RG_DATA_W-1:0] ij_fired_up2;
  reg [SRC_N-1:0] ij_req_sel_d;
  reg [SRC_N-1:0] ij_out_sel_d;
  reg [BANKS-1:0] ij_bank_ok_d;

  // register writes
  wire ij_wr_key;
  wire ij_wr_ctrl;
  wire ij_wr_match;
  wire ij_wr_mmask;
  wire ij_wr_nth;
  wire ij_wr_seed;
  wire ij_wr_row_flip;
  wire ij_wr_fold_flip;
  wire ij_wr_mask;
  wire [IJ_IDX_W-1:0] ij_wr_mask_idx;
  wire [IJ_IDX_W-1:0] ij_rd_mask_idx;
  wire ij_key1;
  wire ij_key2;
  wire ij_lock_now;
  wire ij_arm_wr;
  reg [RG_DATA_W-1:0] ij_ctrl_view;
  wire [4:0] ij_status_view;
  reg [MASK_VIEW_W-1:0] ij_mask_view;
  /* verilator lint_off UNUSEDSIGNAL */
  // reserved bits above each field are dropped
  wire [RG_DATA_W-1:0] ij_ctrl_next;
  wire [RG_DATA_W-1:0] ij_match_next;
  wire [RG_DATA_W-1:0] ij_mmask_next;
  wire [RG_DATA_W-1:0] ij_nth_next;
  wire [RG_DATA_W-1:0] ij_seed_next;
  wire [RG_DATA_W-1:0] ij_row_flip_next;
  wire [RG_DATA_W-1:0] ij_fold_flip_next;
  reg [MASK_VIEW_W-1:0] ij_mask_view_d;
  /* verilator lint_on UNUSEDSIGNAL */

  // matching at the bank inputs and outputs
  reg [BANKS-1:0] ij_in_hit;
  reg [BANKS-1:0] ij_in_lower;
  reg [BANKS-1:0] ij_ad_en_d;
  reg [BANKS-1:0] ij_out_hit;
  reg [LANES-1:0] ij_rr_hit;
  reg [LANES-1:0] ij_rr_pick;
  reg [LANES-1:0] ij_rr_lower;
  reg [FOLD_W-1:0] ij_rr_fold;
  wire ij_in_any;
  wire ij_rr_any;
  wire ij_st_count;
  wire ij_rr_count;
  wire ij_ad_count;
  wire ij_st_fire;
  wire ij_rr_fire;
  wire ij_ad_fire;
  wire ij_rr_apply;
  wire ij_take;
  wire ij_go_st;
  wire ij_go_rr;
  wire ij_go_ad;
  wire ij_fire_next;
  wire ij_lt_cnt_d;
  wire ij_lt_fire_d;
  wire ij_lt_st_d;
  wire ij_lt_disarm_d;
  wire ij_lt_draw_d;

  // state with the late event applied, as it stands in this cycle
  wire ij_armed_eff;
  wire ij_pend_eff;
  wire ij_drawing_eff;
  wire [NTH_W-1:0] ij_count_eff;
  wire [DRAW_W-1:0] ij_left_eff;
  wire [STORED_W-1:0] ij_mask_eff;
  wire [FOLD_W-1:0] ij_fold_eff;

  // firing compares for the next cycle, one per case of the late apb write
  reg [NTH_W-1:0] ij_count_run;
  reg [NTH_W:0] ij_nth_eff_keep;
  reg [NTH_W:0] ij_nth_eff_new;
  reg ij_fn_none_keep;
  reg ij_fn_none_new;
  reg ij_fn_step_keep;
  reg ij_fn_step_new;
  wire ij_fn_none;
  wire ij_fn_step;
  wire ij_fn_zero;

  // position draw
  reg [LFSR_W-1:0] ij_lfsr_step;
  reg [CAND_W-1:0] ij_cand;
  reg [POS_W-1:0] ij_size;
  reg [POS_W-1:0] ij_base;
  reg ij_draw_fold;
  reg [POS_W-1:0] ij_pos;
  reg ij_drawn;
  reg ij_draw_take;
  reg ij_draw_start;
  reg [REGION_W-1:0] ij_region_eff;

  // writes in the access phase of an accepted apb write
  assign ij_wr_key = ij_wr_en && ij_wr_addr == IJ_KEY;
  assign ij_wr_ctrl = ij_wr_en && ij_wr_addr == IJ_CTRL;
  assign ij_wr_match = ij_wr_en && ij_wr_addr == IJ_MATCH;
  assign ij_wr_mmask = ij_wr_en && ij_wr_addr == IJ_MATCH_MASK;
  assign ij_wr_nth = ij_wr_en && ij_wr_addr == IJ_NTH;
  assign ij_wr_seed = ij_wr_en && ij_wr_addr == IJ_SEED;
  assign ij_wr_row_flip = ij_wr_en && ij_wr_addr == IJ_ROW_FLIP;
  assign ij_wr_fold_flip = ij_wr_en && ij_wr_addr == IJ_FOLD_FLIP;
  assign ij_wr_mask = ij_wr_en && ij_wr_addr >= IJ_MASK0 && ij_wr_addr < IJ_MASK0 + INJ_MASK_N;
  assign ij_wr_mask_idx = ij_wr_addr - IJ_MASK0;
  assign ij_rd_mask_idx = ij_rd_addr - IJ_MASK0;

  // unlock keys, each with every byte written and the strap high
  assign ij_key1 = ij_wr_key && ij_wstrb == {RG_STRB_W{1'b1}} && ij_wdata == IJ_KEY1 && inj_strap;
  assign ij_key2 = ij_wr_key && ij_wstrb == {RG_STRB_W{1'b1}} && ij_wdata == IJ_KEY2 && inj_strap;
  assign ij_lock_now = ij_unlocked_q && (!inj_strap || ij_wr_key);

  // register views and byte merges
  always @* begin
    ij_ctrl_view = {RG_DATA_W{1'b0}};
    ij_ctrl_view[CT_KIND+:KIND_W] = ij_kind_q;
    ij_ctrl_view[CT_EVERY] = ij_every_q;
    ij_ctrl_view[CT_LFSR] = ij_lfsr_q;
    ij_ctrl_view[CT_BITS+:BITS_W] = ij_bits_q;
    ij_ctrl_view[CT_REGION+:REGION_W] = ij_region_q;
    ij_ctrl_view[CT_PORTS+:PSEL_W] = ij_ports_q;
    ij_ctrl_view[CT_ENGINE] = ij_engine_q;
    ij_ctrl_view[CT_SCRUB] = ij_scrub_q;
    ij_ctrl_view[CT_ARM] = ij_armed_eff;
    ij_mask_view = {MASK_VIEW_W{1'b0}};
    ij_mask_view[STORED_W-1:0] = ij_mask_eff;
  end

  assign ij_ctrl_next = rg_merge(ij_ctrl_view, ij_wdata, ij_wstrb);
  assign ij_match_next = rg_merge({{(RG_DATA_W - FOLD_W) {1'b0}}, ij_match_q}, ij_wdata, ij_wstrb);
  assign ij_mmask_next = rg_merge({{(RG_DATA_W - FOLD_W) {1'b0}}, ij_mmask_q}, ij_wdata, ij_wstrb);
  assign ij_nth_next = rg_merge({{(RG_DATA_W - NTH_W) {1'b0}}, ij_nth_q}, ij_wdata, ij_wstrb);
  assign ij_seed_next = rg_merge({{(RG_DATA_W - LFSR_W) {1'b0}}, ij_seed_q}, ij_wdata, ij_wstrb);
  assign ij_row_flip_next = rg_merge(
      {{(RG_DATA_W - ROW_W) {1'b0}}, ij_row_flip_q}, ij_wdata, ij_wstrb
  );
  assign ij_fold_flip_next = rg_merge(
      {{(RG_DATA_W - FOLD_W) {1'b0}}, ij_fold_eff}, ij_wdata, ij_wstrb
  );
  assign ij_arm_wr = ij_wr_ctrl && ij_wstrb[CT_ARM/8] && ij_wdata[CT_ARM];

  // bank inputs: one compare under mask
  always @* begin
    for (b = 0; b < BANKS; b = b + 1) begin
      ij_in_hit[b] = bk_in_valid[b] && ij_req_sel_q[bk_in_src[b*REQ_W+:REQ_W]] &&
          ij_bank_ok_q[b] && ~|((bk_in_row[b*ROW_W+:ROW_W] ^ ij_match_q[FOLD_W-1:ROW_LO]) &
          ij_mmask_q[FOLD_W-1:ROW_LO]);
    end
  end

  // The address fault's enable is picked here and registered, because in the next cycle it
  // drives the address of every macro of its bank. The pick of the fold waits for that cycle.
  always @* begin
    for (b = 0; b < BANKS; b = b + 1) begin
      ij_in_lower[b] = |(ij_in_hit & ~({BANKS{1'b1}} << b));
    end
    ij_ad_en_d = ij_in_hit & ~ij_in_lower & {BANKS{ij_go_ad && inj_strap && ij_fire_next}};
  end

  // bank outputs: reads of a selected requester, then the lowest lane
  always @* begin
    for (b = 0; b < BANKS; b = b + 1) begin
      ij_out_hit[b] = bk_out_valid[b] && ij_out_sel_q[bk_out_src[b*REQ_W+:REQ_W]] &&
          ij_bank_ok_q[b] && ~|((bk_out_row[b*ROW_W+:ROW_W] ^ ij_match_q[FOLD_W-1:ROW_LO]) &
          ij_mmask_q[FOLD_W-1:ROW_LO]);
    end
    for (l = 0; l < LANES; l = l + 1) begin
      ij_rr_hit[l] = 1'b0;
      for (b = 0; b < BANKS; b = b + 1) begin
        if (ij_out_hit[b] && bk_out_src[b*REQ_W+:REQ_W] == sk_lane_req(l)) ij_rr_hit[l] = 1'b1;
      end
    end
    ij_rr_lower[0] = 1'b0;
    for (l = 1; l < LANES; l = l + 1) begin
      ij_rr_lower[l] = ij_rr_lower[l-1] | ij_rr_hit[l-1];
    end
    ij_rr_pick = ij_rr_hit & ~ij_rr_lower;
    ij_rr_fold = {FOLD_W{1'b0}};
    for (b = 0; b < BANKS; b = b + 1) begin
      for (l = 0; l < LANES; l = l + 1) begin
        if (ij_out_hit[b] && ij_rr_pick[l] && bk_out_src[b*REQ_W+:REQ_W] == sk_lane_req(l))
          ij_rr_fold = ij_rr_fold | {bk_out_row[b*ROW_W+:ROW_W], b[BANK_W-1:0]};
      end
    end
  end

  // state after last cycle's bank input event
  assign ij_armed_eff = ij_armed_q && !ij_lt_disarm_q;
  assign ij_pend_eff = ij_pend_q || ij_lt_st_q;
  assign ij_drawing_eff = ij_drawing_q || ij_lt_draw_q;
  assign ij_count_eff = !ij_lt_cnt_q ? ij_count_q : ij_lt_fire_q ? {NTH_W{1'b0}} : ij_count_q + 1'b1;
  assign ij_left_eff = ij_lt_draw_q ? ij_draw_count(ij_bits_q, ij_region_eff) : ij_left_q;
  assign ij_mask_eff = ij_mask_q & {STORED_W{!ij_lt_draw_q}};
  assign ij_fold_eff = ij_fold_flip_q & {FOLD_W{!ij_lt_draw_q}};

  // gates of this cycle: an event that disarmed, left a stored fault or started a draw closes them
  assign ij_go_st = ij_go_st_q && !ij_lt_disarm_q && !ij_lt_st_q && !ij_lt_draw_q;
  assign ij_go_rr = ij_go_rr_q && !ij_lt_disarm_q && !ij_lt_st_q && !ij_lt_draw_q;
  assign ij_go_ad = ij_go_ad_q && !ij_lt_disarm_q && !ij_lt_st_q && !ij_lt_draw_q;
  assign ij_fire_next = !ij_lt_cnt_q ? ij_fn_none : ij_lt_fire_q ? ij_fn_zero : ij_fn_step;

  // counting and firing, one matching access a cycle
  assign ij_in_any = |ij_in_hit;
  assign ij_rr_any = |ij_rr_hit;
  assign ij_st_count = ij_go_st && inj_strap && ij_in_any;
  assign ij_rr_count = ij_go_rr && inj_strap && ij_rr_any;
  assign ij_ad_count = ij_go_ad && inj_strap && ij_in_any;
  assign ij_st_fire = ij_st_count && ij_fire_next;
  assign ij_rr_fire = ij_rr_count && ij_fire_next;
  assign ij_ad_fire = ij_ad_count && ij_fire_next;

  // bank input events, booked in the next cycle; an arming write restarts the count
  assign ij_lt_cnt_d = (ij_st_count || ij_ad_count) && !ij_arm_wr;
  assign ij_lt_fire_d = ij_st_fire || ij_ad_fire;
  assign ij_lt_st_d = ij_st_fire && !ij_lock_now;
  assign ij_lt_disarm_d = ij_lt_fire_d && !ij_every_q && !(ij_wr_ctrl && ij_wstrb[CT_ARM/8]);
  assign ij_lt_draw_d = ij_lt_fire_d && ij_lfsr_q;

  // a read-return fault lands a cycle later and is dropped when the unit locks meanwhile
  assign ij_rr_apply = ij_rr_fire && !ij_lock_now;
  assign ij_take = inj_valid && inj_ready;

  // position draw: candidate of the stepped register against the region
  always @* begin
    ij_lfsr_step = {
      ij_lfsr_s_q[LFSR_W-2:0], ij_lfsr_s_q[15] ^ ij_lfsr_s_q[13] ^ ij_lfsr_s_q[12] ^ ij_lfsr_s_q[10]
    };
    // A draw keeps the region it started with, so a later INJ_CTRL write cannot split its
    // positions over two regions. A late draw starts in this cycle with the field as it stands.
    ij_region_eff = ij_lt_draw_q ? ij_region_q : ij_draw_region_q;
    if (ij_region_eff > REGION_FOLD) ij_region_eff = {REGION_W{1'b0}};
    ij_draw_fold = 1'b0;
    ij_base = {POS_W{1'b0}};
    case (ij_region_eff)
      REGION_DATA: begin
        ij_cand = ij_lfsr_step[CAND_W-1:0] & LOW_DATA;
        ij_size = SIZE_DATA;
      end
      REGION_CHECK: begin
        ij_cand = ij_lfsr_step[CAND_W-1:0] & LOW_CHECK;
        ij_size = SIZE_CHECK;
        ij_base = BASE_CHECK;
      end
      REGION_PARITY: begin
        ij_cand = {CAND_W{1'b0}};
        ij_size = SIZE_PARITY;
        ij_base = BASE_PARITY;
      end
      REGION_FOLD: begin
        ij_cand = ij_lfsr_step[CAND_W-1:0] & LOW_FOLD;
        ij_size = SIZE_FOLD;
        ij_draw_fold = 1'b1;
      end
      default: begin
        ij_cand = ij_lfsr_step[CAND_W-1:0] & LOW_ANY;
        ij_size = SIZE_ANY;
      end
    endcase
    ij_pos   = ij_base + {1'b0, ij_cand};
    ij_drawn = 1'b0;
    for (k = 0; k < STORED_W; k = k + 1) begin
      if (!ij_draw_fold && ij_mask_eff[k] && ij_pos == k[POS_W-1:0]) ij_drawn = 1'b1;
    end
    for (k = 0; k < FOLD_W; k = k + 1) begin
      if (ij_draw_fold && ij_fold_eff[k] && ij_pos == k[POS_W-1:0]) ij_drawn = 1'b1;
    end
    // a seed write in a draw cycle only loads the register
    ij_draw_take = ij_drawing_eff && !ij_wr_seed && {1'b0, ij_cand} < ij_size && !ij_drawn;
  end

  // draws started in this cycle; a bank input firing started its own in the cycle before
  always @* begin
    ij_draw_start = (ij_arm_wr && ij_ctrl_next[CT_LFSR]) || (ij_rr_fire && ij_lfsr_q);
  end

  // The count and INJ_NTH of the next cycle depend on the apb write of this one, which arrives
  // late, so each compare is made and registered for the count and INJ_NTH with and without the
  // write, and the registered kind of the write picks among them. An arming write restarts the
  // count at zero, where the compares reduce to INJ_NTH alone.
  always @* begin
    ij_count_run = ij_count_eff;
    if (ij_rr_count) ij_count_run = ij_fire_next ? {NTH_W{1'b0}} : ij_count_eff + 1'b1;
    ij_nth_eff_keep = (ij_nth_q == {NTH_W{1'b0}}) ? {{NTH_W{1'b0}}, 1'b1} : {1'b0, ij_nth_q};
    ij_nth_eff_new = (ij_nth_next[NTH_W-1:0] == {NTH_W{1'b0}}) ? {{NTH_W{1'b0}}, 1'b1} :
        {1'b0, ij_nth_next[NTH_W-1:0]};
    ij_fn_none_keep = {1'b0, ij_count_run} + {{NTH_W{1'b0}}, 1'b1} >= ij_nth_eff_keep;
    ij_fn_none_new = {1'b0, ij_count_run} + {{NTH_W{1'b0}}, 1'b1} >= ij_nth_eff_new;
    ij_fn_step_keep = {1'b0, ij_count_run} + {{(NTH_W - 1) {1'b0}}, 2'd2} >= ij_nth_eff_keep;
    ij_fn_step_new = {1'b0, ij_count_run} + {{(NTH_W - 1) {1'b0}}, 2'd2} >= ij_nth_eff_new;
  end

  // the write's kind is registered too and picks among the registered compares
  assign ij_fn_none = ij_fn_arm_q ? ij_zero_keep_q : ij_fn_nth_q ? ij_none_new_q : ij_none_keep_q;
  assign ij_fn_step = ij_fn_arm_q ? ij_step_arm_q : ij_fn_nth_q ? ij_step_new_q : ij_step_keep_q;
  assign ij_fn_zero = ij_fn_nth_q ? ij_zero_new_q : ij_zero_keep_q;

  // next state of the registers and the trigger
  always @* begin
    // unlock sequence: every completed write moves it, refused or not
    ij_unlocked_d = ij_unlocked_q;
    ij_key1_d = ij_key1_q;
    if (!inj_strap) begin
      ij_unlocked_d = 1'b0;
      ij_key1_d = 1'b0;
    end else if (ij_apb_wr) begin
      ij_key1_d = ij_key1;
      ij_unlocked_d = ij_unlocked_q ? !ij_wr_key : ij_key1_q && ij_key2;
    end

    // control fields
    ij_kind_d   = ij_kind_q;
    ij_every_d  = ij_every_q;
    ij_lfsr_d   = ij_lfsr_q;
    ij_bits_d   = ij_bits_q;
    ij_region_d = ij_region_q;
    ij_ports_d  = ij_ports_q;
    ij_engine_d = ij_engine_q;
    ij_scrub_d  = ij_scrub_q;
    if (ij_wr_ctrl) begin
      ij_kind_d   = ij_ctrl_next[CT_KIND+:KIND_W];
      ij_every_d  = ij_ctrl_next[CT_EVERY];
      ij_lfsr_d   = ij_ctrl_next[CT_LFSR];
      ij_bits_d   = ij_ctrl_next[CT_BITS+:BITS_W];
      ij_region_d = ij_ctrl_next[CT_REGION+:REGION_W];
      ij_ports_d  = ij_ctrl_next[CT_PORTS+:PSEL_W];
      ij_engine_d = ij_ctrl_next[CT_ENGINE];
      ij_scrub_d  = ij_ctrl_next[CT_SCRUB];
    end
    ij_match_d = ij_wr_match ? ij_match_next[FOLD_W-1:0] : ij_match_q;
    ij_mmask_d = ij_wr_mmask ? ij_mmask_next[FOLD_W-1:0] : ij_mmask_q;
    ij_nth_d = ij_wr_nth ? ij_nth_next[NTH_W-1:0] : ij_nth_q;
    ij_seed_d = ij_wr_seed ? ij_seed_next[LFSR_W-1:0] : ij_seed_q;
    ij_row_flip_d = ij_wr_row_flip ? ij_row_flip_next[ROW_W-1:0] : ij_row_flip_q;

    // arm and disarm
    ij_armed_d = ij_armed_eff;
    if (ij_wr_ctrl && ij_wstrb[CT_ARM/8]) ij_armed_d = ij_wdata[CT_ARM];
    else if (ij_rr_fire && !ij_every_q) ij_armed_d = 1'b0;
    if (ij_lock_now) ij_armed_d = 1'b0;

    // the nth matching access fires and the count restarts
    ij_count_d = ij_arm_wr ? {NTH_W{1'b0}} : ij_count_run;

    // stored fault waits for the rmw intake
    ij_pend_d  = ij_pend_eff;
    if (ij_take) ij_pend_d = 1'b0;
    if (ij_lock_now) ij_pend_d = 1'b0;

    // masks: register writes, drawn positions, cleared at the start of a draw
    ij_mask_view_d = ij_mask_view;
    for (k = 0; k < INJ_MASK_N; k = k + 1) begin
      if (ij_wr_mask && ij_wr_mask_idx == k[IJ_IDX_W-1:0])
        ij_mask_view_d[k*RG_DATA_W+:RG_DATA_W] = rg_merge(
          ij_mask_view[k*RG_DATA_W+:RG_DATA_W], ij_wdata, ij_wstrb
        );
    end
    ij_fold_flip_d = ij_wr_fold_flip ? ij_fold_flip_next[FOLD_W-1:0] : ij_fold_flip_q;
    for (k = 0; k < STORED_W; k = k + 1) begin
      if (ij_draw_take && !ij_draw_fold && ij_pos == k[POS_W-1:0]) ij_mask_view_d[k] = 1'b1;
    end
    for (k = 0; k < FOLD_W; k = k + 1) begin
      if (ij_draw_take && ij_draw_fold && ij_pos == k[POS_W-1:0]) ij_fold_flip_d[k] = 1'b1;
    end

    // draw register and progress
    ij_lfsr_s_d = ij_drawing_eff ? ij_lfsr_step : ij_lfsr_s_q;
    if (ij_wr_seed)
      ij_lfsr_s_d = (ij_seed_d == {LFSR_W{1'b0}}) ? {{(LFSR_W - 1) {1'b0}}, 1'b1} : ij_seed_d;
    ij_drawing_d = ij_drawing_eff;
    ij_left_d = ij_left_eff;
    ij_draw_region_d = ij_region_eff;
    if (ij_draw_take) begin
      ij_left_d = ij_left_eff - 1'b1;
      if (ij_left_eff == {{(DRAW_W - 1) {1'b0}}, 1'b1}) ij_drawing_d = 1'b0;
    end
    if (ij_draw_start) begin
      ij_mask_view_d = {MASK_VIEW_W{1'b0}};
      ij_fold_flip_d = {FOLD_W{1'b0}};
      ij_drawing_d = 1'b1;
      ij_draw_region_d = (ij_region_d > REGION_FOLD) ? {REGION_W{1'b0}} : ij_region_d;
      ij_left_d = ij_draw_count(ij_bits_d, ij_draw_region_d);
    end

    // Faults applied and the last one. A late address fault can meet a read-return fault, and the
    // engine's take arrives late, so it only picks one of the saturated sums.
    ij_fired_up1 = (ij_fired_q == FIRED_MAX) ? FIRED_MAX : ij_fired_q + 1'b1;
    ij_fired_up2 = (ij_fired_q >= FIRED_MAX - 1'b1) ? FIRED_MAX :
        ij_fired_q + {{(RG_DATA_W - 2) {1'b0}}, 2'd2};
    case ({
      ij_lt_ad_q, ij_take || ij_rr_apply
    })
      2'b00:   ij_fired_d = ij_fired_q;
      2'b11:   ij_fired_d = ij_fired_up2;
      default: ij_fired_d = ij_fired_up1;
    endcase
    ij_last_valid_d = ij_last_valid_q || ij_take || ij_rr_apply || ij_lt_ad_q;
    ij_last_kind_d  = ij_last_kind_q;
    ij_last_fold_d  = ij_last_fold_q;
    if (ij_take) begin
      ij_last_kind_d = KIND_STORED;
      ij_last_fold_d = ij_pend_fold_q;
    end else if (ij_rr_apply) begin
      ij_last_kind_d = ij_kind_q;
      ij_last_fold_d = ij_rr_fold;
    end else if (ij_lt_ad_q) begin
      ij_last_kind_d = KIND_ADDR;
      ij_last_fold_d = ij_lt_fold;
    end

    // gates for the next cycle, and whether its access is the nth after each event of this one
    ij_go_d = ij_armed_d && ij_unlocked_d && !ij_pend_d && !ij_drawing_d;
    ij_req_sel_d = {SRC_N{1'b0}};
    ij_out_sel_d = {SRC_N{1'b0}};
    for (p = 0; p < PORTS; p = p + 1) begin
      ij_req_sel_d[REQ_RD0+p] = ij_ports_d[p];
      ij_req_sel_d[REQ_WR0+p] = ij_ports_d[p];
      ij_out_sel_d[REQ_RD0+p] = ij_ports_d[p];
    end
    ij_out_sel_d[REQ_RMW]   = ij_engine_d && ij_kind_d == KIND_SELF;
    ij_out_sel_d[REQ_SCRUB] = ij_scrub_d && ij_kind_d == KIND_SELF;
    for (b = 0; b < BANKS; b = b + 1) begin
      ij_bank_ok_d[b] = ~|((b[BANK_W-1:0] ^ ij_match_d[BANK_W-1:0]) & ij_mmask_d[BANK_W-1:0]);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ij_unlocked_q   <= 1'b0;
      ij_key1_q       <= 1'b0;
      ij_armed_q      <= 1'b0;
      ij_kind_q       <= {KIND_W{1'b0}};
      ij_every_q      <= 1'b0;
      ij_lfsr_q       <= 1'b0;
      ij_bits_q       <= {BITS_W{1'b0}};
      ij_region_q     <= {REGION_W{1'b0}};
      ij_ports_q      <= {PSEL_W{1'b0}};
      ij_engine_q     <= 1'b0;
      ij_scrub_q      <= 1'b0;
      ij_match_q      <= {FOLD_W{1'b0}};
      ij_mmask_q      <= {FOLD_W{1'b0}};
      ij_nth_q        <= {NTH_W{1'b0}};
      ij_seed_q       <= {{(LFSR_W - 1) {1'b0}}, 1'b1};
      ij_row_flip_q   <= {ROW_W{1'b0}};
      ij_fold_flip_q  <= {FOLD_W{1'b0}};
      ij_mask_q       <= {STORED_W{1'b0}};
      ij_count_q      <= {NTH_W{1'b0}};
      ij_lfsr_s_q     <= {{(LFSR_W - 1) {1'b0}}, 1'b1};
      ij_drawing_q    <= 1'b0;
      ij_left_q       <= {DRAW_W{1'b0}};
      ij_pend_q       <= 1'b0;
      ij_ln_en_q      <= {LANES{1'b0}};
      ij_ln_rep_q     <= {PORTS * FLIP_REP{1'b0}};
      ij_chk_rep_q    <= {LANES * FLIP_REP{1'b0}};
      ij_fired_q      <= {RG_DATA_W{1'b0}};
      ij_last_valid_q <= 1'b0;
      ij_last_kind_q  <= {KIND_W{1'b0}};
      ij_last_fold_q  <= {FOLD_W{1'b0}};
      ij_go_st_q      <= 1'b0;
      ij_go_rr_q      <= 1'b0;
      ij_go_ad_q      <= 1'b0;
      ij_none_keep_q  <= 1'b0;
      ij_none_new_q   <= 1'b0;
      ij_step_keep_q  <= 1'b0;
      ij_step_new_q   <= 1'b0;
      ij_step_arm_q   <= 1'b0;
      ij_zero_keep_q  <= 1'b0;
      ij_zero_new_q   <= 1'b0;
      ij_fn_arm_q     <= 1'b0;
      ij_fn_nth_q     <= 1'b0;
      ij_req_sel_q    <= {SRC_N{1'b0}};
      ij_out_sel_q    <= {SRC_N{1'b0}};
      ij_bank_ok_q    <= {BANKS{1'b0}};
      ij_lt_cnt_q     <= 1'b0;
      ij_lt_fire_q    <= 1'b0;
      ij_lt_st_q      <= 1'b0;
      ij_lt_ad_q      <= 1'b0;
      ij_lt_disarm_q  <= 1'b0;
      ij_lt_draw_q    <= 1'b0;
      ij_ad_en_q      <= {BANKS{1'b0}};
    end else begin
      ij_unlocked_q  <= ij_unlocked_d;
      ij_key1_q      <= ij_key1_d;
      ij_armed_q     <= ij_armed_d;
      ij_kind_q      <= ij_kind_d;
      ij_every_q     <= ij_every_d;
      ij_lfsr_q      <= ij_lfsr_d;
      ij_bits_q      <= ij_bits_d;
      ij_region_q    <= ij_region_d;
      ij_ports_q     <= ij_ports_d;
      ij_engine_q    <= ij_engine_d;
      ij_scrub_q     <= ij_scrub_d;
      ij_match_q     <= ij_match_d;
      ij_mmask_q     <= ij_mmask_d;
      ij_nth_q       <= ij_nth_d;
      ij_seed_q      <= ij_seed_d;
      ij_row_flip_q  <= ij_row_flip_d;
      ij_fold_flip_q <= ij_fold_flip_d;
      ij_mask_q      <= ij_mask_view_d[STORED_W-1:0];
      ij_count_q     <= ij_count_d;
      ij_lfsr_s_q    <= ij_lfsr_s_d;
      ij_drawing_q   <= ij_drawing_d;
      ij_left_q      <= ij_left_d;
      ij_pend_q      <= ij_pend_d;
      ij_ln_en_q     <= ij_rr_pick & {LANES{ij_rr_apply}};
      for (p = 0; p < PORTS; p = p + 1) begin
        ij_ln_rep_q[p*FLIP_REP+:FLIP_REP] <=
            {FLIP_REP{ij_rr_pick[p] & ij_rr_apply & (ij_kind_q == KIND_RETURN)}};
      end
      for (l = 0; l < LANES; l = l + 1) begin
        ij_chk_rep_q[l*FLIP_REP+:FLIP_REP] <= {FLIP_REP{ij_rr_pick[l] & ij_rr_apply}};
      end
      ij_fired_q      <= ij_fired_d;
      ij_last_valid_q <= ij_last_valid_d;
      ij_last_kind_q  <= ij_last_kind_d;
      ij_last_fold_q  <= ij_last_fold_d;
      ij_go_st_q      <= ij_go_d && ij_kind_d == KIND_STORED;
      ij_go_rr_q      <= ij_go_d && (ij_kind_d == KIND_RETURN || ij_kind_d == KIND_SELF);
      ij_go_ad_q      <= ij_go_d && ij_kind_d == KIND_ADDR;
      ij_none_keep_q  <= ij_fn_none_keep;
      ij_none_new_q   <= ij_fn_none_new;
      ij_step_keep_q  <= ij_fn_step_keep;
      ij_step_new_q   <= ij_fn_step_new;
      ij_step_arm_q   <= ij_nth_eff_keep <= {{(NTH_W - 1) {1'b0}}, 2'd2};
      ij_zero_keep_q  <= ij_nth_eff_keep == {{NTH_W{1'b0}}, 1'b1};
      ij_zero_new_q   <= ij_nth_eff_new == {{NTH_W{1'b0}}, 1'b1};
      ij_fn_arm_q     <= ij_arm_wr;
      ij_fn_nth_q     <= ij_wr_nth;
      ij_req_sel_q    <= ij_req_sel_d;
      ij_out_sel_q    <= ij_out_sel_d;
      ij_bank_ok_q    <= ij_bank_ok_d;
      ij_lt_cnt_q     <= ij_lt_cnt_d;
      ij_lt_fire_q    <= ij_lt_fire_d;
      ij_lt_st_q      <= ij_lt_st_d;
      ij_lt_ad_q      <= ij_ad_fire;
      ij_lt_disarm_q  <= ij_lt_disarm_d;
      ij_lt_draw_q    <= ij_lt_draw_d;
      ij_ad_en_q      <= ij_ad_en_d;
    end
  end

  // region of the running draw
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) ij_draw_region_q <= {REGION_W{1'b0}};
    else ij_draw_region_q <= ij_draw_region_d;
  end

  // fault payload, no reset. The stored mask is copied in every cycle whose stored access
  // would fire, so the copy does not wait on the bank input match; the gates stay closed
  // while a stored fault waits, so its copy holds.
  always @(posedge clk) begin
    ij_lt_hit_q <= ij_in_hit;
    ij_lt_row_q <= bk_in_row;
    ij_ad_flip_q <= ij_row_flip_q;
    if ((ij_go_st && ij_fire_next) || ij_rr_fire) ij_fire_mask_q <= ij_mask_q;
    if (ij_rr_fire) ij_fire_fold_q <= ij_fold_flip_q;
    if (ij_lt_st_q) begin
      ij_pend_fold_q <= ij_lt_fold;
      ij_pend_word_q <= {
        ij_lt_fold[FOLD_W-1:ROW_LO],
        ij_lt_fold[BANK_W-1:0] ^ sk_bank_of({ij_lt_fold[FOLD_W-1:ROW_LO], {BANK_W{1'b0}}})
      };
    end
  end

  // last cycle's matching access at the lowest bank
  always @* begin
    ij_lt_lower[0] = 1'b0;
    for (b = 1; b < BANKS; b = b + 1) begin
      ij_lt_lower[b] = ij_lt_lower[b-1] | ij_lt_hit_q[b-1];
    end
    ij_lt_fold = {FOLD_W{1'b0}};
    for (b = 0; b < BANKS; b = b + 1) begin
      if (ij_lt_hit_q[b] && !ij_lt_lower[b])
        ij_lt_fold = ij_lt_fold | {ij_lt_row_q[b*ROW_W+:ROW_W], b[BANK_W-1:0]};
    end
  end

  // register reads in the setup phase
  always @* begin
    ij_rd_data = {RG_DATA_W{1'b0}};
    case (ij_rd_addr)
      IJ_KEY: ij_rd_data[1:0] = {inj_strap, ij_unlocked_q};
      IJ_CTRL: ij_rd_data = ij_ctrl_view;
      IJ_MATCH: ij_rd_data[FOLD_W-1:0] = ij_match_q;
      IJ_MATCH_MASK: ij_rd_data[FOLD_W-1:0] = ij_mmask_q;
      IJ_NTH: ij_rd_data[NTH_W-1:0] = ij_nth_q;
      IJ_SEED: ij_rd_data[LFSR_W-1:0] = ij_seed_q;
      IJ_ROW_FLIP: ij_rd_data[ROW_W-1:0] = ij_row_flip_q;
      IJ_FOLD_FLIP: ij_rd_data[FOLD_W-1:0] = ij_fold_eff;
      IJ_STATUS: ij_rd_data[4:0] = ij_status_view;
      IJ_FIRED: ij_rd_data = ij_fired_q;
      IJ_LAST: begin
        ij_rd_data[RG_DATA_W-1] = ij_last_valid_q;
        ij_rd_data[24+:KIND_W]  = ij_last_kind_q;
        ij_rd_data[FOLD_W-1:0]  = ij_last_fold_q;
      end
      default: begin
        for (k = 0; k < INJ_MASK_N; k = k + 1) begin
          if (ij_rd_mask_idx == k[IJ_IDX_W-1:0]) ij_rd_data = ij_mask_view[k*RG_DATA_W+:RG_DATA_W];
        end
      end
    endcase
  end

  assign ij_status_view = {ij_pend_eff, ij_drawing_eff, inj_strap, ij_unlocked_q, ij_armed_eff};
  assign ij_rd_map = ij_rd_addr <= IJ_LAST;
  assign ij_rd_ro = ij_rd_addr == IJ_STATUS || ij_rd_addr == IJ_FIRED || ij_rd_addr == IJ_LAST;
  assign ij_unlocked = ij_unlocked_q;

  // fault points
  assign inj_valid = ij_pend_q && inj_strap;
  assign inj_word = ij_pend_word_q;
  assign inj_bank = ij_pend_fold_q[BANK_W-1:0];
  assign inj_mask = ij_fire_mask_q;
  assign ln_flip_en = ij_ln_en_q;
  assign ln_flip_rep = {{((LANES - PORTS) * FLIP_REP) {1'b0}}, ij_ln_rep_q};
  assign ln_chk_rep = ij_chk_rep_q;
  assign ln_flip_code = ij_fire_mask_q;
  assign ln_flip_fold = ij_fire_fold_q;
  // an address fault reaches its bank's macro in the cycle after the match
  assign bk_addr_flip_en = ij_ad_en_q;
  assign bk_addr_flip = ij_ad_flip_q;

endmodule
