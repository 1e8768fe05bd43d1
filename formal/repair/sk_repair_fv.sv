module sk_repair_fv #(
    parameter DATA_W     = 16,
    parameter ECC_T      = 2,
    parameter GF_M       = 5,
    parameter BANKS      = 2,
    parameter ROWS       = 8,
    parameter PORTS      = 1,
    parameter ID_W       = 2,
    parameter ADDR_W     = 32,
    parameter SPARE_ROWS = 2
) (
    clk,
    rst_n,
    rq_valid,
    rq_fold,
    cmd_valid,
    cmd_fold,
    cfg_repair_auto,
    ij_unlocked,
    bank_run,
    rp_ready,
    rp_done_valid,
    rp_done_outcome,
    rs_dropped_clr,
    bk_map_valid,
    bk_map_row,
    bk_map_par
);

  `include "sk_params.vh"
  `include "sk_hash.vh"
  `include "sk_spare.vh"

  localparam REQ_N = LANES + 1;
  localparam REQ_CMD = LANES;
  localparam MARK_N = LANES + 2;
  localparam PEND_N = REPAIR_PEND_N;
  localparam USED_W = 4;

  input logic clk;
  input logic rst_n;
  input logic [LANES-1:0] rq_valid;
  input logic [LANES*FOLD_W-1:0] rq_fold;
  input logic cmd_valid;
  input logic [RP_FOLD_W-1:0] cmd_fold;
  input logic cfg_repair_auto;
  input logic ij_unlocked;
  input logic [BANKS-1:0] bank_run;
  input logic rp_ready;
  input logic rp_done_valid;
  input logic [RP_OUT_W-1:0] rp_done_outcome;
  input logic rs_dropped_clr;
  input logic [MAP_N-1:0] bk_map_valid;
  input logic [MAP_N*ROW_W-1:0] bk_map_row;
  input logic [MAP_N-1:0] bk_map_par;

  logic rp_valid;
  logic [WORD_W-1:0] rp_word;
  logic [BANK_W-1:0] rp_bank;
  logic [TAG_SPARE_W-1:0] rp_spare;
  logic [BANKS-1:0] rp_bank_pend;
  logic [MARK_N-1:0] mk_valid;
  logic [MARK_N*FOLD_W-1:0] mk_fold;
  logic [MARK_N-1:0] mk_repaired;
  logic rs_refused;
  logic rs_valid;
  logic [RP_CODE_W-1:0] rs_code;
  logic rs_trigger;
  logic [FOLD_W-1:0] rs_fold;
  logic rs_busy;
  logic [3:0] rs_pend_n;
  logic rs_inflight;
  logic [15:0] rs_dropped;
  logic [BANKS*USED_W-1:0] rs_spares_used;
  logic [MAP_N-1:0] rs_map_valid;
  logic [MAP_N*ROW_W-1:0] rs_map_row;
  logic [MAP_N-1:0] rs_map_par;

  sk_repair #(
      .DATA_W    (DATA_W),
      .ECC_T     (ECC_T),
      .GF_M      (GF_M),
      .BANKS     (BANKS),
      .ROWS      (ROWS),
      .PORTS     (PORTS),
      .ID_W      (ID_W),
      .ADDR_W    (ADDR_W),
      .SPARE_ROWS(SPARE_ROWS)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .rq_valid       (rq_valid),
      .rq_fold        (rq_fold),
      .cmd_valid      (cmd_valid),
      .cmd_fold       (cmd_fold),
      .cfg_repair_auto(cfg_repair_auto),
      .ij_unlocked    (ij_unlocked),
      .bank_run       (bank_run),
      .rp_valid       (rp_valid),
      .rp_ready       (rp_ready),
      .rp_word        (rp_word),
      .rp_bank        (rp_bank),
      .rp_spare       (rp_spare),
      .rp_done_valid  (rp_done_valid),
      .rp_done_outcome(rp_done_outcome),
      .rp_bank_pend   (rp_bank_pend),
      .mk_valid       (mk_valid),
      .mk_fold        (mk_fold),
      .mk_repaired    (mk_repaired),
      .rs_refused     (rs_refused),
      .rs_valid       (rs_valid),
      .rs_code        (rs_code),
      .rs_trigger     (rs_trigger),
      .rs_fold        (rs_fold),
      .rs_busy        (rs_busy),
      .rs_pend_n      (rs_pend_n),
      .rs_inflight    (rs_inflight),
      .rs_dropped     (rs_dropped),
      .rs_dropped_clr (rs_dropped_clr),
      .rs_spares_used (rs_spares_used),
      .bk_map_valid   (bk_map_valid),
      .bk_map_row     (bk_map_row),
      .bk_map_par     (bk_map_par),
      .rs_map_valid   (rs_map_valid),
      .rs_map_row     (rs_map_row),
      .rs_map_par     (rs_map_par)
  );

  // reset in the first cycle only
  logic fv_init_q;
  logic fv_live_q;

  initial fv_init_q = 1'b1;
  initial fv_live_q = 1'b0;

  always_ff @(posedge clk) begin
    fv_init_q <= 1'b0;
    fv_live_q <= rst_n;
  end

  always_comb begin
    if (fv_init_q) begin
      assume (!rst_n);
    end else begin
      assume (rst_n);
    end
  end

  // The intake holds what it took until the repair retires, and retires only a repair it
  // holds. Everything else is free, including several lanes with one address in a cycle.
  wire  take = rp_valid && rp_ready;
  logic env_held_q;

  always_ff @(posedge clk) begin
    if (!rst_n) env_held_q <= 1'b0;
    else env_held_q <= (env_held_q && !rp_done_valid) || take;
  end

  always_comb begin
    if (rp_done_valid) assume (env_held_q && fv_live_q);
  end

  // spares and addresses handed to the intake since reset
  logic [MAP_N-1:0] given_q;
  logic [BANKS*ROWS-1:0] sent_q;
  wire [ROW_W-1:0] offer_row = sk_row_of(rp_word);
  wire [FOLD_W-1:0] take_fold = {offer_row, rp_bank};
  wire [31:0] take_spare = rp_bank * SPARE_ROWS + rp_spare;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      given_q <= '0;
      sent_q  <= '0;
    end else if (take) begin
      given_q[take_spare] <= 1'b1;
      sent_q[take_fold]   <= 1'b1;
    end
  end

  // the unit's state
  wire [PEND_N-1:0] pend_valid = u_dut.pend_valid_q;
  wire [PEND_N*BANK_W-1:0] pend_bank = u_dut.pend_bank_q;
  wire [PEND_N*ROW_W-1:0] pend_row = u_dut.pend_row_q;
  wire [PEND_N*SPARE_W-1:0] pend_spare = u_dut.pend_spare_q;
  wire inflight = u_dut.inflight_valid_q;
  wire [BANK_W-1:0] inflight_bank = u_dut.inflight_bank_q;
  wire [ROW_W-1:0] inflight_row = u_dut.inflight_row_q;
  wire [SPARE_W-1:0] inflight_spare = u_dut.inflight_spare_q;
  wire [MAP_N-1:0] rec_used = u_dut.rec_used_q;
  wire [MAP_N-1:0] rec_inst = u_dut.rec_installed_q;
  wire [MAP_N*ROW_W-1:0] rec_row = u_dut.rec_row_q;
  wire [REQ_N-1:0] ck_accept = u_dut.ck_accept;
  wire [REQ_N*SPARE_W-1:0] ck_spare = u_dut.ck_spare;
  wire [REQ_N*FOLD_W-1:0] ck_fold = u_dut.rq_fold_r2;
  wire [REQ_N*RP_CODE_W-1:0] ck_code = u_dut.ck_code;
  wire [REQ_N-1:0] ck_valid = u_dut.rq_valid_r2;

  // Accepts fill the free slots in slot order, so the k-th accept of a cycle takes the k-th free
  // slot.
  logic [REQ_N*REPAIR_PEND_W-1:0] acc_slot;
  logic [REQ_N-1:0] acc_slot_ok;

  always_comb begin
    int k;
    k = 0;
    for (int i = 0; i < REQ_N; i++) begin
      int n;
      n = 0;
      acc_slot[i*REPAIR_PEND_W+:REPAIR_PEND_W] = '0;
      acc_slot_ok[i] = 1'b0;
      for (int e = 0; e < PEND_N; e++) begin
        if (!pend_valid[e]) begin
          if (n == k) begin
            acc_slot[i*REPAIR_PEND_W+:REPAIR_PEND_W] = REPAIR_PEND_W'(e);
            acc_slot_ok[i] = 1'b1;
          end
          n++;
        end
      end
      if (ck_accept[i]) k++;
    end
  end

  // Requests followed from the inputs to their check in r2 and their marks a cycle later, the
  // addresses installed since reset, and the address the intake holds
  wire [REQ_N-1:0] req_valid_in = {cmd_valid, rq_valid & {LANES{cfg_repair_auto && !ij_unlocked}}};
  logic [REQ_N-1:0] req_valid_r1;
  logic [REQ_N-1:0] req_valid_r2;
  logic [REQ_N-1:0] req_valid_mk;
  logic [REQ_N*FOLD_W-1:0] req_fold_r1;
  logic [REQ_N*FOLD_W-1:0] req_fold_r2;
  logic [REQ_N*FOLD_W-1:0] req_fold_mk;
  logic req_out_r1;
  logic req_out_r2;
  logic req_out_mk;
  logic [REQ_N-1:0] req_inst_r2;
  logic [REQ_N-1:0] req_inst_mk;
  logic [REQ_N*RP_CODE_W-1:0] req_code_mk;
  logic [BANKS*ROWS-1:0] inst_q;
  logic [FOLD_W-1:0] held_fold_q;
  logic retire_mk;
  logic [FOLD_W-1:0] retire_fold_mk;

  // an address retiring in the check cycle is installed there
  always_comb begin
    for (int i = 0; i < REQ_N; i++) begin
      req_inst_r2[i] = inst_q[req_fold_r2[i*FOLD_W+:FOLD_W]] ||
          (rp_done_valid && held_fold_q == req_fold_r2[i*FOLD_W+:FOLD_W]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_valid_r1 <= '0;
      req_valid_r2 <= '0;
      req_valid_mk <= '0;
      inst_q       <= '0;
      retire_mk    <= 1'b0;
    end else begin
      req_valid_r1 <= req_valid_in;
      req_valid_r2 <= req_valid_r1;
      req_valid_mk <= req_valid_r2;
      if (take) held_fold_q <= take_fold;
      if (rp_done_valid) inst_q[held_fold_q] <= 1'b1;
      retire_mk <= rp_done_valid;
    end
    req_fold_r1 <= {cmd_fold[FOLD_W-1:0], rq_fold};
    req_fold_r2 <= req_fold_r1;
    req_fold_mk <= req_fold_r2;
    req_out_r1 <= |(cmd_fold >> FOLD_W);
    req_out_r2 <= req_out_r1;
    req_out_mk <= req_out_r2;
    req_inst_mk <= req_inst_r2;
    req_code_mk <= ck_code;
    retire_fold_mk <= held_fold_q;
  end

  // installed addresses as the unit records them
  logic [BANKS*ROWS-1:0] rec_fold_inst;

  always_comb begin
    rec_fold_inst = '0;
    for (int m = 0; m < MAP_N; m++) begin
      if (rec_inst[m]) rec_fold_inst[{rec_row[m*ROW_W+:ROW_W], BANK_W'(m / SPARE_ROWS)}] = 1'b1;
    end
  end

  // holders of each spare (pending entries and the repair in flight), and spares in use per bank
  logic [MAP_N*4-1:0] held_n;
  logic [BANKS-1:0] pend_banks;
  logic [BANKS*4-1:0] used_n;

  always_comb begin
    held_n = '0;
    pend_banks = '0;
    for (int e = 0; e < PEND_N; e++) begin
      if (pend_valid[e]) begin
        int m;
        m = pend_bank[e*BANK_W+:BANK_W] * SPARE_ROWS + pend_spare[e*SPARE_W+:SPARE_W];
        held_n[m*4+:4] += 4'd1;
        pend_banks[pend_bank[e*BANK_W+:BANK_W]] = 1'b1;
      end
    end
    if (inflight) begin
      held_n[(inflight_bank*SPARE_ROWS+inflight_spare)*4+:4] += 4'd1;
      pend_banks[inflight_bank] = 1'b1;
    end
    for (int b = 0; b < BANKS; b++) begin
      used_n[b*4+:4] = '0;
      for (int s = 0; s < SPARE_ROWS; s++) begin
        used_n[b*4+:4] += 4'(rec_inst[b*SPARE_ROWS+s]) + held_n[(b*SPARE_ROWS+s)*4+:4];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n && fv_live_q) begin
      // no spare given out twice: the intake gets each spare once, every reserved spare has
      // exactly one holder and an installed one none, and an accept takes an unused spare
      // that no other accept of its cycle takes
      if (take) a_spare_once : assert (!given_q[take_spare] && rp_spare < SPARE_ROWS);
      for (int m = 0; m < MAP_N; m++) begin
        assert (held_n[m*4+:4] == ((rec_used[m] && !rec_inst[m]) ? 4'd1 : 4'd0));
        assert (!rec_inst[m] || rec_used[m]);
      end
      for (int i = 0; i < REQ_N; i++) begin
        if (ck_accept[i]) begin
          assert (ck_spare[i*SPARE_W+:SPARE_W] < SPARE_ROWS &&
              !rec_used[ck_fold[i*FOLD_W+:BANK_W]*SPARE_ROWS+ck_spare[i*SPARE_W+:SPARE_W]]);
          // the slot write, made from the fit counts, lands in the accept's free slot
          assert (acc_slot_ok[i]);
          assert (u_dut.pend_new[acc_slot[i*REPAIR_PEND_W+:REPAIR_PEND_W]] &&
              u_dut.pend_row_d[acc_slot[i*REPAIR_PEND_W+:REPAIR_PEND_W]*ROW_W+:ROW_W] ==
              ck_fold[i*FOLD_W+BANK_W+:ROW_W] &&
              u_dut.pend_bank_d[acc_slot[i*REPAIR_PEND_W+:REPAIR_PEND_W]*BANK_W+:BANK_W] ==
              ck_fold[i*FOLD_W+:BANK_W] &&
              u_dut.pend_spare_d[acc_slot[i*REPAIR_PEND_W+:REPAIR_PEND_W]*SPARE_W+:SPARE_W] ==
              ck_spare[i*SPARE_W+:SPARE_W] &&
              u_dut.pend_trigger_d[acc_slot[i*REPAIR_PEND_W+:REPAIR_PEND_W]] == (i == REQ_CMD));
          for (int j = i + 1; j < REQ_N; j++) begin
            if (ck_accept[j] && ck_fold[i*FOLD_W+:BANK_W] == ck_fold[j*FOLD_W+:BANK_W])
              assert (ck_spare[i*SPARE_W+:SPARE_W] != ck_spare[j*SPARE_W+:SPARE_W]);
          end
        end
      end

      // no address queued twice: pending entries and the repair in flight hold distinct
      // addresses, none of them installed, no row is installed twice in a bank, and the
      // intake gets each address once
      if (take) a_addr_once : assert (!sent_q[take_fold]);
      for (int e = 0; e < PEND_N; e++) begin
        if (pend_valid[e]) begin
          for (int f = e + 1; f < PEND_N; f++) begin
            if (pend_valid[f])
              assert ({pend_row[e*ROW_W+:ROW_W], pend_bank[e*BANK_W+:BANK_W]} !=
                  {pend_row[f*ROW_W+:ROW_W], pend_bank[f*BANK_W+:BANK_W]});
          end
          if (inflight)
            assert ({pend_row[e*ROW_W+:ROW_W], pend_bank[e*BANK_W+:BANK_W]} !=
                {inflight_row, inflight_bank});
          for (int s = 0; s < SPARE_ROWS; s++) begin
            assert (!(rec_inst[pend_bank[e*BANK_W+:BANK_W]*SPARE_ROWS+s] &&
                rec_row[(pend_bank[e*BANK_W+:BANK_W]*SPARE_ROWS+s)*ROW_W+:ROW_W] ==
                pend_row[e*ROW_W+:ROW_W]));
          end
        end
      end
      for (int s = 0; s < SPARE_ROWS; s++) begin
        if (inflight)
          assert (!(rec_inst[inflight_bank*SPARE_ROWS+s] &&
              rec_row[(inflight_bank*SPARE_ROWS+s)*ROW_W+:ROW_W] == inflight_row));
      end
      for (int b = 0; b < BANKS; b++) begin
        for (int s = 0; s < SPARE_ROWS; s++) begin
          for (int t = s + 1; t < SPARE_ROWS; t++) begin
            assert (!(rec_inst[b*SPARE_ROWS+s] && rec_inst[b*SPARE_ROWS+t] &&
                rec_row[(b*SPARE_ROWS+s)*ROW_W+:ROW_W] == rec_row[(b*SPARE_ROWS+t)*ROW_W+:ROW_W]));
          end
        end
      end

      // spares used never above SPARE_ROWS: the installed spares of a bank and those held by
      // its pending repairs and the one in flight, as counted for the registers
      for (int b = 0; b < BANKS; b++) begin
        assert (used_n[b*4+:4] <= SPARE_ROWS);
        assert (rs_spares_used[b*USED_W+:USED_W] == used_n[b*4+:4]);
      end
      a_pend_count : assert (rs_pend_n == $countones(pend_valid) && rs_pend_n <= PEND_N);
      a_pend_new :
      assert ($countones(u_dut.pend_new) == $countones(ck_accept) &&
          (u_dut.pend_new & pend_valid) == '0);

      // at most one repair in flight: nothing is offered while the intake holds one
      a_one_inflight : assert (!(rp_valid && env_held_q));
      a_inflight_held : assert (inflight == env_held_q && rs_inflight == inflight);

      // the offer: a running bank, the word of a pending address, and the bank's wait flag
      if (rp_valid) begin
        a_offer_run : assert (bank_run[rp_bank]);
        a_offer_hash : assert (sk_bank_of(rp_word) == rp_bank);
        a_offer_pend :
        assert (pend_valid[u_dut.offer_idx_q] &&
            pend_row[u_dut.offer_idx_q*ROW_W+:ROW_W] == offer_row &&
            pend_bank[u_dut.offer_idx_q*BANK_W+:BANK_W] == rp_bank &&
            pend_spare[u_dut.offer_idx_q*SPARE_W+:SPARE_W] == rp_spare);
      end
      a_bank_pend : assert (rp_bank_pend == pend_banks);

      // the record holds the addresses retired since reset, and the checks see them installed
      a_rec_inst : assert (rec_fold_inst == inst_q);
      a_req_r2 : assert (ck_valid == req_valid_r2);
      for (int i = 0; i < REQ_N; i++) begin
        if (ck_valid[i]) begin
          assert (ck_fold[i*FOLD_W+:FOLD_W] == req_fold_r2[i*FOLD_W+:FOLD_W]);
          if (!(i == REQ_CMD && req_out_r2)) assert (u_dut.ck_installed[i] == req_inst_r2[i]);
        end
      end

      // List marks: the retirement marks its address repaired, and a request is marked for
      // codes 5 (repaired) and 7 (refused) alone, with its address. Both are refusals of the
      // request, and an installed address is marked repaired.
      a_mark_retire :
      assert (mk_valid[0] == retire_mk &&
          (!mk_valid[0] || (mk_repaired[0] && mk_fold[0+:FOLD_W] == retire_fold_mk)));
      for (int i = 0; i < REQ_N; i++) begin
        assert (mk_valid[i+1] == (req_valid_mk[i] &&
            (req_code_mk[i*RP_CODE_W+:RP_CODE_W] == RP_INSTALLED ||
             req_code_mk[i*RP_CODE_W+:RP_CODE_W] == RP_NO_SPARE)));
        if (mk_valid[i+1]) begin
          assert (mk_repaired[i+1] == (req_code_mk[i*RP_CODE_W+:RP_CODE_W] == RP_INSTALLED));
          assert (mk_fold[(i+1)*FOLD_W+:FOLD_W] == req_fold_mk[i*FOLD_W+:FOLD_W]);
          assert (rs_refused);
          if (mk_repaired[i+1]) assert (req_inst_mk[i]);
        end
        if (req_valid_mk[i] && !(i == REQ_CMD && req_out_mk) && req_inst_mk[i])
          assert (mk_valid[i+1] && mk_repaired[i+1]);
      end
    end
  end

  // The checks redone from the ports alone. A request presented in cycle X is checked in
  // X + 2 (stage r2 of the pipeline above) and its result and marks are seen from X + 3. A check
  // in the cycle of a retirement sees the retiring address installed. Spares are never freed
  // before a reset, so the spares used in a bank are its accepts since reset, and an accept
  // takes the spare numbered by that count.
  localparam ADDR_N = BANKS * ROWS;

  wire rp_out_ok = rp_done_outcome == RP_OUT_CLEAN || rp_done_outcome == RP_OUT_CORR ||
      rp_done_outcome == RP_OUT_POISON;

  always_comb begin
    if (rp_done_valid) assume (rp_out_ok);
  end

  logic [ADDR_N-1:0] sh_acc_q;
  logic [ADDR_N-1:0] sh_trig_q;
  logic [ADDR_N*SPARE_W-1:0] sh_spare_q;
  logic [BANKS*USED_W-1:0] sh_used_q;
  logic [3:0] sh_pend_q;
  logic sh_held_trig_q;
  logic sh_res_valid_q;
  logic [RP_CODE_W-1:0] sh_res_code_q;
  logic sh_res_trig_q;
  logic [FOLD_W-1:0] sh_res_fold_q;
  logic sh_refused_q;
  logic [REQ_N-1:0] sh_mark_q;
  logic [REQ_N-1:0] sh_mark_rep_q;

  logic [ADDR_N-1:0] sh_acc_d;
  logic [ADDR_N-1:0] sh_trig_d;
  logic [ADDR_N*SPARE_W-1:0] sh_spare_d;
  logic [BANKS*USED_W-1:0] sh_used_d;
  logic [3:0] sh_pend_d;
  logic [REQ_N-1:0] sh_accept;
  logic [REQ_N*SPARE_W-1:0] sh_acc_spare;
  logic [REQ_N*RP_CODE_W-1:0] sh_code;
  logic [REQ_N-1:0] sh_refuse;
  logic sh_res_valid_d;
  logic [RP_CODE_W-1:0] sh_res_code_d;
  logic sh_res_trig_d;
  logic [FOLD_W-1:0] sh_res_fold_d;
  logic [BANKS-1:0] sh_bank_work;

  // Requests of the cycle in check order, each after the ones before: an earlier accept of the
  // cycle makes its address queued and adds to its bank's spares and to the pending count.
  always_comb begin
    sh_accept    = '0;
    sh_acc_spare = '0;
    sh_code      = '0;
    sh_refuse    = '0;
    for (int i = 0; i < REQ_N; i++) begin
      logic [FOLD_W-1:0] a;
      logic installed;
      logic queued;
      logic [USED_W-1:0] used;
      logic [3:0] pend;
      a = req_fold_r2[i*FOLD_W+:FOLD_W];
      installed = inst_q[a] || (rp_done_valid && held_fold_q == a);
      queued = sh_acc_q[a];
      used = sh_used_q[a[BANK_W-1:0]*USED_W+:USED_W];
      pend = sh_pend_q;
      for (int j = 0; j < i; j++) begin
        if (sh_accept[j] && req_fold_r2[j*FOLD_W+:FOLD_W] == a) queued = 1'b1;
        if (sh_accept[j] && req_fold_r2[j*FOLD_W+:BANK_W] == a[BANK_W-1:0]) used = used + 1'b1;
        if (sh_accept[j]) pend = pend + 1'b1;
      end
      if (req_valid_r2[i]) begin
        if (i == REQ_CMD && req_out_r2) begin
          sh_code[i*RP_CODE_W+:RP_CODE_W] = RP_OUTSIDE;
          sh_refuse[i] = 1'b1;
        end else if (installed) begin
          sh_code[i*RP_CODE_W+:RP_CODE_W] = RP_INSTALLED;
          sh_refuse[i] = 1'b1;
        end else if (queued) begin
          if (i == REQ_CMD) begin
            sh_code[i*RP_CODE_W+:RP_CODE_W] = RP_QUEUED;
            sh_refuse[i] = 1'b1;
          end
        end else if (used >= SPARE_ROWS) begin
          sh_code[i*RP_CODE_W+:RP_CODE_W] = RP_NO_SPARE;
          sh_refuse[i] = 1'b1;
        end else if (pend >= PEND_N) begin
          if (i == REQ_CMD) begin
            sh_code[i*RP_CODE_W+:RP_CODE_W] = RP_FULL;
            sh_refuse[i] = 1'b1;
          end
        end else begin
          sh_accept[i] = 1'b1;
          sh_acc_spare[i*SPARE_W+:SPARE_W] = SPARE_W'(used);
        end
      end
    end

    // the state after the accepts
    sh_acc_d   = sh_acc_q;
    sh_trig_d  = sh_trig_q;
    sh_spare_d = sh_spare_q;
    for (int a = 0; a < ADDR_N; a++) begin
      for (int i = 0; i < REQ_N; i++) begin
        if (sh_accept[i] && req_fold_r2[i*FOLD_W+:FOLD_W] == FOLD_W'(a)) begin
          sh_acc_d[a] = 1'b1;
          sh_trig_d[a] = i == REQ_CMD;
          sh_spare_d[a*SPARE_W+:SPARE_W] = sh_acc_spare[i*SPARE_W+:SPARE_W];
        end
      end
    end
    sh_used_d = sh_used_q;
    for (int b = 0; b < BANKS; b++) begin
      for (int i = 0; i < REQ_N; i++) begin
        if (sh_accept[i] && req_fold_r2[i*FOLD_W+:BANK_W] == BANK_W'(b))
          sh_used_d[b*USED_W+:USED_W] = sh_used_d[b*USED_W+:USED_W] + 1'b1;
      end
    end
    sh_pend_d = sh_pend_q + 4'($countones(sh_accept));

    // the retirement is recorded first, then the refusals, and the last one stays
    sh_res_valid_d = sh_res_valid_q;
    sh_res_code_d  = sh_res_code_q;
    sh_res_trig_d  = sh_res_trig_q;
    sh_res_fold_d  = sh_res_fold_q;
    if (rp_done_valid) begin
      sh_res_valid_d = 1'b1;
      sh_res_code_d  = RP_COPIED + RP_CODE_W'(rp_done_outcome);
      sh_res_trig_d  = sh_held_trig_q;
      sh_res_fold_d  = held_fold_q;
    end
    for (int i = 0; i < REQ_N; i++) begin
      if (sh_refuse[i]) begin
        sh_res_valid_d = 1'b1;
        sh_res_code_d  = sh_code[i*RP_CODE_W+:RP_CODE_W];
        sh_res_trig_d  = i == REQ_CMD;
        sh_res_fold_d  = req_fold_r2[i*FOLD_W+:FOLD_W];
      end
    end

    // banks with an accepted repair not yet retired
    sh_bank_work = '0;
    for (int a = 0; a < ADDR_N; a++) begin
      if (sh_acc_q[a] && !inst_q[a]) sh_bank_work[a%BANKS] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sh_acc_q       <= '0;
      sh_trig_q      <= '0;
      sh_spare_q     <= '0;
      sh_used_q      <= '0;
      sh_pend_q      <= '0;
      sh_held_trig_q <= 1'b0;
      sh_res_valid_q <= 1'b0;
      sh_res_code_q  <= RP_NONE;
      sh_res_trig_q  <= 1'b0;
      sh_res_fold_q  <= '0;
      sh_refused_q   <= 1'b0;
      sh_mark_q      <= '0;
      sh_mark_rep_q  <= '0;
    end else begin
      sh_acc_q       <= sh_acc_d;
      sh_trig_q      <= sh_trig_d;
      sh_spare_q     <= sh_spare_d;
      sh_used_q      <= sh_used_d;
      sh_pend_q      <= sh_pend_d - 4'(take);
      if (take) sh_held_trig_q <= sh_trig_q[take_fold];
      sh_res_valid_q <= sh_res_valid_d;
      sh_res_code_q  <= sh_res_code_d;
      sh_res_trig_q  <= sh_res_trig_d;
      sh_res_fold_q  <= sh_res_fold_d;
      sh_refused_q   <= |sh_refuse;
      for (int i = 0; i < REQ_N; i++) begin
        sh_mark_q[i] <= sh_refuse[i] && (sh_code[i*RP_CODE_W+:RP_CODE_W] == RP_INSTALLED ||
            sh_code[i*RP_CODE_W+:RP_CODE_W] == RP_NO_SPARE);
        sh_mark_rep_q[i] <= sh_code[i*RP_CODE_W+:RP_CODE_W] == RP_INSTALLED;
      end
    end
  end

`ifdef FV_SHADOW
  always_ff @(posedge clk) begin
    if (rst_n && fv_live_q) begin
      // REPAIR_RESULT, REPAIR_ADDR and the refusal status as the checks give them
      a_res_valid : assert (rs_valid == sh_res_valid_q);
      a_res_code : assert (rs_code == sh_res_code_q);
      a_res_trigger : assert (rs_trigger == sh_res_trig_q);
      a_res_fold : assert (rs_fold == sh_res_fold_q);
      a_res_refused : assert (rs_refused == sh_refused_q);

      // list marks of the requests by the shadow's code
      for (int i = 0; i < REQ_N; i++) begin
        assert (mk_valid[i+1] == sh_mark_q[i]);
        if (sh_mark_q[i])
          assert (mk_repaired[i+1] == sh_mark_rep_q[i] &&
              mk_fold[(i+1)*FOLD_W+:FOLD_W] == req_fold_mk[i*FOLD_W+:FOLD_W]);
      end

      // counts, the offer and the banks with work against the shadow
      a_sh_pend : assert (rs_pend_n == sh_pend_q);
      a_sh_used : assert (rs_spares_used == sh_used_q);
      a_sh_bank_pend : assert (rp_bank_pend == sh_bank_work);
      if (take)
        a_sh_take :
        assert (sh_acc_q[take_fold] && !sent_q[take_fold] &&
            rp_spare == TAG_SPARE_W'(sh_spare_q[take_fold*SPARE_W+:SPARE_W]));
    end
  end
`endif

  // every result code at rs_valid, with both triggers where both can record it
  always_ff @(posedge clk) begin
    if (rst_n && fv_live_q) begin
      c_res_copied : cover (rs_valid && rs_code == RP_COPIED);
      c_res_corrected : cover (rs_valid && rs_code == RP_CORRECTED);
      c_res_poisoned : cover (rs_valid && rs_code == RP_POISONED && rs_trigger);
      c_res_outside : cover (rs_valid && rs_code == RP_OUTSIDE && rs_trigger);
      c_res_installed : cover (rs_valid && rs_code == RP_INSTALLED && rs_trigger);
      c_res_queued : cover (rs_valid && rs_code == RP_QUEUED && rs_trigger);
      c_res_no_spare : cover (rs_valid && rs_code == RP_NO_SPARE && rs_trigger);
      c_res_full : cover (rs_valid && rs_code == RP_FULL && rs_trigger);
      c_res_copied_auto : cover (rs_valid && rs_code == RP_COPIED && !rs_trigger);
    end
  end

  // reachability of every check outcome, a merge, a drop and a retirement
  always_ff @(posedge clk) begin
    if (rst_n && fv_live_q) begin
      c_outside : cover (rs_valid && rs_code == RP_OUTSIDE);
      c_installed : cover (rs_valid && rs_code == RP_INSTALLED && !rs_trigger);
      c_queued : cover (rs_valid && rs_code == RP_QUEUED);
      c_no_spare : cover (rs_valid && rs_code == RP_NO_SPARE && !rs_trigger);
      c_full : cover (rs_valid && rs_code == RP_FULL);
      c_poisoned : cover (rs_valid && rs_code == RP_POISONED);
      c_drop : cover (rs_dropped != '0);
      c_merge : cover (|u_dut.ck_merge[LANES-1:0]);
      c_pend_full : cover (rs_pend_n == PEND_N);
      c_two_acc : cover ($countones(ck_accept) > 1);
      c_mark_refused : cover (|(mk_valid[MARK_N-1:1] & ~mk_repaired[MARK_N-1:1]));
      c_mark_repaired : cover (|(mk_valid[MARK_N-1:1] & mk_repaired[MARK_N-1:1]));
    end
  end

endmodule
