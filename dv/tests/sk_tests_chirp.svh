// chirp-aligned patrol: window rules, register races, lag limit and pass bounds

class sk_tests_chirp extends sk_tb_steps;

localparam logic [11:0] CH_REG_ALIGN = 12'h260;
localparam logic [11:0] CH_REG_FORCED = 12'h264;
localparam logic [11:0] CH_REG_COUNT = 12'h268;
localparam logic [31:0] CH_ENABLE = 32'h1;
localparam logic [31:0] CH_ALIGN = 32'h2;
localparam logic [31:0] CH_WIN_BIT = 32'h4000_0000;
// one clock period of the testbench, in its time unit
localparam realtime CH_T = 10.0;

bit     load_on;
longint load_ops;
int     windows_seen;
int     pos_reads;

task automatic t_dispatch_chirp(input string name, inout bit found);
  found = 1;
  case (name)
    "chirp_count": t_chirp_count();
    "chirp_guard_rise": t_chirp_guard_rise();
    "chirp_short_pulse": t_chirp_short_pulse();
    "chirp_window_phases": t_chirp_window_phases();
    "chirp_lock": t_chirp_lock();
    "chirp_cfg_mismatch": t_chirp_cfg_mismatch();
    "chirp_retain_gap": t_chirp_retain(0);
    "chirp_retain_ramp": t_chirp_retain(1);
    "chirp_patrol_toggle": t_chirp_patrol_toggle();
    "chirp_stuck_low": t_chirp_bound(0);
    "chirp_stuck_high": t_chirp_bound(1);
    "chirp_guard_long": t_chirp_bound(2);
    "chirp_window_short": t_chirp_bound(3);
    "chirp_lag_default": t_chirp_bound(4);
    "chirp_lag_tenth": t_chirp_bound(5);
    "chirp_guard_saturate": t_chirp_guard_saturate();
    "chirp_lock_wait": t_chirp_lock_wait();
    default: found = 0;
  endcase
endtask

// ---------------------------------------------------------------------------------------------
// steps

function automatic logic [31:0] align_word(input int guard, input int window);
  return {16'(window), 16'(guard)};
endfunction

// SCRUB_POS, checked by the model; returns the window bit
task automatic pos_read(output bit win);
  logic [31:0] v;
  apb_rd(REG_PATROL_POS, v);
  win = v[30];
  pos_reads++;
  if (win) windows_seen++;
endtask

// back-to-back reads of the window and the rise count for n cycles
task automatic watch(input int n);
  longint      t0;
  logic [31:0] v;
  bit          win;
  t0 = cycle;
  while (cycle - t0 < n) begin
    pos_read(win);
    apb_rd(CH_REG_COUNT, v);
  end
endtask

task automatic watch_pos(input int n);
  longint t0;
  bit     win;
  t0 = cycle;
  while (cycle - t0 < n) pos_read(win);
endtask

// poll the window bit until it reads v
task automatic wait_window(input bit v, input int limit, input string what);
  longint t0;
  bit     win;
  t0 = cycle;
  do pos_read(win); while (win != v && cycle - t0 < limit);
  n_checks++;
  if (win != v)
    `SK_ERR(("%s: window bit still %0d after %0d cycles", what, win, limit));
endtask

task automatic count_expect(input int exp, input string what);
  logic [31:0] v;
  apb_rd(CH_REG_COUNT, v);
  n_checks++;
  if (v != exp) `SK_ERR(("%s: CHIRP_COUNT %0d, expected %0d", what, v, exp));
endtask

// a level change placed one time unit after a rising clock edge
task automatic level_at_edge(input bit v);
  @(posedge clk);
  u_chirp.set_level(v);
endtask

// port load over the whole cube: full words only, so no word is locked and no patrol read waits
// on the hazard table
task automatic load_run();
  int n;
  n = 0;
  while (load_on) begin
    for (int p = 0; p < PORTS; p++) begin
      if (q_ar[p].size() < 4 && c_ar_pushed[p] - c_rlast_done[p] < 8) begin
        longint w;
        w = $urandom_range(NWORDS - 1) & ~longint'(3);
        axi_read(p, n % 16, byte_of(w), 3, MAX_SIZE, B_INCR);
        load_ops++;
      end
      if (q_aw[p].size() < 2 && c_aw_pushed[p] - c_b_done[p] < 8) begin
        longint  w;
        data_q_t dq;
        strb_q_t sq;
        w = $urandom_range(NWORDS - 1) & ~longint'(3);
        for (int k = 0; k < 4; k++) begin
          dq.push_back(rand_data());
          sq.push_back('1);
        end
        axi_write(p, n % 16, byte_of(w), 3, MAX_SIZE, B_INCR, 0, dq, sq);
        load_ops++;
      end
      n++;
    end
    @(posedge clk);
  end
endtask

task automatic load_start();
  load_on  = 1;
  load_ops = 0;
  fork
    load_run();
  join_none
endtask

task automatic load_stop();
  load_on = 0;
  quiesce();
endtask

// wait for the next pass, return its length
task automatic next_pass(input logic [31:0] after, input longint limit, output logic [31:0] last);
  logic [31:0] passes;
  scrub_wait_passes(after + 1, limit, passes);
  apb_rd(REG_PATROL_LAST, last);
  n_checks++;
  if (passes != after + 1)
    `SK_ERR(("chirp: SCRUB_PASSES %0d, expected %0d (a pass shorter than the polling)", passes,
             after + 1));
endtask

// a pass against the 110 % target and the bound of the lag limit
function automatic void pass_bound(input string what, input logic [31:0] last, input int period,
                                   input int lag);
  longint interval;
  longint bound;
  interval = longint'(period) * NWORDS;
  bound    = longint'(period) * (NWORDS + lag);
  n_checks++;
  if (last > bound)
    `SK_ERR(("%s: pass of %0d cycles, the lag limit %0d bounds it to %0d", what, last, lag, bound));
  if (lag <= NWORDS / 10 && real'(last) > PATROL_SHARE * real'(interval))
    `SK_ERR(("%s: pass of %0d cycles, over %.2f of its interval %0d", what, last, PATROL_SHARE,
             interval));
endfunction

// with alignment on a pass is late only past the bound of its lag limit
task automatic late_expect(input string what, input logic [31:0] last, input int period,
                           input int lag);
  logic [31:0] v;
  longint      late_at;
  late_at = longint'(period) * (NWORDS + lag);
  apb_rd(REG_STATUS, v);
  n_checks++;
  if (last < late_at && v[5])
    `SK_ERR(("%s: SCRUB_LATE set after a pass of %0d cycles, late point %0d", what, last, late_at));
  if (last > late_at + 1 && !v[5])
    `SK_ERR(("%s: SCRUB_LATE clear after a pass of %0d cycles, late point %0d", what, last, late_at));
  apb_wr(REG_STATUS, 32'h20);
endtask

task automatic forced_read(output logic [31:0] v);
  apb_rd(CH_REG_FORCED, v);
endtask

// patrol off and its reads settled, the model told
task automatic patrol_end(input int visits, input logic [31:0] skip = 0);
  scrub_stop();
  quiesce();
  u_model.patrol_settle(visits, skip);
  u_model.ch_bound_on = 0;
endtask

function automatic void report(input string s);
  u_model.ch_report();
  summary = $sformatf("%s; %0d window reads, %0d open", s, pos_reads, windows_seen);
endfunction

// ---------------------------------------------------------------------------------------------
// rises and windows under jittered chirps, each setting long enough to open and close windows
task automatic t_chirp_count();
  int settings[5][5] = '{
      '{30, 12, 4, 6, 20},
      '{40, 30, 8, 10, 0},
      '{20, 60, 15, 5, 12},
      '{8, 8, 3, 0, 3},
      '{100, 25, 20, 18, 4}
  };
  int rises0;
  start_all();
  apb_wr(REG_PATROL_CTRL, CH_ALIGN);
  rises0 = u_chirp.rises_driven;
  foreach (settings[k]) begin
    // a low level of 6 cycles or more between settings, so no rise is lost at the change
    u_chirp.stop(1'b0);
    repeat (6) @(posedge clk);
    apb_wr(CH_REG_ALIGN, align_word(settings[k][3], settings[k][4]));
    u_chirp.start(settings[k][0] * CH_T, settings[k][1] * CH_T, settings[k][2] * CH_T, 11 + k);
    watch(3000);
  end
  u_chirp.stop(1'b0);
  repeat (8) @(posedge clk);
  // every ramp and gap lasts 4 cycles or more, so every rise is counted
  count_expect(u_chirp.rises_driven - rises0, "chirp_count");
  n_checks++;
  if (windows_seen == 0) `SK_ERR(("chirp_count: no read saw the window open"));
  check_log();
  report($sformatf("%0d rises counted", u_chirp.rises_driven - rises0));
endtask

// the largest guard: the window opens 65,536 cycles after alignment is enabled with the input low,
// and stays open once the guard count has saturated
task automatic t_chirp_guard_saturate();
  longint t0;
  bit     win;
  start_all();
  u_chirp.set_level(1'b0);
  apb_wr(CH_REG_ALIGN, align_word(16'hffff, 0));
  apb_wr(REG_PATROL_CTRL, CH_ALIGN);
  t0 = cycle;
  repeat (65000) @(posedge clk);
  pos_read(win);
  n_checks++;
  if (win) `SK_ERR(("chirp_guard_saturate: window open %0d cycles after enabling", cycle - t0));
  wait_window(1'b1, 1000, "chirp_guard_saturate");
  repeat (3000) @(posedge clk);
  pos_read(win);
  n_checks++;
  if (!win) `SK_ERR(("chirp_guard_saturate: window closed with the guard count saturated"));
  level_at_edge(1'b1);
  repeat (8) @(posedge clk);
  pos_read(win);
  n_checks++;
  if (win) `SK_ERR(("chirp_guard_saturate: window open in a ramp"));
  check_log();
  report($sformatf("window opened after a guard of 65,535 cycles, %0d window reads", windows_seen));
endtask

// a patrol read that waits on a lock while the window is open is made after the window has closed on
// WINDOW, with its credits below the lag limit, and counts as forced
task automatic t_chirp_lock_wait();
  logic [31:0] pos;
  logic [31:0] v;
  longint      w;
  longint      t0;
  start_all();
  u_chirp.set_level(1'b0);
  apb_wr(CH_REG_ALIGN, align_word(0, 0));
  apb_wr(REG_SCRUB_BACKLOG, 1000);
  apb_wr(REG_SCRUB_PERIOD, 64);
  apb_wr(REG_PATROL_CTRL, CH_ALIGN | 32'h1);
  repeat (300) @(posedge clk);
  apb_rd(REG_PATROL_POS, pos);
  w = longint'(pos[WORD_W-1:0]);
  for (int i = 0; i < 12; i++) write_partial(0, i, w, rand_data(), STRB_W'(1) << (i % STRB_W));
  t0 = cycle;
  wait (tb.u_dut.u_scrub.sc_lock_wait != '0 || cycle - t0 > 2000);
  n_checks++;
  if (tb.u_dut.u_scrub.sc_lock_wait == '0)
    `SK_ERR(("chirp_lock_wait: the patrol never waited on the lock of word 0x%0h", w));
  apb_wr(CH_REG_ALIGN, align_word(0, 1));
  quiesce();
  repeat (200) @(posedge clk);
  forced_read(v);
  n_checks++;
  if (v == 0) `SK_ERR(("chirp_lock_wait: SCRUB_FORCED 0 after the waited-on read"));
  check_log();
  report($sformatf("word 0x%0h waited on, SCRUB_FORCED %0d", w, v));
endtask

// ramps that start in the guard or on the cycle the window opens leave the gap without a window
task automatic t_chirp_guard_rise();
  localparam int GUARD = 20;
  int gaps[$] = '{1, 3, 10, GUARD - 1, GUARD, GUARD + 1, GUARD + 2, GUARD + 5, 3 * GUARD};
  int opened[$];
  start_all();
  apb_wr(CH_REG_ALIGN, align_word(GUARD, 0));
  apb_wr(REG_PATROL_CTRL, CH_ALIGN);
  foreach (gaps[i]) begin
    int seen;
    seen = 0;
    // the read's setup cycle steps over the gap from one repeat to the next
    for (int r = 0; r < 6; r++) begin
      int seen0;
      seen0 = windows_seen;
      level_at_edge(1'b1);
      repeat (12) @(posedge clk);
      u_chirp.set_level(1'b0);
      fork
        begin
          #(gaps[i] * CH_T);
          u_chirp.set_level(1'b1);
        end
        begin
          repeat (r) @(posedge clk);
          watch_pos(gaps[i] + 8);
        end
      join
      seen += windows_seen - seen0;
    end
    opened.push_back(seen);
    n_checks++;
    // L is low for exactly the gap's cycles; a gap of GUARD + 1 cycles or less never opens
    if (gaps[i] <= GUARD + 1 && seen != 0)
      `SK_ERR(("chirp_guard_rise: gap of %0d cycles with GUARD %0d, %0d reads saw a window", gaps[i],
               GUARD, seen));
    if (gaps[i] >= GUARD + 5 && seen == 0)
      `SK_ERR(("chirp_guard_rise: gap of %0d cycles with GUARD %0d, no read saw the window", gaps[i],
               GUARD));
  end
  u_chirp.set_level(1'b0);
  repeat (8) @(posedge clk);
  count_expect(u_chirp.rises_driven, "chirp_guard_rise");
  check_log();
  report($sformatf("gaps %p cycles, reads with the window open %p", gaps, opened));
endtask

// pulses shorter than 4 cycles at every phase of the clock, some with edges on the clock edge;
// 4 cycles and more always count
task automatic t_chirp_short_pulse();
  realtime widths[$] = '{0.2, 0.5, 0.9, 1.0, 1.5, 2.0, 2.7, 3.0, 3.5, 3.9, 4.0, 4.5, 6.0};
  logic [31:0] c0;
  logic [31:0] c1;
  int          missed;
  int          counted;
  start_all();
  apb_wr(CH_REG_ALIGN, align_word(2, 0));
  apb_wr(REG_PATROL_CTRL, CH_ALIGN);
  missed  = 0;
  counted = 0;
  foreach (widths[i]) begin
    for (int phase = 0; phase < 10; phase++) begin
      apb_rd(CH_REG_COUNT, c0);
      @(posedge clk);
      u_chirp.on_clock_edge = (phase == 0);
      if (phase != 0) #(phase * CH_T / 10.0);
      u_chirp.pulse(widths[i] * CH_T);
      u_chirp.on_clock_edge = 1'b0;
      watch(12);
      apb_rd(CH_REG_COUNT, c1);
      n_checks++;
      if (c1 - c0 > 1)
        `SK_ERR(("chirp_short_pulse: one pulse of %.1f cycles counted %0d times", widths[i],
                 c1 - c0));
      if (widths[i] >= 4.0 && c1 != c0 + 1)
        `SK_ERR(("chirp_short_pulse: a pulse of %.1f cycles was missed", widths[i]));
      if (c1 == c0) missed++;
      else counted++;
    end
  end
  check_log();
  report($sformatf("%0d pulses counted, %0d missed", counted, missed));
endtask

// ALIGN, GUARD and WINDOW written in each phase of a chirp: ramp, guard, open window and after a
// close on WINDOW; the model checks every window read
task automatic t_chirp_window_phases();
  logic [31:0] v;
  start_all();
  scrub_start(PATROL_PERIOD_TGT, 0);
  u_model.late_known = 0;
  apb_wr(CH_REG_ALIGN, align_word(30, 20));

  // ALIGN set during a ramp, then in a gap: the guard counts from the write
  level_at_edge(1'b1);
  apb_wr(REG_PATROL_CTRL, CH_ENABLE | CH_ALIGN);
  watch_pos(20);
  level_at_edge(1'b0);
  watch_pos(80);
  apb_wr(REG_PATROL_CTRL, CH_ENABLE);
  watch_pos(10);
  apb_wr(REG_PATROL_CTRL, CH_ENABLE | CH_ALIGN);
  watch_pos(60);

  // ALIGN cleared and set again while the window is open
  level_at_edge(1'b1);
  repeat (5) @(posedge clk);
  level_at_edge(1'b0);
  wait_window(1'b1, 60, "chirp_window_phases: first window");
  apb_wr(REG_PATROL_CTRL, CH_ENABLE);
  watch_pos(8);
  apb_wr(REG_PATROL_CTRL, CH_ENABLE | CH_ALIGN);
  watch_pos(60);

  // GUARD lowered during the guard opens the window at once; raised while open closes it
  level_at_edge(1'b1);
  repeat (5) @(posedge clk);
  level_at_edge(1'b0);
  repeat (12) @(posedge clk);
  apb_wr(CH_REG_ALIGN, align_word(4, 20));
  watch_pos(6);
  apb_wr(CH_REG_ALIGN, align_word(40, 20));
  watch_pos(60);

  // WINDOW written while open: at or below the open count closes it, a larger value or 0 runs
  apb_wr(CH_REG_ALIGN, align_word(10, 0));
  for (int k = 0; k < 4; k++) begin
    level_at_edge(1'b1);
    repeat (5) @(posedge clk);
    level_at_edge(1'b0);
    wait_window(1'b1, 40, "chirp_window_phases: window before a WINDOW write");
    repeat (6) @(posedge clk);
    case (k)
      0: apb_wr(CH_REG_ALIGN, align_word(10, 2));
      1: apb_wr(CH_REG_ALIGN, align_word(10, 200));
      2: apb_wr(CH_REG_ALIGN, align_word(10, 0));
      default: apb_wr(CH_REG_ALIGN, align_word(10, 9));
    endcase
    watch_pos(40);
    apb_wr(CH_REG_ALIGN, align_word(10, 0));
  end

  // WINDOW written after a close on WINDOW acts only after the next ramp
  apb_wr(CH_REG_ALIGN, align_word(4, 8));
  level_at_edge(1'b1);
  repeat (5) @(posedge clk);
  level_at_edge(1'b0);
  watch_pos(30);
  apb_wr(CH_REG_ALIGN, align_word(4, 0));
  watch_pos(30);
  level_at_edge(1'b1);
  repeat (5) @(posedge clk);
  level_at_edge(1'b0);
  watch_pos(30);

  // a ramp in the middle of every phase with the patrol reading
  apb_wr(CH_REG_ALIGN, align_word(6, 12));
  u_chirp.start(23 * CH_T, 31 * CH_T, 9 * CH_T, 5);
  for (int k = 0; k < 40; k++) begin
    apb_wr(CH_REG_ALIGN, align_word($urandom_range(12), $urandom_range(3) == 0 ? 0 :
                                     $urandom_range(20)));
    if ($urandom_range(3) == 0) apb_wr(REG_PATROL_CTRL, CH_ENABLE);
    watch_pos($urandom_range(5, 40));
    apb_wr(REG_PATROL_CTRL, CH_ENABLE | CH_ALIGN);
    forced_read(v);
  end
  u_chirp.stop(1'b0);
  patrol_end(0);
  apb_wr(REG_STATUS, 32'h20);
  u_model.late_known = 1;
  forced_read(v);
  apb_wr(CH_REG_FORCED, 32'h0);
  forced_read(v);
  n_checks++;
  if (v != 0) `SK_ERR(("chirp_window_phases: SCRUB_FORCED %0d after its clear", v));
  check_log();
  report("ALIGN, GUARD and WINDOW written in ramp, guard, open window and after a WINDOW close");
endtask

// with CFG_LOCK set, SCRUB_CTRL and SCRUB_ALIGN writes are refused and the window runs on
task automatic t_chirp_lock();
  logic [31:0] v;
  start_all();
  apb_wr(CH_REG_ALIGN, align_word(5, 15));
  apb_wr(REG_PATROL_CTRL, CH_ALIGN);
  // unprivileged writes are refused too
  apb_wr(CH_REG_ALIGN, align_word(1, 1), 4'hf, 3'b000);
  apb_wr(CH_REG_FORCED, 32'h0, 4'hf, 3'b000);
  apb_wr(CH_REG_COUNT, 32'h55);
  // byte strobes
  apb_wr(CH_REG_ALIGN, 32'h0009_0007, 4'b0101);
  reg_expect(CH_REG_ALIGN, '1, 32'h0009_0007, "chirp_lock: strobed write");
  apb_wr(CH_REG_ALIGN, align_word(5, 15));
  u_chirp.start(20 * CH_T, 40 * CH_T, 5 * CH_T, 3);
  watch(400);
  apb_wr(REG_CTRL, 32'h1);
  apb_wr(REG_PATROL_CTRL, 32'h0);
  apb_wr(CH_REG_ALIGN, align_word(0, 0));
  reg_expect(REG_PATROL_CTRL, '1, CH_ALIGN, "chirp_lock: SCRUB_CTRL after a locked write");
  reg_expect(CH_REG_ALIGN, '1, align_word(5, 15), "chirp_lock: SCRUB_ALIGN after a locked write");
  watch(400);
  // the counters stay writable under the lock
  apb_wr(CH_REG_FORCED, 32'h0);
  forced_read(v);
  u_chirp.stop(1'b0);
  repeat (8) @(posedge clk);
  count_expect(u_chirp.rises_driven, "chirp_lock");
  reset_dut();
  wait_running(all_banks());
  reg_expect(REG_PATROL_CTRL, '1, 0, "chirp_lock: after reset");
  reg_expect(CH_REG_ALIGN, '1, 0, "chirp_lock: after reset");
  reg_expect(CH_REG_FORCED, '1, 0, "chirp_lock: after reset");
  count_expect(0, "chirp_lock: after reset");
  check_log();
  report("lock, privilege and strobes of SCRUB_CTRL, SCRUB_ALIGN, SCRUB_FORCED and CHIRP_COUNT");
endtask

// a flipped bit in the second copy of ALIGN, GUARD and WINDOW in turn, under ramps: alarm_cfg and
// CFG_MISMATCH until cleared with equal copies, while the registers and the window follow the
// first copy
task automatic t_chirp_cfg_mismatch();
`ifdef SK_NETLIST
  `SK_ERR(("chirp_cfg_mismatch: the deposit names the rtl copy"));
`else
  localparam int ALARM_MAX = 4;
  logic [31:0] v;
  start_all();
  apb_wr(CH_REG_ALIGN, align_word(6, 14));
  apb_wr(REG_PATROL_CTRL, CH_ALIGN);
  u_chirp.start(25 * CH_T, 40 * CH_T, 6 * CH_T, 17);
  watch(300);
  for (int f = 0; f < 3; f++) begin
    longint t0;
    @(negedge clk);
    case (f)
      0: u_dut.u_regs.u_shadow.sh_align_q <= ~u_dut.u_regs.u_shadow.sh_align_q;
      1: u_dut.u_regs.u_shadow.sh_guard_q <= u_dut.u_regs.u_shadow.sh_guard_q ^ 16'h0100;
      default: u_dut.u_regs.u_shadow.sh_window_q <= u_dut.u_regs.u_shadow.sh_window_q ^ 16'h0001;
    endcase
    u_model.make_uncertain("a configuration mismatch deposited by the test");
    u_safety.expect_by(3, cycle + ALARM_MAX, "configuration copies differ");
    t0 = cycle;
    while (alarm_cfg !== 1'b1 && cycle - t0 < ALARM_MAX) @(posedge clk);
    n_checks++;
    if (alarm_cfg !== 1'b1)
      `SK_ERR(("chirp_cfg_mismatch: alarm_cfg low %0d cycles after copy %0d differed", ALARM_MAX, f));
    // the window and the registers follow the first copy, which the model holds
    watch(300);
    reg_expect(CH_REG_ALIGN, '1, align_word(6, 14), "chirp_cfg_mismatch: SCRUB_ALIGN");
    reg_expect(REG_PATROL_CTRL, '1, CH_ALIGN, "chirp_cfg_mismatch: SCRUB_CTRL");
    reg_expect(REG_STATUS, 32'h8, 32'h8, "chirp_cfg_mismatch: CFG_MISMATCH with the copies differing");
    n_checks++;
    if (alarm_cfg !== 1'b1) `SK_ERR(("chirp_cfg_mismatch: alarm_cfg fell with copy %0d differing", f));
    @(negedge clk);
    case (f)
      0: u_dut.u_regs.u_shadow.sh_align_q <= ~u_dut.u_regs.u_shadow.sh_align_q;
      1: u_dut.u_regs.u_shadow.sh_guard_q <= u_dut.u_regs.u_shadow.sh_guard_q ^ 16'h0100;
      default: u_dut.u_regs.u_shadow.sh_window_q <= u_dut.u_regs.u_shadow.sh_window_q ^ 16'h0001;
    endcase
    repeat (20) @(posedge clk);
    n_checks++;
    if (alarm_cfg !== 1'b1)
      `SK_ERR(("chirp_cfg_mismatch: alarm_cfg fell with equal copies before the clear"));
    apb_wr(REG_STATUS, 32'h8);
    t0 = cycle;
    while (alarm_cfg !== 1'b0 && cycle - t0 < ALARM_MAX) @(posedge clk);
    n_checks++;
    if (alarm_cfg !== 1'b0)
      `SK_ERR(("chirp_cfg_mismatch: alarm_cfg high %0d cycles after the clear with equal copies",
               ALARM_MAX));
    reg_expect(REG_STATUS, 32'h8, 32'h0, "chirp_cfg_mismatch: CFG_MISMATCH after the clear");
  end
  u_chirp.stop(1'b0);
  watch(100);
  summary = "a flip in the second copy of ALIGN, GUARD or WINDOW raises alarm_cfg until cleared";
`endif
endtask

// ---------------------------------------------------------------------------------------------
// Retention of the bank that the next patrol read is for, in a gap (window open) or in a ramp
// (window shut, a lag limit of 1 so that the read is urgent). The request is made at a range of
// offsets from the visit, so the read is made before the drain, presented in it and left waiting,
// or not yet chosen. Every word is clean, so every request is accepted, QACTIVE stays low, no
// patrol read reaches the bank while it is retained, and the patrol goes on past it.
task automatic t_chirp_retain(input bit ramp);
  logic [31:0] v;
  logic [31:0] passes;
  longint      wt;
  longint      wo;
  int          b;
  int          period;
  int          reads;
  int          retained;
  bit          acc;
  bit          den;
  bit          active;
  period = PATROL_PERIOD_TGT;
  b = 5 % BANKS;
  if (ramp) u_chirp.set_level(1'b1);
  start_all();
  wo = u_model.word_at((b + 1) % BANKS, 9);
  plant_data(wo, 1, 3);
  check_log();
  apb_wr(CH_REG_ALIGN, align_word(3, 0));
  apb_wr(REG_PATROL_CTRL, CH_ALIGN);
  repeat (8) @(posedge clk);
  apb_wr(REG_SCRUB_BACKLOG, ramp ? 1 : 0);
  apb_wr(REG_SCRUB_PERIOD, period);
  u_model.late_known = 0;
  apb_wr(REG_PATROL_CTRL, CH_ENABLE | CH_ALIGN);

  wt = 64;
  retained = 0;
  for (int k = 0; k < 2 * period; k++) begin
    // the next bank-b word, which the patrol is about to visit
    wt++;
    while (u_model.bank_of(wt) != b || u_model.bank_of(wt - 1) == b) wt++;
    do apb_rd(REG_PATROL_POS, v); while (v[WORD_W-1:0] < wt);
    repeat (k % period) @(posedge clk);
    active = 0;
    fork
      q_request_stop(b, acc, den, 200);
      repeat (30) begin
        @(posedge clk);
        if (q_active[b] !== 1'b0) active = 1;
      end
    join
    n_checks += 2;
    if (!acc || den)
      `SK_ERR(("chirp_retain: bank %0d, patrol at word %0d: accepted %0d denied %0d, expected accept",
               b, wt, acc, den));
    if (active) `SK_ERR(("chirp_retain: QACTIVE of bank %0d rose with only the patrol at it", b));
    reads = u_model.ch_bank_reads[b];
    retained++;
    // the patrol goes past the retained bank's words
    wt += 3 * BANKS;
    do apb_rd(REG_PATROL_POS, v); while (v[WORD_W-1:0] < wt && v[WORD_W-1:0] > 16);
    n_checks++;
    if (u_model.ch_bank_reads[b] != reads)
      `SK_ERR(("chirp_retain: %0d patrol reads at retained bank %0d",
               u_model.ch_bank_reads[b] - reads, b));
    exit_bank(b, 1);
    if (v[WORD_W-1:0] <= 16) break;
  end

  // an exit scrub pass shares the requester, and its reads are never counted as forced
  retain_bank(b);
  forced_read(v);
  exit_bank(b, 0);
  forced_read(v);

  scrub_wait_passes(1, 2 * period * NWORDS, passes);
  forced_read(v);
  n_checks++;
  if (!ramp && v != 0) `SK_ERR(("chirp_retain: SCRUB_FORCED %0d with the window open", v));
  if (ramp && v == 0) `SK_ERR(("chirp_retain: SCRUB_FORCED 0 after a pass in a ramp"));
  patrol_end(1);
  check_stored(wo, "chirp_retain: word of a running bank");
  check_log();
  apb_wr(REG_STATUS, 32'h20);
  u_model.late_known = 1;
  report($sformatf("bank %0d retained %0d times %s at offsets from a patrol visit: accepted, no access",
                   b, retained, ramp ? "in a ramp" : "in a gap"));
endtask

// ---------------------------------------------------------------------------------------------
// the patrol turned off and on, and SCRUB_PERIOD changed, with alignment on under chirps
task automatic t_chirp_patrol_toggle();
  logic [31:0] v;
  logic [31:0] last;
  int          lag;
  int          p1;
  int          p2;
  p1  = PATROL_PERIOD_TGT;
  p2  = PATROL_PERIOD_TGT + 1;
  lag = NWORDS / 32;
  start_all();
  apb_wr(CH_REG_ALIGN, align_word(4, 0));
  apb_wr(REG_SCRUB_BACKLOG, 0);
  apb_wr(REG_SCRUB_PERIOD, p1);
  apb_wr(REG_PATROL_CTRL, CH_ALIGN);
  u_model.ch_bound_on = 1;
  u_chirp.start(60 * CH_T, 30 * CH_T, 10 * CH_T, 21);

  // a quarter pass, off, on again from word 0
  apb_wr(REG_PATROL_CTRL, CH_ENABLE | CH_ALIGN);
  repeat (p1 * NWORDS / 4) @(posedge clk);
  forced_read(v);
  apb_wr(REG_PATROL_CTRL, CH_ALIGN);
  reg_expect(REG_PATROL_POS, 32'hbfff_ffff, 0, "chirp_patrol_toggle: patrol off");
  watch(200);
  apb_wr(REG_PATROL_CTRL, CH_ENABLE | CH_ALIGN);
  apb_rd(REG_PATROL_POS, v);
  n_checks++;
  if (v[31] !== 1'b1 || v[WORD_W-1:0] > 4)
    `SK_ERR(("chirp_patrol_toggle: SCRUB_POS 0x%08h after the patrol was turned on again", v));

  // a new period mid-pass applies from the next pass
  repeat (p1 * NWORDS / 2) @(posedge clk);
  apb_wr(REG_SCRUB_PERIOD, p2);
  next_pass(0, 2 * p1 * NWORDS, last);
  pass_bound("chirp_patrol_toggle: first pass", last, p1, lag);
  n_checks++;
  if (last < (NWORDS - 1) * p1 + 1)
    `SK_ERR(("chirp_patrol_toggle: first pass of %0d cycles, shorter than its credits allow", last));
  forced_read(v);
  next_pass(1, 2 * p2 * NWORDS, last);
  pass_bound("chirp_patrol_toggle: pass at the new period", last, p2, lag);
  n_checks++;
  if (last <= p1 * (NWORDS + lag))
    `SK_ERR(("chirp_patrol_toggle: pass of %0d cycles after the period change, not at period %0d",
             last, p2));
  forced_read(v);
  u_chirp.stop(1'b0);
  patrol_end(2);
  check_log();
  report($sformatf("patrol off and on, period %0d to %0d mid-pass, second pass %0d cycles", p1, p2,
                   last));
endtask

// ---------------------------------------------------------------------------------------------
// passes under port load at a SCRUB_PERIOD of 8: input stuck low or high from reset, a guard
// longer than the gap, a WINDOW shorter than a long gap, and lag limits of BANKS x ROWS / 32
// (SCRUB_BACKLOG 0) and BANKS x ROWS / 10, each within 110 % of its interval
task automatic t_chirp_bound(input int kind);
  string       name;
  logic [31:0] v;
  logic [31:0] last;
  logic [31:0] first;
  logic [31:0] forced;
  int          period;
  int          lag;
  int          backlog;
  bit          never_open;
  int          passes;
  if (!$value$plusargs("PASSES=%d", passes)) passes = 1;
  name = test_name;
  period  = PATROL_PERIOD_TGT;
  backlog = (kind == 5) ? NWORDS / 10 : 0;
  lag     = (backlog != 0) ? backlog : NWORDS / 32;
  never_open = (kind == 1 || kind == 2);
  if (kind == 1) u_chirp.set_level(1'b1);
  start_all();
  if (kind == 1) count_expect(1, "chirp_stuck_high: input high at reset");
  apb_wr(REG_SCRUB_BACKLOG, backlog);
  apb_wr(REG_SCRUB_PERIOD, period);
  case (kind)
    0, 1: apb_wr(CH_REG_ALIGN, align_word(8, 0));
    2: apb_wr(CH_REG_ALIGN, align_word(150, 0));
    3: apb_wr(CH_REG_ALIGN, align_word(4, 100));
    default: apb_wr(CH_REG_ALIGN, align_word(10, 0));
  endcase
  apb_wr(REG_PATROL_CTRL, CH_ALIGN);
  case (kind)
    2: u_chirp.start(200 * CH_T, 100 * CH_T, 20 * CH_T, 31);
    3: ;
    4, 5: u_chirp.start(300 * CH_T, 100 * CH_T, 10 * CH_T, 32 + kind);
    default: ;
  endcase
  repeat (40) @(posedge clk);
  u_model.ch_bound_on = 1;
  load_start();
  apb_wr(REG_PATROL_CTRL, CH_ENABLE | CH_ALIGN);
  fork
    begin
      // frames of eight ramps and a long gap, the window closed on WINDOW for most of it
      if (kind == 3) begin
        while (load_on) begin
          repeat (8) begin
            u_chirp.set_level(1'b1);
            #(40 * CH_T);
            u_chirp.set_level(1'b0);
            #(12 * CH_T);
          end
          #(600 * CH_T);
        end
      end
    end
    begin
      next_pass(0, 2 * period * (NWORDS + lag), first);
      pass_bound(name, first, period, lag);
      // with the window shut every read waits for the lag limit, so the first pass takes nearly
      // all of its bound
      if (never_open) begin
        n_checks++;
        if (first < longint'(NWORDS + lag - 2) * period + 2)
          `SK_ERR(("%s: first pass of %0d cycles with the window shut, at least %0d expected",
                   name, first, longint'(NWORDS + lag - 2) * period + 2));
      end
      late_expect(name, first, period, lag);
      forced_read(v);
      forced = v;
      n_checks++;
      if (kind == 0 && v != 0)
        `SK_ERR(("%s: SCRUB_FORCED %0d with the window open throughout", name, v));
      if (never_open && v < NWORDS)
        `SK_ERR(("%s: SCRUB_FORCED %0d after a pass with the window shut, at least %0d expected",
                 name, v, NWORDS));
      last = first;
      for (int k = 1; k < passes; k++) begin
        next_pass(k, 2 * period * (NWORDS + lag), last);
        pass_bound(name, last, period, lag);
        late_expect(name, last, period, lag);
      end
      load_on = 0;
    end
  join
  u_chirp.stop(1'b0);
  load_stop();
  patrol_end(passes);
  check_log();
  report($sformatf("%0d passes under load at period %0d, lag limit %0d, interval %0d: first %0d cycles, last %0d, SCRUB_FORCED %0d after the first (%0d port bursts)",
                   passes, period, lag, period * NWORDS, first, last, forced, load_ops));
endtask

endclass
