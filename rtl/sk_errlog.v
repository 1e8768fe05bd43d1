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
    ev_scrub_late,
    el_wr_valid,
    el_wr_row,
    cfg_ce_thresh,
    cfg_irq_enable,
    cfg_irq_spacing,
    cfg_mismatch,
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
    el_status,
    alarm_ce,
    alarm_ue,
    alarm_hard,
    alarm_cfg,
    irq
);

  `include "sk_params.vh"
  `include "sk_regs_map.vh"

  localparam INC_W = $clog2(LANES + 1);
  localparam [RG_COUNT_W-1:0] COUNT_MAX = {RG_COUNT_W{1'b1}};

  input clk;
  input rst_n;

  // decoder lane events, lane number is the source
  input [LANES-1:0] ev_valid;
  input [LANES*RG_KIND_W-1:0] ev_status;
  input [LANES*FOLD_W-1:0] ev_fold;
  input [LANES*SYN_W-1:0] ev_syn;
  /* verilator lint_off UNUSEDSIGNAL */
  // read-return fault marks, patrol overrun and bank writes, not yet used
  input [LANES-1:0] ev_inj;
  input ev_scrub_late;
  input [BANKS-1:0] el_wr_valid;
  input [BANKS*ROW_W-1:0] el_wr_row;
  input el_hard_clr;
  input el_hard_list_clr;
  /* verilator lint_on UNUSEDSIGNAL */

  // configuration
  input [RG_THRESH_W-1:0] cfg_ce_thresh;
  input [ST_W-1:0] cfg_irq_enable;
  /* verilator lint_off UNUSEDSIGNAL */
  // interrupt rate limit is not built in this release
  input [RG_SPACING_W-1:0] cfg_irq_spacing;
  /* verilator lint_on UNUSEDSIGNAL */
  input cfg_mismatch;

  // register-side controls
  input el_status_w1c;
  input [ST_W-1:0] el_status_w1c_mask;
  input [BANKS-1:0] el_ce_clr;
  input el_ue_clr;
  input el_addr_clr;
  input el_poison_clr;
  input el_first_clr;
  input el_last_clr;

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

  // status, alarms and interrupt
  output [ST_W-1:0] el_status;
  output alarm_ce;
  output alarm_ue;
  output alarm_hard;
  output alarm_cfg;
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

  // stage 1: events registered in the cycle after decode
  reg     [           LANES-1:0] el_valid_s1;
  reg     [ LANES*RG_KIND_W-1:0] el_status_s1;
  reg     [    LANES*FOLD_W-1:0] el_fold_s1;
  reg     [     LANES*SYN_W-1:0] el_syn_s1;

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
  wire                           el_hard_hit_s2;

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

  integer                        l;
  integer                        b;

  // stage 1 registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      el_valid_s1 <= {LANES{1'b0}};
    end else begin
      el_valid_s1 <= ev_valid;
    end
  end

  always @(posedge clk) begin
    el_status_s1 <= ev_status;
    el_fold_s1   <= ev_fold;
    el_syn_s1    <= ev_syn;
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
        el_low_src_s1  = l[RG_SRC_W-1:0];
        el_low_fold_s1 = el_fold_s1[l*FOLD_W+:FOLD_W];
        el_low_syn_s1  = el_syn_s1[l*SYN_W+:SYN_W];
      end
    end
    for (l = 0; l < LANES; l = l + 1) begin
      if (el_valid_s1[l]) begin
        el_high_kind_s1 = el_status_s1[l*RG_KIND_W+:RG_KIND_W];
        el_high_src_s1  = l[RG_SRC_W-1:0];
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
        el_ce_count_q[b*RG_COUNT_W+:RG_COUNT_W] <= el_sat_add(
            el_ce_clr[b] ? {RG_COUNT_W{1'b0}} : el_ce_count_q[b*RG_COUNT_W+:RG_COUNT_W],
            el_ce_inc_s1[b*INC_W+:INC_W]
        );
        el_ce_hit_s2[b] <= el_ce_inc_s1[b*INC_W+:INC_W] != {INC_W{1'b0}};
      end
      el_ue_count_q <= el_sat_add(el_ue_clr ? {RG_COUNT_W{1'b0}} : el_ue_count_q, el_ue_inc_s1);
      el_addr_count_q <= el_sat_add(
          el_addr_clr ? {RG_COUNT_W{1'b0}} : el_addr_count_q, el_addr_inc_s1
      );
      el_poison_count_q <= el_sat_add(
          el_poison_clr ? {RG_COUNT_W{1'b0}} : el_poison_count_q, el_poison_inc_s1
      );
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

  // threshold on the counts just written
  always @* begin
    for (b = 0; b < BANKS; b = b + 1) begin
      el_ce_over_s2[b] = el_ce_hit_s2[b] &&
          el_ce_count_q[b*RG_COUNT_W+:RG_COUNT_W] >= cfg_ce_thresh;
    end
  end

  // repeat-address detection is not built in this release
  assign el_hard_hit_s2 = 1'b0;

  assign el_status_set_s2[ST_CE] = (|el_ce_over_s2) && (cfg_ce_thresh != {RG_THRESH_W{1'b0}});
  assign el_status_set_s2[ST_UE] = el_ue_hit_s2;
  assign el_status_set_s2[ST_HARD] = el_hard_hit_s2;
  assign el_status_set_s2[ST_CFG] = cfg_mismatch;
  assign el_status_set_s2[ST_OVF] = el_ovf_hit_s2;
  assign el_status_set_s2[ST_LATE] = 1'b0;
  assign el_hard_count = {RG_COUNT_W{1'b0}};
  assign el_hard_n = {(HARD_W + 1) {1'b0}};
  assign el_hard_ovf = 1'b0;
  assign el_hard_valid = {HARD_N{1'b0}};
  assign el_hard_addr = {HARD_N * FOLD_W{1'b0}};

  assign el_status_clr = el_status_w1c ? el_status_w1c_mask : {ST_W{1'b0}};

  // status: a set in the same cycle wins over a write-one-to-clear
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      el_status_q <= {ST_W{1'b0}};
    end else begin
      el_status_q <= (el_status_q & ~el_status_clr) | el_status_set_s2;
    end
  end

  // Event in cycle D, stage 1 register in D+1, counters and hit flags in D+2, status and alarms
  // in D+3. The limit is D+4, so one cycle of margin is left.
  assign alarm_ce        = el_status_q[ST_CE];
  assign alarm_ue        = el_status_q[ST_UE];
  assign alarm_hard      = el_status_q[ST_HARD];
  assign alarm_cfg       = el_status_q[ST_CFG];
  assign irq             = |(el_status_q & cfg_irq_enable);

  assign el_status       = el_status_q;
  assign el_ce_count     = el_ce_count_q;
  assign el_ue_count     = el_ue_count_q;
  assign el_addr_count   = el_addr_count_q;
  assign el_poison_count = el_poison_count_q;
  assign el_first_valid  = el_first_valid_q;
  assign el_first_kind   = el_first_kind_q;
  assign el_first_src    = el_first_src_q;
  assign el_first_addr   = el_first_addr_q;
  assign el_first_syn    = el_first_syn_q;
  assign el_last_valid   = el_last_valid_q;
  assign el_last_kind    = el_last_kind_q;
  assign el_last_src     = el_last_src_q;
  assign el_last_addr    = el_last_addr_q;
  assign el_last_syn     = el_last_syn_q;

endmodule
