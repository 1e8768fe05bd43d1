// the duplicated decoder's comparison, through the injection unit's self-test on every lane

localparam logic [11:0] DT_INJ_KEY = 12'h080;
localparam logic [11:0] DT_INJ_CTRL = 12'h084;
localparam logic [11:0] DT_INJ_MATCH = 12'h088;
localparam logic [11:0] DT_INJ_MATCH_MASK = 12'h08c;
localparam logic [11:0] DT_INJ_NTH = 12'h090;
localparam logic [11:0] DT_INJ_FOLD_FLIP = 12'h09c;
localparam logic [11:0] DT_INJ_MASK0 = 12'h0a0;
localparam logic [11:0] DT_INJ_STATUS = 12'h0c4;
localparam logic [11:0] DT_INJ_FIRED = 12'h0c8;
localparam logic [11:0] DT_INJ_LAST = 12'h0cc;
localparam logic [11:0] DT_DEC_COUNT = 12'h240;
localparam logic [11:0] DT_DEC_FIRST_ADDR = 12'h244;
localparam logic [11:0] DT_DEC_FIRST_INFO = 12'h248;
localparam logic [11:0] DT_DEC_LAST_ADDR = 12'h24c;
localparam logic [11:0] DT_DEC_LAST_INFO = 12'h250;
localparam int DT_KIND_SELF = 3;
localparam int DT_ENGINE = 20;
localparam int DT_SCRUB = 21;
localparam int DT_STATUS_DEC = 8;
localparam int DT_ALARM_DEC = 5;
localparam int DT_READ_PORT = 0;
localparam int DT_READ_ENGINE = 1;
localparam int DT_READ_REPAIR = 2;
localparam int DT_READ_PATROL = 3;
localparam int DT_READ_EXIT = 4;
localparam int DT_RC_FAULT = 9;
localparam int DT_CHECK0 = DATA_W;
localparam int DT_PARITY = DATA_W + GF_M * ECC_T;

class sk_tests_dec extends sk_tb_steps;

int expect_events;
int clear_base;

task automatic dt_unlock();
  @(negedge clk);
  inj_strap = 1'b1;
  repeat (12) @(posedge clk);
  apb_wr(DT_INJ_KEY, 32'h494E4A31);
  apb_wr(DT_INJ_KEY, 32'h494E4A32);
endtask

// masks for step k: one data bit and one check bit, with a fold bit on odd steps
task automatic dt_masks(input int k);
  logic [STORED_W-1:0] m;
  logic [WORD_W-1:0]   f;
  m = '0;
  m[(37 * k + 11) % DATA_W] = 1'b1;
  m[DT_CHECK0 + (5 * k) % (GF_M * ECC_T)] = 1'b1;
  f = '0;
  if (k % 2 == 1) f[(3 * k) % WORD_W] = 1'b1;
  for (int j = 0; j < 9; j++) apb_wr(DT_INJ_MASK0 + 12'(4 * j), 32'(m >> (32 * j)));
  apb_wr(DT_INJ_FOLD_FLIP, 32'(f));
endtask

// a self-test of the given requesters on exactly word w, fired on its Nth matching access
task automatic dt_arm(input longint w, input logic [3:0] ports, input bit engine, input bit scrub,
                      input bit every = 0, input int nth = 1,
                      input logic [WORD_W-1:0] mmask = '1);
  logic [31:0] ctrl;
  logic [31:0] v;
  apb_wr(DT_INJ_MATCH, fold_of_word(w));
  apb_wr(DT_INJ_MATCH_MASK, 32'(mmask));
  apb_wr(DT_INJ_NTH, nth);
  ctrl = 32'(DT_KIND_SELF);
  ctrl[2] = every;
  ctrl[19:16] = ports;
  ctrl[DT_ENGINE] = engine;
  ctrl[DT_SCRUB] = scrub;
  apb_wr(DT_INJ_CTRL, ctrl);
  apb_wr(DT_INJ_CTRL, ctrl | 32'h8000_0000);
  apb_rd(DT_INJ_CTRL, v);
  n_checks++;
  if (v[21:20] !== {scrub, engine} || v[1:0] !== 2'(DT_KIND_SELF))
    `SK_ERR(("dec: INJ_CTRL read 0x%08h after arming the self-test", v));
endtask

task automatic dt_disarm();
  apb_wr(DT_INJ_CTRL, 32'h0);
endtask

// a fresh word, clean or with one data error
task automatic dt_word(input longint w, input bit corrected, input int bit_at = 0);
  write_word(0, 9, w, rand_data());
  quiesce();
  if (corrected) flip_word_bit(w, (bit_at * 53 + 7) % DATA_W);
endtask

// the model holds one more decoder-fault event, of this lane, reading and point
task automatic dt_event(input int lane, input int reading, input bit slow, input string what);
  int          n;
  logic [31:0] v;
  n = u_model.df_log.size();
  expect_events++;
  n_checks++;
  if (u_model.df_events != expect_events || n == 0) begin
    `SK_ERR(("%s: %0d decoder-fault events predicted, expected %0d", what, u_model.df_events,
             expect_events));
    return;
  end
  if (u_model.df_log[n-1].lane != lane || u_model.df_log[n-1].reading != reading ||
      dt_last_slow() != slow || u_model.df_log[n-1].src != lane + 8)
    `SK_ERR(("%s: decoder-fault event of lane %0d source %0d reading %0d slow %0d, expected lane %0d source %0d reading %0d slow %0d",
             what, u_model.df_log[n-1].lane, u_model.df_log[n-1].src, u_model.df_log[n-1].reading,
             u_model.df_log[n-1].slow, lane, lane + 8, reading, slow));
  // the registers against the specification's fields, besides the model's own check
  reg_expect(DT_DEC_LAST_INFO, 32'hffff_ffff,
             {1'b1, 18'h0, slow, 1'b0, 3'(reading), 4'(lane + 8), 4'h0}, what);
  reg_expect(DT_DEC_COUNT, 32'hffff_ffff, 32'(expect_events - clear_base), what);
  reg_expect(REG_STATUS, 32'h1 << DT_STATUS_DEC, 32'h1 << DT_STATUS_DEC, what);
  reg_expect(REG_ALARM, 32'h1 << DT_ALARM_DEC, 32'h1 << DT_ALARM_DEC, what);
  n_checks++;
  if (alarm_dec !== 1'b1) `SK_ERR(("%s: alarm_dec low after a decoder fault", what));
  apb_rd(DT_INJ_FIRED, v);
  apb_rd(DT_INJ_LAST, v);
endtask

// the point of the event that the last capture takes: the latest hand-on, the slow exit first
// within a cycle
function automatic bit dt_last_slow();
  longint best;
  bit     slow;
  best = -1;
  slow = 0;
  for (int i = 0; i < u_model.df_log.size(); i++) begin
    longint key;
    key = u_model.df_log[i].cyc * 64 + u_model.df_log[i].lane * 2 + (u_model.df_log[i].slow ? 0 : 1);
    if (key > best) begin
      best = key;
      slow = u_model.df_log[i].slow;
    end
  end
  return slow;
endfunction

// every decoder-fault register, for the model
task automatic dt_regs();
  logic [31:0] v;
  apb_rd(DT_DEC_COUNT, v);
  apb_rd(DT_DEC_FIRST_ADDR, v);
  apb_rd(DT_DEC_FIRST_INFO, v);
  apb_rd(DT_DEC_LAST_ADDR, v);
  apb_rd(DT_DEC_LAST_INFO, v);
  apb_rd(REG_STATUS, v);
  apb_rd(REG_ALARM, v);
endtask

// clear the count, the captures and the status bit; alarm_dec falls
task automatic dt_clear(input string what);
  apb_wr(DT_DEC_COUNT, 0);
  apb_wr(REG_STATUS, 32'h1 << DT_STATUS_DEC);
  apb_wr(REG_CAPTURE_CLEAR, 32'hc);
  repeat (4) @(posedge clk);
  n_checks++;
  if (alarm_dec !== 1'b0) `SK_ERR(("%s: alarm_dec high after STATUS.DEC_FAULT was cleared", what));
  reg_expect(DT_DEC_COUNT, 32'hffff_ffff, 0, what);
  reg_expect(DT_DEC_FIRST_INFO, 32'hffff_ffff, 0, what);
  reg_expect(DT_DEC_LAST_INFO, 32'hffff_ffff, 0, what);
  reg_expect(REG_STATUS, 32'h1 << DT_STATUS_DEC, 0, what);
  clear_base = expect_events;
endtask

task automatic dt_start();
  start_all();
  dt_unlock();
  expect_events = 0;
  clear_base = 0;
  // the decoder fault raises the interrupt
  apb_wr(REG_IRQ_ENABLE, 32'h100);
endtask

// words of a burst of 8 around a target at index 3: clean and corrected words on both paths
task automatic dt_burst_words(input longint w0, input bit corrected, input int k);
  for (int i = 0; i < 8; i++) dt_word(w0 + i, (i == 3) ? corrected : (i % 3 == 1), k + i);
endtask

// ---------------------------------------------------------------------------------------------
// port reads: the target beat inside a burst of clean and corrected beats on the port's lane,
// the same words read at once on another port and partial writes of other words on a third
task automatic t_dec_self_port();
  int k;
  dt_start();
  k = 0;
  for (int p = 0; p < PORTS; p++) begin
    for (int corrected = 0; corrected < 2; corrected++) begin
      longint w0;
      longint w;
      w0 = 64 + 16 * k;
      w = w0 + 3;
      dt_burst_words(w0, corrected, k);
      dt_masks(k);
      dt_arm(w, 4'(1 << p), 0, 0);
      axi_read(p, 1, byte_of(w0), 7, MAX_SIZE, B_INCR);
      if (PORTS > 1) axi_read((p + 1) % PORTS, 2, byte_of(w0), 7, MAX_SIZE, B_INCR);
      if (PORTS > 2) begin
        logic [STRB_W-1:0] s;
        s = '0;
        s[k % STRB_W] = 1'b1;
        write_partial((p + 2) % PORTS, 3, w0 + 9, rand_data(), s);
        write_partial((p + 2) % PORTS, 3, w0 + 10, rand_data(), s);
      end
      if (PORTS > 3) for (int i = 0; i < 4; i++) read_word((p + 3) % PORTS, 4, w0 + 2 * i + 1);
      quiesce();
      dt_event(p, DT_READ_PORT, corrected, $sformatf("dec_self_port: port %0d %s word", p,
                                                     corrected ? "corrected" : "clean"));
      dt_regs();
      check_log();
      // the word itself is untouched and reads as before
      read_one((p + 1) % PORTS, w);
      check_log();
      k++;
    end
  end
  reg_expect(DT_DEC_FIRST_INFO, 32'hffff_ffff, {1'b1, 18'h0, 1'b0, 1'b0, 3'(DT_READ_PORT), 4'(8), 4'h0},
             "dec_self_port: the first capture holds port 0's clean word");
  dt_clear("dec_self_port");
  summary = $sformatf("self-test on %0d port reads, clean and corrected, each flagged once at its point among %0d beats",
                      2 * PORTS, u_model.beats_checked);
endtask

// ---------------------------------------------------------------------------------------------
// a partial write's read is flagged once; the re-read is not, so the write goes ahead with OKAY
task automatic t_dec_self_partial();
  dt_start();
  for (int corrected = 0; corrected < 2; corrected++) begin
    for (int k = 0; k < 3; k++) begin
      longint w;
      logic [STRB_W-1:0] s;
      int n;
      n = 3 * corrected + k;
      w = 200 + 16 * n;
      for (int i = -2; i <= 2; i++) dt_word(w + i, (i == 0) ? corrected : 1, n + i + 3);
      dt_masks(n);
      dt_arm(w, 4'h0, 1, 0);
      s = '0;
      s[(5 * n) % STRB_W] = 1'b1;
      s[(5 * n + 3) % STRB_W] = 1'b1;
      write_partial(k % PORTS, 5, w, rand_data(), s);
      // partial writes of corrected neighbours through the same lane, and port reads of
      // corrected and clean words
      write_partial((k + 1) % PORTS, 6, w - 1, rand_data(), s);
      write_partial((k + 1) % PORTS, 6, w + 1, rand_data(), s);
      read_word((k + 2) % PORTS, 7, w - 2);
      read_word((k + 2) % PORTS, 7, w + 2);
      read_word((k + 3) % PORTS, 7, w + 8);
      read_word((k + 3) % PORTS, 7, w - 2);
      quiesce();
      dt_event(PORTS, DT_READ_ENGINE, corrected, $sformatf("dec_self_partial: %s word, write on port %0d",
                                                        corrected ? "corrected" : "clean", k % PORTS));
      dt_regs();
      check_stored(w, "dec_self_partial: the word written after the clean re-read");
      read_one((k + 3) % PORTS, w);
      check_log();
    end
  end
  dt_clear("dec_self_partial");
  summary = "self-test on 6 partial-write reads: each re-read clean, the write done with OKAY";
endtask

// ---------------------------------------------------------------------------------------------
// Patrol reads of a clean and a corrected word are flagged: no write-back, the words keep their
// states. The two words differ in bank bit 0 alone, which the match leaves out.
task automatic t_dec_self_patrol();
  logic [31:0]       passes;
  longint            cw[$];
  longint            tw[2];
  longint            rw[$];
  logic [WORD_W-1:0] mm;
  int                slow;
  int                fast;
  dt_start();
  for (int i = 0; i < 4; i++) begin
    longint x;
    x = u_model.word_at((3 * i + 1) % BANKS, 20 + 7 * i);
    dt_word(x, 1, 40 + i);
    cw.push_back(x);
  end
  for (int i = 0; i < PORTS; i++) begin
    rw.push_back(u_model.word_at((2 * i + 3) % BANKS, ROWS - 1 - i));
    dt_word(rw[i], 0, i);
  end
  for (int corrected = 0; corrected < 2; corrected++) begin
    tw[corrected] = u_model.word_at(4 + corrected, ROWS / 2 + 3);
    dt_word(tw[corrected], corrected, 60 + corrected);
  end
  dt_masks(2);
  mm = '1;
  mm[0] = 1'b0;
  dt_arm(tw[0], 4'h0, 0, 1, 1, 1, mm);
  check_log();
  scrub_start(2);
  // port reads of clean words on every port's lane while the patrol runs
  for (int i = 0; i < 16 * PORTS; i++) begin
    read_word(i % PORTS, 3, rw[(i / PORTS) % PORTS]);
    repeat (40) @(posedge clk);
  end
  scrub_wait_passes(1, 4 * 2 * NWORDS, passes);
  dt_disarm();
  scrub_stop();
  quiesce();
  u_model.patrol_settle(1);
  slow = 0;
  fast = 0;
  for (int i = 0; i < u_model.df_log.size(); i++) begin
    if (u_model.df_log[i].lane != PORTS + 1 || u_model.df_log[i].reading != DT_READ_PATROL) continue;
    if (u_model.df_log[i].slow) slow++;
    else fast++;
  end
  n_checks++;
  if (slow != 1 || fast != 1)
    `SK_ERR(("dec_self_patrol: %0d slow-exit and %0d fast-point patrol events, expected one each",
             slow, fast));
  expect_events++;
  dt_event(PORTS + 1, DT_READ_PATROL, dt_last_slow(), "dec_self_patrol: the later of the two");
  dt_regs();
  foreach (tw[i]) check_stored(tw[i], "dec_self_patrol: a flagged word is not written back");
  foreach (cw[i]) check_stored(cw[i], "dec_self_patrol: other words written back");
  check_log();
  foreach (tw[i]) read_one(i % PORTS, tw[i]);
  check_log();
  dt_clear("dec_self_patrol");
  summary = "self-test on a clean and a corrected patrol read: flagged, no write-back, other words written back";
endtask

// ---------------------------------------------------------------------------------------------
// a patrol write-back's read is flagged once; its re-read corrects the word as usual
task automatic t_dec_self_writeback();
  logic [31:0] passes;
  longint      w;
  longint      cw[$];
  dt_start();
  w = u_model.word_at(11 % BANKS, ROWS / 2 + 5);
  dt_word(w, 1, 50);
  for (int i = 0; i < 3; i++) begin
    cw.push_back(u_model.word_at((2 * i + 3) % BANKS, 60 + 5 * i));
    dt_word(cw[i], 1, 51 + i);
  end
  dt_masks(5);
  dt_arm(w, 4'h0, 1, 0);
  check_log();
  scrub_start(2);
  for (int i = 0; i < 8 * PORTS; i++) begin
    read_word(i % PORTS, 3, u_model.word_at(i % BANKS, ROWS - 1 - i % 4));
    repeat (50) @(posedge clk);
  end
  scrub_wait_passes(1, 4 * 2 * NWORDS, passes);
  scrub_stop();
  quiesce();
  u_model.patrol_settle(1);
  dt_event(PORTS, DT_READ_ENGINE, 1, "dec_self_writeback: the write-back's first read");
  dt_regs();
  check_stored(w, "dec_self_writeback: the word corrected by the re-read");
  foreach (cw[i]) check_stored(cw[i], "dec_self_writeback: other words written back");
  check_log();
  read_one(1 % PORTS, w);
  check_log();
  dt_clear("dec_self_writeback");
  summary = "self-test on a patrol write-back's read: flagged once, the re-read writes the corrected word";
endtask

// ---------------------------------------------------------------------------------------------
// an exit-pass read is flagged: the pass writes nothing to that word
task automatic t_dec_self_exit();
  dt_start();
  for (int corrected = 0; corrected < 2; corrected++) begin
    int     b;
    longint w;
    longint x;
    b = (3 + 4 * corrected) % BANKS;
    w = u_model.word_at(b, 40 + corrected);
    x = u_model.word_at(b, 90 + corrected);
    dt_word(w, corrected, 70);
    dt_word(x, 1, 71);
    dt_masks(corrected + 4);
    dt_arm(w, 4'h0, 0, 1);
    check_log();
    retain_bank(b);
    // traffic of the other banks on every lane through the pass
    fork
      exit_bank(b, 0);
      begin
        for (int i = 0; i < 6 * PORTS; i++) begin
          longint y;
          y = u_model.word_at((b + 1 + i % (BANKS - 1)) % BANKS, 100 + i);
          read_word(i % PORTS, 2, y);
          repeat (30) @(posedge clk);
        end
      end
    join
    quiesce();
    dt_event(PORTS + 1, DT_READ_EXIT, corrected, $sformatf("dec_self_exit: %s word",
                                                         corrected ? "corrected" : "clean"));
    dt_regs();
    check_stored(w, "dec_self_exit: the flagged word is not written by the pass");
    check_stored(x, "dec_self_exit: the other word of the bank is corrected");
    check_log();
    read_one(1 % PORTS, w);
    check_log();
  end
  dt_clear("dec_self_exit");
  summary = "self-test on two exit-pass reads: flagged, no write, the other word corrected";
endtask

// ---------------------------------------------------------------------------------------------
// a repair's copy read is flagged once; the second read installs the spare as usual
task automatic t_dec_self_repair();
  dt_start();
  for (int corrected = 0; corrected < 2; corrected++) begin
    int     b;
    longint w;
    logic [STRB_W-1:0] s;
    b = (6 + corrected) % BANKS;
    w = u_model.word_at(b, 33 + corrected);
    dt_word(w, corrected, 80);
    dt_word(w + 1, 1, 81);
    dt_word(w + 2, 0, 82);
    dt_masks(corrected + 6);
    dt_arm(w, 4'h0, 1, 0);
    check_log();
    s = '0;
    s[corrected + 1] = 1'b1;
    repair_cmd_word(w);
    write_partial(1 % PORTS, 3, w + 1, rand_data(), s);
    write_partial(2 % PORTS, 3, w + 2, rand_data(), s);
    read_word(3 % PORTS, 4, w + 1);
    read_word(0, 4, w + 2);
    repair_wait_idle();
    quiesce();
    repair_expect(corrected ? RP_CORRECTED : RP_COPIED, RP_CMD, fold_of_word(w),
                  "dec_self_repair: the second copy read decides");
    spares_expect(b, 1, "dec_self_repair");
    dt_event(PORTS, DT_READ_REPAIR, corrected, $sformatf("dec_self_repair: %s word",
                                                       corrected ? "corrected" : "clean"));
    dt_regs();
    repair_regs();
    read_one(2 % PORTS, w);
    check_log();
  end
  dt_clear("dec_self_repair");
  summary = "self-test on two repair copy reads: the re-read installs the spare, codes 1 and 2";
endtask

// ---------------------------------------------------------------------------------------------
// every engine read of the word flagged: a partial write writes poison with SLVERR, a repair
// retires with code 9 and frees its spare
task automatic t_dec_self_twice();
  logic [STRB_W-1:0] s;
  longint w;
  longint v;
  int     b;
  dt_start();
  w = 300;
  dt_word(w, 1, 90);
  dt_masks(9);
  dt_arm(w, 4'h0, 1, 0, 1);
  s = '0;
  s[2] = 1'b1;
  write_partial(0, 5, w, rand_data(), s);
  quiesce();
  expect_events++;
  dt_event(PORTS, DT_READ_ENGINE, 1, "dec_self_twice: the partial write's second read");
  n_checks++;
  if (u_model.df_log.size() < 2 || u_model.df_log[u_model.df_log.size()-2].lane != PORTS)
    `SK_ERR(("dec_self_twice: the partial write's two reads did not both bring an event"));
  dt_regs();
  check_stored(w, "dec_self_twice: poison over the raw data");
  read_one(1 % PORTS, w);
  check_log();
  dt_disarm();
  // a repair of another word: both copy reads flagged
  b = 9 % BANKS;
  v = u_model.word_at(b, 77);
  dt_word(v, 0, 91);
  dt_arm(v, 4'h0, 1, 0, 1);
  repair_cmd_word(v);
  repair_wait_idle();
  quiesce();
  repair_expect(DT_RC_FAULT, RP_CMD, fold_of_word(v), "dec_self_twice: code 9");
  spares_expect(b, 0, "dec_self_twice: the spare freed");
  remap_expect(b, 0, 0, 0, "dec_self_twice: no entry installed");
  expect_events++;
  dt_event(PORTS, DT_READ_REPAIR, 0, "dec_self_twice: the repair's second copy read");
  repair_regs();
  dt_disarm();
  check_stored(v, "dec_self_twice: the row is not written");
  read_one(0, v);
  // the spare serves a later repair
  repair_cmd_word(v);
  repair_wait_idle();
  repair_expect(RP_COPIED, RP_CMD, fold_of_word(v), "dec_self_twice: a later repair");
  spares_expect(b, 1, "dec_self_twice: a later repair");
  check_log();
  dt_clear("dec_self_twice");
  summary = "self-test on every engine read: a partial write poisoned with SLVERR, a repair with code 9";
endtask

// ---------------------------------------------------------------------------------------------
// An automatic repair whose copy read is flagged twice retires with code 9. The hard fault must
// see the unit locked, so it comes from an exit-pass read, and the unit is unlocked and armed
// while the pass still keeps the request from the engine.
task automatic t_dec_self_repair_auto();
  logic [31:0] ctrl;
  logic [31:0] v;
  longint      w;
  int          b;
  int          i;
  dt_start();
  repair_auto(1);
  b = 5 % BANKS;
  w = u_model.word_at(b, 2);
  i = 29;
  dt_masks(8);
  apb_wr(DT_INJ_MATCH, fold_of_word(w));
  apb_wr(DT_INJ_MATCH_MASK, (32'h1 << WORD_W) - 1);
  apb_wr(DT_INJ_NTH, 1);
  ctrl = 32'(DT_KIND_SELF);
  ctrl[2] = 1'b1;
  ctrl[DT_ENGINE] = 1'b1;
  apb_wr(DT_INJ_CTRL, ctrl);
  apb_wr(DT_INJ_KEY, 32'h0);

  // a corrected read, a rewrite and the same error again
  write_word(0, 1, w, rand_data());
  quiesce();
  flip_word_bit(w, i);
  read_one(0, w);
  write_word(1 % PORTS, 2, w, rand_data());
  quiesce();
  flip_word_bit(w, i);
  check_log();
  reg_expect(REG_HARD_ENTRY0, 32'h8000_0000, 32'h0, "dec_self_repair_auto: no hard fault yet");

  // the exit pass reads the word: hard fault while locked
  retain_bank(b);
  apb_rd(REG_EXIT_MODE, v);
  v[b] = 1'b0;
  apb_wr(REG_EXIT_MODE, v);
  u_model.bank_pass(b, 0, 4 * ROWS + 2000);
  q_request_run(b);
  wait (alarm_hard === 1'b1);
  apb_wr(DT_INJ_KEY, 32'h494E4A31);
  apb_wr(DT_INJ_KEY, 32'h494E4A32);
  apb_wr(DT_INJ_CTRL, ctrl | 32'h8000_0000);
  apb_rd(REG_IN_PASS, v);
  n_checks++;
  if (v[b] !== 1'b1) `SK_ERR(("dec_self_repair_auto: the exit pass ended before the self-test was armed"));
  apb_rd(DT_INJ_CTRL, v);
  n_checks++;
  if (v[31] !== 1'b1 || v[21:20] !== 2'b01 || v[2] !== 1'b1 || v[1:0] !== 2'(DT_KIND_SELF))
    `SK_ERR(("dec_self_repair_auto: INJ_CTRL read 0x%08h after arming the self-test", v));
  wait_running(all_banks(), 5 * ROWS + 200);
  reg_expect(REG_RETAINED, 32'h1 << b, 32'h0, "dec_self_repair_auto: bank after exit");
  reg_expect(REG_IN_PASS, 32'h1 << b, 32'h0, "dec_self_repair_auto: bank after exit");
  repair_wait_idle();
  quiesce();

  // code 9, trigger 0: the spare freed, nothing installed, the entry not marked
  repair_expect(DT_RC_FAULT, RP_AUTO, fold_of_word(w), "dec_self_repair_auto: code 9");
  spares_expect(b, 0, "dec_self_repair_auto: the spare freed");
  remap_expect(b, 0, 0, 0, "dec_self_repair_auto: no entry installed");
  reg_expect(REG_HARD_ENTRY0, 32'hffff_ffff, 32'h8000_0000 | fold_of_word(w),
             "dec_self_repair_auto: the hard-fault entry not marked repaired");
  expect_events++;
  dt_event(PORTS, DT_READ_REPAIR, 0, "dec_self_repair_auto: the repair's second copy read");
  n_checks++;
  if (u_model.df_log.size() < 2 || u_model.df_log[u_model.df_log.size()-2].reading != DT_READ_REPAIR)
    `SK_ERR(("dec_self_repair_auto: the two copy reads did not both bring an event"));
  dt_regs();
  repair_regs();
  dt_disarm();
  check_stored(w, "dec_self_repair_auto: the row is not written by the repair");
  read_one(2 % PORTS, w);
  check_log();
  dt_clear("dec_self_repair_auto");
  summary = "self-test on both copy reads of an automatic repair: code 9 with trigger 0, the spare freed";
endtask

task automatic t_dispatch_dec(input string name, inout bit found);
  bit mine;
  mine = 1;
  case (name)
    "dec_self_port": t_dec_self_port();
    "dec_self_partial": t_dec_self_partial();
    "dec_self_patrol": t_dec_self_patrol();
    "dec_self_writeback": t_dec_self_writeback();
    "dec_self_exit": t_dec_self_exit();
    "dec_self_repair": t_dec_self_repair();
    "dec_self_twice": t_dec_self_twice();
    "dec_self_repair_auto": t_dec_self_repair_auto();
    default: mine = 0;
  endcase
  if (mine) found = 1;
endtask

endclass
