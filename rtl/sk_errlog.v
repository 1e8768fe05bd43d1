module sk_errlog #(
    // top parameter set, not every one is used here
    /* verilator lint_off UNUSEDPARAM */
    parameter DATA_W = 256,
    parameter ECC_T  = 2,
    parameter GF_M   = 9,
    parameter BANKS  = 16,
    parameter ROWS   = 33554432 / (BANKS * DATA_W),
    parameter PORTS  = 4,
    parameter ID_W   = 6,
    parameter ADDR_W = 32
    /* verilator lint_on UNUSEDPARAM */
) (
    clk,
    rst_n,
    ev_valid,
    ev_status,
    ev_fold,
    ev_syn,
    ev_inj,
    ev_flip,
    ev_spare,
    ev_norep,
    ev_scrub_late,
    dc_out_valid,
    dc_out_fold,
    dc_out_tag,
    dc_fast_valid,
    dc_fast_fold,
    dc_fast_tag,
    el_wr_valid,
    el_wr_row,
    cfg_ce_thresh,
    cfg_irq_enable,
    cfg_irq_spacing,
    cfg_mismatch,
    map_perr,
    rs_refused,
    mk_valid,
    mk_fold,
    mk_repaired,
    rq_valid,
    rq_fold,
    rq_spare,
    el_status_w1c,
    el_status_w1c_mask,
    el_ce_clr,
    el_ue_clr,
    el_addr_clr,
    el_poison_clr,
    el_first_clr,
    el_last_clr,
    el_hard_clr,
    el_hard_list_clr,
    el_dec_clr,
    el_dec_first_clr,
    el_dec_last_clr,
    el_ce_count,
    el_ue_count,
    el_addr_count,
    el_poison_count,
    el_first_valid,
    el_first_kind,
    el_first_src,
    el_first_addr,
    el_first_syn,
    el_last_valid,
    el_last_kind,
    el_last_src,
    el_last_addr,
    el_last_syn,
    el_hard_count,
    el_hard_n,
    el_hard_ovf,
    el_hard_valid,
    el_hard_addr,
    el_hard_repaired,
    el_hard_refused,
    el_dec_count,
    el_dec_first_valid,
    el_dec_first_src,
    el_dec_first_read,
    el_dec_first_slow,
    el_dec_first_addr,
    el_dec_last_valid,
    el_dec_last_src,
    el_dec_last_read,
    el_dec_last_slow,
    el_dec_last_addr,
    el_status,
    alarm_ce,
    alarm_ue,
    alarm_hard,
    alarm_cfg,
    alarm_dec,
    irq
);

  `include "sk_params.vh"
  `include "sk_regs_map.vh"

  localparam INC_W = $clog2(LANES + 1);
  localparam RP_W = $clog2(REPEAT_N);
  localparam POS_W = HARD_W + 2;
  localparam MK_N = 2;
  localparam [POS_W-1:0] HL_FULL = HARD_N;
  localparam [RG_COUNT_W-1:0] COUNT_MAX = {RG_COUNT_W{1'b1}};

  input clk;
  input rst_n;

  // decoder lane events, lane number is the source
  input [LANES-1:0] ev_valid;
  input [LANES*RG_KIND_W-1:0] ev_status;
  input [LANES*FOLD_W-1:0] ev_fold;
  input [LANES*SYN_W-1:0] ev_syn;
  input [LANES-1:0] ev_inj;
  input [LANES-1:0] ev_flip;
  input [LANES-1:0] ev_spare;
  input [LANES-1:0] ev_norep;

  // patrol overrun pulse
  input ev_scrub_late;

  // decoder faults, as the lanes hand flagged accesses on at the slow exit and the fast point
  input [LANES-1:0] dc_out_valid;
  input [LANES*FOLD_W-1:0] dc_out_fold;
  input [LANES*TAG_W-1:0] dc_out_tag;
  input [LANES-1:0] dc_fast_valid;
  input [LANES*FOLD_W-1:0] dc_fast_fold;
  input [LANES*TAG_W-1:0] dc_fast_tag;

  // bank writes accepted this cycle, from the accept mux
  input [BANKS-1:0] el_wr_valid;
  input [BANKS*ROW_W-1:0] el_wr_row;

  // configuration
  input [RG_THRESH_W-1:0] cfg_ce_thresh;
  input [ST_W-1:0] cfg_irq_enable;
  input [RG_SPACING_W-1:0] cfg_irq_spacing;
  input cfg_mismatch;

  // repair side: remap parity, refusals, list marks, and the hard faults it takes as requests
  input map_perr;
  input rs_refused;
  input [MK_N-1:0] mk_valid;
  input [MK_N*FOLD_W-1:0] mk_fold;
  input [MK_N-1:0] mk_repaired;
  output [LANES-1:0] rq_valid;
  output [LANES*FOLD_W-1:0] rq_fold;
  output [LANES-1:0] rq_spare;

  // register-side controls
  input el_status_w1c;
  input [ST_W-1:0] el_status_w1c_mask;
  input [BANKS-1:0] el_ce_clr;
  input el_ue_clr;
  input el_addr_clr;
  input el_poison_clr;
  input el_first_clr;
  input el_last_clr;
  input el_hard_clr;
  input el_hard_list_clr;
  input el_dec_clr;
  input el_dec_first_clr;
  input el_dec_last_clr;

  // counters
  output [BANKS*RG_COUNT_W-1:0] el_ce_count;
  output [RG_COUNT_W-1:0] el_ue_count;
  output [RG_COUNT_W-1:0] el_addr_count;
  output [RG_COUNT_W-1:0] el_poison_count;

  // captures
  output el_first_valid;
  output [RG_KIND_W-1:0] el_first_kind;
  output [RG_SRC_W-1:0] el_first_src;
  output [FOLD_W-1:0] el_first_addr;
  output [SYN_W-1:0] el_first_syn;
  output el_last_valid;
  output [RG_KIND_W-1:0] el_last_kind;
  output [RG_SRC_W-1:0] el_last_src;
  output [FOLD_W-1:0] el_last_addr;
  output [SYN_W-1:0] el_last_syn;

  // hard-fault list
  output [RG_COUNT_W-1:0] el_hard_count;
  output [HARD_W:0] el_hard_n;
  output el_hard_ovf;
  output [HARD_N-1:0] el_hard_valid;
  output [HARD_N*FOLD_W-1:0] el_hard_addr;
  output [HARD_N-1:0] el_hard_repaired;
  output [HARD_N-1:0] el_hard_refused;

  // decoder faults
  output [RG_COUNT_W-1:0] el_dec_count;
  output el_dec_first_valid;
  output [RG_SRC_W-1:0] el_dec_first_src;
  output [RG_READ_W-1:0] el_dec_first_read;
  output el_dec_first_slow;
  output [FOLD_W-1:0] el_dec_first_addr;
  output el_dec_last_valid;
  output [RG_SRC_W-1:0] el_dec_last_src;
  output [RG_READ_W-1:0] el_dec_last_read;
  output el_dec_last_slow;
  output [FOLD_W-1:0] el_dec_last_addr;

  // status, alarms and interrupt
  output [ST_W-1:0] el_status;
  output alarm_ce;
  output alarm_ue;
  output alarm_hard;
  output alarm_cfg;
  output alarm_dec;
  output irq;

  // saturating add of one cycle's events
  function [RG_COUNT_W-1:0] el_sat_add;
    input [RG_COUNT_W-1:0] base;
    input [INC_W-1:0] inc;
    reg [RG_COUNT_W:0] sum;
    begin
      sum = {1'b0, base} + {{(RG_COUNT_W + 1 - INC_W) {1'b0}}, inc};
      el_sat_add = sum[RG_COUNT_W] ? COUNT_MAX : sum[RG_COUNT_W-1:0];
    end
  endfunction

  // Counter update with a clear of the same cycle. The clear arrives late from the APB access
  // phase, so both outcomes are built and the clear only selects at the register. A cleared
  // counter takes the cycle's events alone, which never saturate.
  function [RG_COUNT_W-1:0] el_count_next;
    input [RG_COUNT_W-1:0] base;
    input [INC_W-1:0] inc;
    input clr;
    reg [RG_COUNT_W-1:0] kept;
    reg [RG_COUNT_W-1:0] fresh;
    begin
      kept = el_sat_add(base, inc);
      fresh = {{(RG_COUNT_W - INC_W) {1'b0}}, inc};
      el_count_next = clr ? fresh : kept;
    end
  endfunction

  // stage 1: events registered in the cycle after decode
  reg     [           LANES-1:0] el_valid_s1;
  reg     [ LANES*RG_KIND_W-1:0] el_status_s1;
  reg     [    LANES*FOLD_W-1:0] el_fold_s1;
  reg     [     LANES*SYN_W-1:0] el_syn_s1;
  reg     [           LANES-1:0] el_inj_s1;
  reg     [           LANES-1:0] el_flip_s1;
  reg     [           LANES-1:0] el_spare_s1;
  reg     [           LANES-1:0] el_norep_s1;
  reg                            el_late_s1;
  // The write flags equal the bank's macro write enable flops. They are kept apart, because
  // synthesis would merge them and load the macro enable net with the repeat-list compares.
  (* keep = "true" *)
  reg     [           BANKS-1:0] el_wr_valid_s1;
  reg     [     BANKS*ROW_W-1:0] el_wr_row_s1;

  // stage 1 decode
  reg     [     BANKS*INC_W-1:0] el_ce_inc_s1;
  reg     [           INC_W-1:0] el_ue_inc_s1;
  reg     [           INC_W-1:0] el_addr_inc_s1;
  reg     [           INC_W-1:0] el_poison_inc_s1;
  reg     [           INC_W-1:0] el_event_num_s1;
  reg                            el_ue_any_s1;
  reg                            el_any_s1;
  reg     [       RG_KIND_W-1:0] el_low_kind_s1;
  reg     [        RG_SRC_W-1:0] el_low_src_s1;
  reg     [          FOLD_W-1:0] el_low_fold_s1;
  reg     [           SYN_W-1:0] el_low_syn_s1;
  reg     [       RG_KIND_W-1:0] el_high_kind_s1;
  reg     [        RG_SRC_W-1:0] el_high_src_s1;
  reg     [          FOLD_W-1:0] el_high_fold_s1;
  reg     [           SYN_W-1:0] el_high_syn_s1;
  wire                           el_first_full_s1;
  wire                           el_ovf_s1;

  // stage 2: counters and hit flags
  reg     [BANKS*RG_COUNT_W-1:0] el_ce_count_q;
  reg     [      RG_COUNT_W-1:0] el_ue_count_q;
  reg     [      RG_COUNT_W-1:0] el_addr_count_q;
  reg     [      RG_COUNT_W-1:0] el_poison_count_q;
  reg     [           BANKS-1:0] el_ce_hit_s2;
  reg                            el_ue_hit_s2;
  reg                            el_ovf_hit_s2;
  wire                           el_hard_hit_s3;

  // captures
  reg                            el_first_valid_q;
  reg     [       RG_KIND_W-1:0] el_first_kind_q;
  reg     [        RG_SRC_W-1:0] el_first_src_q;
  reg     [          FOLD_W-1:0] el_first_addr_q;
  reg     [           SYN_W-1:0] el_first_syn_q;
  reg                            el_last_valid_q;
  reg     [       RG_KIND_W-1:0] el_last_kind_q;
  reg     [        RG_SRC_W-1:0] el_last_src_q;
  reg     [          FOLD_W-1:0] el_last_addr_q;
  reg     [           SYN_W-1:0] el_last_syn_q;

  // stage 3: status
  reg     [           BANKS-1:0] el_ce_over_s2;
  wire    [            ST_W-1:0] el_status_set_s2;
  wire    [            ST_W-1:0] el_status_clr;
  reg     [            ST_W-1:0] el_status_q;

  // repeat list, compared in stage 1, decided in stage 2
  reg     [        REPEAT_N-1:0] rp_valid_q;
  reg     [        REPEAT_N-1:0] rp_flag_q;
  reg     [ REPEAT_N*FOLD_W-1:0] rp_fold_q;
  reg     [            RP_W-1:0] rp_ptr_q;
  reg     [        REPEAT_N-1:0] rp_repl_q;
  reg     [           LANES-1:0] rp_enter_lane_q;
  reg     [           LANES-1:0] rp_cand_s1;
  reg     [  LANES*REPEAT_N-1:0] rp_ev_match_s1;
  reg     [     LANES*LANES-1:0] rp_ev_prev_s1;
  reg     [        REPEAT_N-1:0] rp_wr_match_s1;
  reg     [           LANES-1:0] rp_wr_prev_s1;
  reg     [           LANES-1:0] rp_cand_s2;
  reg     [           LANES-1:0] rp_mark_s2;
  reg     [           LANES-1:0] rp_spare_s2;
  reg     [    LANES*FOLD_W-1:0] rp_fold_s2;
  reg     [  LANES*REPEAT_N-1:0] rp_ev_match_s2;
  reg     [     LANES*LANES-1:0] rp_ev_prev_s2;
  reg     [        REPEAT_N-1:0] rp_wr_match_s2;
  reg     [           LANES-1:0] rp_wr_prev_s2;
  reg     [  LANES*REPEAT_N-1:0] rp_hit_s2;
  reg     [        REPEAT_N-1:0] rp_wr_hit_s2;
  reg     [        REPEAT_N-1:0] rp_flag_s2;
  reg     [        REPEAT_N-1:0] rp_used_s2;
  reg     [           LANES-1:0] rp_hard_s2;
  reg     [           LANES-1:0] rp_enter_lane_s2;
  reg     [          FOLD_W-1:0] rp_enter_fold_s2;
  reg                            rp_enter_s2;

  // hard faults, counted in stage 3, entered in the list in stage 4
  reg     [           LANES-1:0] hd_valid_s3;
  reg     [    LANES*FOLD_W-1:0] hd_fold_s3;
  reg     [           LANES-1:0] hd_mark_s3;
  reg     [           LANES-1:0] hd_spare_s3;
  reg     [           INC_W-1:0] hd_inc_s3;
  reg     [      RG_COUNT_W-1:0] hd_count_q;
  reg     [           LANES-1:0] hl_cand_s3;
  reg     [           LANES-1:0] hl_in_s3;
  reg     [     LANES*LANES-1:0] hl_prev_s3;
  reg     [           LANES-1:0] hl_cand_s4;
  reg     [           LANES-1:0] hl_in_s4;
  reg     [     LANES*LANES-1:0] hl_prev_s4;
  reg     [    LANES*FOLD_W-1:0] hl_fold_s4;
  reg                            hl_clr_s4;
  reg     [           LANES-1:0] hl_ins_q;
  reg     [          HARD_N-1:0] hl_valid_q;
  reg     [          HARD_N-1:0] hl_repaired_q;
  reg     [          HARD_N-1:0] hl_refused_q;
  reg     [          HARD_N-1:0] hl_repaired_d;
  reg     [          HARD_N-1:0] hl_refused_d;
  reg     [   HARD_N*FOLD_W-1:0] hl_addr_q;
  reg     [            HARD_W:0] hl_n_q;
  reg                            hl_ovf_q;
  reg     [         2*LANES-1:0] hl_new_s4;
  reg     [         2*LANES-1:0] hl_ins_s4;
  reg     [   2*LANES*POS_W-1:0] hl_pos_s4;
  reg     [           POS_W-1:0] hl_base_s4;
  reg     [           POS_W-1:0] hl_rank;
  reg     [                 1:0] hl_ovf_s4;
  reg     [        2*HARD_N-1:0] hl_wr_s4;
  reg     [ 2*HARD_N*FOLD_W-1:0] hl_wr_addr_s4;
  reg     [    2*(HARD_W+1)-1:0] hl_n_s4;
  reg     [           POS_W-1:0] hl_sum_s4;

  // decoder faults in stage 1
  wire                           dc_any_s1;

  // interrupt spacing
  wire    [            ST_W-1:0] el_status_d;
  reg                            alarm_cfg_q;
  reg                            irq_q;
  reg                            irq_prev_q;
  reg     [    RG_SPACING_W-1:0] irq_space_q;
  wire                           irq_fell;
  wire                           irq_space_zero_d;

  integer                        l;
  integer                        l2;
  integer                        b;
  integer                        k;
  integer                        v;
  integer                        m;

  // stage 1 registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      el_valid_s1    <= {LANES{1'b0}};
      el_late_s1     <= 1'b0;
      el_wr_valid_s1 <= {BANKS{1'b0}};
    end else begin
      el_valid_s1    <= ev_valid;
      el_late_s1     <= ev_scrub_late;
      el_wr_valid_s1 <= el_wr_valid;
    end
  end

  always @(posedge clk) begin
    el_status_s1 <= ev_status;
    el_fold_s1   <= ev_fold;
    el_syn_s1    <= ev_syn;
    el_inj_s1    <= ev_inj;
    el_flip_s1   <= ev_flip;
    el_spare_s1  <= ev_spare;
    el_norep_s1  <= ev_norep;
    el_wr_row_s1 <= el_wr_row;
  end

  // per-kind and per-bank event counts
  always @* begin
    el_ce_inc_s1     = {BANKS * INC_W{1'b0}};
    el_ue_inc_s1     = {INC_W{1'b0}};
    el_addr_inc_s1   = {INC_W{1'b0}};
    el_poison_inc_s1 = {INC_W{1'b0}};
    el_event_num_s1  = {INC_W{1'b0}};
    for (l = 0; l < LANES; l = l + 1) begin
      if (el_valid_s1[l]) begin
        el_event_num_s1 = el_event_num_s1 + 1'b1;
        case (el_status_s1[l*RG_KIND_W+:RG_KIND_W])
          DEC_UNCORR:  el_ue_inc_s1 = el_ue_inc_s1 + 1'b1;
          DEC_ADDRERR: el_addr_inc_s1 = el_addr_inc_s1 + 1'b1;
          DEC_POISON:  el_poison_inc_s1 = el_poison_inc_s1 + 1'b1;
          default:     ;
        endcase
      end
    end
    for (b = 0; b < BANKS; b = b + 1) begin
      for (l = 0; l < LANES; l = l + 1) begin
        if (el_valid_s1[l] && el_status_s1[l*RG_KIND_W+:RG_KIND_W] == DEC_CORR &&
            el_fold_s1[l*FOLD_W+:BANK_W] == b[BANK_W-1:0]) begin
          el_ce_inc_s1[b*INC_W+:INC_W] = el_ce_inc_s1[b*INC_W+:INC_W] + 1'b1;
        end
      end
    end
    el_ue_any_s1 = (el_ue_inc_s1 != {INC_W{1'b0}}) || (el_addr_inc_s1 != {INC_W{1'b0}});
    el_any_s1    = |el_valid_s1;
  end

  // lowest source for the first capture, highest for the last
  always @* begin
    el_low_kind_s1  = {RG_KIND_W{1'b0}};
    el_low_src_s1   = {RG_SRC_W{1'b0}};
    el_low_fold_s1  = {FOLD_W{1'b0}};
    el_low_syn_s1   = {SYN_W{1'b0}};
    el_high_kind_s1 = {RG_KIND_W{1'b0}};
    el_high_src_s1  = {RG_SRC_W{1'b0}};
    el_high_fold_s1 = {FOLD_W{1'b0}};
    el_high_syn_s1  = {SYN_W{1'b0}};
    for (l = LANES - 1; l >= 0; l = l - 1) begin
      if (el_valid_s1[l]) begin
        el_low_kind_s1 = el_status_s1[l*RG_KIND_W+:RG_KIND_W];
        el_low_src_s1  = {el_inj_s1[l], l[RG_SRC_W-2:0]};
        el_low_fold_s1 = el_fold_s1[l*FOLD_W+:FOLD_W];
        el_low_syn_s1  = el_syn_s1[l*SYN_W+:SYN_W];
      end
    end
    for (l = 0; l < LANES; l = l + 1) begin
      if (el_valid_s1[l]) begin
        el_high_kind_s1 = el_status_s1[l*RG_KIND_W+:RG_KIND_W];
        el_high_src_s1  = {el_inj_s1[l], l[RG_SRC_W-2:0]};
        el_high_fold_s1 = el_fold_s1[l*FOLD_W+:FOLD_W];
        el_high_syn_s1  = el_syn_s1[l*SYN_W+:SYN_W];
      end
    end
  end

  // A clear in the same cycle empties the capture before the events are applied, so the
  // events after the lowest one still find it full.
  assign el_first_full_s1 = el_first_valid_q && !el_first_clr;
  assign el_ovf_s1 = el_first_full_s1 ? el_any_s1 : (el_event_num_s1 > 1);

  // counters: a clear takes effect before the same cycle's events are added
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      el_ce_count_q     <= {BANKS * RG_COUNT_W{1'b0}};
      el_ue_count_q     <= {RG_COUNT_W{1'b0}};
      el_addr_count_q   <= {RG_COUNT_W{1'b0}};
      el_poison_count_q <= {RG_COUNT_W{1'b0}};
      el_ce_hit_s2      <= {BANKS{1'b0}};
      el_ue_hit_s2      <= 1'b0;
      el_ovf_hit_s2     <= 1'b0;
    end else begin
      for (b = 0; b < BANKS; b = b + 1) begin
        el_ce_count_q[b*RG_COUNT_W+:RG_COUNT_W] <= el_count_next(
            el_ce_count_q[b*RG_COUNT_W+:RG_COUNT_W], el_ce_inc_s1[b*INC_W+:INC_W], el_ce_clr[b]
        );
        el_ce_hit_s2[b] <= el_ce_inc_s1[b*INC_W+:INC_W] != {INC_W{1'b0}};
      end
      el_ue_count_q <= el_count_next(el_ue_count_q, el_ue_inc_s1, el_ue_clr);
      el_addr_count_q <= el_count_next(el_addr_count_q, el_addr_inc_s1, el_addr_clr);
      el_poison_count_q <= el_count_next(el_poison_count_q, el_poison_inc_s1, el_poison_clr);
      el_ue_hit_s2 <= el_ue_any_s1;
      el_ovf_hit_s2 <= el_ovf_s1;
    end
  end

  // first capture
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      el_first_valid_q <= 1'b0;
      el_first_kind_q  <= {RG_KIND_W{1'b0}};
      el_first_src_q   <= {RG_SRC_W{1'b0}};
      el_first_addr_q  <= {FOLD_W{1'b0}};
      el_first_syn_q   <= {SYN_W{1'b0}};
    end else if (el_any_s1 && !el_first_full_s1) begin
      el_first_valid_q <= 1'b1;
      el_first_kind_q  <= el_low_kind_s1;
      el_first_src_q   <= el_low_src_s1;
      el_first_addr_q  <= el_low_fold_s1;
      el_first_syn_q   <= el_low_syn_s1;
    end else if (el_first_clr) begin
      el_first_valid_q <= 1'b0;
      el_first_kind_q  <= {RG_KIND_W{1'b0}};
      el_first_src_q   <= {RG_SRC_W{1'b0}};
      el_first_addr_q  <= {FOLD_W{1'b0}};
      el_first_syn_q   <= {SYN_W{1'b0}};
    end
  end

  // last capture
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      el_last_valid_q <= 1'b0;
      el_last_kind_q  <= {RG_KIND_W{1'b0}};
      el_last_src_q   <= {RG_SRC_W{1'b0}};
      el_last_addr_q  <= {FOLD_W{1'b0}};
      el_last_syn_q   <= {SYN_W{1'b0}};
    end else if (el_any_s1) begin
      el_last_valid_q <= 1'b1;
      el_last_kind_q  <= el_high_kind_s1;
      el_last_src_q   <= el_high_src_s1;
      el_last_addr_q  <= el_high_fold_s1;
      el_last_syn_q   <= el_high_syn_s1;
    end else if (el_last_clr) begin
      el_last_valid_q <= 1'b0;
      el_last_kind_q  <= {RG_KIND_W{1'b0}};
      el_last_src_q   <= {RG_SRC_W{1'b0}};
      el_last_addr_q  <= {FOLD_W{1'b0}};
      el_last_syn_q   <= {SYN_W{1'b0}};
    end
  end

  // decoder-fault count and captures
  sk_errlog_dec #(
      .DATA_W(DATA_W),
      .ECC_T (ECC_T),
      .GF_M  (GF_M),
      .BANKS (BANKS),
      .ROWS  (ROWS),
      .PORTS (PORTS),
      .ID_W  (ID_W),
      .ADDR_W(ADDR_W)
  ) u_dec (
      .clk               (clk),
      .rst_n             (rst_n),
      .dc_out_valid      (dc_out_valid),
      .dc_out_fold       (dc_out_fold),
      .dc_out_tag        (dc_out_tag),
      .dc_fast_valid     (dc_fast_valid),
      .dc_fast_fold      (dc_fast_fold),
      .dc_fast_tag       (dc_fast_tag),
      .el_dec_clr        (el_dec_clr),
      .el_dec_first_clr  (el_dec_first_clr),
      .el_dec_last_clr   (el_dec_last_clr),
      .dc_any_s1         (dc_any_s1),
      .el_dec_count      (el_dec_count),
      .el_dec_first_valid(el_dec_first_valid),
      .el_dec_first_src  (el_dec_first_src),
      .el_dec_first_read (el_dec_first_read),
      .el_dec_first_slow (el_dec_first_slow),
      .el_dec_first_addr (el_dec_first_addr),
      .el_dec_last_valid (el_dec_last_valid),
      .el_dec_last_src   (el_dec_last_src),
      .el_dec_last_read  (el_dec_last_read),
      .el_dec_last_slow  (el_dec_last_slow),
      .el_dec_last_addr  (el_dec_last_addr)
  );

  // threshold on the counts just written
  always @* begin
    for (b = 0; b < BANKS; b = b + 1) begin
      el_ce_over_s2[b] = el_ce_hit_s2[b] &&
          el_ce_count_q[b*RG_COUNT_W+:RG_COUNT_W] >= cfg_ce_thresh;
    end
  end

  // repeat list compares: events and writes of one cycle against the list and against the
  // folds of the stage 2 events, whose entry the list does not show yet
  always @* begin
    for (l = 0; l < LANES; l = l + 1) begin
      rp_cand_s1[l] = el_valid_s1[l] && el_status_s1[l*RG_KIND_W+:RG_KIND_W] != DEC_POISON &&
          !el_norep_s1[l];
      for (k = 0; k < REPEAT_N; k = k + 1) begin
        rp_ev_match_s1[l*REPEAT_N+k] = rp_cand_s1[l] && rp_valid_q[k] &&
            el_fold_s1[l*FOLD_W+:FOLD_W] == rp_fold_q[k*FOLD_W+:FOLD_W];
      end
      for (l2 = 0; l2 < LANES; l2 = l2 + 1) begin
        rp_ev_prev_s1[l*LANES+l2] = rp_cand_s1[l] &&
            el_fold_s1[l*FOLD_W+:FOLD_W] == rp_fold_s2[l2*FOLD_W+:FOLD_W];
      end
    end
  end

  // a write can only hit an entry of its own bank, so each entry selects that bank's write
  always @* begin
    for (k = 0; k < REPEAT_N; k = k + 1) begin
      rp_wr_match_s1[k] = rp_valid_q[k] &&
          el_wr_valid_s1[rp_fold_q[k*FOLD_W+:BANK_W]] &&
          el_wr_row_s1[rp_fold_q[k*FOLD_W+:BANK_W]*ROW_W+:ROW_W] ==
          rp_fold_q[k*FOLD_W+BANK_W+:ROW_W];
    end
    for (l2 = 0; l2 < LANES; l2 = l2 + 1) begin
      rp_wr_prev_s1[l2] = el_wr_valid_s1[rp_fold_s2[l2*FOLD_W+:BANK_W]] &&
          el_wr_row_s1[rp_fold_s2[l2*FOLD_W+:BANK_W]*ROW_W+:ROW_W] ==
          rp_fold_s2[l2*FOLD_W+BANK_W+:ROW_W];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rp_cand_s2     <= {LANES{1'b0}};
      rp_ev_match_s2 <= {LANES * REPEAT_N{1'b0}};
      rp_ev_prev_s2  <= {LANES * LANES{1'b0}};
      rp_wr_match_s2 <= {REPEAT_N{1'b0}};
      rp_wr_prev_s2  <= {LANES{1'b0}};
    end else begin
      rp_cand_s2     <= rp_cand_s1;
      rp_ev_match_s2 <= rp_ev_match_s1;
      rp_ev_prev_s2  <= rp_ev_prev_s1;
      rp_wr_match_s2 <= rp_wr_match_s1;
      rp_wr_prev_s2  <= rp_wr_prev_s1;
    end
  end

  // Injection marks ride along to the hard faults, which take no repair request with them. The
  // served-by-spare mark goes with the request.
  always @(posedge clk) begin
    rp_fold_s2  <= el_fold_s1;
    rp_mark_s2  <= el_inj_s1 | el_flip_s1;
    rp_spare_s2 <= el_spare_s1;
  end

  // Stage 2 decision. The slot entered in the previous cycle takes its matches from the compare
  // with the entering event's fold. A write of the same cycle sets the flag before the events
  // look at it.
  always @* begin
    for (k = 0; k < REPEAT_N; k = k + 1) begin
      rp_wr_hit_s2[k] = rp_repl_q[k] ? |(rp_wr_prev_s2 & rp_enter_lane_q) : rp_wr_match_s2[k];
      rp_flag_s2[k]   = rp_flag_q[k] || rp_wr_hit_s2[k];
      rp_used_s2[k]   = 1'b0;
    end
    rp_enter_lane_s2 = {LANES{1'b0}};
    rp_enter_fold_s2 = {FOLD_W{1'b0}};
    rp_enter_s2      = 1'b0;
    for (l = 0; l < LANES; l = l + 1) begin
      rp_hard_s2[l] = 1'b0;
      for (k = 0; k < REPEAT_N; k = k + 1) begin
        rp_hit_s2[l*REPEAT_N+k] = rp_repl_q[k] ?
            |(rp_ev_prev_s2[l*LANES+:LANES] & rp_enter_lane_q) : rp_ev_match_s2[l*REPEAT_N+k];
        rp_hard_s2[l] = rp_hard_s2[l] || (rp_hit_s2[l*REPEAT_N+k] && rp_flag_s2[k]);
        rp_used_s2[k] = rp_used_s2[k] || rp_hit_s2[l*REPEAT_N+k];
      end
    end
    for (l = LANES - 1; l >= 0; l = l - 1) begin
      if (rp_cand_s2[l] && rp_hit_s2[l*REPEAT_N+:REPEAT_N] == {REPEAT_N{1'b0}}) begin
        rp_enter_lane_s2 = {LANES{1'b0}};
        rp_enter_lane_s2[l] = 1'b1;
        rp_enter_fold_s2 = rp_fold_s2[l*FOLD_W+:FOLD_W];
        rp_enter_s2 = 1'b1;
      end
    end
  end

  // list update: a hit clears the flag (a hard fault when it was set), an entry replaces the
  // slot at the round-robin pointer
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rp_valid_q      <= {REPEAT_N{1'b0}};
      rp_flag_q       <= {REPEAT_N{1'b0}};
      rp_fold_q       <= {REPEAT_N * FOLD_W{1'b0}};
      rp_ptr_q        <= {RP_W{1'b0}};
      rp_repl_q       <= {REPEAT_N{1'b0}};
      rp_enter_lane_q <= {LANES{1'b0}};
    end else begin
      for (k = 0; k < REPEAT_N; k = k + 1) begin
        if (rp_enter_s2 && rp_ptr_q == k[RP_W-1:0]) begin
          rp_valid_q[k]               <= 1'b1;
          rp_flag_q[k]                <= 1'b0;
          rp_fold_q[k*FOLD_W+:FOLD_W] <= rp_enter_fold_s2;
          rp_repl_q[k]                <= 1'b1;
        end else begin
          rp_flag_q[k] <= rp_flag_s2[k] && !rp_used_s2[k];
          rp_repl_q[k] <= 1'b0;
        end
      end
      rp_ptr_q        <= rp_ptr_q + {{(RP_W - 1) {1'b0}}, rp_enter_s2};
      rp_enter_lane_q <= rp_enter_lane_s2;
    end
  end

  // stage 3: hard faults counted, duplicates of one cycle dropped, list compared
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hd_valid_s3 <= {LANES{1'b0}};
    end else begin
      hd_valid_s3 <= rp_hard_s2;
    end
  end

  always @(posedge clk) begin
    hd_fold_s3  <= rp_fold_s2;
    hd_mark_s3  <= rp_mark_s2;
    hd_spare_s3 <= rp_spare_s2;
  end

  assign rq_valid = hd_valid_s3 & ~hd_mark_s3;
  assign rq_fold  = hd_fold_s3;
  assign rq_spare = hd_spare_s3;

  always @* begin
    hd_inc_s3 = {INC_W{1'b0}};
    for (l = 0; l < LANES; l = l + 1) begin
      hd_inc_s3     = hd_inc_s3 + {{(INC_W - 1) {1'b0}}, hd_valid_s3[l]};
      hl_cand_s3[l] = hd_valid_s3[l];
      for (l2 = 0; l2 < l; l2 = l2 + 1) begin
        if (hd_valid_s3[l2] && hd_fold_s3[l2*FOLD_W+:FOLD_W] == hd_fold_s3[l*FOLD_W+:FOLD_W]) begin
          hl_cand_s3[l] = 1'b0;
        end
      end
      hl_in_s3[l] = 1'b0;
      for (k = 0; k < HARD_N; k = k + 1) begin
        hl_in_s3[l] = hl_in_s3[l] || (hl_valid_q[k] &&
            hl_addr_q[k*FOLD_W+:FOLD_W] == hd_fold_s3[l*FOLD_W+:FOLD_W]);
      end
      for (l2 = 0; l2 < LANES; l2 = l2 + 1) begin
        hl_prev_s3[l*LANES+l2] = hd_fold_s3[l*FOLD_W+:FOLD_W] == hl_fold_s4[l2*FOLD_W+:FOLD_W];
      end
    end
  end

  // hard-fault count: a clear takes effect before the same cycle's faults are added
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hd_count_q <= {RG_COUNT_W{1'b0}};
      hl_cand_s4 <= {LANES{1'b0}};
      hl_in_s4   <= {LANES{1'b0}};
      hl_prev_s4 <= {LANES * LANES{1'b0}};
      hl_clr_s4  <= 1'b0;
    end else begin
      hd_count_q <= el_count_next(hd_count_q, hd_inc_s3, el_hard_clr);
      hl_cand_s4 <= hl_cand_s3;
      hl_in_s4   <= hl_in_s3;
      hl_prev_s4 <= hl_prev_s3;
      hl_clr_s4  <= el_hard_list_clr;
    end
  end

  always @(posedge clk) begin
    hl_fold_s4 <= hd_fold_s3;
  end

  // Stage 4: the list compare of stage 3 missed the addresses entered at the end of that cycle,
  // which the compare with the stage 4 folds supplies. A clear empties the list before the
  // cycle's entries are made. Both outcomes are built, variant 1 for a clear, and the clear
  // selects one at the registers, because it arrives late from the APB decode.
  always @* begin
    for (v = 0; v < 2; v = v + 1) begin
      hl_base_s4 = (v == 1) ? {POS_W{1'b0}} : {{(POS_W - HARD_W - 1) {1'b0}}, hl_n_q};
      hl_rank = {POS_W{1'b0}};
      hl_ovf_s4[v] = 1'b0;
      for (l = 0; l < LANES; l = l + 1) begin
        hl_new_s4[v*LANES+l] = hl_cand_s4[l] && ((v == 1) || !((hl_in_s4[l] && !hl_clr_s4) ||
            (|(hl_prev_s4[l*LANES+:LANES] & hl_ins_q))));
        hl_pos_s4[(v*LANES+l)*POS_W+:POS_W] = hl_base_s4 + hl_rank;
        hl_ins_s4[v*LANES+l] = hl_new_s4[v*LANES+l] && (hl_base_s4 + hl_rank < HL_FULL);
        hl_ovf_s4[v] = hl_ovf_s4[v] || (hl_new_s4[v*LANES+l] && !hl_ins_s4[v*LANES+l]);
        hl_rank = hl_rank + {{(POS_W - 1) {1'b0}}, hl_new_s4[v*LANES+l]};
      end
      hl_sum_s4 = hl_base_s4 + hl_rank;
      hl_n_s4[v*(HARD_W+1)+:HARD_W+1] = (hl_sum_s4 < HL_FULL) ? hl_sum_s4[HARD_W:0] :
          HL_FULL[HARD_W:0];
      for (k = 0; k < HARD_N; k = k + 1) begin
        hl_wr_s4[v*HARD_N+k] = 1'b0;
        hl_wr_addr_s4[(v*HARD_N+k)*FOLD_W+:FOLD_W] = {FOLD_W{1'b0}};
        for (l = 0; l < LANES; l = l + 1) begin
          if (hl_ins_s4[v*LANES+l] && hl_pos_s4[(v*LANES+l)*POS_W+:POS_W] == k[POS_W-1:0]) begin
            hl_wr_s4[v*HARD_N+k] = 1'b1;
            hl_wr_addr_s4[(v*HARD_N+k)*FOLD_W+:FOLD_W] = hl_fold_s4[l*FOLD_W+:FOLD_W];
          end
        end
      end
    end
  end

  // Repair results mark the entries that hold their fold, in result order, so a later result of
  // the cycle decides the refused bit.
  always @* begin
    for (k = 0; k < HARD_N; k = k + 1) begin
      hl_repaired_d[k] = hl_repaired_q[k];
      hl_refused_d[k]  = hl_refused_q[k];
      for (m = 0; m < MK_N; m = m + 1) begin
        if (mk_valid[m] && hl_valid_q[k] &&
            hl_addr_q[k*FOLD_W+:FOLD_W] == mk_fold[m*FOLD_W+:FOLD_W]) begin
          hl_repaired_d[k] = hl_repaired_d[k] || mk_repaired[m];
          hl_refused_d[k]  = !mk_repaired[m];
        end
      end
    end
  end

  // hard-fault list
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hl_valid_q    <= {HARD_N{1'b0}};
      hl_addr_q     <= {HARD_N * FOLD_W{1'b0}};
      hl_repaired_q <= {HARD_N{1'b0}};
      hl_refused_q  <= {HARD_N{1'b0}};
      hl_n_q        <= {(HARD_W + 1) {1'b0}};
      hl_ovf_q      <= 1'b0;
      hl_ins_q      <= {LANES{1'b0}};
    end else if (el_hard_list_clr) begin
      hl_repaired_q <= {HARD_N{1'b0}};
      hl_refused_q  <= {HARD_N{1'b0}};
      for (k = 0; k < HARD_N; k = k + 1) begin
        hl_valid_q[k]               <= hl_wr_s4[HARD_N+k];
        hl_addr_q[k*FOLD_W+:FOLD_W] <= hl_wr_addr_s4[(HARD_N+k)*FOLD_W+:FOLD_W];
      end
      hl_n_q   <= hl_n_s4[HARD_W+1+:HARD_W+1];
      hl_ovf_q <= hl_ovf_s4[1];
      hl_ins_q <= hl_ins_s4[LANES+:LANES];
    end else begin
      for (k = 0; k < HARD_N; k = k + 1) begin
        if (hl_wr_s4[k]) begin
          hl_valid_q[k]               <= 1'b1;
          hl_addr_q[k*FOLD_W+:FOLD_W] <= hl_wr_addr_s4[k*FOLD_W+:FOLD_W];
          hl_repaired_q[k]            <= 1'b0;
          hl_refused_q[k]             <= 1'b0;
        end else begin
          hl_repaired_q[k] <= hl_repaired_d[k];
          hl_refused_q[k]  <= hl_refused_d[k];
        end
      end
      hl_n_q   <= hl_n_s4[HARD_W:0];
      hl_ovf_q <= hl_ovf_q || hl_ovf_s4[0];
      hl_ins_q <= hl_ins_s4[LANES-1:0];
    end
  end

  assign el_hard_hit_s3 = |hd_valid_s3;

  assign el_status_set_s2[ST_CE] = (|el_ce_over_s2) && (cfg_ce_thresh != {RG_THRESH_W{1'b0}});
  assign el_status_set_s2[ST_UE] = el_ue_hit_s2;
  assign el_status_set_s2[ST_HARD] = el_hard_hit_s3;
  assign el_status_set_s2[ST_CFG] = cfg_mismatch;
  assign el_status_set_s2[ST_OVF] = el_ovf_hit_s2;
  assign el_status_set_s2[ST_LATE] = el_late_s1;
  assign el_status_set_s2[ST_REFUSED] = rs_refused;
  assign el_status_set_s2[ST_REMAP] = map_perr;
  assign el_status_set_s2[ST_DEC] = dc_any_s1;

  assign el_status_clr = el_status_w1c ? el_status_w1c_mask : {ST_W{1'b0}};
  assign el_status_d = (el_status_q & ~el_status_clr) | el_status_set_s2;

  // status: a set in the same cycle wins over a write-one-to-clear; the configuration alarm
  // holds while either of its two status bits is set
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      el_status_q <= {ST_W{1'b0}};
      alarm_cfg_q <= 1'b0;
    end else begin
      el_status_q <= el_status_d;
      alarm_cfg_q <= el_status_d[ST_CFG] || el_status_d[ST_REMAP];
    end
  end

  // Event in cycle D, stage 1 register in D+1, counters and hit flags in D+2, status and alarms
  // in D+3. A hard fault is decided in D+2 and counted in D+3, so its status and alarm_hard
  // follow in D+4, the limit. A decoder fault sets its status bit from stage 1, in D+2.
  assign alarm_ce = el_status_q[ST_CE];
  assign alarm_ue = el_status_q[ST_UE];
  assign alarm_hard = el_status_q[ST_HARD];
  assign alarm_cfg = alarm_cfg_q;
  assign alarm_dec = el_status_q[ST_DEC];

  // spacing counter, loaded in the cycle after irq falls
  assign irq_fell = irq_prev_q && !irq_q;
  assign irq_space_zero_d = irq_fell ? (cfg_irq_spacing == {RG_SPACING_W{1'b0}}) :
      (irq_space_q <= {{(RG_SPACING_W - 1) {1'b0}}, 1'b1});

  // irq follows the next status, so it rises in the same cycle as the status bit
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_q       <= 1'b0;
      irq_prev_q  <= 1'b0;
      irq_space_q <= {RG_SPACING_W{1'b0}};
    end else begin
      irq_q      <= (|(el_status_d & cfg_irq_enable)) && (irq_q || irq_space_zero_d);
      irq_prev_q <= irq_q;
      if (irq_fell) begin
        irq_space_q <= cfg_irq_spacing;
      end else if (irq_space_q != {RG_SPACING_W{1'b0}}) begin
        irq_space_q <= irq_space_q - 1'b1;
      end
    end
  end

  assign irq              = irq_q;
  assign el_hard_count    = hd_count_q;
  assign el_hard_n        = hl_n_q;
  assign el_hard_ovf      = hl_ovf_q;
  assign el_hard_valid    = hl_valid_q;
  assign el_hard_addr     = hl_addr_q;
  assign el_hard_repaired = hl_repaired_q;
  assign el_hard_refused  = hl_refused_q;

  assign el_status        = el_status_q;
  assign el_ce_count      = el_ce_count_q;
  assign el_ue_count      = el_ue_count_q;
  assign el_addr_count    = el_addr_count_q;
  assign el_poison_count  = el_poison_count_q;
  assign el_first_valid   = el_first_valid_q;
  assign el_first_kind    = el_first_kind_q;
  assign el_first_src     = el_first_src_q;
  assign el_first_addr    = el_first_addr_q;
  assign el_first_syn     = el_first_syn_q;
  assign el_last_valid    = el_last_valid_q;
  assign el_last_kind     = el_last_kind_q;
  assign el_last_src      = el_last_src_q;
  assign el_last_addr     = el_last_addr_q;
  assign el_last_syn      = el_last_syn_q;

endmodule
