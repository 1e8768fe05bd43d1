// poison, patrol scrubber, q-channel corner cases and the cube throughput target

// port load kept on the banks while flag runs is set: kind 0 the whole cube, kind 1 the first
// LOAD_BANKS banks
localparam int LOAD_BANKS = 1;
bit     load_on;
int     load_kind;
longint load_ops;

// ---------------------------------------------------------------------------------------------
// cube throughput with the patrol on
//
// The cube is range-major: sample (r, c, v) of 4 bytes, range bin r < 256, chirp c < 128 and
// virtual channel v, sits at byte address ((v * 128 + c) * 256 + r) * 4. A range line of one
// chirp and channel is 1 KiB (32 words), so the range stride is 4 bytes, the chirp stride 1 KiB
// and the channel stride 128 KiB. The full build holds 32 channels, the small build one.
//
// Every port writes range lines, each as two 16-beat INCR bursts of whole words. The target load
// reads 16-beat INCR bursts in sequences of 16 whose start addresses step by the chirp stride:
// burst k of a sequence reads the 16 words of half a range line of chirp c0 + k. The corner-turn
// load instead reads one word down 16 chirps as 16 single-beat reads 1 KiB apart.
localparam longint CUBE_RANGE_B = 4;
localparam longint CUBE_CHIRP_B = 256 * CUBE_RANGE_B;
localparam longint CUBE_CHAN_B = 128 * CUBE_CHIRP_B;
bit          cube_feed;
int          cube_frames;
int unsigned cube_len       [$];
longint      cube_pass_last [$];

class sk_tests_scrub extends sk_tb_steps;

task automatic t_dispatch_scrub(input string name, inout bit found);
  found = 1;
  case (name)
    "poison_read": t_poison_read();
    "poison_partial": t_poison_partial();
    "poison_full_write": t_poison_full_write();
    "poison_patrol": t_poison_patrol();
    "poison_adjacent", "poison_adjacent_t3", "poison_adjacent_w128": t_poison_adjacent();
    "patrol_regs": t_patrol_regs();
    "patrol_correct": t_patrol_correct();
    "patrol_uncorrectable": t_patrol_uncorrectable();
    "patrol_skip": t_patrol_skip();
    "patrol_period_change": t_patrol_period_change();
    "patrol_stop": t_patrol_stop();
    "patrol_late": t_patrol_late();
    "patrol_starve": t_patrol_starve();
    "patrol_starve_short": t_patrol_starve_short();
    "scrub_wb_race": t_scrub_wb_race();
    "rmw_corrected": t_rmw_corrected();
    "qch_wb_pending": t_qch_wb_pending();
    "exit_partial": t_exit_partial();
    "qch_patrol_error": t_qch_patrol_error();
    "qch_fill_request": t_qch_fill_request();
    "qch_exit_request": t_qch_exit_request();
    "qch_exit_withdraw": t_qch_exit_withdraw();
    "qch_reset_retained": t_qch_reset_retained();
    "reset_first_cycle": t_reset_first_cycle();
    "qch_toggle": t_qch_toggle();
    "qch_deny_again": t_qch_deny_again();
    "throughput_cube", "throughput_cube_small": t_throughput_cube(0);
    "corner_turn_cube", "corner_turn_cube_small": t_throughput_cube(1);
    default: found = 0;
  endcase
endtask

// ---------------------------------------------------------------------------------------------
// poison
task automatic t_poison_read();
  start_all();
  for (int k = 0; k < 8; k++) begin
    longint w;
    w = u_model.word_at((3 * k) % BANKS, 10 + k);
    make_poison(w);
    check_stored(w, "poison_read");
    read_word(k % PORTS, 1, w);
    axi_read((k + 1) % PORTS, 2, byte_of(w), 0, 0, B_INCR);
    quiesce();
  end
  check_log();
  summary = "partial writes over uncorrectable words write poison with SLVERR B; reads SLVERR with RPOISON";
endtask

task automatic t_poison_partial();
  start_all();
  for (int k = 0; k < 6; k++) begin
    longint w;
    w = u_model.word_at((5 * k + 1) % BANKS, 20 + k);
    make_poison(w);
    for (int n = 0; n < 3; n++) begin
      logic [STRB_W-1:0] s;
      s = '0;
      s[(7 * n + k) % STRB_W] = 1'b1;
      write_partial((k + n) % PORTS, 3, w, rand_data(), s);
      quiesce();
      check_stored(w, "poison_partial");
    end
    read_word(k % PORTS, 4, w);
    quiesce();
  end
  check_log();
  summary = "partial writes to poison words: SLVERR B, the bytes merged and the word still poison";
endtask

task automatic t_poison_full_write();
  start_all();
  for (int k = 0; k < 6; k++) begin
    longint w;
    w = u_model.word_at((7 * k + 2) % BANKS, 30 + k);
    make_poison(w);
    write_word(k % PORTS, 5, w, rand_data());
    quiesce();
    check_stored(w, "poison_full_write");
    read_word((k + 1) % PORTS, 6, w);
    quiesce();
  end
  check_log();
  summary = "a full write over a poison word clears it: OKAY B and OKAY data";
endtask

// poison words found by the patrol stay as stored and count once a pass
task automatic t_poison_patrol();
  longint      ws[$];
  logic [31:0] passes;
  int          period;
  period = 2;
  start_all();
  for (int k = 0; k < 6; k++) begin
    longint w;
    w = u_model.word_at((5 * k + 3) % BANKS, ROWS / 2 + 9 * k);
    make_poison(w);
    ws.push_back(w);
  end
  apb_wr(REG_POISON_COUNT, 0);
  check_log();
  scrub_start(period);
  scrub_wait_passes(1, 4 * period * NWORDS, passes);
  scrub_stop();
  quiesce();
  u_model.patrol_settle(1);
  foreach (ws[i]) check_stored(ws[i], "poison_patrol");
  reg_expect(REG_POISON_COUNT, 32'hffff, ws.size(), "poison_patrol POISON_COUNT");
  check_log();
  summary = $sformatf("%0d poison words left by one patrol pass, POISON_COUNT %0d", ws.size(),
                      ws.size());
endtask

// poison plus every single upset and every adjacent double upset in physical columns
task automatic t_poison_adjacent();
  longint w;
  int     step;
  int     pairs;
  int     bad;
  if (!$value$plusargs("STEP=%d", step)) step = 1;
  start_all();
  w = u_model.word_at(3 % BANKS, 5);
  make_poison(w);
  pairs = 0;
  bad   = 0;
  for (int q = $urandom_range(step - 1); q < STORED_W; q += step) begin
    int i0;
    int i1;
    int r0;
    i0 = bit_of_col(q);
    i1 = (q + 1 < STORED_W) ? bit_of_col(q + 1) : -1;
    for (int two = 0; two < 2; two++) begin
      if (two == 1 && i1 < 0) continue;
      flip_word_bit(w, i0);
      if (two == 1) flip_word_bit(w, i1);
      r0 = u_model.beats_checked;
      read_word(q % PORTS, 1, w);
      while (s_axi_rvalid[q%PORTS] !== 1'b1) @(posedge clk);
      n_checks++;
      if (s_axi_rresp[(q%PORTS)*2+:2] !== 2'b10 || s_axi_rpoison[q%PORTS] !== 1'b1) begin
        bad++;
        `SK_ERR(("poison_adjacent: columns %0d%s of a poison word read resp %0d poison %0d", q,
                 two ? "+1" : "", s_axi_rresp[(q%PORTS)*2+:2], s_axi_rpoison[q%PORTS]));
      end
      quiesce();
      flip_word_bit(w, i0);
      if (two == 1) flip_word_bit(w, i1);
      pairs++;
    end
  end
  read_word(0, 2, w);
  quiesce();
  check_stored(w, "poison_adjacent");
  check_log();
  summary = $sformatf(
      "%0d single and adjacent double column upsets of a poison word (column step %0d): %0d read other than SLVERR with RPOISON",
      pairs,
      step,
      bad
  );
endtask

// ---------------------------------------------------------------------------------------------
// patrol
// the patrol registers: access, lock and the values the specification fixes
task automatic t_patrol_regs();
  logic [31:0] v;
  logic [31:0] p0;
  start_all();
  reg_expect(REG_PATROL_CTRL, '1, 0, "reset");
  reg_expect(REG_PATROL_PASSES, '1, 0, "reset");
  reg_expect(REG_PATROL_LAST, '1, 0, "reset");
  reg_expect(REG_PATROL_POS, '1, 0, "reset");
  reg_expect(REG_RETAINED, '1, 0, "reset");
  reg_expect(REG_IN_PASS, '1, 0, "reset");
  // enable alone, period alone: off
  apb_wr(REG_PATROL_CTRL, 32'hffff_ffff, 4'he);
  apb_rd(REG_PATROL_CTRL, v);
  apb_wr(REG_PATROL_CTRL, 32'h1);
  apb_rd(REG_PATROL_POS, v);
  apb_wr(REG_PATROL_CTRL, 32'h0);
  apb_wr(REG_SCRUB_PERIOD, 32'h1);
  apb_rd(REG_PATROL_POS, v);
  // unprivileged writes refused, read-only writes ignored
  apb_wr(REG_PATROL_CTRL, 32'h1, 4'hf, 3'b000);
  apb_rd(REG_PATROL_CTRL, v);
  apb_wr(REG_HARD_FAULTS, 32'h0, 4'hf, 3'b000);
  apb_wr(12'h05c, 32'h1, 4'hf, 3'b010);
  apb_wr(REG_PATROL_PASSES, 32'h1234);
  apb_wr(REG_PATROL_LAST, 32'h1234);
  apb_wr(REG_PATROL_POS, 32'h1234);
  apb_wr(REG_RETAINED, 32'h1);
  apb_wr(REG_IN_PASS, 32'h1);
  for (int k = 0; k < 8; k++) apb_rd(12'h180 + 4 * k, v);
  apb_wr(12'h180, 32'h1);
  apb_rd(12'h1a0, v);
  apb_rd(12'h30c, v);
  // running: passes grow, the position stays inside the cube
  scrub_start(1);
  p0 = 0;
  for (int k = 0; k < 40; k++) begin
    repeat (NWORDS / 8) @(posedge clk);
    apb_rd(REG_PATROL_PASSES, v);
    apb_rd(REG_PATROL_POS, v);
    n_checks++;
    if (v[WORD_W-1:0] >= NWORDS || v[31] !== 1'b1)
      `SK_ERR(("patrol_regs: SCRUB_POS 0x%0h with the patrol on", v));
  end
  // at period 1 credits pile up, so the patrol runs at its own rate, which is held only to the
  // rate of the target's period
  scrub_wait_passes(2, 2 * PATROL_PERIOD_TGT * NWORDS, v);
  apb_rd(REG_PATROL_LAST, v);
  n_checks++;
  if (v < NWORDS || v > PATROL_PERIOD_TGT * NWORDS)
    `SK_ERR(("patrol_regs: SCRUB_LAST %0d, expected %0d (one access a cycle) to %0d (one read per %0d cycles)",
             v, NWORDS, PATROL_PERIOD_TGT * NWORDS, PATROL_PERIOD_TGT));
  // lock: SCRUB_CTRL frozen
  apb_wr(REG_CTRL, 32'h1);
  apb_wr(REG_PATROL_CTRL, 32'h0);
  apb_rd(REG_PATROL_CTRL, v);
  apb_rd(REG_PATROL_POS, v);
  apb_wr(REG_STATUS, 32'h20);
  reset_dut();
  wait_running(all_banks());
  reg_expect(REG_PATROL_CTRL, '1, 0, "after reset");
  reg_expect(REG_PATROL_PASSES, '1, 0, "after reset");
  reg_expect(REG_PATROL_POS, 32'h8000_0000, 0, "after reset");
  summary = "patrol and retention registers: reset, access classes, lock, passes and position";
endtask

// words with stored single and double errors, one pass
task automatic t_patrol_correct();
  longint      ws[$];
  logic [31:0] passes;
  logic [31:0] last;
  int          period;
  int          kinds[$];
  period = 8;
  start_all();
  kinds = '{1, 2, 1, 2, 1, 2, 1, 2};
  for (int k = 0; k < kinds.size(); k++) begin
    longint w;
    w = u_model.word_at((3 * k + 1) % BANKS, 16 + 13 * k);
    write_word(0, 7, w, rand_data());
    quiesce();
    // data bits, then a check bit and the parity bit
    case (k % 4)
      0, 1: for (int n = 0; n < kinds[k]; n++) flip_word_bit(w, (11 * k + 97 * n) % DATA_W);
      2: flip_word_bit(w, DATA_W + k % (GF_M * ECC_T));
      default: begin
        flip_word_bit(w, DATA_W + GF_M * ECC_T);
        flip_word_bit(w, k);
      end
    endcase
    ws.push_back(w);
  end
  check_log();
  scrub_start(period);
  scrub_wait_passes(1, 2 * period * NWORDS, passes);
  scrub_stop();
  quiesce();
  u_model.patrol_settle(1);
  apb_rd(REG_PATROL_LAST, last);
  n_checks++;
  if (last < (NWORDS - 1) * period + 1 || last > NWORDS * period)
    `SK_ERR(("patrol_correct: first pass took %0d cycles, expected %0d to %0d", last,
             (NWORDS - 1) * period + 1, NWORDS * period));
  reg_expect(REG_STATUS, 32'h20, 0, "patrol_correct: an unloaded pass is not late");
  u_model.late_known = 1;
  foreach (ws[i]) check_stored(ws[i], "patrol_correct");
  check_log();
  foreach (ws[i]) read_word(i % PORTS, 1, ws[i]);
  quiesce();
  check_log();
  summary = $sformatf("%0d words with one or two stored errors corrected by one pass of %0d cycles",
                      ws.size(), last);
endtask

// t+1 data errors and an address error become poison over the raw data
task automatic t_patrol_uncorrectable();
  longint      ws[$];
  logic [31:0] passes;
  int          period;
  period = 4;
  start_all();
  for (int k = 0; k < 4; k++) begin
    longint w;
    w = u_model.word_at((5 * k + 2) % BANKS, 40 + 11 * k);
    plant_data(w, ECC_T + 1, 3 * k);
    ws.push_back(w);
  end
  for (int k = 0; k < 3; k++) begin
    longint              w;
    longint              src;
    logic [STORED_W-1:0] ph;
    int                  b;
    int                  r;
    b   = (4 * k + 1) % BANKS;
    r   = 100 + 8 * k;
    w   = u_model.word_at(b, r);
    src = u_model.word_at(b, r ^ (1 << k));
    write_word(0, 7, w, rand_data());
    write_word(1 % PORTS, 7, src, rand_data());
    quiesce();
    bd_peek(b, r ^ (1 << k), ph);
    bd_poke(b, r, ph);
    u_model.copy_stored(src, w);
    ws.push_back(w);
  end
  check_log();
  scrub_start(period);
  scrub_wait_passes(1, 2 * period * NWORDS, passes);
  scrub_stop();
  quiesce();
  u_model.patrol_settle(1);
  foreach (ws[i]) check_stored(ws[i], "patrol_uncorrectable");
  check_log();
  foreach (ws[i]) read_word(i % PORTS, 1, ws[i]);
  quiesce();
  check_log();
  summary = $sformatf("%0d uncorrectable and address-error words poisoned over their raw data",
                      ws.size());
endtask

// a bank in retention is skipped; its exit scrub pass corrects the word
task automatic t_patrol_skip();
  logic [31:0] passes;
  longint      wr;
  longint      wo;
  int          b;
  b = 2 % BANKS;
  start_all();
  wr = u_model.word_at(b, 50);
  wo = u_model.word_at((b + 3) % BANKS, 50);
  plant_data(wr, 1, 9);
  plant_data(wo, 1, 10);
  check_log();
  retain_bank(b);
  scrub_start(4);
  scrub_wait_passes(1, 8 * NWORDS, passes);
  scrub_stop();
  quiesce();
  u_model.patrol_settle(1, 32'h1 << b);
  check_stored(wo, "patrol_skip: running bank");
  check_stored(wr, "patrol_skip: retained bank");
  check_log();
  exit_bank(b, 0);
  check_stored(wr, "patrol_skip: after the exit scrub pass");
  check_log();
  summary = "the patrol skipped a retained bank; its exit scrub pass corrected the word";
endtask

// a new period applies from the next pass; credits left by the first pass carry into the second
task automatic t_patrol_period_change();
  logic [31:0] passes;
  logic [31:0] l1;
  logic [31:0] l2;
  longint      p1;
  longint      p2;
  longint      left;
  p1 = PATROL_PERIOD_TGT;
  p2 = 2 * PATROL_PERIOD_TGT;
  start_all();
  scrub_start(p1);
  repeat (NWORDS * 2) @(posedge clk);
  apb_wr(REG_SCRUB_PERIOD, p2);
  scrub_wait_passes(1, 2 * p1 * NWORDS, passes);
  apb_rd(REG_PATROL_LAST, l1);
  scrub_wait_passes(2, 2 * p2 * NWORDS, passes);
  apb_rd(REG_PATROL_LAST, l2);
  scrub_stop();
  quiesce();
  u_model.patrol_settle(0);
  // credits earned in the first pass's cycles 0, p1, 2 p1 and so on, less one a word
  left = (longint'(l1) - 1) / p1 + 1 - NWORDS;
  if (left < 0) left = 0;
  n_checks += 2;
  if (l1 < (NWORDS - 1) * p1 + 1 || l1 > NWORDS * p1)
    `SK_ERR(("patrol_period_change: pass at period %0d took %0d cycles, expected %0d to %0d", p1,
             l1, (NWORDS - 1) * p1 + 1, NWORDS * p1));
  if (l2 < (NWORDS - left - 1) * p2 + 1 || l2 > (NWORDS - left) * p2)
    `SK_ERR(("patrol_period_change: pass at period %0d with %0d credits left took %0d cycles, expected %0d to %0d",
             p2, left, l2, (NWORDS - left - 1) * p2 + 1, (NWORDS - left) * p2));
  check_log();
  summary = $sformatf("period %0d changed to %0d mid-pass: passes of %0d and %0d cycles", p1, p2,
                      l1, l2);
endtask

// ENABLE cleared mid-pass: the pass ends uncounted; turned on again it starts at word 0
task automatic t_patrol_stop();
  logic [31:0] v;
  logic [31:0] passes;
  longint      early;
  longint      late;
  int          period;
  period = 4;
  start_all();
  early = 100;
  late  = NWORDS - 2;
  plant_data(early, 1, 1);
  plant_data(late, 1, 2);
  check_log();
  scrub_start(period);
  repeat (NWORDS) @(posedge clk);
  apb_rd(REG_PATROL_POS, v);
  n_checks++;
  if (v[WORD_W-1:0] <= early || v[WORD_W-1:0] >= late)
    `SK_ERR(("patrol_stop: position %0d after %0d cycles at period %0d", v[WORD_W-1:0], NWORDS,
             period));
  scrub_stop();
  apb_rd(REG_PATROL_POS, v);
  repeat (period * NWORDS + 200) @(posedge clk);
  reg_expect(REG_PATROL_PASSES, '1, 0, "patrol_stop: the stopped pass");
  quiesce();
  u_model.patrol_settle(1, 0, NWORDS / 2);
  check_stored(early, "patrol_stop: word before the stop");
  check_stored(late, "patrol_stop: word after the stop");
  check_log();
  scrub_start(period);
  apb_rd(REG_PATROL_POS, v);
  n_checks++;
  if (v[WORD_W-1:0] > 8) `SK_ERR(("patrol_stop: restarted at word %0d, expected 0", v[WORD_W-1:0]));
  scrub_wait_passes(1, 2 * period * NWORDS, passes);
  scrub_stop();
  quiesce();
  u_model.patrol_settle(1);
  check_stored(late, "patrol_stop: after a full pass");
  check_log();
  summary = "a stopped pass is not counted and leaves later words; a restart begins at word 0";
endtask

task automatic load_run();
  int n;
  n = 0;
  while (load_on) begin
    for (int p = 0; p < PORTS; p++) begin
      if (q_ar[p].size() < 8) begin
        longint w;
        if (load_kind == 0) w = $urandom_range(NWORDS - 1);
        else w = u_model.word_at($urandom_range(LOAD_BANKS - 1), $urandom_range(ROWS - 1));
        if (load_kind == 0) axi_read(p, n % 16, byte_of(w & ~longint'(15)), 15, MAX_SIZE, B_INCR);
        else read_word(p, n % 16, w);
        load_ops++;
      end
      if (q_aw[p].size() < 4 && c_aw_pushed[p] - c_b_done[p] < 24) begin
        longint w;
        if (load_kind == 0) begin
          data_q_t dq;
          strb_q_t sq;
          w = ($urandom_range(NWORDS / 16 - 1) * 16);
          w = w - (w % (4 * 16)) + 16 * p;
          for (int k = 0; k < 16; k++) begin
            dq.push_back(rand_data());
            sq.push_back('1);
          end
          axi_write(p, n % 16, byte_of(w % NWORDS), 15, MAX_SIZE, B_INCR, 0, dq, sq);
        end else begin
          int r;
          r = 4 * $urandom_range(ROWS / 4 - 1) + p % 4;
          write_word(p, n % 16, u_model.word_at($urandom_range(LOAD_BANKS - 1), r), rand_data());
        end
        load_ops++;
      end
      n++;
    end
    @(posedge clk);
  end
endtask

// a pass that cannot finish at period 1 under port load sets SCRUB_LATE and irq when enabled
task automatic t_patrol_late();
  logic [31:0] passes;
  logic [31:0] v;
  start_all();
  apb_wr(REG_SCRUB_BACKLOG, 0);
  load_kind = 0;
  load_on = 1;
  fork
    load_run();
  join_none
  scrub_start(1);
  scrub_wait_passes(1, 8 * NWORDS, passes);
  load_on = 0;
  scrub_stop();
  quiesce();
  u_model.patrol_settle(0);
  apb_rd(REG_PATROL_LAST, v);
  reg_expect(REG_STATUS, 32'h20, 32'h20, "patrol_late: a pass longer than its interval");
  // the patrol is off, so the bit just read is known from here on
  u_model.status[5]  = 1'b1;
  u_model.late_known = 1;
  n_checks++;
  if (irq !== 1'b0) `SK_ERR(("patrol_late: irq high with IRQ_ENABLE 0"));
  apb_wr(REG_IRQ_ENABLE, 32'h20);
  repeat (8) @(posedge clk);
  n_checks++;
  if (irq !== 1'b1) `SK_ERR(("patrol_late: irq low with SCRUB_LATE set and enabled"));
  apb_wr(REG_STATUS, 32'h20);
  repeat (8) @(posedge clk);
  n_checks++;
  if (irq !== 1'b0) `SK_ERR(("patrol_late: irq high after SCRUB_LATE was cleared"));
  u_model.status[5]  = 1'b0;
  u_model.late_known = 1;
  check_log();
  summary = $sformatf("period 1 under port load: pass of %0d cycles (interval %0d) set SCRUB_LATE and irq",
                      v, NWORDS);
endtask

// load on banks 0 to 3 with the ports' weights above the scrubber's: late without a backlog, on
// time with one
task automatic t_patrol_starve();
  logic [31:0] passes;
  logic [31:0] last[2];
  logic [31:0] st  [2];
  int          period;
  period = PATROL_PERIOD_TGT;
  for (int run = 0; run < 2; run++) begin
    start_all();
    apb_wr(REG_WRR0, 32'hffff_ffff);
    apb_wr(REG_WRR1, 32'h0000_1111);
    apb_wr(REG_SCRUB_BACKLOG, run == 0 ? 0 : 4);
    load_kind = 1;
    load_on = 1;
    fork
      load_run();
    join_none
    scrub_start(period);
    scrub_wait_passes(1, 4 * period * NWORDS, passes);
    load_on = 0;
    scrub_stop();
    quiesce();
    u_model.patrol_settle(0);
    apb_rd(REG_PATROL_LAST, last[run]);
    apb_rd(REG_STATUS, st[run]);
    $display("patrol_starve: backlog %0d, pass of %0d cycles, interval %0d, SCRUB_LATE %0d",
             run == 0 ? 0 : 4, last[run], period * NWORDS, st[run][5]);
  end
  n_checks += 2;
  if (last[0] <= period * NWORDS || !st[0][5])
    `SK_ERR(("patrol_starve: without a backlog the pass took %0d cycles, late %0d; expected late",
             last[0], st[0][5]));
  if (last[1] > period * NWORDS || st[1][5])
    `SK_ERR(("patrol_starve: with a backlog of 4 the pass took %0d cycles, late %0d; interval %0d",
             last[1], st[1][5], period * NWORDS));
  summary = $sformatf("banks 0 to %0d loaded: pass %0d cycles without backlog, %0d with backlog 4 (interval %0d)",
                      LOAD_BANKS - 1, last[0], last[1], period * NWORDS);
endtask

// every port streams reads and writes to bank 0 at period 4, so a patrol read there without the
// slot waits out the ports' whole weighted turn while the patrol earns a credit every 4 cycles
task automatic t_patrol_starve_short();
  localparam int PERIOD = 4;
  localparam int BACKLOG = 4;
  localparam longint INTERVAL = longint'(PERIOD) * NWORDS;
  logic [31:0] passes;
  logic [31:0] last [2];
  logic [31:0] st   [2];
  longint      ops  [2];
  longint      span [2];
  for (int run = 0; run < 2; run++) begin
    start_all();
    apb_wr(REG_WRR0, 32'hffff_ffff);
    apb_wr(REG_WRR1, 32'h0000_1111);
    apb_wr(REG_SCRUB_BACKLOG, run == 0 ? 0 : BACKLOG);
    load_kind = 1;
    load_ops  = 0;
    load_on   = 1;
    fork
      load_run();
    join_none
    span[run] = cycle;
    scrub_start(PERIOD);
    scrub_wait_passes(1, 4 * INTERVAL, passes);
    load_on   = 0;
    ops[run]  = load_ops;
    span[run] = cycle - span[run];
    scrub_stop();
    quiesce();
    u_model.patrol_settle(0);
    apb_rd(REG_PATROL_LAST, last[run]);
    apb_rd(REG_STATUS, st[run]);
    check_log();
    $display("patrol_starve_short: backlog %0d, pass of %0d cycles, interval %0d (%0.3f), SCRUB_LATE %0d, %0d port transfers in %0d cycles",
             run == 0 ? 0 : BACKLOG, last[run], INTERVAL, real'(last[run]) / real'(INTERVAL),
             st[run][5], ops[run], span[run]);

    // the load must keep bank 0 busy, or the case shows nothing
    n_checks++;
    if (2 * ops[run] < span[run])
      `SK_ERR(("patrol_starve_short: %0d port transfers in %0d cycles, expected one every second cycle or more",
               ops[run], span[run]));

    // a pass is late when it runs past its interval
    n_checks++;
    if (st[run][5] !== (last[run] > INTERVAL))
      `SK_ERR(("patrol_starve_short: SCRUB_LATE %0d after a pass of %0d cycles, interval %0d",
               st[run][5], last[run], INTERVAL));
  end

  // without the slot the pass misses 110 % of its interval by at least a further 40 %; with it,
  // it keeps within 110 %
  n_checks += 2;
  if (10 * last[0] < 15 * INTERVAL)
    `SK_ERR(("patrol_starve_short: without a backlog the pass took %0d cycles, expected 1.5 x %0d or more",
             last[0], INTERVAL));
  if (10 * last[1] > 11 * INTERVAL)
    `SK_ERR(("patrol_starve_short: with a backlog of %0d the pass took %0d cycles, over 1.1 x %0d",
             BACKLOG, last[1], INTERVAL));
  summary = $sformatf("every port on bank 0 at period %0d: pass %0d cycles (%0.3f) without backlog, %0d (%0.3f) with backlog %0d",
                      PERIOD, last[0], real'(last[0]) / real'(INTERVAL), last[1],
                      real'(last[1]) / real'(INTERVAL), BACKLOG);
endtask

// ---------------------------------------------------------------------------------------------
// corner cases
// partial writes timed at the patrol's visits to words with a stored error
task automatic t_scrub_wb_race();
  longint      ws   [$];
  longint      t0;
  logic [31:0] passes;
  start_all();
  for (int k = 0; k < 48; k++) begin
    longint w;
    w = u_model.word_at(k % BANKS, 40 + k);
    plant_data(w, 1 + k % 2, k);
    ws.push_back(w);
  end
  ws.sort();
  check_log();
  scrub_start(1);
  t0 = cycle;
  foreach (ws[i]) begin
    logic [STRB_W-1:0] s;
    longint at;
    // the patrol reads at most every second cycle, so word w is visited about 2 w cycles in
    at = t0 + 2 * ws[i] + $urandom_range(16) - 4;
    while (cycle < at) @(posedge clk);
    s = '0;
    s[i%STRB_W] = 1'b1;
    s[(i+9)%STRB_W] = 1'b1;
    write_partial(i % PORTS, 1, ws[i], rand_data(), s);
    s = '0;
    s[(i+3)%STRB_W] = 1'b1;
    write_partial((i + 1) % PORTS, 2, ws[i], rand_data(), s);
  end
  scrub_wait_passes(1, 4 * NWORDS, passes);
  scrub_stop();
  quiesce();
  u_model.patrol_settle(1);
  foreach (ws[i]) check_stored(ws[i], "scrub_wb_race");
  foreach (ws[i]) read_word(i % PORTS, 3, ws[i]);
  quiesce();
  check_log();
  summary = $sformatf("%0d words: partial writes raced patrol write-backs, bytes and corrections kept",
                      ws.size());
endtask

// correctable words under partial writes: merged into corrected data, events from the engine
task automatic t_rmw_corrected();
  start_all();
  for (int k = 0; k < 8; k++) begin
    longint            w;
    logic [STRB_W-1:0] s;
    w = u_model.word_at((k * 5) % BANKS, 70 + k);
    plant_data(w, 1 + k % ECC_T, 13 * k);
    s = '0;
    s[k%STRB_W] = 1'b1;
    s[(k+5)%STRB_W] = 1'b1;
    write_partial(k % PORTS, 1, w, rand_data(), s);
    quiesce();
    check_stored(w, "rmw_corrected");
    reg_expect(REG_LAST_INFO, 32'h8000_00f7, 32'h8000_0001 | (SRC_RMW << 4),
               "rmw_corrected: last capture");
    read_word((k + 1) % PORTS, 2, w);
    quiesce();
  end
  check_log();
  summary = "correctable words met by partial writes: merged into corrected data, CE events from the engine";
endtask

// partial writes streaming into a bank while it is asked to retain: denied
task automatic t_qch_wb_pending();
  bit acc;
  bit den;
  int b;
  int denied;
  start_all();
  denied = 0;
  for (int round = 0; round < 4; round++) begin
    b = (3 + 4 * round) % BANKS;
    for (int p = 0; p < PORTS; p++)
    for (int k = 0; k < 24; k++) begin
      logic [STRB_W-1:0] s;
      s = '0;
      s[(k+p)%STRB_W] = 1'b1;
      write_partial(p, k % 4, u_model.word_at(b, 8 * p + k % 8), rand_data(), s);
    end
    repeat (10 + 7 * round) @(posedge clk);
    u_model.bank_run_known = 0;
    q_request_stop(b, acc, den);
    n_checks++;
    if (acc || !den)
      `SK_ERR(("qch_wb_pending: bank %0d with partial writes pending: accepted %0d denied %0d", b,
               acc, den));
    denied += den;
    q_request_run(b);
    quiesce();
    wait_running(all_banks());
  end
  check_log();
  summary = $sformatf("%0d of 4 retention requests with partial writes pending denied", denied);
endtask

// a partial write waiting on a retained bank completes after the exit in either mode
task automatic t_exit_partial();
  start_all();
  for (int mode = 0; mode < 2; mode++) begin
    int                b;
    longint            w;
    int                b0;
    logic [STRB_W-1:0] s;
    b = (6 + mode) % BANKS;
    w = u_model.word_at(b, 33);
    plant_data(w, 1, 4 + mode);
    retain_bank(b);
    b0 = c_b_done[0];
    s = '0;
    s[2] = 1'b1;
    s[STRB_W-2] = 1'b1;
    write_partial(0, 3, w, rand_data(), s);
    repeat (300) @(posedge clk);
    n_checks += 3;
    if (c_b_done[0] != b0) `SK_ERR(("exit_partial: B of a partial write to retained bank %0d", b));
    if (q_active[b] !== 1'b1)
      `SK_ERR(("exit_partial: qactive of retained bank %0d low with a partial write waiting", b));
    if (q_acceptn[b] !== 1'b0) `SK_ERR(("exit_partial: retained bank %0d left retention", b));
    exit_bank(b, mode);
    quiesce();
    check_stored(w, mode ? "exit_partial: fill exit" : "exit_partial: scrub exit");
    read_word(1 % PORTS, 4, w);
    quiesce();
  end
  check_log();
  summary = "a partial write waiting on a retained bank: B OKAY after the scrub and the fill exit, data merged";
endtask

// retention asked in each cycle around the patrol's find of an error
task automatic t_qch_patrol_error();
  longint w;
  int     b;
  int     period;
  longint t_cal;
  int     n_acc;
  int     n_den;
  period = 16;
  w = 2;
  b = u_model.bank_of(w);
  t_cal = -1;
  n_acc = 0;
  n_den = 0;
  for (int d = -1; d < 30; d++) begin
    longint t0;
    bit     acc;
    bit     den;
    start_all();
    apb_wr(REG_CE_THRESH, 1);
    plant_data(w, 1, 3);
    apb_wr(REG_SCRUB_PERIOD, period);
    @(posedge clk);
    apb_wr(REG_PATROL_CTRL, 1);
    t0 = cycle;
    if (d < 0) begin
      // calibration: cycles from the enable to alarm_ce of the patrol's find
      while (alarm_ce !== 1'b1 && cycle - t0 < 4 * period + 200) @(posedge clk);
      t_cal = cycle - t0;
      $display("qch_patrol_error: alarm_ce %0d cycles after the enable", t_cal);
      scrub_stop();
      quiesce();
      u_model.patrol_settle(1, 0, 3);
      continue;
    end
    // qreqn falls from 16 cycles before the alarm to 13 after
    while (cycle < t0 + t_cal - 16 + d) @(posedge clk);
    u_model.bank_run_known = 0;
    q_request_stop(b, acc, den);
    if (acc) begin
      bit visited;
      // the find is visible on alarm_ce; without it the patrol skipped the retained word
      repeat (40) @(posedge clk);
      visited = alarm_ce;
      n_acc++;
      scrub_stop();
      quiesce();
      u_model.patrol_settle(visited ? 1 : 0, 0, 3);
      check_stored(w, $sformatf("qch_patrol_error: retained %0d cycles from the alarm", d - 16));
      repeat (100) @(posedge clk);
      check_stored(w, $sformatf("qch_patrol_error: still retained, %0d", d - 16));
      exit_bank(b, 0);
    end else begin
      n_den++;
      scrub_stop();
      q_request_run(b);
      quiesce();
      u_model.patrol_settle(1, 0, 3);
      wait_running(all_banks());
      check_stored(w, "qch_patrol_error: denied");
    end
    check_log();
  end
  summary = $sformatf("retention asked in 30 cycles around a patrol find: %0d accepted with the word written back, %0d denied",
                      n_acc, n_den);
endtask

// a request in the reset fill and in an exit pass is denied and the pass completes
task automatic t_qch_fill_request();
  bit          acc;
  bit          den;
  int          b;
  logic [31:0] v;
  b = 4 % BANKS;
  set_all_reqn(1'b1);
  reset_dut();
  repeat (20) @(posedge clk);
  apb_rd(REG_IN_PASS, v);
  n_checks++;
  if (v[b] !== 1'b1) `SK_ERR(("qch_fill_request: BANK_PASS 0x%0h early in the fill", v));
  q_request_stop(b, acc, den);
  n_checks++;
  if (acc || !den) `SK_ERR(("qch_fill_request: accepted %0d denied %0d in the fill", acc, den));
  // qreqn stays low: the fill ends and the bank runs while denying
  repeat (ROWS + 50) @(posedge clk);
  q_expect(b, 1'b1, 1'b1, "after the fill with qreqn low");
  wait_running(all_banks());
  reg_expect(REG_IN_PASS, '1, 0, "qch_fill_request: fills done");
  for (int r = 0; r < ROWS; r += 7) read_word(r % PORTS, 1, u_model.word_at(b, r));
  quiesce();
  q_expect(b, 1'b1, 1'b1, "serving while denying");
  q_request_run(b);
  q_expect(b, 1'b1, 1'b0, "after qreqn rose");
  check_log();
  summary = "a retention request in the reset fill denied; the fill completed and the bank served while denying";
endtask

task automatic t_qch_exit_request();
  start_all();
  for (int mode = 0; mode < 2; mode++) begin
    bit          acc;
    bit          den;
    int          b;
    longint      w;
    logic [31:0] m;
    b = (9 + mode) % BANKS;
    w = u_model.word_at(b, ROWS - 3);
    plant_data(w, 1, 20 + mode);
    retain_bank(b);
    apb_rd(REG_EXIT_MODE, m);
    m[b] = mode;
    apb_wr(REG_EXIT_MODE, m);
    u_model.bank_pass(b, mode, 4 * ROWS + 2000);
    qreqn_set[b] <= 1'b1;
    while (q_acceptn[b] !== 1'b1) @(posedge clk);
    repeat (8) @(posedge clk);
    reg_expect(REG_IN_PASS, 32'h1 << b, 32'h1 << b, "qch_exit_request: in the exit pass");
    u_model.bank_run_known = 0;
    q_request_stop(b, acc, den);
    n_checks++;
    if (acc || !den)
      `SK_ERR(("qch_exit_request: bank %0d accepted %0d denied %0d in its %s exit", b, acc, den,
               mode ? "fill" : "scrub"));
    // an exit scrub pass takes at most 5 cycles a row
    wait_running(all_banks(), 5 * ROWS + 200);
    q_expect(b, 1'b1, 1'b1, "after the exit pass with qreqn low");
    reg_expect(REG_IN_PASS, 32'h1 << b, 0, "qch_exit_request: after the exit pass");
    check_stored(w, "qch_exit_request");
    read_word(0, 1, w);
    quiesce();
    q_request_run(b);
  end
  check_log();
  summary = "retention requests in a scrub and a fill exit pass denied; the passes completed";
endtask

// a retention request in an exit pass, withdrawn before the pass ends: the bank goes back to the
// pass without denying and runs when it ends
task automatic t_qch_exit_withdraw();
  start_all();
  for (int mode = 0; mode < 2; mode++) begin
    bit          acc;
    bit          den;
    int          b;
    longint      w;
    logic [31:0] m;
    b = (5 + mode) % BANKS;
    w = u_model.word_at(b, ROWS - 5);
    plant_data(w, 1, 30 + mode);
    retain_bank(b);
    apb_rd(REG_EXIT_MODE, m);
    m[b] = mode;
    apb_wr(REG_EXIT_MODE, m);
    u_model.bank_pass(b, mode, 4 * ROWS + 2000);
    qreqn_set[b] <= 1'b1;
    while (q_acceptn[b] !== 1'b1) @(posedge clk);
    repeat (8) @(posedge clk);
    u_model.bank_run_known = 0;
    q_request_stop(b, acc, den);
    n_checks++;
    if (acc || !den)
      `SK_ERR(("qch_exit_withdraw: bank %0d accepted %0d denied %0d in its %s exit", b, acc, den,
               mode ? "fill" : "scrub"));
    q_request_run(b);
    reg_expect(REG_IN_PASS, 32'h1 << b, 32'h1 << b, "qch_exit_withdraw: still in the exit pass");
    wait_running(all_banks(), 5 * ROWS + 200);
    q_expect(b, 1'b1, 1'b0, "after the exit pass with the request withdrawn");
    reg_expect(REG_IN_PASS, 32'h1 << b, 0, "qch_exit_withdraw: after the exit pass");
    check_stored(w, "qch_exit_withdraw");
    read_word(0, 1, w);
    quiesce();
  end
  check_log();
  summary = "retention requests withdrawn in a scrub and a fill exit pass; the passes completed";
endtask

// block reset with a bank retained: it stays stopped until qreqn rises, then fills
task automatic t_qch_reset_retained();
  int     b;
  longint w;
  b = 11 % BANKS;
  start_all();
  w = u_model.word_at(b, 7);
  write_word(0, 1, w, rand_data());
  quiesce();
  retain_bank(b);
  reset_dut();
  u_model.bank_run_known = 0;
  repeat (ROWS + 100) begin
    @(posedge clk);
    if (q_acceptn[b] !== 1'b0) begin
      `SK_ERR(("qch_reset_retained: bank %0d raised qacceptn after reset with qreqn low", b));
      break;
    end
  end
  n_checks++;
  wait_running(all_banks() & ~(32'h1 << b));
  reg_expect(REG_BANK_RUN, 32'h1 << b, 0, "qch_reset_retained: stopped after reset");
  reg_expect(REG_RETAINED, 32'h1 << b, 0, "qch_reset_retained: stopped is not retained");
  q_request_run(b);
  wait_running(all_banks());
  read_word(0, 2, w);
  quiesce();
  check_stored(w, "qch_reset_retained");
  check_log();
  summary = "reset with a bank retained: qacceptn low until qreqn rose, then the bank filled";
endtask

// resets in mid-traffic with the patrol on, a bank retained and an exit pass running; accesses in
// the first cycle after each
task automatic t_reset_first_cycle();
  logic [31:0] v;
  start_all();
  set_rand_knobs(15, 20, 0);
  for (int r = 0; r < 3; r++) begin
    int b;
    b = (5 + r) % BANKS;
    for (int k = 0; k < 4; k++) plant_data(u_model.word_at(k, 20 + r), 1, k);
    scrub_start(2);
    if (r == 1) retain_bank(b);
    if (r == 2) begin
      retain_bank(b);
      qreqn_set[b] <= 1'b1;
      while (q_acceptn[b] !== 1'b1) @(posedge clk);
    end
    for (int i = 0; i < 16; i++) begin
      axi_rand_write(i % PORTS, i, 0, CUBE_BYTES / 4);
      axi_rand_read(i % PORTS, i, 0, CUBE_BYTES / 4);
    end
    repeat (60 + 40 * r) @(posedge clk);
    qreqn_set = '1;
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int p = 0; p < PORTS; p++) begin
      write_word(p, 1, 8 * p + 1, rand_data());
      read_word(p, 2, 8 * p);
      read_word(p, 3, 8 * p + 1);
    end
    u_model.bank_run_known = 0;
    quiesce();
    wait_running(all_banks());
    apb_rd(REG_PATROL_CTRL, v);
    reg_expect(REG_PATROL_PASSES, '1, 0, "reset_first_cycle: after reset");
    reg_expect(REG_RETAINED, '1, 0, "reset_first_cycle: after reset");
    for (int p = 0; p < PORTS; p++) axi_read(p, 4, 0, 15, MAX_SIZE, B_INCR);
    quiesce();
    check_log();
  end
  summary = "resets under traffic with the patrol on, a bank retained and in its exit pass; accesses in the first cycle after each";
endtask

// qreqn withdrawn inside the drain: back to running with no accept or deny
task automatic t_qch_toggle();
  int b;
  start_all();
  for (int d = 1; d <= 12; d++) begin
    b = (d * 3) % BANKS;
    u_model.bank_run_known = 0;
    @(posedge clk);
    qreqn_set[b] <= 1'b0;
    repeat (d) begin
      @(posedge clk);
      q_expect(b, 1'b1, 1'b0, $sformatf("qreqn low %0d cycles", d));
    end
    qreqn_set[b] <= 1'b1;
    repeat (30) begin
      @(posedge clk);
      if (q_acceptn[b] !== 1'b1 || q_deny[b] !== 1'b0) begin
        q_expect(b, 1'b1, 1'b0, $sformatf("after a withdrawal at %0d cycles", d));
        break;
      end
    end
    n_checks++;
    write_word(d % PORTS, 1, u_model.word_at(b, d), rand_data());
    read_word((d + 1) % PORTS, 2, u_model.word_at(b, d));
    quiesce();
    wait_running(all_banks());
  end
  check_log();
  summary = "qreqn withdrawn 1 to 12 cycles into the drain: no accept, no deny, the bank serves";
endtask

// deny, qreqn high, then a new request on the idle bank is accepted
task automatic t_qch_deny_again();
  bit acc;
  bit den;
  int b;
  b = 13 % BANKS;
  start_all();
  for (int p = 0; p < PORTS; p++)
  for (int k = 0; k < 16; k++) write_word(p, k, u_model.word_at(b, 16 * p + k), rand_data());
  repeat (4) @(posedge clk);
  u_model.bank_run_known = 0;
  q_request_stop(b, acc, den);
  n_checks++;
  if (acc || !den) `SK_ERR(("qch_deny_again: busy bank %0d accepted %0d denied %0d", b, acc, den));
  q_request_run(b);
  quiesce();
  retain_bank(b);
  exit_bank(b, 0);
  for (int p = 0; p < PORTS; p++) read_word(p, 1, u_model.word_at(b, 16 * p + 3));
  quiesce();
  check_log();
  summary = "a denied request withdrawn, then a new request on the idle bank accepted and exited";
endtask

function automatic longint cube_addr(input int r, input int c, input int v);
  return longint'(v) * CUBE_CHAN_B + longint'(c) * CUBE_CHIRP_B + longint'(r) * CUBE_RANGE_B;
endfunction

// port p writes the range lines (c, v) with (v * 128 + c) % PORTS == p; its reads are spread
// over the cube as below, so all ports together read every word of every channel in turn
task automatic cube_port(input int p, input int nchan, input bit corner);
  int line;
  int seq;
  int rw;
  int v;
  int j;
  int k;
  int id;
  line = p;
  seq = p;
  rw = p;
  v = 0;
  j = 0;
  k = 0;
  id = 0;
  while (cube_feed) begin
    if (q_aw[p].size() < 4 && c_aw_pushed[p] - c_b_done[p] < 32) begin
      data_q_t dq;
      strb_q_t sq;
      for (int half = 0; half < 2; half++) begin
        dq.delete();
        sq.delete();
        for (int n = 0; n < 16; n++) begin
          dq.push_back(rand_data());
          sq.push_back('1);
        end
        axi_write(p, id % 16, cube_addr(128 * half, line % 128, (line / 128) % nchan), 15,
                  MAX_SIZE, B_INCR, 0, dq, sq);
        id++;
      end
      line += PORTS;
    end

    // sequence seq of a channel: half seq % 2 of the range lines of chirps 16 * (seq / 2) up
    if (!corner && q_ar[p].size() < 8) begin
      int ch;
      int half;
      ch   = (seq / 16) % nchan;
      half = seq % 2;
      axi_read(p, id % 16, cube_addr(128 * half, 16 * ((seq % 16) / 2) + k, ch), 15, MAX_SIZE,
               B_INCR);
      id++;
      k++;
      if (k == 16) begin
        k = 0;
        seq += PORTS;
        if (seq >= 16 * nchan) begin
          seq = p;
          if (p == 0) cube_frames++;
        end
      end
    end

    // range word rw of 16 chirps, one word a chirp
    if (corner && q_ar[p].size() < 16) begin
      for (int n = 0; n < 16; n++)
      axi_read(p, id % 16, cube_addr(8 * rw, 16 * j + n, v), 0, MAX_SIZE, B_INCR);
      id++;
      j++;
      if (j == 8) begin
        j = 0;
        rw += PORTS;
        if (rw >= 32) begin
          rw = p;
          v = (v + 1) % nchan;
          if (v == 0 && p == 0) cube_frames++;
        end
      end
    end
    @(posedge clk);
  end
endtask

// corner: the corner-turn load, whose figure is reported but has no target
task automatic t_throughput_cube(input bit corner);
  int          period;
  int          npass;
  int          nchan;
  real         share;
  real         steady;
  real         rshare;
  real         wshare;
  logic [31:0] passes;
  logic [31:0] seen;
  logic [31:0] v;
  real         worst;
  longint      interval;
  longint      t_on;
  longint      span;
  longint      next_note;
  string       load;
  string       verdict;
  if (!$value$plusargs("PERIOD=%d", period)) period = 8;
  if (!$value$plusargs("PASSES=%d", npass)) npass = 1;
  nchan = int'(CUBE_BYTES / CUBE_CHAN_B);
  interval = longint'(period) * NWORDS;
  load = corner ? "corner-turn reads" : "16-beat chirp-strided read bursts";
  if (nchan < 1 || CUBE_BYTES % CUBE_CHAN_B != 0)
    `SK_ERR(("throughput_cube: the cube of %0d bytes holds no whole channel", CUBE_BYTES));
  if (period > PATROL_PERIOD_TGT)
    `SK_ERR(("throughput_cube: patrol period %0d, the target asks for at most %0d", period,
             PATROL_PERIOD_TGT));
  start_all();
  set_backpressure(100, 100, 100);
  cube_frames = 0;
  cube_feed = 1;
  tp_start();
  for (int p = 0; p < PORTS; p++) begin
    fork
      automatic int pp = p;
      cube_port(pp, nchan, corner);
    join_none
  end
  repeat (200) @(posedge clk);
  scrub_start(period);
  t_on  = cycle;
  next_note = 131072;
  seen  = 0;
  worst = 0.0;
  do begin
    repeat (256) @(posedge clk);
    // progress of a long run
    if (cycle - t_on >= next_note) begin
      next_note += 131072;
      $display("throughput_cube: %0d cycles with the patrol on, %.3f of %0d x %0d bytes a cycle so far",
               cycle - t_on, real'(tp_beats) / (real'(cycle - tp_first) * 2 * PORTS), 2 * PORTS,
               STRB_W);
    end
    apb_rd(REG_PATROL_PASSES, passes);
    if (passes != seen) begin
      apb_rd(REG_PATROL_LAST, v);
      cube_pass_last.push_back(v);
      seen = passes;
      $display("throughput_cube: pass %0d took %0d cycles, %.3f of the interval of %0d (bound %.2f)",
               passes, v, real'(v) / real'(interval), interval, PATROL_SHARE);
      if (real'(v) / real'(interval) > worst) worst = real'(v) / real'(interval);
      n_checks++;
      if (real'(v) > PATROL_SHARE * real'(interval))
        `SK_ERR(("throughput_cube: pass of %0d cycles, bound %.0f", v, PATROL_SHARE * interval));
    end
  end while (passes < npass && cycle - t_on < longint'(npass + 2) * interval);
  cube_feed = 0;
  quiesce();
  tp_stop(2 * PORTS, share, steady);
  scrub_stop();
  u_model.patrol_settle(0);
  span = tp_last - tp_first + 1;
  rshare = real'(tp_rbeats) / (real'(span) * PORTS);
  wshare = real'(tp_beats - tp_rbeats) / (real'(span) * PORTS);
  n_checks++;
  if (passes < npass)
    `SK_ERR(("throughput_cube: %0d of %0d passes completed under load", passes, npass));
  if (!corner && share < TPUT_SHARE)
    `SK_ERR(("throughput_cube: %.3f of %0d x %0d bytes a cycle over the run, bound %.2f", share,
             2 * PORTS, STRB_W, TPUT_SHARE));
  verdict = corner ? "reported, no target" : $sformatf("bound %.2f", TPUT_SHARE);
  $display(
      "throughput_cube: %s, %0d beats in %0d cycles from the first beat to the last, %.3f of %0d x %0d bytes a cycle (%s); R %.3f and W %.3f of their %0d channels; %.3f over the middle 80%% of beats (not compared); %0d read rounds of the cube",
      load, tp_beats, span, share, 2 * PORTS, STRB_W, verdict, rshare, wshare, PORTS, steady,
      cube_frames);
  $display("throughput_cube: patrol period %0d, %0d passes, worst %.3f of the interval (bound %.2f)",
           period, passes, worst, PATROL_SHARE);
  check_log();
  summary = $sformatf(
      "cube load of %0d channels with %s: %.3f of %0d x %0d bytes a cycle over the whole run (%s); patrol period %0d, %0d passes, worst pass %.3f of its interval (bound %.2f)",
      nchan,
      load,
      share,
      2 * PORTS,
      STRB_W,
      verdict,
      period,
      passes,
      worst,
      PATROL_SHARE
  );
endtask

endclass
