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
    cfg_ce_thresh,
    cfg_irq_enable,
    cfg_mismatch,
    el_status_w1c,
    el_status_w1c_mask,
    el_ce_clr,
    el_ue_clr,
    el_addr_clr,
    el_poison_clr,
    el_first_clr,
    el_last_clr,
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
    el_status,
    el_status_set,
    alarm_ce,
    alarm_ue,
    alarm_hard,
    alarm_cfg,
    irq
);

  `include "sk_params.vh"
  `include "sk_regs_map.vh"

  localparam CNT_W = 4;
  localparam [RG_COUNT_W-1:0] COUNT_MAX = {RG_COUNT_W{1'b1}};

  input clk;
  input rst_n;
  input [LANES-1:0] ev_valid;
  input [LANES*RG_KIND_W-1:0] ev_status;
  input [LANES*FOLD_W-1:0] ev_fold;
  input [RG_THRESH_W-1:0] cfg_ce_thresh;
  input [ST_W-1:0] cfg_irq_enable;
  input cfg_mismatch;
  input el_status_w1c;
  input [ST_W-1:0] el_status_w1c_mask;
  input [BANKS-1:0] el_ce_clr;
  input el_ue_clr;
  input el_addr_clr;
  input el_poison_clr;
  input el_first_clr;
  input el_last_clr;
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
  input [ST_W-1:0] el_status;
  input [ST_W-1:0] el_status_set;
  input alarm_ce;
  input alarm_ue;
  input alarm_hard;
  input alarm_cfg;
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

  // cycles since reset, so that $past reaches valid history
  logic [1:0] up_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) up_q <= '0;
    else if (up_q != 2'd3) up_q <= up_q + 2'd1;
  end
  wire hist2 = up_q == 2'd3;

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
  a_hard_low :
  assert property (@(posedge clk) disable iff (!rst_n) !alarm_hard);
  a_alarm_map :
  assert property (@(posedge clk) disable iff (!rst_n)
    {alarm_cfg, alarm_hard, alarm_ue, alarm_ce} == el_status[ST_CFG:ST_CE]);
  a_irq :
  assert property (@(posedge clk) disable iff (!rst_n) irq == |(el_status & cfg_irq_enable));
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !irq && !alarm_ce && !alarm_ue && !alarm_cfg);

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
    .cfg_ce_thresh     (cfg_ce_thresh),
    .cfg_irq_enable    (cfg_irq_enable),
    .cfg_mismatch      (cfg_mismatch),
    .el_status_w1c     (el_status_w1c),
    .el_status_w1c_mask(el_status_w1c_mask),
    .el_ce_clr         (el_ce_clr),
    .el_ue_clr         (el_ue_clr),
    .el_addr_clr       (el_addr_clr),
    .el_poison_clr     (el_poison_clr),
    .el_first_clr      (el_first_clr),
    .el_last_clr       (el_last_clr),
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
    .el_status         (el_status),
    .el_status_set     (el_status_set_s2),
    .alarm_ce          (alarm_ce),
    .alarm_ue          (alarm_ue),
    .alarm_hard        (alarm_hard),
    .alarm_cfg         (alarm_cfg),
    .irq               (irq)
);
