module sk_inject_chk #(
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
    unlocked,
    armed,
    waiting,
    wr_en,
    wr_addr,
    fire_stored,
    fire_return,
    fire_addr,
    inj_valid,
    inj_ready,
    inj_word,
    inj_mask,
    ln_flip_en,
    ln_flip_rep,
    ln_chk_rep,
    bk_addr_flip_en,
    drawing,
    draw_start,
    ctrl_bits,
    ctrl_region,
    mask,
    fold_mask,
    ctrl_kind,
    ctrl_every,
    ctrl_lfsr,
    ctrl_nth,
    ctrl_match_mask
);

  `include "sk_params.vh"
  `include "sk_regs_map.vh"

  input logic clk;
  input logic rst_n;
  input logic inj_strap;
  input logic unlocked;
  input logic armed;
  input logic waiting;
  input logic wr_en;
  input logic [IJ_IDX_W-1:0] wr_addr;
  input logic fire_stored;
  input logic fire_return;
  input logic fire_addr;
  input logic inj_valid;
  input logic inj_ready;
  input logic [WORD_W-1:0] inj_word;
  input logic [STORED_W-1:0] inj_mask;
  input logic [LANES-1:0] ln_flip_en;
  input logic [LANES*FLIP_REP-1:0] ln_flip_rep;
  input logic [LANES*FLIP_REP-1:0] ln_chk_rep;
  input logic [BANKS-1:0] bk_addr_flip_en;
  input logic drawing;
  input logic draw_start;
  input logic [2:0] ctrl_bits;
  input logic [2:0] ctrl_region;
  input logic [STORED_W-1:0] mask;
  input logic [FOLD_W-1:0] fold_mask;
  input logic [1:0] ctrl_kind;
  input logic ctrl_every;
  input logic ctrl_lfsr;
  input logic [15:0] ctrl_nth;
  input logic [FOLD_W-1:0] ctrl_match_mask;

  // faults by kind, target and trigger, and the weight of each fault in every region it touches
  localparam int K_STORED = 0;
  localparam int K_RETURN = 1;
  localparam int K_ADDR = 2;
  localparam int K_SELF = 3;
  localparam int T_WORD_MASK = 0;
  localparam int T_WORD_LFSR = 1;
  localparam int T_WIDE_MASK = 2;
  localparam int T_WIDE_LFSR = 3;
  localparam int G_ONCE_FIRST = 0;
  localparam int G_ONCE_NTH = 1;
  localparam int G_EVERY_FIRST = 2;
  localparam int G_EVERY_NTH = 3;
  localparam int R_DATA = 0;
  localparam int R_CHECK = 1;
  localparam int R_PARITY = 2;
  localparam int R_FOLD = 3;

  // samples start after a clock edge in reset, not in the random state before the first reset
  bit cov_on = 1'b0;
  always @(posedge clk) if (!rst_n) cov_on <= 1'b1;

  covergroup cg_inj_fault with function sample (int kind, int target, int trigger);
    cp_kind: coverpoint kind {bins stored = {K_STORED}; bins read_return = {K_RETURN}; bins address = {K_ADDR};}
    cp_target: coverpoint target {
      bins word_mask = {T_WORD_MASK}; bins word_lfsr = {T_WORD_LFSR};
      bins wide_mask = {T_WIDE_MASK}; bins wide_lfsr = {T_WIDE_LFSR};
    }
    cp_trigger: coverpoint trigger {
      bins once_first = {G_ONCE_FIRST}; bins once_nth = {G_ONCE_NTH};
      bins every_first = {G_EVERY_FIRST}; bins every_nth = {G_EVERY_NTH};
    }
    x_inj_fault: cross cp_kind, cp_target, cp_trigger;
  endgroup

  covergroup cg_err_weight with function sample (int weight, int region);
    cp_weight: coverpoint weight {bins weight[] = {[1 : ECC_T + 1]};}
    cp_region: coverpoint region {
      bins data = {R_DATA}; bins check = {R_CHECK}; bins parity = {R_PARITY}; bins fold = {R_FOLD};
    }
    x_err_weight: cross cp_weight, cp_region;
  endgroup

  cg_inj_fault  cov_inj_fault = new;
  cg_err_weight cov_err_weight = new;

  function automatic void cov_weight(input logic [STORED_W-1:0] m, input logic [FOLD_W-1:0] f);
    int w;
    w = $countones(m) + $countones(f);
    if (|m[DATA_W-1:0]) cov_err_weight.sample(w, R_DATA);
    if (|m[STORED_W-2:DATA_W]) cov_err_weight.sample(w, R_CHECK);
    if (m[STORED_W-1]) cov_err_weight.sample(w, R_PARITY);
    if (|f) cov_err_weight.sample(w, R_FOLD);
  endfunction

  // a firing in the cycle right after a firing of the same kind
  covergroup cg_inj_back_to_back with function sample (int kind);
    cp_kind: coverpoint kind {bins stored = {K_STORED}; bins read_return = {K_RETURN}; bins address = {K_ADDR};}
  endgroup

  cg_inj_back_to_back cov_back_to_back = new;
  logic [2:0] cov_fire_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) cov_fire_q <= '0;
    else cov_fire_q <= {fire_addr, fire_return && ctrl_kind == K_RETURN, fire_stored};
  end

  always @(posedge clk) begin
    if (rst_n && cov_on) begin
      int target;
      int trigger;
      target  = (ctrl_match_mask == {FOLD_W{1'b1}}) ? T_WORD_MASK : T_WIDE_MASK;
      target  = target + (ctrl_lfsr ? 1 : 0);
      trigger = (ctrl_every ? G_EVERY_FIRST : G_ONCE_FIRST) + (ctrl_nth > 1 ? 1 : 0);
      if (fire_stored) cov_inj_fault.sample(K_STORED, target, trigger);
      if (fire_return && ctrl_kind == K_RETURN) cov_inj_fault.sample(K_RETURN, target, trigger);
      if (fire_addr) cov_inj_fault.sample(K_ADDR, target, trigger);
      if (fire_stored && cov_fire_q[0]) cov_back_to_back.sample(K_STORED);
      if (fire_return && ctrl_kind == K_RETURN && cov_fire_q[1])
        cov_back_to_back.sample(K_RETURN);
      if (fire_addr && cov_fire_q[2]) cov_back_to_back.sample(K_ADDR);
      if (inj_valid && inj_ready) cov_weight(inj_mask, '0);
      if (fire_return) cov_weight(mask, fold_mask);
    end
  end

  // nothing fires while locked or with the strap low
  a_fire_unlocked :
  assert property (@(posedge clk) disable iff (!rst_n)
      fire_stored || fire_return || fire_addr |-> unlocked && inj_strap);
  a_flip_unlocked :
  assert property (@(posedge clk) disable iff (!rst_n) |bk_addr_flip_en |-> $past(
      unlocked && inj_strap
  ));
  a_stored_unlocked :
  assert property (@(posedge clk) disable iff (!rst_n) inj_valid |-> unlocked && inj_strap);
  a_lane_unlocked :
  assert property (@(posedge clk) disable iff (!rst_n) |ln_flip_en |-> unlocked && $past(
      unlocked && inj_strap
  ));

  // a firing needs the unit armed, with no stored fault waiting and no draw running, also in
  // the cycle after a bank input firing, whose bookkeeping lands a cycle late
  a_fire_gate :
  assert property (@(posedge clk) disable iff (!rst_n)
      fire_stored || fire_return || fire_addr |-> armed && !waiting && !drawing);

  // an address fault is applied at its bank's macro in the cycle after it fires
  a_flip_fire :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 |bk_addr_flip_en == $past(fire_addr));

  // a stored fault waits from the second cycle after its firing, unless the unit locks
  a_stored_late :
  assert property (@(posedge clk) disable iff (!rst_n) fire_stored |=> !inj_valid);
  a_stored_raise :
  assert property (@(posedge clk) disable iff (!rst_n)
      fire_stored ##1 unlocked |=> inj_valid || !(unlocked && inj_strap));
  a_stored_wait :
  assert property (@(posedge clk) disable iff (!rst_n) fire_stored |=> waiting || !unlocked);

  // a waiting stored fault holds until taken, unless the unit locks
  a_valid_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      inj_valid && !inj_ready |=> inj_valid || !inj_strap || !unlocked);
  a_payload_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      inj_valid && !inj_ready |=> !inj_valid || $stable(
      {inj_word, inj_mask}
  ));

  // one fault a cycle, at one bank or lane
  a_one_fire :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {fire_stored, fire_return, fire_addr}
  ));
  a_one_applied :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {inj_valid && inj_ready, |ln_flip_en, |bk_addr_flip_en}
  ));
  a_one_bank :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(bk_addr_flip_en));
  a_one_lane :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(ln_flip_en));
  // A read-return fault flips both decoder copies of a port lane, a self-test the checker copy
  // alone, of a port lane or, when selected, the engine's or the scrubber's lane. The kind that
  // fired is the one of the cycle before the lane enable.
  a_port_lanes :
  assert property (@(posedge clk) disable iff (!rst_n)
      ln_flip_en[LANES-1:PORTS] != '0 |-> $past(ctrl_kind) == K_SELF);
  for (genvar gl = 0; gl < LANES; gl++) begin : g_lane_copy
    a_lane_copies :
    assert property (@(posedge clk) disable iff (!rst_n)
        ln_flip_rep[gl*FLIP_REP+:FLIP_REP] ==
        {FLIP_REP{ln_flip_en[gl] && $past(ctrl_kind) == K_RETURN}});
    a_lane_checker_copies :
    assert property (@(posedge clk) disable iff (!rst_n)
                     ln_chk_rep[gl*FLIP_REP+:FLIP_REP] == {FLIP_REP{ln_flip_en[gl]}});
    c_lane_self_test :
    cover property (@(posedge clk) disable iff (!rst_n)
                    ln_flip_en[gl] && $past(ctrl_kind) == K_SELF);
  end

  // the drawn masks: the drawn count of bits inside the region, none outside
  int unsigned chk_size;
  int unsigned chk_base;
  int unsigned chk_want;
  int unsigned chk_in;
  int unsigned chk_out;
  logic [2:0] chk_region;
  logic chk_fold;
  logic chk_spoiled;
  logic chk_was_drawing;
  logic chk_end;

  always_comb begin
    chk_region = (ctrl_region > 3'd4) ? 3'd0 : ctrl_region;
    chk_fold   = chk_region == 3'd4;
    case (chk_region)
      3'd1: begin
        chk_base = 0;
        chk_size = DATA_W;
      end
      3'd2: begin
        chk_base = DATA_W;
        chk_size = CHECK_W;
      end
      3'd3: begin
        chk_base = DATA_W + CHECK_W;
        chk_size = 1;
      end
      3'd4: begin
        chk_base = 0;
        chk_size = FOLD_W;
      end
      default: begin
        chk_base = 0;
        chk_size = STORED_W;
      end
    endcase
    chk_want = (ctrl_bits == 0) ? 1 : ctrl_bits;
    if (chk_want > ECC_T + 1) chk_want = ECC_T + 1;
    if (chk_want > chk_size) chk_want = chk_size;
    chk_in  = 0;
    chk_out = 0;
    for (int i = 0; i < STORED_W; i++) begin
      if (mask[i] && !chk_fold && i >= chk_base && i < chk_base + chk_size) chk_in++;
      else if (mask[i]) chk_out++;
    end
    for (int i = 0; i < FOLD_W; i++) begin
      if (fold_mask[i] && chk_fold) chk_in++;
      else if (fold_mask[i]) chk_out++;
    end
  end

  // a register write during the draw leaves the masks to software
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_spoiled <= 1'b0;
      chk_was_drawing <= 1'b0;
    end else begin
      if (draw_start) chk_spoiled <= 1'b0;
      else if (drawing && wr_en && wr_addr != IJ_KEY) chk_spoiled <= 1'b1;
      chk_was_drawing <= drawing;
    end
  end

  assign chk_end = chk_was_drawing && !drawing;

  a_draw_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_end && !chk_spoiled |-> chk_in == chk_want && chk_out == 0);
  a_draw_runs :
  assert property (@(posedge clk) disable iff (!rst_n) draw_start |=> drawing);

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {unlocked, inj_valid, ln_flip_en, bk_addr_flip_en, drawing}
  ));
  a_payload_known :
  assert property (@(posedge clk) disable iff (!rst_n) inj_valid |-> !$isunknown(
      {inj_word, inj_mask}
  ));

endmodule

bind sk_inject sk_inject_chk #(
    .DATA_W(DATA_W),
    .ECC_T (ECC_T),
    .GF_M  (GF_M),
    .BANKS (BANKS),
    .ROWS  (ROWS),
    .PORTS (PORTS),
    .ID_W  (ID_W),
    .ADDR_W(ADDR_W)
) u_inject_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .inj_strap      (inj_strap),
    .unlocked       (ij_unlocked_q),
    .armed          (ij_armed_eff),
    .waiting        (ij_pend_eff),
    .wr_en          (ij_wr_en),
    .wr_addr        (ij_wr_addr),
    .fire_stored    (ij_st_fire),
    .fire_return    (ij_rr_fire),
    .fire_addr      (ij_ad_fire),
    .inj_valid      (inj_valid),
    .inj_ready      (inj_ready),
    .inj_word       (inj_word),
    .inj_mask       (inj_mask),
    .ln_flip_en     (ln_flip_en),
    .ln_flip_rep    (ln_flip_rep),
    .ln_chk_rep     (ln_chk_rep),
    .bk_addr_flip_en(bk_addr_flip_en),
    .drawing        (ij_drawing_eff),
    .draw_start     (ij_draw_start || ij_lt_draw_d),
    .ctrl_bits      (ij_bits_q),
    .ctrl_region    (ij_region_q),
    .mask           (ij_mask_eff),
    .fold_mask      (ij_fold_eff),
    .ctrl_kind      (ij_kind_q),
    .ctrl_every     (ij_every_q),
    .ctrl_lfsr      (ij_lfsr_q),
    .ctrl_nth       (ij_nth_q),
    .ctrl_match_mask(ij_mmask_q)
);
