module sk_regs_chk #(
    parameter DATA_W     = 256,
    parameter ECC_T      = 2,
    parameter GF_M       = 9,
    parameter BANKS      = 16,
    parameter ROWS       = 33554432 / (BANKS * DATA_W),
    parameter PORTS      = 4,
    // top parameter set, not every one is used here
    /* verilator lint_off UNUSEDPARAM */
    parameter ID_W       = 6,
    parameter ADDR_W     = 32,
    /* verilator lint_on UNUSEDPARAM */
    parameter SPARE_ROWS = 4
) (
    clk,
    rst_n,
    apb_psel,
    apb_penable,
    apb_pwrite,
    apb_paddr,
    apb_pwdata,
    apb_pstrb,
    apb_pprot,
    apb_prdata,
    apb_pready,
    apb_pslverr,
    cfg_lock,
    cfg_all,
    cfg_differ,
    cfg_mismatch,
    el_status_w1c,
    el_status_w1c_mask,
    el_ue_clr,
    el_first_clr,
    el_last_clr,
    el_dec_clr,
    el_dec_first_clr,
    el_dec_last_clr,
    ij_unlocked,
    cmd_valid,
    cmd_fold,
    rs_dropped_clr,
    sc_forced_clear
);

  `include "sk_params.vh"
  `include "sk_regs_map.vh"
  `include "sk_spare.vh"

  localparam CFG_ALL_W = 1 + NREQ * RG_WEIGHT_W + RG_THRESH_W + RG_PERIOD_W + RG_BACKLOG_W +
      BANKS + RG_SPACING_W + ST_W + 1 + 1 + 1 + 2 * CH_CFG_W;

  input clk;
  input rst_n;
  input apb_psel;
  input apb_penable;
  input apb_pwrite;
  input [11:0] apb_paddr;
  input [RG_DATA_W-1:0] apb_pwdata;
  input [RG_STRB_W-1:0] apb_pstrb;
  input [2:0] apb_pprot;
  input [RG_DATA_W-1:0] apb_prdata;
  input apb_pready;
  input apb_pslverr;
  input cfg_lock;
  input [CFG_ALL_W-1:0] cfg_all;
  input cfg_differ;
  input cfg_mismatch;
  input el_status_w1c;
  input [ST_W-1:0] el_status_w1c_mask;
  input el_ue_clr;
  input el_first_clr;
  input el_last_clr;
  input el_dec_clr;
  input el_dec_first_clr;
  input el_dec_last_clr;
  input ij_unlocked;
  input cmd_valid;
  input [RP_FOLD_W-1:0] cmd_fold;
  input rs_dropped_clr;
  input sc_forced_clear;

  // the register map as the interface specification gives it
  wire [RG_IDX_W-1:0] idx = apb_paddr[11:2];
  wire is_cfg = idx == RG_CTRL || (idx >= RG_WRR_WEIGHT0 && idx <= RG_IRQ_ENABLE) ||
      idx == RG_REPAIR_CTRL || idx == RG_SCRUB_ALIGN;
  wire is_inj_ro = idx >= RG_INJ_BASE + IJ_STATUS && idx <= RG_INJ_BASE + IJ_LAST;
  wire is_inj_rw = idx >= RG_INJ_BASE && idx < RG_INJ_BASE + IJ_STATUS;
  wire is_ctl = idx == RG_STATUS || (idx >= RG_UE_COUNT && idx <= RG_POISON_COUNT) ||
      idx == RG_CAPTURE_CLEAR || (idx >= RG_CE_COUNT && idx < RG_CE_COUNT + BANKS) || is_inj_rw ||
      idx == RG_REPAIR_CMD || idx == RG_REPAIR_DROPPED || idx == RG_DEC_COUNT ||
      idx == RG_SCRUB_FORCED;
  wire is_ro = idx == RG_ID || idx == RG_GEOMETRY || idx == RG_ALARM ||
      (idx >= RG_FIRST_ADDR && idx <= RG_FIRST_INFO) ||
      (idx >= RG_LAST_ADDR && idx <= RG_LAST_INFO) || idx == RG_BANK_RUN || is_inj_ro ||
      (idx >= RG_DEC_FIRST_ADDR && idx <= RG_DEC_LAST_INFO);
  wire is_cfg_patrol = idx == RG_SCRUB_CTRL;
  wire is_ctl_hard = idx == RG_HARD_COUNT || idx == RG_HARD_CLEAR;
  wire is_ro_state = (idx >= RG_SCRUB_PASSES && idx <= RG_SCRUB_POS) || idx == RG_HARD_INFO ||
      (idx >= RG_HARD_ADDR && idx < RG_HARD_ADDR + HARD_N) || idx == RG_BANK_RETAINED ||
      idx == RG_BANK_PASS || (idx >= RG_REPAIR_STATUS && idx <= RG_REPAIR_ADDR) ||
      (idx >= RG_SPARES_USED && idx < RG_SPARES_USED + 4) ||
      (idx >= RG_REMAP && idx < RG_REMAP + MAP_N) || idx == RG_CHIRP_COUNT;
  wire mapped = is_cfg || is_ctl || is_ro || is_cfg_patrol || is_ctl_hard || is_ro_state;
  logic unlocked_setup_q;
  wire refused = !mapped || (apb_pwrite && is_cfg && cfg_lock) ||
      (apb_pwrite && (is_cfg || is_ctl) && !apb_pprot[0]) ||
      (apb_pwrite && is_cfg_patrol && (cfg_lock || !apb_pprot[0])) ||
      (apb_pwrite && is_ctl_hard && !apb_pprot[0]) ||
      (apb_pwrite && is_inj_rw && idx != RG_INJ_BASE + IJ_KEY && !unlocked_setup_q);
  wire setup = apb_psel && !apb_penable;
  wire access = apb_psel && apb_penable;
  wire write_done = apb_pready && apb_pwrite && !apb_pslverr;

  logic up_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) up_q <= 1'b0;
    else up_q <= 1'b1;
  end

  // the injection lock as the setup phase saw it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) unlocked_setup_q <= 1'b0;
    else if (setup) unlocked_setup_q <= ij_unlocked;
  end

  // completer side of the protocol
  a_ready_phase :
  assert property (@(posedge clk) apb_pready |-> access);
  a_slverr_phase :
  assert property (@(posedge clk) apb_pslverr |-> apb_pready);
  a_reset_low :
  assert property (@(posedge clk) !rst_n |-> !apb_pready && !apb_pslverr);
  // An access set up after reset completes in its first access cycle. One still open in the last
  // reset cycle waits through the first cycle after reset and completes in the second.
  a_zero_wait :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && setup |=> apb_pready);
  a_reset_wait :
  assert property (@(posedge clk)
    !rst_n && apb_psel ##1 rst_n |-> !apb_pready ##1 (apb_pready || !rst_n));
  a_prdata_stable :
  assert property (@(posedge clk) disable iff (!rst_n) up_q && $changed(
      apb_prdata
  ) |-> $past(
      apb_psel && !apb_pready
  ));

  // requester side, checked so that a bench fault shows here
  a_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n) setup |=> access);
  // the block takes its write enables from the capture, so a waiting access must stay open
  a_wait_then_access :
  assert property (@(posedge clk) disable iff (!rst_n) access && !apb_pready |=> access);
  a_request_stable :
  assert property (@(posedge clk) disable iff (!rst_n) setup || (access && !apb_pready) |=> $stable(
      {apb_paddr, apb_pwrite, apb_pwdata, apb_pstrb, apb_pprot}
  ));

  // refusal rules
  a_refuse :
  assert property (@(posedge clk) disable iff (!rst_n) apb_pready && refused |-> apb_pslverr);
  a_accept :
  assert property (@(posedge clk) disable iff (!rst_n) apb_pready && !refused |-> !apb_pslverr);

  // configuration moves only by an accepted write, never while locked
  a_cfg_write_only :
  assert property (@(posedge clk) disable iff (!rst_n) up_q && $changed(
      cfg_all
  ) |-> $past(
      write_done && (is_cfg || is_cfg_patrol)
  ));
  a_lock_sticky :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_lock |=> cfg_lock);
  a_locked_stable :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_lock |=> $stable(cfg_all));

  // duplicated configuration
  a_mismatch :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_differ |=> cfg_mismatch);
  a_mismatch_cause :
  assert property (@(posedge clk) disable iff (!rst_n) up_q && cfg_mismatch |-> $past(cfg_differ));

  // control strobes
  a_w1c :
  assert property (@(posedge clk) disable iff (!rst_n)
    write_done && idx == RG_STATUS && apb_pstrb[0] |->
      el_status_w1c && el_status_w1c_mask == apb_pwdata[ST_W-1:0]);
  a_w1c_only :
  assert property (@(posedge clk) disable iff (!rst_n)
    el_status_w1c |-> write_done && idx == RG_STATUS);
  a_ue_clr :
  assert property (@(posedge clk) disable iff (!rst_n)
    el_ue_clr == (write_done && idx == RG_UE_COUNT && apb_pstrb != 0));
  a_repair_cmd :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmd_valid == (write_done && idx == RG_REPAIR_CMD && apb_pstrb != 0));
  a_repair_cmd_value :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmd_valid |-> cmd_fold == (apb_pwdata[RP_FOLD_W-1:0] &
      {{8{apb_pstrb[2]}}, {8{apb_pstrb[1]}}, {8{apb_pstrb[0]}}}));
  a_dropped_clr :
  assert property (@(posedge clk) disable iff (!rst_n)
    rs_dropped_clr == (write_done && idx == RG_REPAIR_DROPPED && apb_pstrb != 0));
  a_capture_clr :
  assert property (@(posedge clk) disable iff (!rst_n)
    {el_dec_last_clr, el_dec_first_clr, el_last_clr, el_first_clr} ==
      ({4{write_done && idx == RG_CAPTURE_CLEAR && apb_pstrb[0]}} & apb_pwdata[3:0]));
  a_dec_clr :
  assert property (@(posedge clk) disable iff (!rst_n)
    el_dec_clr == (write_done && idx == RG_DEC_COUNT && apb_pstrb != 0));
  a_forced_clr :
  assert property (@(posedge clk) disable iff (!rst_n)
    sc_forced_clear == (write_done && idx == RG_SCRUB_FORCED && apb_pstrb != 0));

endmodule

bind sk_regs sk_regs_chk #(
    .DATA_W    (DATA_W),
    .ECC_T     (ECC_T),
    .GF_M      (GF_M),
    .BANKS     (BANKS),
    .ROWS      (ROWS),
    .PORTS     (PORTS),
    .ID_W      (ID_W),
    .ADDR_W    (ADDR_W),
    .SPARE_ROWS(SPARE_ROWS)
) u_sk_regs_chk (
    .clk(clk),
    .rst_n(rst_n),
    .apb_psel(apb_psel),
    .apb_penable(apb_penable),
    .apb_pwrite(apb_pwrite),
    .apb_paddr(apb_paddr),
    .apb_pwdata(apb_pwdata),
    .apb_pstrb(apb_pstrb),
    .apb_pprot(apb_pprot),
    .apb_prdata(apb_prdata),
    .apb_pready(apb_pready),
    .apb_pslverr(apb_pslverr),
    .cfg_lock(rg_lock_q),
    .cfg_all({
      rg_lock_q,
      rg_weight_q,
      rg_thresh_q,
      rg_period_q,
      rg_backlog_q,
      rg_exit_q,
      rg_spacing_q,
      rg_irq_en_q,
      rg_scrub_en_q,
      rg_repair_auto_q,
      rg_align_q,
      rg_guard_q,
      rg_window_q
    }),
    .cfg_differ(rg_differ),
    .cfg_mismatch(cfg_mismatch),
    .el_status_w1c(el_status_w1c),
    .el_status_w1c_mask(el_status_w1c_mask),
    .el_ue_clr(el_ue_clr),
    .el_first_clr(el_first_clr),
    .el_last_clr(el_last_clr),
    .el_dec_clr(el_dec_clr),
    .el_dec_first_clr(el_dec_first_clr),
    .el_dec_last_clr(el_dec_last_clr),
    .ij_unlocked(ij_unlocked),
    .cmd_valid(cmd_valid),
    .cmd_fold(cmd_fold),
    .rs_dropped_clr(rs_dropped_clr),
    .sc_forced_clear(sc_forced_clear)
);
