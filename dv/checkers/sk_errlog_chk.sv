module sk_errlog_chk #(
    parameter DATA_W = 256,
    parameter ECC_T  = 2,
    parameter GF_M   = 9,
    parameter BANKS  = 16,
    parameter ROWS   = 33554432 / (BANKS * DATA_W),
    parameter PORTS  = 4,
    // top parameter set, not every one is used here
    /* verilator lint_off UNUSEDPARAM */
    parameter ID_W   = 6,
    parameter ADDR_W = 32
    /* verilator lint_on UNUSEDPARAM */
) (
    clk,
    rst_n,
    ev_valid,
    ev_status,
    ev_fold,
    ev_inj,
    ev_flip,
    ev_norep,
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
    el_hard_count,
    el_hard_n,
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
    el_status_set,
    alarm_ce,
    alarm_ue,
    alarm_hard,
    alarm_cfg,
    alarm_dec,
    irq
);

  `include "sk_params.vh"
  `include "sk_regs_map.vh"

  localparam CNT_W = 4;
  localparam MK_N = 2;
  localparam [RG_COUNT_W-1:0] COUNT_MAX = {RG_COUNT_W{1'b1}};

  input clk;
  input rst_n;
  input [LANES-1:0] ev_valid;
  input [LANES*RG_KIND_W-1:0] ev_status;
  input [LANES*FOLD_W-1:0] ev_fold;
  input [LANES-1:0] ev_inj;
  input [LANES-1:0] ev_flip;
  input [LANES-1:0] ev_norep;
  input [LANES-1:0] dc_out_valid;
  input [LANES*FOLD_W-1:0] dc_out_fold;
  input [LANES*TAG_W-1:0] dc_out_tag;
  input [LANES-1:0] dc_fast_valid;
  input [LANES*FOLD_W-1:0] dc_fast_fold;
  input [LANES*TAG_W-1:0] dc_fast_tag;
  input [BANKS-1:0] el_wr_valid;
  input [BANKS*ROW_W-1:0] el_wr_row;
  input [RG_THRESH_W-1:0] cfg_ce_thresh;
  input [ST_W-1:0] cfg_irq_enable;
  input [RG_SPACING_W-1:0] cfg_irq_spacing;
  input cfg_mismatch;
  input map_perr;
  input rs_refused;
  input [MK_N-1:0] mk_valid;
  input [MK_N*FOLD_W-1:0] mk_fold;
  input [MK_N-1:0] mk_repaired;
  input [LANES-1:0] rq_valid;
  input [LANES*FOLD_W-1:0] rq_fold;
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
  input [BANKS*RG_COUNT_W-1:0] el_ce_count;
  input [RG_COUNT_W-1:0] el_ue_count;
  input [RG_COUNT_W-1:0] el_addr_count;
  input [RG_COUNT_W-1:0] el_poison_count;
  input el_first_valid;
  input [RG_KIND_W-1:0] el_first_kind;
  input [RG_SRC_W-1:0] el_first_src;
  input [FOLD_W-1:0] el_first_addr;
  input [SYN_W-1:0] el_first_syn;
  input el_last_valid;
  input [RG_COUNT_W-1:0] el_hard_count;
  input [HARD_W:0] el_hard_n;
  input [HARD_N-1:0] el_hard_valid;
  input [HARD_N*FOLD_W-1:0] el_hard_addr;
  input [HARD_N-1:0] el_hard_repaired;
  input [HARD_N-1:0] el_hard_refused;
  input [RG_COUNT_W-1:0] el_dec_count;
  input el_dec_first_valid;
  input [RG_SRC_W-1:0] el_dec_first_src;
  input [RG_READ_W-1:0] el_dec_first_read;
  input el_dec_first_slow;
  input [FOLD_W-1:0] el_dec_first_addr;
  input el_dec_last_valid;
  input [RG_SRC_W-1:0] el_dec_last_src;
  input [RG_READ_W-1:0] el_dec_last_read;
  input el_dec_last_slow;
  input [FOLD_W-1:0] el_dec_last_addr;
  input [ST_W-1:0] el_status;
  input [ST_W-1:0] el_status_set;
  input alarm_ce;
  input alarm_ue;
  input alarm_hard;
  input alarm_cfg;
  input alarm_dec;
  input irq;

  function automatic [RG_COUNT_W-1:0] sat_add(input [RG_COUNT_W-1:0] base, input [CNT_W-1:0] inc);
    logic [RG_COUNT_W:0] sum;
    sum = {1'b0, base} + (RG_COUNT_W + 1)'(inc);
    return sum[RG_COUNT_W] ? COUNT_MAX : sum[RG_COUNT_W-1:0];
  endfunction

  // reference event counts from the inputs
  logic [CNT_W-1:0] n_ue, n_addr, n_poison, n_all;
  logic [BANKS*CNT_W-1:0] n_ce;
  always_comb begin
    n_ue = '0;
    n_addr = '0;
    n_poison = '0;
    n_all = '0;
    n_ce = '0;
    for (int l = 0; l < LANES; l++) begin
      if (ev_valid[l]) begin
        n_all++;
        case (ev_status[l*RG_KIND_W+:RG_KIND_W])
          DEC_CORR: begin
            for (int b = 0; b < BANKS; b++) begin
              if (ev_fold[l*FOLD_W+:BANK_W] == b[BANK_W-1:0]) n_ce[b*CNT_W+:CNT_W]++;
            end
          end
          DEC_UNCORR:  n_ue++;
          DEC_ADDRERR: n_addr++;
          DEC_POISON:  n_poison++;
          default:     ;
        endcase
      end
    end
  end

  // Reference decoder-fault events: every slow-exit and fast-point hand-on of a flagged access,
  // ordered by lane and, within a lane, the slow exit first. A capture is {source, reading,
  // point, fold}, the point 1 for the slow exit.
  localparam int DC_CAP_W = RG_SRC_W + RG_READ_W + 1 + FOLD_W;
  int n_dec;
  logic [DC_CAP_W-1:0] dec_low, dec_high;

  function automatic logic [DC_CAP_W-1:0] dec_capture(
      input int lane, input bit slow, input logic [TAG_W-1:0] tag, input logic [FOLD_W-1:0] fold);
    logic [RG_READ_W-1:0] reading;
    if (lane < PORTS) reading = RG_READ_PORT;
    else if (lane == PORTS) reading = tag[TAG_REPAIR] ? RG_READ_REPAIR : RG_READ_ENGINE;
    else reading = tag[0] ? RG_READ_EXIT : RG_READ_PATROL;
    return {tag[TAG_INJ], (RG_SRC_W - 1)'(lane), reading, slow, fold};
  endfunction

  always_comb begin
    n_dec = 0;
    dec_low = '0;
    dec_high = '0;
    for (int l = LANES - 1; l >= 0; l--) begin
      if (dc_fast_valid[l])
        dec_low = dec_capture(l, 1'b0, dc_fast_tag[l*TAG_W+:TAG_W], dc_fast_fold[l*FOLD_W+:FOLD_W]);
      if (dc_out_valid[l])
        dec_low = dec_capture(l, 1'b1, dc_out_tag[l*TAG_W+:TAG_W], dc_out_fold[l*FOLD_W+:FOLD_W]);
    end
    for (int l = 0; l < LANES; l++) begin
      if (dc_out_valid[l]) begin
        n_dec++;
        dec_high = dec_capture(l, 1'b1, dc_out_tag[l*TAG_W+:TAG_W], dc_out_fold[l*FOLD_W+:FOLD_W]);
      end
      if (dc_fast_valid[l]) begin
        n_dec++;
        dec_high =
            dec_capture(l, 1'b0, dc_fast_tag[l*TAG_W+:TAG_W], dc_fast_fold[l*FOLD_W+:FOLD_W]);
      end
    end
  end

  wire [DC_CAP_W-1:0] dec_first = {
    el_dec_first_src, el_dec_first_read, el_dec_first_slow, el_dec_first_addr
  };
  wire [DC_CAP_W-1:0] dec_last = {
    el_dec_last_src, el_dec_last_read, el_dec_last_slow, el_dec_last_addr
  };

  function automatic [RG_COUNT_W-1:0] dec_sat_add(input [RG_COUNT_W-1:0] base, input int inc);
    int sum;
    sum = int'(base) + inc;
    return (sum > int'(COUNT_MAX)) ? COUNT_MAX : RG_COUNT_W'(sum);
  endfunction

  // cycles since reset, so that $past reaches valid history
  logic [2:0] up_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) up_q <= '0;
    else if (up_q != 3'd7) up_q <= up_q + 3'd1;
  end
  wire hist2 = up_q >= 3'd3;
  wire hist3 = up_q >= 3'd4;
  wire hist4 = up_q >= 3'd5;

  // reference repeat list, taken at the decode cycle with that cycle's writes first
  logic [REPEAT_N-1:0] ref_valid_q, ref_flag_q, ref_flag, ref_used;
  logic [FOLD_W-1:0] ref_fold_q[REPEAT_N];
  int ref_ptr_q;
  int ref_enter;
  logic [CNT_W-1:0] n_hard;
  logic [CNT_W-1:0] n_req;
  logic [LANES*FOLD_W-1:0] req_fold;
  logic [LANES-1:0] req_lane;
  always_comb begin
    ref_flag = ref_flag_q;
    for (int k = 0; k < REPEAT_N; k++) begin
      for (int b = 0; b < BANKS; b++) begin
        if (el_wr_valid[b] && ref_valid_q[k] &&
            ref_fold_q[k] == {el_wr_row[b*ROW_W+:ROW_W], BANK_W'(b)})
          ref_flag[k] = 1'b1;
      end
    end
    ref_used  = '0;
    ref_enter = -1;
    n_hard    = '0;
    n_req     = '0;
    req_lane  = '0;
    req_fold  = ev_fold;
    for (int l = 0; l < LANES; l++) begin
      // a repair's copy read takes no part
      if (ev_valid[l] && ev_status[l*RG_KIND_W+:RG_KIND_W] != DEC_POISON && !ev_norep[l]) begin
        bit hit;
        hit = 0;
        for (int k = 0; k < REPEAT_N; k++) begin
          if (ref_valid_q[k] && ref_fold_q[k] == ev_fold[l*FOLD_W+:FOLD_W]) begin
            hit = 1;
            ref_used[k] = 1'b1;
            if (ref_flag[k]) begin
              n_hard++;
              // a hard fault of an injected or flipped read makes no repair request
              if (!ev_inj[l] && !ev_flip[l]) begin
                n_req++;
                req_lane[l] = 1'b1;
              end
            end
          end
        end
        if (!hit && ref_enter < 0) ref_enter = l;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_valid_q <= '0;
      ref_flag_q  <= '0;
      ref_ptr_q   <= 0;
    end else begin
      ref_flag_q <= ref_flag & ~ref_used;
      if (ref_enter >= 0) begin
        ref_valid_q[ref_ptr_q] <= 1'b1;
        ref_flag_q[ref_ptr_q]  <= 1'b0;
        ref_fold_q[ref_ptr_q]  <= ev_fold[ref_enter*FOLD_W+:FOLD_W];
        ref_ptr_q              <= (ref_ptr_q + 1) % REPEAT_N;
      end
    end
  end

  // samples start after a clock edge in reset, not in the random state before the first reset
  bit cov_on = 1'b0;
  always @(posedge clk) if (!rst_n) cov_on <= 1'b1;

  // a write and an event at one listed address in the same cycle, and a hard fault that meets
  // a saturated HARD_COUNT
  covergroup cg_write_event_same_cycle with function sample (bit hit);
    cp_write_event_same_cycle: coverpoint hit {bins hit = {1'b1};}
  endgroup
  covergroup cg_hard_count_saturated with function sample (bit hit);
    cp_hard_count_saturated: coverpoint hit {bins hit = {1'b1};}
  endgroup

  cg_write_event_same_cycle cov_write_event = new;
  cg_hard_count_saturated   cov_hard_saturated = new;

  always @(posedge clk) begin
    if (rst_n && cov_on) begin
      bit same;
      same = 1'b0;
      for (int l = 0; l < LANES; l++) begin
        for (int k = 0; k < REPEAT_N; k++) begin
          for (int b = 0; b < BANKS; b++) begin
            if (ev_valid[l] && ref_valid_q[k] && ref_fold_q[k] == ev_fold[l*FOLD_W+:FOLD_W] &&
                el_wr_valid[b] && ref_fold_q[k] == {el_wr_row[b*ROW_W+:ROW_W], BANK_W'(b)})
              same = 1'b1;
          end
        end
      end
      if (same) cov_write_event.sample(1'b1);
      if (n_hard != 0 && el_hard_count == COUNT_MAX) cov_hard_saturated.sample(1'b1);
    end
  end

  // reference spacing counter, loaded in the cycle after irq falls
  logic irq_prev_q;
  logic [RG_SPACING_W-1:0] space_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_prev_q <= 1'b0;
      space_q    <= '0;
    end else begin
      irq_prev_q <= irq;
      if (irq_prev_q && !irq) space_q <= cfg_irq_spacing;
      else if (space_q != 0) space_q <= space_q - 1'b1;
    end
  end

  // events carry a non-clean outcome code
  for (genvar gl = 0; gl < LANES; gl++) begin : g_lane
    a_ev_kind :
    assert property (@(posedge clk) disable iff (!rst_n)
      ev_valid[gl] |-> ev_status[gl*RG_KIND_W+:RG_KIND_W] inside {DEC_CORR, DEC_UNCORR,
                                                               DEC_ADDRERR, DEC_POISON});
  end

  // every event counted, with saturation and clear before add
  a_ue_count :
  assert property (@(posedge clk) disable iff (!rst_n) hist2 |-> el_ue_count == sat_add(
      $past(el_ue_clr) ? '0 : $past(el_ue_count), $past(n_ue, 2)
  ));
  a_addr_count :
  assert property (@(posedge clk) disable iff (!rst_n) hist2 |-> el_addr_count == sat_add(
      $past(el_addr_clr) ? '0 : $past(el_addr_count), $past(n_addr, 2)
  ));
  a_poison_count :
  assert property (@(posedge clk) disable iff (!rst_n) hist2 |-> el_poison_count == sat_add(
      $past(el_poison_clr) ? '0 : $past(el_poison_count), $past(n_poison, 2)
  ));

  for (genvar gb = 0; gb < BANKS; gb++) begin : g_bank
    a_ce_count :
    assert property (@(posedge clk) disable iff (!rst_n)
      hist2 |-> el_ce_count[gb*RG_COUNT_W+:RG_COUNT_W] ==
        sat_add(
        $past(
            el_ce_clr[gb]
        ) ? '0 : $past(
            el_ce_count[gb*RG_COUNT_W+:RG_COUNT_W]
        ),
        $past(
            n_ce[gb*CNT_W+:CNT_W], 2)
    ));

    // threshold alarm no later than 4 cycles after the decode
    a_ce_alarm :
    assert property (@(posedge clk) disable iff (!rst_n)
      (n_ce[gb*CNT_W+:CNT_W] != 0) ##2
        (el_ce_count[gb*RG_COUNT_W+:RG_COUNT_W] >= cfg_ce_thresh && cfg_ce_thresh != 0) |->
        ##[1:2] alarm_ce);
  end

  // alarms
  a_ue_alarm :
  assert property (@(posedge clk) disable iff (!rst_n)
    (n_ue != 0 || n_addr != 0) |-> ##[1:4] alarm_ue);
  a_ue_cause :
  assert property (@(posedge clk) disable iff (!rst_n) hist2 && $rose(
      alarm_ue
  ) |-> $past(
      n_ue != 0 || n_addr != 0, 3
  ));
  a_cfg_alarm :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_mismatch |=> alarm_cfg);

  // hard faults: alarm within 4 cycles of the decode, none without one, every fault counted
  a_hard_alarm :
  assert property (@(posedge clk) disable iff (!rst_n) (n_hard != 0) |-> ##[1:4] alarm_hard);
  a_hard_cause :
  assert property (@(posedge clk) disable iff (!rst_n) hist4 && $rose(
      alarm_hard
  ) |-> $past(
      n_hard != 0, 4
  ));
  a_hard_count :
  assert property (@(posedge clk) disable iff (!rst_n) hist4 |-> el_hard_count == sat_add(
      $past(el_hard_clr) ? '0 : $past(el_hard_count), $past(n_hard, 4)
  ));

  // repair requests: the unmarked hard faults, in the cycle they are counted, on their lanes
  a_rq_lanes :
  assert property (@(posedge clk) disable iff (!rst_n) hist3 |-> rq_valid == $past(req_lane, 3));
  for (genvar gq = 0; gq < LANES; gq++) begin : g_rq
    a_rq_fold :
    assert property (@(posedge clk) disable iff (!rst_n)
      rq_valid[gq] |-> rq_fold[gq*FOLD_W+:FOLD_W] == $past(
        req_fold[gq*FOLD_W+:FOLD_W], 3
    ));
  end

  // hard-fault list: filled from entry 0, no address twice, the count matches
  logic list_dup;
  logic list_holes;
  always_comb begin
    list_dup   = 1'b0;
    list_holes = 1'b0;
    for (int j = 0; j < HARD_N; j++) begin
      if (j > 0 && el_hard_valid[j] && !el_hard_valid[j-1]) list_holes = 1'b1;
      for (int i = 0; i < j; i++) begin
        if (el_hard_valid[i] && el_hard_valid[j] &&
            el_hard_addr[i*FOLD_W+:FOLD_W] == el_hard_addr[j*FOLD_W+:FOLD_W])
          list_dup = 1'b1;
      end
    end
  end
  a_hard_no_dup :
  assert property (@(posedge clk) disable iff (!rst_n) !list_dup);
  a_hard_filled :
  assert property (@(posedge clk) disable iff (!rst_n) !list_holes);
  a_hard_n :
  assert property (@(posedge clk) disable iff (!rst_n) el_hard_n == $countones(el_hard_valid));
  a_alarm_map :
  assert property (@(posedge clk) disable iff (!rst_n)
    {alarm_dec, alarm_cfg, alarm_hard, alarm_ue, alarm_ce} ==
      {el_status[ST_DEC], el_status[ST_CFG] || el_status[ST_REMAP], el_status[ST_HARD:ST_CE]});

  // repair status bits: a refusal and a remap parity error
  a_refused :
  assert property (@(posedge clk) disable iff (!rst_n) rs_refused |=> el_status[ST_REFUSED]);
  a_remap_parity :
  assert property (@(posedge clk) disable iff (!rst_n)
    map_perr |=> el_status[ST_REMAP] && alarm_cfg);

  // list marks: a result marks the valid entries holding its fold, in result order; a new entry
  // starts unmarked and a clear empties the marks
  logic [HARD_N-1:0] mark_rep;
  logic [HARD_N-1:0] mark_ref;
  always_comb begin
    mark_rep = el_hard_repaired;
    mark_ref = el_hard_refused;
    for (int k = 0; k < HARD_N; k++) begin
      for (int m = 0; m < MK_N; m++) begin
        if (mk_valid[m] && el_hard_valid[k] &&
            mk_fold[m*FOLD_W+:FOLD_W] == el_hard_addr[k*FOLD_W+:FOLD_W]) begin
          if (mk_repaired[m]) begin
            mark_rep[k] = 1'b1;
            mark_ref[k] = 1'b0;
          end else begin
            mark_ref[k] = 1'b1;
          end
        end
      end
    end
  end

  for (genvar gk = 0; gk < HARD_N; gk++) begin : g_mark
    a_mark :
    assert property (@(posedge clk) disable iff (!rst_n)
      el_hard_valid[gk] && !el_hard_list_clr |=>
        el_hard_repaired[gk] == $past(
        mark_rep[gk]
    ) && el_hard_refused[gk] == $past(
        mark_ref[gk]
    ));
    a_mark_new :
    assert property (@(posedge clk) disable iff (!rst_n)
      !el_hard_valid[gk] || el_hard_list_clr |=> !el_hard_repaired[gk] && !el_hard_refused[gk]);
  end

  // irq follows the enabled status bits, rises only while the spacing counter is zero, and is
  // held low no longer than the spacing
  a_irq_space :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(irq) |-> space_q == 0);
  a_irq :
  assert property (@(posedge clk) disable iff (!rst_n) hist2 |-> irq == (|(el_status & $past(
      cfg_irq_enable
  )) && ($past(
      irq
  ) || space_q == 0)));
  a_reset_quiet :
  assert property (@(posedge clk)
    !rst_n |-> !irq && !alarm_ce && !alarm_ue && !alarm_hard && !alarm_cfg && !alarm_dec);

  // status is write-one-to-clear, and a set wins
  for (genvar gs = 0; gs < ST_W; gs++) begin : g_status
    wire clr = el_status_w1c && el_status_w1c_mask[gs];
    a_w1c :
    assert property (@(posedge clk) disable iff (!rst_n)
      clr && !el_status_set[gs] |=> !el_status[gs]);
    a_hold :
    assert property (@(posedge clk) disable iff (!rst_n) el_status[gs] && !clr |=> el_status[gs]);
    a_set :
    assert property (@(posedge clk) disable iff (!rst_n) el_status_set[gs] |=> el_status[gs]);
    a_no_cause :
    assert property (@(posedge clk) disable iff (!rst_n)
      !el_status[gs] && !el_status_set[gs] |=> !el_status[gs]);
  end

  // captures
  a_first_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    el_first_valid && !el_first_clr |=> el_first_valid &&
      $stable(
      {el_first_kind, el_first_src, el_first_addr, el_first_syn}
  ));
  a_last_take :
  assert property (@(posedge clk) disable iff (!rst_n) (|ev_valid) |=> ##1 el_last_valid);
  a_first_take :
  assert property (@(posedge clk) disable iff (!rst_n) (|ev_valid) |=> ##1 el_first_valid);
  a_first_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
    (ev_valid == 0) ##1 el_first_clr |=> !el_first_valid);
  a_last_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
    (ev_valid == 0) ##1 el_last_clr |=> !el_last_valid);
  a_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
    (|ev_valid) ##1 (el_first_valid && !el_first_clr) |-> ##2 el_status[ST_OVF]);
  a_overflow_same :
  assert property (@(posedge clk) disable iff (!rst_n) (n_all > 1) |-> ##3 el_status[ST_OVF]);


  // decoder faults: every event counted, saturating, a clear taken before the cycle's events
  a_dec_count :
  assert property (@(posedge clk) disable iff (!rst_n) hist2 |-> el_dec_count == dec_sat_add(
      $past(el_dec_clr) ? '0 : $past(el_dec_count), $past(n_dec, 2)
  ));

  // the status bit and alarm_dec within 4 cycles of the hand-on, never without an event
  a_dec_status :
  assert property (@(posedge clk) disable iff (!rst_n) (n_dec != 0) |=> el_status_set[ST_DEC]);
  a_dec_alarm :
  assert property (@(posedge clk) disable iff (!rst_n) (n_dec != 0) |-> ##[1:4] alarm_dec);
  a_dec_cause :
  assert property (@(posedge clk) disable iff (!rst_n) hist2 && $rose(
      alarm_dec
  ) |-> $past(
      n_dec != 0, 2
  ));

  // decoder-fault captures: the last takes the cycle's last event, the first its first event
  // unless it is full and not cleared in the same cycle
  a_dec_last_take :
  assert property (@(posedge clk) disable iff (!rst_n)
    (n_dec != 0) |-> ##2 el_dec_last_valid && dec_last == $past(
      dec_high, 2
  ));
  a_dec_first_take :
  assert property (@(posedge clk) disable iff (!rst_n)
    (n_dec != 0) ##1 !(el_dec_first_valid && !el_dec_first_clr) |=>
      el_dec_first_valid && dec_first == $past(
      dec_low, 2
  ));
  a_dec_first_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    el_dec_first_valid && !el_dec_first_clr |=> el_dec_first_valid && $stable(
      dec_first
  ));
  a_dec_last_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    (n_dec == 0) ##1 !el_dec_last_clr |=> $stable(
      {el_dec_last_valid, dec_last}
  ));
  a_dec_first_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
    (n_dec == 0) ##1 el_dec_first_clr |=> !el_dec_first_valid && dec_first == '0);
  a_dec_last_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
    (n_dec == 0) ##1 el_dec_last_clr |=> !el_dec_last_valid && dec_last == '0);
  a_dec_first_empty :
  assert property (@(posedge clk) disable iff (!rst_n) hist2 && $rose(
      el_dec_first_valid
  ) |-> $past(
      n_dec != 0, 2
  ));

endmodule

bind sk_errlog sk_errlog_chk #(
    .DATA_W(DATA_W),
    .ECC_T (ECC_T),
    .GF_M  (GF_M),
    .BANKS (BANKS),
    .ROWS  (ROWS),
    .PORTS (PORTS),
    .ID_W  (ID_W),
    .ADDR_W(ADDR_W)
) u_sk_errlog_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .ev_valid          (ev_valid),
    .ev_status         (ev_status),
    .ev_fold           (ev_fold),
    .ev_inj            (ev_inj),
    .ev_flip           (ev_flip),
    .ev_norep          (ev_norep),
    .dc_out_valid      (dc_out_valid),
    .dc_out_fold       (dc_out_fold),
    .dc_out_tag        (dc_out_tag),
    .dc_fast_valid     (dc_fast_valid),
    .dc_fast_fold      (dc_fast_fold),
    .dc_fast_tag       (dc_fast_tag),
    .el_wr_valid       (el_wr_valid),
    .el_wr_row         (el_wr_row),
    .cfg_ce_thresh     (cfg_ce_thresh),
    .cfg_irq_enable    (cfg_irq_enable),
    .cfg_irq_spacing   (cfg_irq_spacing),
    .cfg_mismatch      (cfg_mismatch),
    .map_perr          (map_perr),
    .rs_refused        (rs_refused),
    .mk_valid          (mk_valid),
    .mk_fold           (mk_fold),
    .mk_repaired       (mk_repaired),
    .rq_valid          (rq_valid),
    .rq_fold           (rq_fold),
    .el_status_w1c     (el_status_w1c),
    .el_status_w1c_mask(el_status_w1c_mask),
    .el_ce_clr         (el_ce_clr),
    .el_ue_clr         (el_ue_clr),
    .el_addr_clr       (el_addr_clr),
    .el_poison_clr     (el_poison_clr),
    .el_first_clr      (el_first_clr),
    .el_last_clr       (el_last_clr),
    .el_hard_clr       (el_hard_clr),
    .el_hard_list_clr  (el_hard_list_clr),
    .el_dec_clr        (el_dec_clr),
    .el_dec_first_clr  (el_dec_first_clr),
    .el_dec_last_clr   (el_dec_last_clr),
    .el_ce_count       (el_ce_count),
    .el_ue_count       (el_ue_count),
    .el_addr_count     (el_addr_count),
    .el_poison_count   (el_poison_count),
    .el_first_valid    (el_first_valid),
    .el_first_kind     (el_first_kind),
    .el_first_src      (el_first_src),
    .el_first_addr     (el_first_addr),
    .el_first_syn      (el_first_syn),
    .el_last_valid     (el_last_valid),
    .el_hard_count     (el_hard_count),
    .el_hard_n         (el_hard_n),
    .el_hard_valid     (el_hard_valid),
    .el_hard_addr      (el_hard_addr),
    .el_hard_repaired  (el_hard_repaired),
    .el_hard_refused   (el_hard_refused),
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
    .el_dec_last_addr  (el_dec_last_addr),
    .el_status         (el_status),
    .el_status_set     (el_status_set_s2),
    .alarm_ce          (alarm_ce),
    .alarm_ue          (alarm_ue),
    .alarm_hard        (alarm_hard),
    .alarm_cfg         (alarm_cfg),
    .alarm_dec         (alarm_dec),
    .irq               (irq)
);
