// decoder comparison: faults forced into one decoder copy, self-test campaigns, and random traffic
// with injection campaigns

localparam logic [11:0] DF_REG_DEC_COUNT = 12'h240;
localparam logic [11:0] DF_REG_DEC_FIRST_ADDR = 12'h244;
localparam logic [11:0] DF_REG_DEC_FIRST_INFO = 12'h248;
localparam logic [11:0] DF_REG_DEC_LAST_ADDR = 12'h24c;
localparam logic [11:0] DF_REG_DEC_LAST_INFO = 12'h250;
localparam logic [11:0] DF_INJ_KEY = 12'h080;
localparam logic [11:0] DF_INJ_CTRL = 12'h084;
localparam logic [11:0] DF_INJ_MATCH = 12'h088;
localparam logic [11:0] DF_INJ_MATCH_MASK = 12'h08c;
localparam logic [11:0] DF_INJ_NTH = 12'h090;
localparam logic [11:0] DF_INJ_FOLD_FLIP = 12'h09c;
localparam logic [11:0] DF_INJ_MASK0 = 12'h0a0;
localparam logic [11:0] DF_INJ_STATUS = 12'h0c4;
localparam logic [11:0] DF_INJ_FIRED = 12'h0c8;
localparam logic [11:0] DF_INJ_LAST = 12'h0cc;
localparam logic [31:0] DF_KEY1 = 32'h494E4A31;
localparam logic [31:0] DF_KEY2 = 32'h494E4A32;
localparam int DF_KIND_STORED = 0;
localparam int DF_KIND_RETURN = 1;
localparam int DF_KIND_SELF = 3;
localparam int DF_CHECK_W = GF_M * ECC_T;
// STATUS.DEC_FAULT and ALARM bit of alarm_dec
localparam logic [31:0] DF_ST_DEC = 32'h100;
localparam logic [31:0] DF_AL_DEC = 32'h20;
// reading codes of a decoder-fault capture
localparam int DF_RD_PORT = 0;
localparam int DF_RD_ENGINE = 1;
localparam int DF_RD_REPAIR = 2;
localparam int DF_RD_PATROL = 3;
localparam int DF_RD_EXIT = 4;
// sources of an access in the tests below: ports 0 to PORTS - 1, then these
localparam int DF_SRC_PARTIAL = PORTS;
localparam int DF_SRC_WRITEBACK = PORTS + 1;
localparam int DF_SRC_STORED = PORTS + 2;
localparam int DF_SRC_REPAIR = PORTS + 3;
localparam int DF_SRC_PATROL = PORTS + 4;
localparam int DF_SRC_EXIT = PORTS + 5;
localparam int DF_SOURCES = PORTS + 6;
typedef logic [STORED_W-1:0] df_smask_t;
typedef logic [WORD_W-1:0] df_fmask_t;

class sk_tests_dec_force extends sk_tb_steps;

// ---------------------------------------------------------------------------------------------
// the model's view of the forced nets

// Every access of the lane whose word the primary reads clean is flagged at the fast point when
// clean is set, and every other access when other is set, at the fast point when other_fast is
// set and else at the slow exit.
task automatic df_rule(input int lane, input bit clean, input bit other, input bit other_fast);
  u_model.dec_lane_rule(lane, clean, other, other_fast);
endtask

// the lane's next access is flagged, at the fast point when it decodes clean
task automatic df_rule_once(input int lane);
  u_model.dec_lane_once(lane);
endtask

// the flags that a held net gives
task automatic df_rule_of(input int lane, input int net, input bit level);
  case (net)
    DF_IN_VALID: df_rule(lane, !level, !level, 0);
    DF_FAST_VALID: df_rule(lane, !level, level, 1);
    DF_SLOW_VALID: df_rule(lane, 0, !level, 0);
    default: df_rule(lane, 0, 0, 0);
  endcase
endtask

task automatic df_hold(input int lane, input int copy, input int net, input bit level);
  df_net[lane][copy] = net;
  df_level[lane][copy] = level;
  df_apply();
  df_rule_of(lane, net, level);
endtask

task automatic df_release_all();
  for (int l = 0; l < DF_LANES; l++) begin
    df_net[l][0] = DF_NONE;
    df_net[l][1] = DF_NONE;
    df_rule(l, 0, 0, 0);
  end
  df_apply();
endtask

// net of one copy disturbed for the lane's next access only
task automatic df_mark(input int lane, input int copy, input int net);
  if (df_once[lane][copy] != DF_NONE)
    `SK_ERR(("tb: lane %0d copy %0d still has a marked access pending", lane, copy));
  df_once[lane][copy] = net;
  df_rule_once(lane);
endtask

// the marked access has passed, and the force was applied
task automatic df_mark_done(input int lane, input int copy, input int done0, input string what);
  longint t0;
  t0 = cycle;
  while (df_once[lane][copy] != DF_NONE && cycle - t0 < 4000) @(posedge clk);
  n_checks++;
  if (df_once[lane][copy] != DF_NONE) begin
    `SK_ERR(("%s: lane %0d copy %0d: the marked access never came", what, lane, copy));
    df_once[lane][copy] = DF_NONE;
  end else if (df_once_done[lane][copy] != done0 + 1)
    `SK_ERR(("%s: lane %0d copy %0d: the marked access was not forced", what, lane, copy));
endtask

function automatic bit df_fast_net(input int net);
  return net == DF_FAST_VALID || net == DF_FAST_DATA;
endfunction

function automatic string df_net_name(input int net);
  case (net)
    DF_IN_VALID: return "input valid";
    DF_FAST_VALID: return "fast valid";
    DF_FAST_DATA: return "fast data";
    DF_SLOW_VALID: return "slow valid";
    DF_STATUS: return "status";
    DF_DATA: return "data";
    DF_COUNT: return "count";
    DF_ROOTS: return "roots";
    DF_SYNDROME: return "syndrome";
    default: return "none";
  endcase
endfunction

// ---------------------------------------------------------------------------------------------
// registers and direct checks

task automatic df_log();
  logic [31:0] v;
  apb_rd(DF_REG_DEC_COUNT, v);
  apb_rd(DF_REG_DEC_FIRST_ADDR, v);
  apb_rd(DF_REG_DEC_FIRST_INFO, v);
  apb_rd(DF_REG_DEC_LAST_ADDR, v);
  apb_rd(DF_REG_DEC_LAST_INFO, v);
  apb_rd(REG_STATUS, v);
  apb_rd(REG_ALARM, v);
endtask

function automatic logic [31:0] df_info(input int lane, input bit injected, input int reading,
                                        input bit slow);
  return {1'b1, 18'h0, slow, 1'b0, 3'(reading), 4'(lane + (injected ? 8 : 0)), 4'h0};
endfunction

// the last capture, at the fold address that the lane decoded against
task automatic df_expect_last(input int lane, input bit injected, input int reading, input bit slow,
                              input logic [31:0] fold, input string what);
  reg_expect(DF_REG_DEC_LAST_INFO, 32'h8000_17f0, df_info(lane, injected, reading, slow), what);
  reg_expect(DF_REG_DEC_LAST_ADDR, 32'(fmask_all()), fold, what);
endtask

function automatic df_fmask_t fmask_all();
  return '1;
endfunction

task automatic df_expect_count(input int n, input string what);
  reg_expect(DF_REG_DEC_COUNT, 32'hffff, (n > 32'hffff) ? 32'hffff : 32'(n), what);
endtask

// the fault status and alarm set, then cleared by a write of STATUS
task automatic df_clear_status(input string what);
  reg_expect(REG_STATUS, DF_ST_DEC, DF_ST_DEC, what);
  reg_expect(REG_ALARM, DF_AL_DEC, DF_AL_DEC, what);
  apb_wr(REG_STATUS, DF_ST_DEC);
  reg_expect(REG_STATUS, DF_ST_DEC, 0, what);
  reg_expect(REG_ALARM, DF_AL_DEC, 0, what);
endtask

task automatic df_clear_count();
  apb_wr(DF_REG_DEC_COUNT, 0);
  apb_wr(REG_CAPTURE_CLEAR, 32'hc);
endtask

task automatic df_expect_b(input int p, input int okay0, input int slverr0, input int okay,
                           input int slverr, input string what);
  n_checks++;
  if (df_b_okay[p] - okay0 != okay || df_b_slverr[p] - slverr0 != slverr)
    `SK_ERR(("%s: port %0d answered %0d OKAY and %0d SLVERR B, expected %0d and %0d", what, p,
             df_b_okay[p] - okay0, df_b_slverr[p] - slverr0, okay, slverr));
endtask

// the last read of port p returned a flagged beat, or a good one
task automatic df_expect_r(input int p, input bit flagged, input string what);
  n_checks++;
  if (flagged && !(u_model.inj_rx_resp[p] == 2'b10 && u_model.inj_rx_poison[p]))
    `SK_ERR(("%s: port %0d read resp %0d poison %0d, expected SLVERR with poison", what, p,
             u_model.inj_rx_resp[p], u_model.inj_rx_poison[p]));
  if (!flagged && !(u_model.inj_rx_resp[p] == 2'b00 && !u_model.inj_rx_poison[p]))
    `SK_ERR(("%s: port %0d read resp %0d poison %0d, expected OKAY", what, p,
             u_model.inj_rx_resp[p], u_model.inj_rx_poison[p]));
endtask

function automatic logic [STRB_W-1:0] df_strobes();
  logic [STRB_W-1:0] s;
  s = '0;
  while (s == '0 || s == '1) for (int b = 0; b < STRB_W; b++) s[b] = $urandom_range(1);
  return s;
endfunction

// a word written with fresh data and given nbits stored data errors
task automatic df_plant(input longint w, input int nbits);
  write_word(0, 7, w, rand_data());
  quiesce();
  for (int k = 0; k < nbits; k++) flip_word_bit(w, (11 + 37 * k + $urandom_range(7)) % DATA_W);
endtask

// ---------------------------------------------------------------------------------------------
// injection unit

task automatic df_unlock();
  if (inj_strap !== 1'b1) begin
    @(negedge clk);
    inj_strap = 1'b1;
    repeat (12) @(posedge clk);
  end
  apb_wr(DF_INJ_KEY, DF_KEY1);
  apb_wr(DF_INJ_KEY, DF_KEY2);
endtask

task automatic df_lock();
  apb_wr(DF_INJ_KEY, 32'h0);
endtask

function automatic logic [31:0] df_ctrl(input int kind, input logic [3:0] ports, input bit engine,
                                        input bit scrub, input bit every = 0, input bit lfsr = 0,
                                        input int bits = 0, input int region = 0);
  return {10'h0, scrub, engine, ports, 5'h0, 3'(region), 1'b0, 3'(bits), lfsr, every, 2'(kind)};
endfunction

task automatic df_masks(input df_smask_t m, input df_fmask_t f);
  for (int k = 0; k < 9; k++) apb_wr(DF_INJ_MASK0 + 12'(4 * k), 32'(m >> (32 * k)));
  apb_wr(DF_INJ_FOLD_FLIP, 32'(f));
endtask

task automatic df_target(input longint w, input int nth = 1);
  apb_wr(DF_INJ_MATCH, fold_of_word(w));
  apb_wr(DF_INJ_MATCH_MASK, 32'(fmask_all()));
  apb_wr(DF_INJ_NTH, nth);
endtask

// armed once the position draw, if any, has ended
task automatic df_arm(input logic [31:0] ctrl);
  logic [31:0] v;
  apb_wr(DF_INJ_CTRL, ctrl);
  apb_wr(DF_INJ_CTRL, ctrl | 32'h8000_0000);
  repeat (60) @(posedge clk);
  apb_rd(DF_INJ_STATUS, v);
  apb_rd(DF_INJ_CTRL, v);
endtask

task automatic df_disarm();
  apb_wr(DF_INJ_CTRL, 32'h0);
endtask

task automatic df_inj_regs();
  logic [31:0] v;
  apb_rd(DF_INJ_STATUS, v);
  apb_rd(DF_INJ_FIRED, v);
  apb_rd(DF_INJ_LAST, v);
endtask

// a stored fault waiting for the engine has been taken
task automatic df_wait_taken();
  logic [31:0] v;
  int n;
  n = 0;
  do begin
    apb_rd(DF_INJ_STATUS, v);
    n++;
  end while (v[4] === 1'b1 && n < 100);
  n_checks++;
  if (v[4] !== 1'b0) `SK_ERR(("inject: stored fault still waiting after %0d status reads", n));
  quiesce();
endtask

// a stored mask of k distinct bits, drawn over data, check and parity bits
function automatic df_smask_t df_rand_mask(input int k);
  df_smask_t m;
  m = '0;
  while ($countones(m) < k) begin
    case ($urandom_range(3))
      0, 1: m[$urandom_range(DATA_W - 1)] = 1'b1;
      2: m[DATA_W+$urandom_range(DF_CHECK_W - 1)] = 1'b1;
      default: m[STORED_W-1] = 1'b1;
    endcase
  end
  return m;
endfunction

// ---------------------------------------------------------------------------------------------
// one access of each source, in a quiet block

// The access of source src to word w, after which the block is quiet again. The patrol and
// exit-pass sources visit the first word of a pass, so w is the patrol's word 0 or row 0 of
// the bank that the exit pass scrubs.
task automatic df_access(input int src, input longint w);
  logic [31:0] v;
  if (src < PORTS) begin
    read_word(src, 1, w);
    quiesce();
  end else if (src == DF_SRC_PARTIAL) begin
    write_partial(0, 2, w, rand_data(), df_strobes());
    quiesce();
  end else if (src == DF_SRC_WRITEBACK || src == DF_SRC_PATROL) begin
    // The patrol's first visit is word 0, and the pass is cut short a few words later. The words
    // just past the position read before the stop are clean, so a visit or two more changes
    // nothing.
    scrub_start(1, 0);
    repeat (40) @(posedge clk);
    apb_rd(REG_PATROL_POS, v);
    scrub_stop();
    quiesce();
    u_model.patrol_settle(1, 0, longint'(v[WORD_W-1:0]));
  end else if (src == DF_SRC_STORED) begin
    df_unlock();
    df_masks(df_smask_t'(1) << $urandom_range(DATA_W - 1), '0);
    df_target(w);
    df_arm(df_ctrl(DF_KIND_STORED, 4'h1, 0, 0));
    read_word(0, 3, w);
    quiesce();
    df_wait_taken();
    df_inj_regs();
    // the fault is undone by a full write before the unit is locked again
    write_word(0, 4, w, rand_data());
    quiesce();
    df_lock();
  end else if (src == DF_SRC_REPAIR) begin
    repair_cmd_word(w);
    repair_wait_idle();
    quiesce();
    repair_regs();
  end else begin
    retain_bank(u_model.bank_of(w));
    exit_bank(u_model.bank_of(w), 0);
    quiesce();
  end
endtask

function automatic int df_lane_of(input int src);
  if (src < PORTS) return src;
  if (src == DF_SRC_PATROL || src == DF_SRC_EXIT) return DF_LANE_SCRUB;
  return DF_LANE_RMW;
endfunction

function automatic int df_reading_of(input int src);
  if (src < PORTS) return DF_RD_PORT;
  if (src == DF_SRC_REPAIR) return DF_RD_REPAIR;
  if (src == DF_SRC_PATROL) return DF_RD_PATROL;
  if (src == DF_SRC_EXIT) return DF_RD_EXIT;
  return DF_RD_ENGINE;
endfunction

function automatic string df_src_name(input int src);
  if (src < PORTS) return $sformatf("port %0d read", src);
  case (src)
    DF_SRC_PARTIAL: return "partial write";
    DF_SRC_WRITEBACK: return "patrol write-back";
    DF_SRC_STORED: return "stored fault";
    DF_SRC_REPAIR: return "repair copy";
    DF_SRC_PATROL: return "patrol read";
    default: return "exit-pass read";
  endcase
endfunction

// the word an access of source src uses in step i
function automatic longint df_word_of(input int src, input int i);
  if (src == DF_SRC_PATROL || src == DF_SRC_WRITEBACK) return 0;
  if (src == DF_SRC_EXIT) return u_model.word_at(i % BANKS, 0);
  if (src == DF_SRC_REPAIR) return u_model.word_at(i % BANKS, 40 + i);
  return u_model.word_at((src + 3 * i) % BANKS, 20 + 2 * i + src);
endfunction

// ---------------------------------------------------------------------------------------------
// 1. A transient fault: one net of one copy disturbed for the first read of a partial write. The
// engine reads the word once more, the second read is clean, the write lands and B is OKAY.
task automatic t_dec_transient();
  int nets[$];
  int n;
  start_all();
  nets = '{DF_FAST_VALID, DF_FAST_DATA, DF_SLOW_VALID, DF_STATUS, DF_DATA, DF_COUNT, DF_ROOTS,
           DF_SYNDROME};
  n = 0;
  for (int r = 0; r < 2; r++) begin
    foreach (nets[k]) begin
      longint w;
      int     p;
      int     copy;
      int     done0;
      int     okay0;
      int     slverr0;
      bit     slow;
      p = (n + 1) % PORTS;
      copy = (k + r) % 2;
      slow = !df_fast_net(nets[k]);
      w = u_model.word_at((3 * n + 1) % BANKS, 12 + n);
      // a clean word passes the fast point, a corrected one the slow exit
      df_plant(w, slow ? 1 + n % ECC_T : 0);
      done0 = df_once_done[DF_LANE_RMW][copy];
      okay0 = df_b_okay[p];
      slverr0 = df_b_slverr[p];
      df_mark(DF_LANE_RMW, copy, nets[k]);
      write_partial(p, 2, w, rand_data(), df_strobes());
      quiesce();
      df_mark_done(DF_LANE_RMW, copy, done0, "dec_transient");
      df_expect_b(p, okay0, slverr0, 1, 0, $sformatf("dec_transient: %s of copy %0d",
                                                      df_net_name(nets[k]), copy));
      check_stored(w, "dec_transient: the partial write landed");
      read_word((p + 1) % PORTS, 3, w);
      quiesce();
      df_expect_r((p + 1) % PORTS, 0, "dec_transient: read after the B");
      n++;
      df_expect_count(n, "dec_transient");
      df_expect_last(DF_LANE_RMW, 0, DF_RD_ENGINE, slow, fold_of_word(w), "dec_transient");
      if (n == 1) begin
        reg_expect(DF_REG_DEC_FIRST_INFO, 32'h8000_17f0, df_info(DF_LANE_RMW, 0, DF_RD_ENGINE, 0),
                   "dec_transient: first capture");
        reg_expect(DF_REG_DEC_FIRST_ADDR, 32'(fmask_all()), fold_of_word(w),
                   "dec_transient: first capture");
      end
      if (n % 4 == 0) check_log();
    end
  end
  df_log();
  df_clear_status("dec_transient");
  check_log();
  summary = $sformatf("%0d partial writes with one read disturbed in one decoder copy, each written with an OKAY B after one more read",
                      n);
endtask

// ---------------------------------------------------------------------------------------------
// 2. A permanent fault: the checker's input valid held low in one lane for the whole step, so that
// every access of the lane is flagged. Each lane's consumers are exercised, the patrol and the
// exit pass write nothing, and the macros hold what they held before, but for the words that the
// step writes itself.

// the stored rows of every word, read from the macros
task automatic df_snapshot(output logic [STORED_W-1:0] snap[longint]);
  snap.delete();
  for (longint w = 0; w < NWORDS; w++) begin
    logic [STORED_W-1:0] ph;
    bd_peek(u_model.bank_of(w), u_model.row_of(w), ph);
    snap[w] = ph;
  end
endtask

task automatic df_expect_unchanged(input logic [STORED_W-1:0] snap[longint], input longint written[$],
                                   input string what);
  int changed;
  changed = 0;
  for (longint w = 0; w < NWORDS; w++) begin
    logic [STORED_W-1:0] ph;
    bit                  allowed;
    bd_peek(u_model.bank_of(w), u_model.row_of(w), ph);
    allowed = 0;
    foreach (written[i]) if (written[i] == w) allowed = 1;
    if (ph !== snap[w] && !allowed) begin
      changed++;
      if (changed <= 8)
        `SK_ERR(("%s: word 0x%0h changed in the macro from %h to %h", what, w, snap[w], ph));
    end
  end
  n_checks++;
  if (changed > 8) `SK_ERR(("%s: %0d words changed in the macros", what, changed));
endtask

task automatic t_dec_permanent();
  logic [31:0] passes;
  start_all();
  passes = 0;
  for (int l = 0; l < DF_LANES; l++) begin
    logic [STORED_W-1:0] snap[longint];
    longint ws[$];
    longint written[$];
    longint w;
    longint ws_stored;
    longint ws_repair;
    int     okay0;
    int     slverr0;
    string  what;
    what = $sformatf("dec_permanent: lane %0d", l);
    // a clean word, two correctable words and an uncorrectable one, then three more words with
    // errors for the patrol, a word for a stored fault and one for a repair
    for (int k = 0; k < 7; k++) begin
      w = u_model.word_at((l + 5 * k) % BANKS, 60 + 8 * l + k);
      df_plant(w, (k == 0) ? 0 : ((k == 3 || k == 6) ? ECC_T + 1 : 1 + k % ECC_T));
      ws.push_back(w);
    end
    ws_stored = u_model.word_at(7 % BANKS, 110 + l);
    df_plant(ws_stored, 0);
    ws_repair = u_model.word_at(9 % BANKS, 120 + l);
    df_plant(ws_repair, 1);
    check_log();
    if (NWORDS <= 8192) df_snapshot(snap);
    df_hold(l, DF_CHECKER, DF_IN_VALID, 0);
    if (l < PORTS) begin
      int f0;
      f0 = df_r_flagged[l];
      for (int k = 0; k < 4; k++) read_word(l, 1, ws[k]);
      quiesce();
      n_checks++;
      if (df_r_flagged[l] - f0 != 4) `SK_ERR(("%s: %0d of 4 reads flagged", what, df_r_flagged[l] - f0));
      // the other ports read as before
      if (PORTS > 1) begin
        read_word((l + 1) % PORTS, 2, ws[1]);
        quiesce();
        df_expect_r((l + 1) % PORTS, 0, $sformatf("%s: port %0d", what, (l + 1) % PORTS));
      end
    end else if (l == DF_LANE_RMW) begin
      int p;
      p = 1 % PORTS;
      // partial writes poisoned with a SLVERR B, read after the B as poison
      for (int k = 0; k < 4; k++) begin
        okay0 = df_b_okay[p];
        slverr0 = df_b_slverr[p];
        write_partial(p, 3, ws[k], rand_data(), df_strobes());
        quiesce();
        df_expect_b(p, okay0, slverr0, 0, 1, $sformatf("%s: partial write %0d", what, k));
        read_word(0, 4, ws[k]);
        quiesce();
        df_expect_r(0, 1, $sformatf("%s: read after the B of partial write %0d", what, k));
        check_stored(ws[k], $sformatf("%s: partial write %0d", what, k));
        written.push_back(ws[k]);
      end
      // a stored fault is written whatever its read, and a full write undoes it
      df_access(DF_SRC_STORED, ws_stored);
      written.push_back(ws_stored);
      // a repair's copy read flagged twice: code 9, the spare free again and the row unchanged
      repair_cmd_word(ws_repair);
      repair_wait_idle();
      quiesce();
      repair_expect(9, RP_CMD, fold_of_word(ws_repair), what);
      spares_expect(u_model.bank_of(ws_repair), 0, what);
      repair_regs();
      check_stored(ws_repair, $sformatf("%s: repair copy", what));
      read_word(0, 5, ws_repair);
      quiesce();
      df_expect_r(0, 0, $sformatf("%s: read of the word not repaired", what));
    end
    // A full pass: the scrub lane's reads are flagged and queue nothing, and the write-backs that
    // the patrol queues with the engine's lane faulted are flagged twice and write nothing.
    if (l >= DF_LANE_RMW) begin
      scrub_start(1, 0);
      scrub_wait_passes(passes + 1, 4 * NWORDS + 1000, passes);
      scrub_stop();
      quiesce();
      u_model.patrol_settle(1);
      foreach (ws[k]) if (k >= 4 || l == DF_LANE_SCRUB) check_stored(ws[k], $sformatf("%s: patrol", what));
    end
    if (l == DF_LANE_SCRUB) begin
      int b;
      b = u_model.bank_of(ws[1]);
      retain_bank(b);
      exit_bank(b, 0);
      quiesce();
      foreach (ws[k]) check_stored(ws[k], $sformatf("%s: exit pass", what));
    end
    df_log();
    if (NWORDS <= 8192) df_expect_unchanged(snap, written, what);
    df_release_all();
    df_clear_status(what);
    check_log();
    df_clear_count();
    // the lane decodes as before
    if (l < PORTS) read_word(l, 5, ws[1]);
    else if (l == DF_LANE_RMW) write_partial(0, 5, ws[5], rand_data(), df_strobes());
    else read_word(0, 5, ws[5]);
    quiesce();
    if (l == DF_LANE_SCRUB) begin
      scrub_start(1, 0);
      scrub_wait_passes(passes + 1, 4 * NWORDS + 1000, passes);
      scrub_stop();
      quiesce();
      u_model.patrol_settle(1);
      foreach (ws[k]) check_stored(ws[k], $sformatf("%s: a pass after the release", what));
    end
    reg_expect(DF_REG_DEC_COUNT, 32'hffff, 0, $sformatf("%s released", what));
    check_log();
  end
  summary = $sformatf("the checker's input valid held low in each of %0d lanes: port reads, partial writes, a stored fault, a repair, a patrol pass and an exit pass",
                      DF_LANES);
endtask

// ---------------------------------------------------------------------------------------------
// 3. One copy's fast or slow valid held low or high in every lane, under traffic of every port
// with clean and corrected words, full and partial writes. Nothing hangs, no beat is lost or
// repeated, and the token decides which accesses are flagged.
task automatic t_dec_valid_hold();
  int      nrounds;
  int      total;
  longint  shared[$];
  start_all();
  set_backpressure(85, 80, 80);
  total = 0;
  for (int c = 0; c < 8; c++) begin
    int  copy;
    int  net;
    bit  level;
    string what;
    copy = c % 2;
    net = ((c / 2) % 2) ? DF_SLOW_VALID : DF_FAST_VALID;
    level = c / 4;
    what = $sformatf("dec_valid_hold: %s of copy %0d held %0d", df_net_name(net), copy, level);
    // words read by every port, half of them with correctable errors
    shared.delete();
    for (int k = 0; k < 8; k++) begin
      longint w;
      w = u_model.word_at((c + 3 * k) % BANKS, 130 + 8 * c + k);
      df_plant(w, (k % 2) ? 1 + (k / 2) % ECC_T : 0);
      shared.push_back(w);
    end
    for (int l = 0; l < DF_LANES; l++) df_hold(l, copy, net, level);
    $display("%s: from cycle %0d", what, cycle);
    for (int p = 0; p < PORTS; p++) begin
      fork
        automatic int pp = p;
        begin
          for (int i = 0; i < 24; i++) begin
            longint w;
            int     kind;
            while (pending(pp) > 6) @(posedge clk);
            kind = $urandom_range(9);
            // each port writes only its own words, so the model keeps their order
            w = u_model.word_at((pp + 7 * i) % BANKS, 200 + 16 * pp + i % 8);
            if (kind < 5) read_word(pp, $urandom_range(3), shared[$urandom_range(shared.size() - 1)]);
            else if (kind < 7) read_word(pp, $urandom_range(3), w);
            else if (kind < 8) write_word(pp, $urandom_range(3), w, rand_data());
            else write_partial(pp, $urandom_range(3), w, rand_data(), df_strobes());
            if ($urandom_range(7) == 0) repeat ($urandom_range(20)) @(posedge clk);
          end
        end
      join_none
    end
    wait fork;
    quiesce();
    df_log();
    df_release_all();
    total += 24 * PORTS;
    check_log();
    apb_wr(REG_STATUS, DF_ST_DEC);
    // the stored errors are rewritten before the next hold
    foreach (shared[k]) write_word(0, 1, shared[k], rand_data());
    quiesce();
  end
  df_log();
  check_log();
  summary = $sformatf("fast and slow valid of each copy held low and high in every lane under %0d accesses",
                      total);
endtask

// ---------------------------------------------------------------------------------------------
// One access of every source, with one net of one copy disturbed, so that every lane and reading
// meets every kind of disagreement: the fast valid and data on clean words, the slow valid,
// status, data, count, roots and syndrome on corrected ones.
task automatic t_dec_sources();
  int nets[$];
  int n;
  start_all();
  nets = '{DF_FAST_VALID, DF_FAST_DATA, DF_SLOW_VALID, DF_STATUS, DF_DATA, DF_COUNT, DF_ROOTS,
           DF_SYNDROME};
  n = 0;
  for (int src = 0; src < DF_SOURCES; src++) begin
    foreach (nets[k]) begin
      longint w;
      int     lane;
      int     copy;
      int     done0;
      bit     slow;
      string  what;
      slow = !df_fast_net(nets[k]);
      // a patrol write-back re-reads a word that still holds its error
      if (src == DF_SRC_WRITEBACK && !slow) continue;
      lane = df_lane_of(src);
      copy = (src + k) % 2;
      w = df_word_of(src, k);
      what = $sformatf("dec_sources: %s, %s of copy %0d", df_src_name(src), df_net_name(nets[k]),
                       copy);
      if (src == DF_SRC_EXIT) begin
        df_plant(w, 0);
        if (slow) flip_word_bit(w, (5 + 13 * k) % DATA_W);
      end else df_plant(w, slow ? 1 + k % ECC_T : 0);
      done0 = df_once_done[lane][copy];
      // the write-back's read is the engine's first after the patrol found the word
      df_mark(lane, copy, nets[k]);
      df_access(src, w);
      df_mark_done(lane, copy, done0, what);
      n++;
      df_expect_count(n, what);
      df_expect_last(lane, 0, df_reading_of(src), slow, fold_of_word(w), what);
      if (src < PORTS) df_expect_r(src, 1, what);
      if (src == DF_SRC_REPAIR) repair_expect(slow ? RP_CORRECTED : RP_COPIED, RP_CMD, fold_of_word(w), what);
      if (src == DF_SRC_PATROL || src == DF_SRC_EXIT) check_stored(w, what);
      if (n % 8 == 0) begin
        df_log();
        check_log();
      end
    end
  end
  df_log();
  df_clear_status("dec_sources");
  check_log();
  summary = $sformatf("%0d accesses of %0d sources, each with one net of one decoder copy disturbed",
                      n, DF_SOURCES);
endtask

// ---------------------------------------------------------------------------------------------
// Self-test campaigns (injection kind 3) on every source, on clean words (flagged at the fast
// point), on words with real errors (at the slow exit), with fold bits, with masks that cancel
// the word's error exactly (at the fast point), and with an empty mask (never flagged).
task automatic t_dec_selftest();
  int n;
  int flagged;
  logic [31:0] v;
  start_all();
  df_unlock();
  n = 0;
  flagged = 0;
  for (int src = 0; src < DF_SOURCES; src++) begin
    for (int shape = 0; shape < 5; shape++) begin
      longint    w;
      df_smask_t m;
      df_fmask_t f;
      int        nerr;
      bit        flag;
      bit        slow;
      string     what;
      // the stored fault source is the engine's read of a stored fault, whose own mask is the
      // stored one, so it takes no self-test
      if (src == DF_SRC_STORED || (src == DF_SRC_WRITEBACK && shape != 1)) continue;
      w = df_word_of(src, shape);
      what = $sformatf("dec_selftest: %s, mask shape %0d", df_src_name(src), shape);
      f = '0;
      m = '0;
      nerr = 0;
      case (shape)
        // a clean word and one to t + 1 mask bits
        0: m = df_rand_mask(1 + n % (ECC_T + 1));
        // a corrected word and one mask bit
        1: begin
          nerr = 1;
          m = df_rand_mask(1);
        end
        // a fold bit beside a stored one; the capture keeps the word's own fold address
        2: begin
          m = df_rand_mask(1);
          f[$urandom_range(WORD_W - 1)] = 1'b1;
        end
        // the mask cancels the word's error exactly
        3: nerr = -1;
        default: ;
      endcase
      if (nerr < 0) begin
        int bit0;
        bit0 = (7 + 29 * n) % DATA_W;
        df_plant(w, 0);
        flip_word_bit(w, bit0);
        m[bit0] = 1'b1;
      end else df_plant(w, nerr);
      flag = (m != '0 || f != '0);
      slow = flag && nerr > 0;
      df_masks(m, f);
      df_target(w);
      df_arm(df_ctrl(DF_KIND_SELF, (src < PORTS) ? 4'(1 << src) : 4'h0,
                     src >= PORTS && src <= DF_SRC_REPAIR, src >= DF_SRC_PATROL));
      df_access(src, w);
      df_inj_regs();
      df_disarm();
      reg_expect(DF_INJ_LAST, 32'h0300_0000, 32'h0300_0000, what);
      if (flag) begin
        flagged++;
        df_expect_count(flagged, what);
        df_expect_last(df_lane_of(src), 1, df_reading_of(src), slow, fold_of_word(w), what);
      end
      if (src < PORTS) df_expect_r(src, flag, what);
      n++;
      if (n % 6 == 0) begin
        df_log();
        check_log();
      end
    end
  end
  // the engine and scrub bits are kept and read back with every kind
  for (int kind = 0; kind < 4; kind++) begin
    apb_wr(DF_INJ_CTRL, df_ctrl(kind, 4'h5, kind % 2, kind / 2));
    apb_rd(DF_INJ_CTRL, v);
    reg_expect(DF_INJ_CTRL, 32'h003f_0003, df_ctrl(kind, 4'h5, kind % 2, kind / 2),
               "dec_selftest: INJ_CTRL read back");
  end
  df_disarm();
  df_lock();
  df_log();
  df_clear_status("dec_selftest");
  check_log();
  summary = $sformatf("%0d self-test campaigns on %0d sources, %0d flagged", n, DF_SOURCES, flagged);
endtask

// ---------------------------------------------------------------------------------------------
// 5. Random traffic of every port with partial writes and stored errors, while injection
// campaigns follow one another: self-tests, read-return faults and stored faults. The first half
// runs without the patrol and its self-tests may select the engine; the second half runs with the
// patrol on and its self-tests may select the scrubber but not the engine, since the model
// cannot place a flagged partial-write read while the patrol may visit the word.

// campaigns one after another until stop, with the engine or the scrubber among the self-test
// targets
task automatic df_campaigns(input longint region, input bit engine, input bit scrub,
                            ref bit stop, ref int ncamp, ref int kinds[4]);
  int order[4];
  int first;
  // Half the campaigns are self-tests, in turn with read-return and stored faults. Address faults
  // are left out, because their victim words take writes of other ports in flight, whose order
  // against the moved write the model does not know.
  order = '{DF_KIND_SELF, DF_KIND_RETURN, DF_KIND_SELF, DF_KIND_STORED};
  first = $urandom_range(3);
  while (!stop) begin
    int        kind;
    longint    w;
    df_smask_t m;
    df_fmask_t f;
    bit        lfsr;
    int        p;
    int        span;
    kind = order[(first + ncamp) % 4];
    p = $urandom_range(PORTS - 1);
    w = ((p * region) >> OFF_W) + $urandom_range(region / STRB_W - 1);
    lfsr = $urandom_range(1);
    m = df_rand_mask(1 + $urandom_range(ECC_T));
    f = '0;
    if ((kind == DF_KIND_SELF || kind == DF_KIND_RETURN) && $urandom_range(3) == 0)
      f[$urandom_range(WORD_W - 1)] = 1'b1;
    if (!lfsr) df_masks(m, f);
    // the match leaves the low fold bits free, so that an eighth to a half of the port's region
    // matches
    span = $clog2(region / STRB_W) - $urandom_range(1, 3);
    apb_wr(DF_INJ_MATCH, fold_of_word(w));
    apb_wr(DF_INJ_MATCH_MASK, 32'(fmask_all()) & ~((32'h1 << span) - 1));
    apb_wr(DF_INJ_NTH, $urandom_range(1, 3));
    // the port whose region holds the match is always among the selected ones
    df_arm(df_ctrl(kind, 4'($urandom_range(15)) | 4'(1 << p), engine && chance(50), scrub && chance(50),
                   (kind == DF_KIND_SELF) ? chance(75) : $urandom_range(1), lfsr,
                   1 + $urandom_range(ECC_T),
                   (kind == DF_KIND_STORED) ? $urandom_range(3) : $urandom_range(4)));
    kinds[kind]++;
    ncamp++;
    repeat ($urandom_range(50, 400)) @(posedge clk);
    df_disarm();
    df_inj_regs();
    if (ncamp % 4 == 0) df_log();
  end
endtask

// n random bursts of every port in its own region
task automatic df_traffic(input int n, input longint region);
  for (int p = 0; p < PORTS; p++) begin
    fork
      automatic int pp = p;
      begin
        for (int i = 0; i < n; i++) begin
          int     id;
          longint lo;
          longint hi;
          while (pending(pp) > 10) @(posedge clk);
          id = $urandom_range((1 << ID_W) - 1);
          lo = pp * region;
          hi = (pp + 1) * region;
          if ($urandom_range(1)) axi_rand_read(pp, id, lo, hi);
          else axi_rand_write(pp, id, lo, hi);
          if ($urandom_range(15) == 0) repeat ($urandom_range(40)) @(posedge clk);
        end
      end
    join_none
  end
  wait fork;
endtask

task automatic t_random_dec();
  int     n;
  int     rpct;
  int     ncamp;
  int     kinds[4];
  int     events0;
  longint region;
  bit     stop;
  if (!$value$plusargs("N=%d", n)) n = 800;
  if (!$value$plusargs("BP=%d", rpct)) rpct = 70;
  start_all();
  kinds = '{0, 0, 0, 0};
  ncamp = 0;
  events0 = u_model.df_events;
  // stored errors ahead of the traffic, mostly correctable
  for (int i = 0; i < 64; i++) begin
    int     bits[$];
    longint w;
    w = $urandom_range(NWORDS - 1);
    if (!u_model.word_clean(w)) continue;
    pick_bits((i % 8 == 7) ? ECC_T + 1 : 1 + i % ECC_T, bits);
    foreach (bits[j]) flip_word_bit(w, bits[j]);
  end
  df_unlock();
  set_backpressure(85, rpct, rpct);
  set_rand_knobs(15, 25, 5);
  region = ((CUBE_BYTES - 4096) / PORTS / 4096) * 4096;
  for (int half = 0; half < 2; half++) begin
    if (half == 1) scrub_start(4, 8);
    stop = 0;
    fork
      df_campaigns(region, half == 0, half == 1, stop, ncamp, kinds);
      begin
        df_traffic(n / 2, region);
        stop = 1;
      end
    join
    quiesce();
    df_log();
  end
  scrub_stop();
  quiesce();
  df_lock();
  df_log();
  check_log();
  n_checks++;
  if (u_model.df_events == events0) `SK_ERR(("random_dec: no self-test flagged an access"));
  summary = $sformatf("%0d random bursts a port among %0d campaigns (%0d self-test, %0d read-return, %0d stored), the patrol on in the second half, %0d decoder-fault events",
                      n, ncamp, kinds[DF_KIND_SELF], kinds[DF_KIND_RETURN], kinds[DF_KIND_STORED],
                      u_model.df_events - events0);
endtask

task automatic t_dispatch_dec_force(input string name, inout bit found);
  case (name)
    "dec_transient": t_dec_transient();
    "dec_permanent": t_dec_permanent();
    "dec_valid_hold": t_dec_valid_hold();
    "dec_sources": t_dec_sources();
    "dec_selftest": t_dec_selftest();
    "random_dec", "random_dec_full", "random_dec_w128", "random_dec_t3", "random_dec_b4",
        "random_dec_b32", "random_dec_p1", "random_dec_long", "random_dec_long2":
    t_random_dec();
    default: return;
  endcase
  found = 1;
endtask

endclass
