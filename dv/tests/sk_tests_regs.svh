// apb registers and q-channels

// a value deposited in the second copy of CE_THRESH. The specification fixes that a mismatch of
// the copies sets STATUS.CFG_MISMATCH and alarm_cfg, that the alarm is a level that stays set
// until its STATUS bit is cleared, and that a register read returns the register's value, which
// is the first copy. It gives no bound for the mismatch; the test takes the alarm bound of
// 4 cycles. The model does not follow the deposit, so from the deposit on its register
// predictions stand aside and this task checks STATUS and ALARM.
localparam int CFG_ALARM_MAX = 4;

// chirp registers, and the window bit of SCRUB_POS
localparam logic [11:0] RC_SCRUB_ALIGN = 12'h260;
localparam logic [11:0] RC_SCRUB_FORCED = 12'h264;
localparam logic [11:0] RC_CHIRP_COUNT = 12'h268;
localparam logic [31:0] RC_POS_WINDOW = 32'h4000_0000;

class sk_tests_regs extends sk_tb_steps;

task automatic t_apb_regs();
  logic [11:0] cfg[$];
  logic [11:0] ro[$];
  logic [11:0] unmapped[$];
  logic [31:0] v;
  start_all();
  cfg = '{
      REG_WRR0,
      REG_WRR1,
      REG_CE_THRESH,
      REG_SCRUB_PERIOD,
      REG_SCRUB_BACKLOG,
      REG_EXIT_MODE,
      REG_IRQ_SPACING,
      REG_IRQ_ENABLE
  };
  ro = '{
      REG_ID,
      REG_GEOMETRY,
      REG_ALARM,
      REG_FIRST_ADDR,
      REG_FIRST_SYN,
      REG_FIRST_INFO,
      REG_LAST_ADDR,
      REG_LAST_SYN,
      REG_LAST_INFO,
      REG_BANK_RUN
  };
  unmapped = '{
      12'h00c,
      12'h030,
      12'h03c,
      12'h054,
      12'h07c,
      12'h080,
      12'h0fc,
      12'(12'h100 + 4 * BANKS),
      12'h2fc,
      12'h304,
      12'hffc
  };
  // reset values of everything mapped
  foreach (cfg[i]) apb_rd(cfg[i], v);
  foreach (ro[i]) apb_rd(ro[i], v);
  apb_rd(REG_CTRL, v);
  apb_rd(REG_STATUS, v);
  check_log();
  // unprivileged reads are served
  foreach (cfg[i]) apb_rd(cfg[i], v, 3'b000);
  // writes with every strobe pattern
  for (int k = 0; k < 4; k++) begin
    foreach (cfg[i]) apb_wr(cfg[i], $urandom(), 4'($urandom_range(15)));
    foreach (cfg[i]) apb_rd(cfg[i], v);
  end
  // unprivileged writes refused
  foreach (cfg[i]) apb_wr(cfg[i], $urandom(), 4'hf, 3'b010);
  foreach (cfg[i]) apb_rd(cfg[i], v);
  // read-only writes ignored
  foreach (ro[i]) apb_wr(ro[i], $urandom());
  foreach (ro[i]) apb_rd(ro[i], v);
  // unmapped offsets refused
  foreach (unmapped[i]) begin
    apb_wr(unmapped[i], $urandom());
    apb_rd(unmapped[i], v);
  end
  // low address bits are ignored
  for (int k = 1; k < 4; k++) begin
    apb_rd(REG_ID + k, v);
    apb_rd(REG_CE_THRESH + k, v);
    apb_wr(REG_SCRUB_BACKLOG + k, $urandom());
    apb_rd(REG_SCRUB_BACKLOG, v);
  end
  // unprivileged writes to control registers refused
  apb_wr(REG_CTRL, 32'h1, 4'hf, 3'b000);
  apb_wr(REG_STATUS, 32'h1f, 4'hf, 3'b000);
  apb_wr(REG_UE_COUNT, 0, 4'hf, 3'b000);
  apb_wr(REG_CE_COUNT0, 0, 4'hf, 3'b000);
  apb_wr(REG_CAPTURE_CLEAR, 32'h3, 4'hf, 3'b000);
  apb_rd(REG_CTRL, v);
  // counters clear on write
  apb_wr(REG_UE_COUNT, 32'hffff);
  apb_wr(REG_POISON_COUNT, 32'hffff);
  apb_wr(REG_CE_COUNT0, 32'h1);
  check_log();
  // lock: configuration frozen until reset
  apb_wr(REG_CTRL, 32'h0);
  apb_rd(REG_CTRL, v);
  apb_wr(REG_CTRL, 32'h1);
  apb_rd(REG_CTRL, v);
  foreach (cfg[i]) apb_wr(cfg[i], $urandom());
  apb_wr(REG_CTRL, 32'h0);
  foreach (cfg[i]) apb_rd(cfg[i], v);
  apb_rd(REG_CTRL, v);
  // status and counters stay writable under the lock
  apb_wr(REG_STATUS, 32'h1f);
  apb_wr(REG_CAPTURE_CLEAR, 32'h3);
  check_log();
  reset_dut();
  wait_running(all_banks());
  apb_rd(REG_CTRL, v);
  foreach (cfg[i]) apb_rd(cfg[i], v);
  summary = "reset values, strobes, privilege, read-only, unmapped, counters and lock";
endtask

// a bank held in retention from reset stays stopped and its requests wait
task automatic t_qch_hold();
  int     bank;
  longint w;
  int     r0;
  bit     seen_active;
  bank = 5 % BANKS;
  set_all_reqn(1'b1);
  qreqn_set[bank] = 1'b0;
  reset_dut();
  wait_running(all_banks() & ~(32'h1 << bank));
  if (q_acceptn[bank] !== 1'b0)
    `SK_ERR(("qch: bank %0d held low left reset with qacceptn high", bank));
  w = u_model.word_at(bank, 3);
  write_word(0, 1, w, rand_data());
  read_word(PORTS - 1, 2, u_model.word_at(bank, 4));
  read_word(PORTS - 1, 3, w);
  // other banks keep serving
  read_word(0, 4, u_model.word_at((bank + 1) % BANKS, 4));
  seen_active = 0;
  r0 = u_model.beats_checked;
  repeat (400) begin
    @(posedge clk);
    if (q_active[bank] === 1'b1) seen_active = 1;
  end
  if (!seen_active)
    `SK_ERR(("qch: qactive of stopped bank %0d never rose with requests waiting", bank));
  if (q_acceptn[bank] !== 1'b0) `SK_ERR(("qch: stopped bank %0d raised qacceptn", bank));
  if (pending(PORTS - 1) == 0) `SK_ERR(("qch: reads of stopped bank %0d completed", bank));
  // release: fill, then the waiting requests are served
  q_request_run(bank);
  u_model.bank_run_known = 0;
  quiesce(ROWS + 2000);
  wait_running(all_banks());
  if (q_active !== '0) `SK_ERR(("qch: qactive 0x%0h with nothing waiting", q_active));
  read_word(0, 5, w);
  quiesce();
  check_log();
  summary = $sformatf("bank %0d held stopped after reset, qactive, then released", bank);
endtask

// retention requests on running and filling banks are denied
task automatic t_qch_deny();
  bit acc;
  bit den;
  int bank;
  // a filling bank
  set_all_reqn(1'b1);
  reset_dut();
  repeat (12) @(posedge clk);
  bank = 1 % BANKS;
  q_request_stop(bank, acc, den);
  if (acc || !den)
    `SK_ERR(("qch: filling bank %0d accepted %0d denied %0d, expected a deny", bank, acc, den));
  q_request_run(bank);
  wait_running(all_banks());
  // running banks, with traffic before and after
  for (int k = 0; k < 4; k++) begin
    bank = (3 + 5 * k) % BANKS;
    for (int p = 0; p < PORTS; p++) write_word(p, 1, u_model.word_at(bank, p + 8 * k), rand_data());
    q_request_stop(bank, acc, den);
    if (acc || !den)
      `SK_ERR(("qch: running bank %0d accepted %0d denied %0d, expected a deny", bank, acc, den));
    quiesce();
    for (int p = 0; p < PORTS; p++) read_word(p, 2, u_model.word_at(bank, p + 8 * k));
    q_request_run(bank);
    quiesce();
  end
  wait_running(all_banks());
  check_log();
  summary = "retention requests on filling and running banks denied";
endtask

// a retention request for bank b is denied while an accepted burst that will access b waits
// unsequenced: at several AR and AW queue positions, in the read sequencer mid-burst and in W
// assembly waiting for W beats. A retained bank c holds the read window full so that later reads
// stay queued, and write bursts wait for W beats that the test holds back.
function automatic void qq_aw_only(input int p, input int id, input longint w, input int len,
                                   inout wbeat_t held[$]);
  ax_t    a;
  wbeat_t beat;
  a.id    = id;
  a.addr  = byte_of(w);
  a.len   = len;
  a.size  = MAX_SIZE;
  a.burst = B_INCR;
  a.lock  = 0;
  q_aw[p].push_back(a);
  c_aw_pushed[p]++;
  for (int n = 0; n <= len; n++) begin
    beat.data = rand_data();
    beat.strb = '1;
    beat.last = n == len;
    held.push_back(beat);
  end
endfunction

task automatic qq_settle(input int p);
  int n;
  n = 0;
  while (n < 2000 && (c_aw_done[p] != c_aw_pushed[p] || c_ar_done[p] != c_ar_pushed[p])) begin
    @(posedge clk);
    n++;
  end
  if (c_aw_done[p] != c_aw_pushed[p] || c_ar_done[p] != c_ar_pushed[p])
    `SK_ERR(("qch_queued: port %0d address handshakes not all taken", p));
  // the deny rule counts a burst from the third cycle after its handshake
  repeat (4) @(posedge clk);
endtask

task automatic qq_expect_deny(input int b, input string what);
  bit acc;
  bit den;
  q_request_stop(b, acc, den);
  n_checks++;
  if (acc || !den)
    `SK_ERR(("qch_queued: bank %0d with %s: accepted %0d denied %0d, expected a deny", b, what,
             acc, den));
  q_request_run(b);
endtask

task automatic t_qch_queued();
  localparam int WIN_FILL = 8;
  localparam int PAGE_WORDS = 4096 / (DATA_W / 8);
  int     b;
  int     c;
  int     pos[3];
  longint w;
  wbeat_t held[$];
  start_all();
  b = 6 % BANKS;
  c = 9 % BANKS;
  pos = '{0, 7, 15};

  // read bursts behind a full read window, at queue positions 0, 7 and 15
  foreach (pos[i]) begin
    retain_bank(c);
    for (int r = 0; r < WIN_FILL + pos[i]; r++) read_word(0, 1, u_model.word_at(c, r));
    read_word(0, 2, u_model.word_at(b, 3 + i));
    qq_settle(0);
    qq_expect_deny(b, $sformatf("a read at AR queue position %0d", pos[i]));
    exit_bank(c, 0);
    quiesce();
  end

  // a 16-beat read stopped after its first beat, bank b among the later ones
  w = 0;
  for (longint r = 0; r < ROWS; r++) begin
    longint v;
    bit     later;
    v = u_model.word_at(c, int'(r));
    later = 0;
    for (int k = 1; k < 16; k++) if (u_model.bank_of(v + k) == b) later = 1;
    if (later && (v % PAGE_WORDS) + 16 <= PAGE_WORDS && v + 16 <= longint'(BANKS) * ROWS) begin
      w = v;
      break;
    end
  end
  retain_bank(c);
  for (int r = 0; r < WIN_FILL - 1; r++) read_word(0, 1, u_model.word_at(c, ROWS - 1 - r));
  axi_read(0, 3, byte_of(w), 15, MAX_SIZE, B_INCR);
  qq_settle(0);
  qq_expect_deny(b, "a read burst in the sequencer after its first beat");
  exit_bank(c, 0);
  quiesce();

  // write bursts waiting for their W beats, at AW positions 0 (W assembly), 7 and 15
  foreach (pos[i]) begin
    held.delete();
    for (int k = 0; k < pos[i]; k++) qq_aw_only(0, 4, u_model.word_at(c, k), 0, held);
    qq_aw_only(0, 5, u_model.word_at(b, 8 + i), 0, held);
    qq_settle(0);
    qq_expect_deny(b, $sformatf("a write waiting for W beats at AW position %0d", pos[i]));
    foreach (held[k]) q_w[0].push_back(held[k]);
    quiesce();
  end

  // a two-beat write whose first beat is taken and whose second, in bank b, is held back
  w = 0;
  for (longint v = 0; v < longint'(BANKS) * ROWS - 1; v++) begin
    if (u_model.bank_of(v) != b && u_model.bank_of(v + 1) == b && v % PAGE_WORDS != PAGE_WORDS - 1)
    begin
      w = v;
      break;
    end
  end
  held.delete();
  qq_aw_only(0, 6, w, 1, held);
  q_w[0].push_back(held.pop_front());
  qq_settle(0);
  while (c_w_done[0] == 0 || q_w[0].size() != 0) @(posedge clk);
  repeat (4) @(posedge clk);
  qq_expect_deny(b, "a write burst in W assembly after its first beat");
  q_w[0].push_back(held.pop_front());
  quiesce();
  check_log();
  summary = "retention denied for bursts queued, mid-sequence and waiting for W beats";
endtask

// a write word for bank b queued behind bank a's full write window. Bank a is retained, so port 0's
// write window fills with its words and the encoder stage behind it with one or two more. With one,
// the word for b enters the encoder stage behind it; with two, its W beat is not taken and its
// burst stays unsequenced. Either way a retention request for b is denied until the word is
// written, and the word reads back as the model has it. Full and partial words are both tried.
task automatic t_qch_word_behind_full_encoder();
  localparam int WIN_FILL = 8;
  int a;
  int b;
  start_all();
  a = 9 % BANKS;
  b = 6 % BANKS;
  for (int v = 0; v < 4; v++) begin
    int                ahead;
    bit                partial;
    longint            x;
    logic [STRB_W-1:0] s;
    ahead   = WIN_FILL + 1 + v % 2;
    partial = v >= 2;
    x       = u_model.word_at(b, 20 + v);
    retain_bank(a);
    for (int r = 0; r < ahead; r++) write_word(0, 1, u_model.word_at(a, 16 * v + r), rand_data());
    if (partial) begin
      s = '0;
      s[v] = 1'b1;
      s[STRB_W-1] = 1'b1;
      write_partial(0, 2, x, rand_data(), s);
    end else write_word(0, 2, x, rand_data());
    qq_settle(0);
    repeat (16) @(posedge clk);
    qq_expect_deny(b, $sformatf("a %s word behind %0d words of a retained bank",
                                partial ? "partial" : "full", ahead));
    exit_bank(a, 0);
    quiesce();
    read_one(1 % PORTS, x);
    retain_bank(b);
    exit_bank(b, 0);
    quiesce();
    read_one(0, x);
  end
  check_log();
  summary = "retention denied while a full or partial write word waits behind a full encoder stage";
endtask

// no AR or AW handshake on any port in the last three drain cycles of a bank, whether it then
// accepts or denies: every port streams reads and writes of the other banks while bank b is asked
// to retain. The first cycle with the response out is d + 1, so d - 2 to d are the three before it.
task automatic t_qch_address_hold();
  int b;
  int near;
  start_all();
  b = 6 % BANKS;
  near = 0;
  for (int i = 0; i < 4; i++) begin
    bit     acc;
    bit     den;
    bit     done;
    longint resp;
    bit     hs      [longint];
    for (int p = 0; p < PORTS; p++) begin
      for (int n = 0; n < 120; n++) begin
        longint w;
        w = u_model.word_at((b + 1 + (n + p) % (BANKS - 1)) % BANKS, (120 * i + n) % ROWS);
        if ((n + p) % 2 == 1) read_word(p, 1, w);
        else write_word(p, 2, w, rand_data());
      end
    end
    repeat (4) @(posedge clk);
    done = 0;
    resp = -1;
    fork
      begin
        q_request_stop(b, acc, den);
        done = 1;
      end
      while (!done) begin
        @(negedge clk);
        hs[cycle] = |(s_axi_arvalid & s_axi_arready) || |(s_axi_awvalid & s_axi_awready);
        if (resp < 0 && (q_deny[b] === 1'b1 || q_acceptn[b] === 1'b0)) resp = cycle;
      end
    join
    n_checks++;
    if (resp < 0) `SK_ERR(("qch_address_hold: no response of bank %0d seen", b));
    else begin
      for (longint t = resp - 3; t < resp; t++)
        if (hs.exists(t) && hs[t])
          `SK_ERR(("qch_address_hold: address handshake %0d cycles before bank %0d answered", resp - t, b));
      for (longint t = resp - 7; t < resp - 3; t++) if (hs.exists(t) && hs[t]) near++;
    end
    if (acc) exit_bank(b, 0);
    else q_request_run(b);
    quiesce();
  end
  n_checks++;
  if (near == 0) `SK_ERR(("qch_address_hold: no handshake in the drain cycles just before the hold"));
  check_log();
  summary = $sformatf("address handshakes held in the last three drain cycles, %0d just before them",
                      near);
endtask

// ordering-model counterexample of design-review fix 6: qreqn falls during the reset fill; the
// request is denied, the fill completes and every row reads zero
task automatic t_model_fix6();
  int offsets[3];
  int banks  [3];
  bit acc;
  bit den;
  offsets = '{4, ROWS / 2, ROWS - 8};
  banks   = '{2 % BANKS, 7 % BANKS, 13 % BANKS};
  for (int k = 0; k < 3; k++) begin
    set_all_reqn(1'b1);
    reset_dut();
    repeat (3 + offsets[k]) @(posedge clk);
    q_request_stop(banks[k], acc, den);
    if (acc || !den)
      `SK_ERR(
          ("model_fix6: bank %0d asked to stop %0d cycles into its fill: accepted %0d denied %0d",
               banks[k], offsets[k], acc, den));
    q_request_run(banks[k]);
    wait_running(all_banks());
    for (int r = 0; r < ROWS; r++) read_word(r % PORTS, 1, u_model.word_at(banks[k], r));
    quiesce();
  end
  check_log();
  summary = "retention requested early, midway and late in the fill: denied, every row reads zero";
endtask

task automatic cfg_wait_level(input bit lv, input string what);
  longint t0;
  t0 = cycle;
  while (alarm_cfg !== lv && cycle - t0 < CFG_ALARM_MAX) @(posedge clk);
  n_checks++;
  if (alarm_cfg !== lv)
    `SK_ERR(("cfg_mismatch: alarm_cfg not %0b %0d cycles after %s", lv, CFG_ALARM_MAX, what));
  else $display("cfg_mismatch: alarm_cfg %0b %0d cycles after %s (bound %0d)", lv, cycle - t0,
                what, CFG_ALARM_MAX);
endtask

task automatic cfg_hold_level(input bit lv, input int cycles, input string what);
  for (int c = 0; c < cycles; c++) begin
    @(posedge clk);
    if (alarm_cfg !== lv) begin
      `SK_ERR(("cfg_mismatch: alarm_cfg %0b %0d cycles into %s, expected %0b", alarm_cfg, c, what,
               lv));
      break;
    end
  end
  n_checks++;
endtask

task automatic cfg_check_regs(input bit set, input string what);
  logic [31:0] v;
  apb_rd(REG_STATUS, v);
  n_checks++;
  if (v != {28'h0, set, 3'b000})
    `SK_ERR(("cfg_mismatch: STATUS 0x%0h %s, expected 0x%0h", v, what, set ? 8 : 0));
  apb_rd(REG_ALARM, v);
  n_checks++;
  if (v != {27'h0, set, set, 3'b000})
    `SK_ERR(("cfg_mismatch: ALARM 0x%0h %s, expected 0x%0h", v, what, set ? 5'h18 : 0));
endtask

task automatic t_cfg_mismatch();
`ifdef SK_NETLIST
  `SK_ERR(("cfg_mismatch: the deposit names the rtl copy, the netlist runs cfg_flip_netlist"));
`else
  localparam logic [31:0] THRESH = 32'h0000_0123;
  logic [31:0] v;
  logic [31:0] orig;
  logic [31:0] dep;
  start_all();
  apb_wr(REG_CE_THRESH, THRESH);
  apb_wr(REG_IRQ_ENABLE, 32'h8);
  repeat (8) @(posedge clk);
  check_log();
  // copies differ
  @(negedge clk);
  orig = 32'(u_dut.u_regs.u_shadow.sh_thresh_q);
  dep  = orig ^ 32'h1;
  u_dut.u_regs.u_shadow.sh_thresh_q <= dep;
  u_model.make_uncertain("a configuration mismatch deposited by the test");
  u_safety.expect_by(3, cycle + CFG_ALARM_MAX, "configuration copies differ");
  cfg_wait_level(1'b1, "the deposit");
  cfg_hold_level(1'b1, 100, "the mismatch");
  if (32'(u_dut.u_regs.u_shadow.sh_thresh_q) != dep)
    `SK_ERR(("cfg_mismatch: second copy 0x%0h, deposited 0x%0h", u_dut.u_regs.u_shadow.sh_thresh_q,
             dep));
  apb_rd(REG_CE_THRESH, v);
  n_checks++;
  if (v != THRESH) `SK_ERR(("cfg_mismatch: CE_THRESH read 0x%0h, first copy 0x%0h", v, THRESH));
  cfg_check_regs(1'b1, "with the copies differing");
  // a clear while the copies still differ: set again
  apb_wr(REG_STATUS, 32'h8);
  u_safety.expect_by(3, cycle + CFG_ALARM_MAX, "configuration copies still differ");
  cfg_wait_level(1'b1, "a clear during the mismatch");
  cfg_hold_level(1'b1, 50, "the mismatch after a clear");
  cfg_check_regs(1'b1, "after a clear during the mismatch");
  // copies equal again: the alarm stays until cleared
  @(negedge clk);
  u_dut.u_regs.u_shadow.sh_thresh_q <= orig;
  cfg_hold_level(1'b1, 50, "equal copies before the clear");
  cfg_check_regs(1'b1, "with equal copies before the clear");
  apb_wr(REG_STATUS, 32'h8);
  cfg_wait_level(1'b0, "the clear with equal copies");
  cfg_hold_level(1'b0, 50, "equal copies after the clear");
  cfg_check_regs(1'b0, "after the clear with equal copies");
  apb_rd(REG_CE_THRESH, v);
  check_log();
  summary = "a deposit in the second CE_THRESH copy sets CFG_MISMATCH and alarm_cfg until cleared, the register reads the first copy";
`endif
endtask

// An upset in the synthesized netlist is made by holding the output of one flop of the second
// CE_THRESH copy inverted over one rising edge. Its enable is low, so the flop stores the inverted
// value through its hold path and keeps it after the release.
task automatic t_cfg_flip_netlist();
`ifdef SK_NETLIST
  localparam logic [31:0] THRESH = 32'h0000_0123;
  logic [31:0] v;
  logic        stored;
  start_all();
  apb_wr(REG_CE_THRESH, THRESH);
  apb_wr(REG_IRQ_ENABLE, 32'h8);
  repeat (8) @(posedge clk);
  check_log();

  // flip bit 0 of the second copy
  @(negedge clk);
  stored = u_dut.u_regs.u_shadow.\sh_thresh_q[0]$_DFF_PN0_ .QN;
  if ($isunknown(stored)) `SK_ERR(("cfg_flip_netlist: second copy flop unknown before the flip"));
  if (stored) force u_dut.u_regs.u_shadow.\sh_thresh_q[0]$_DFF_PN0_ .QN = 1'b0;
  else force u_dut.u_regs.u_shadow.\sh_thresh_q[0]$_DFF_PN0_ .QN = 1'b1;
  u_model.make_uncertain("a configuration flop flipped by the test");
  u_safety.expect_by(3, cycle + CFG_ALARM_MAX, "configuration copies differ");
  @(negedge clk);
  release u_dut.u_regs.u_shadow.\sh_thresh_q[0]$_DFF_PN0_ .QN;
  cfg_wait_level(1'b1, "the flip");
  cfg_hold_level(1'b1, 100, "the mismatch");
  n_checks++;
  if (u_dut.u_regs.u_shadow.\sh_thresh_q[0]$_DFF_PN0_ .QN !== ~stored)
    `SK_ERR(("cfg_flip_netlist: the flop did not keep the flip"));
  apb_rd(REG_CE_THRESH, v);
  n_checks++;
  if (v != THRESH) `SK_ERR(("cfg_flip_netlist: CE_THRESH read 0x%0h, first copy 0x%0h", v, THRESH));
  cfg_check_regs(1'b1, "with the copies differing");

  // a write makes the copies equal again, the alarm stays until cleared
  apb_wr(REG_CE_THRESH, THRESH);
  cfg_hold_level(1'b1, 50, "equal copies before the clear");
  cfg_check_regs(1'b1, "with equal copies before the clear");
  apb_wr(REG_STATUS, 32'h8);
  cfg_wait_level(1'b0, "the clear with equal copies");
  cfg_hold_level(1'b0, 50, "equal copies after the clear");
  cfg_check_regs(1'b0, "after the clear with equal copies");
  check_log();
  summary = "a flipped flop of the second CE_THRESH copy sets CFG_MISMATCH and alarm_cfg until cleared";
`else
  `SK_ERR(("cfg_flip_netlist: names a flop of the synthesized netlist"));
`endif
endtask

// SCRUB_CTRL.ALIGN, SCRUB_ALIGN, SCRUB_FORCED and CHIRP_COUNT: reset values, strobes, privilege,
// the lock, the window in SCRUB_POS and the forced count's clear. The forced reads come from a
// patrol at a lag limit of 1 with chirp_ramp held high, so the window stays closed.

task automatic t_chirp_regs();
  logic [31:0] v;
  logic [31:0] w;
  logic [31:0] align;
  logic [31:0] forced;
  start_all();

  // reset values, and unprivileged reads
  reg_expect(RC_SCRUB_ALIGN, '1, 32'h0, "chirp_regs: SCRUB_ALIGN after reset");
  reg_expect(RC_SCRUB_FORCED, '1, 32'h0, "chirp_regs: SCRUB_FORCED after reset");
  reg_expect(RC_CHIRP_COUNT, '1, 32'h0, "chirp_regs: CHIRP_COUNT after reset");
  reg_expect(REG_PATROL_CTRL, '1, 32'h0, "chirp_regs: SCRUB_CTRL after reset");
  reg_expect(REG_PATROL_POS, RC_POS_WINDOW, 32'h0, "chirp_regs: window after reset");
  apb_rd(RC_SCRUB_ALIGN, v, 3'b000);
  apb_rd(RC_SCRUB_FORCED, v, 3'b000);
  apb_rd(RC_CHIRP_COUNT, v, 3'b010);

  // strobes
  align = '0;
  for (int s = 0; s < 16; s++) begin
    w = $urandom();
    apb_wr(RC_SCRUB_ALIGN, w, 4'(s));
    for (int b = 0; b < 4; b++) if (s[b]) align[b*8+:8] = w[b*8+:8];
    reg_expect(RC_SCRUB_ALIGN, '1, align, "chirp_regs: SCRUB_ALIGN after a strobed write");
  end
  apb_wr(REG_PATROL_CTRL, 32'hffff_fffe, 4'he);
  reg_expect(REG_PATROL_CTRL, '1, 32'h0, "chirp_regs: SCRUB_CTRL written without PSTRB[0]");
  apb_wr(REG_PATROL_CTRL, 32'hffff_fffe, 4'h1);
  reg_expect(REG_PATROL_CTRL, '1, 32'h2, "chirp_regs: ALIGN alone");
  apb_wr(REG_PATROL_CTRL, 32'h0);

  // unprivileged writes refused, read-only writes ignored
  apb_wr(RC_SCRUB_ALIGN, ~align, 4'hf, 3'b000);
  apb_wr(REG_PATROL_CTRL, 32'h2, 4'hf, 3'b010);
  apb_wr(RC_CHIRP_COUNT, 32'h1234_5678);
  reg_expect(RC_SCRUB_ALIGN, '1, align, "chirp_regs: SCRUB_ALIGN after an unprivileged write");
  reg_expect(REG_PATROL_CTRL, '1, 32'h0, "chirp_regs: SCRUB_CTRL after an unprivileged write");
  reg_expect(RC_CHIRP_COUNT, '1, 32'h0, "chirp_regs: CHIRP_COUNT after a write");

  // window in SCRUB_POS: GUARD 4 with the input low, closed by a ramp, then WINDOW 3
  apb_wr(RC_SCRUB_ALIGN, 32'h0000_0004);
  apb_wr(REG_PATROL_CTRL, 32'h2);
  repeat (20) @(posedge clk);
  reg_expect(REG_PATROL_POS, RC_POS_WINDOW, RC_POS_WINDOW, "chirp_regs: window after the guard");
  u_chirp.set_level(1'b1);
  repeat (10) @(posedge clk);
  reg_expect(REG_PATROL_POS, RC_POS_WINDOW, 32'h0, "chirp_regs: window in a ramp");
  reg_expect(RC_CHIRP_COUNT, '1, 32'h1, "chirp_regs: CHIRP_COUNT after one ramp");
  apb_wr(RC_SCRUB_ALIGN, 32'h0003_0004);
  u_chirp.set_level(1'b0);
  repeat (30) @(posedge clk);
  reg_expect(REG_PATROL_POS, RC_POS_WINDOW, 32'h0, "chirp_regs: window after WINDOW cycles");

  // forced reads: lag limit 1, the window closed by a ramp, then the patrol stopped
  u_chirp.set_level(1'b1);
  scrub_start(PATROL_PERIOD_TGT, 1);
  apb_wr(REG_PATROL_CTRL, 32'h3);
  repeat (2000) @(posedge clk);
  apb_wr(REG_PATROL_CTRL, 32'h2);
  repeat (200) @(posedge clk);
  apb_rd(RC_SCRUB_FORCED, forced);
  n_checks++;
  if (forced == 0) `SK_ERR(("chirp_regs: SCRUB_FORCED 0 after a patrol in a ramp"));
  reg_expect(RC_CHIRP_COUNT, '1, 32'h2, "chirp_regs: CHIRP_COUNT after two ramps");

  // no clear without a strobe or without privilege
  apb_wr(RC_SCRUB_FORCED, 32'h0, 4'h0);
  apb_wr(RC_SCRUB_FORCED, 32'h0, 4'hf, 3'b000);
  reg_expect(RC_SCRUB_FORCED, '1, forced, "chirp_regs: SCRUB_FORCED after writes that do not clear");

  // the lock freezes SCRUB_CTRL and SCRUB_ALIGN, the count still clears
  apb_wr(REG_CTRL, 32'h1);
  apb_wr(RC_SCRUB_ALIGN, 32'hffff_ffff);
  apb_wr(REG_PATROL_CTRL, 32'h1);
  apb_wr(REG_PATROL_CTRL, 32'h0, 4'h1);
  reg_expect(RC_SCRUB_ALIGN, '1, 32'h0003_0004, "chirp_regs: SCRUB_ALIGN under the lock");
  reg_expect(REG_PATROL_CTRL, '1, 32'h2, "chirp_regs: SCRUB_CTRL under the lock");
  apb_wr(RC_SCRUB_FORCED, 32'h0, 4'h4);
  reg_expect(RC_SCRUB_FORCED, '1, 32'h0, "chirp_regs: SCRUB_FORCED after a clear under the lock");
  u_chirp.set_level(1'b0);
  check_log();

  // reset clears every field and the lock
  reset_dut();
  wait_running(all_banks());
  reg_expect(REG_CTRL, '1, 32'h0, "chirp_regs: CTRL after a second reset");
  reg_expect(RC_SCRUB_ALIGN, '1, 32'h0, "chirp_regs: SCRUB_ALIGN after a second reset");
  reg_expect(REG_PATROL_CTRL, '1, 32'h0, "chirp_regs: SCRUB_CTRL after a second reset");
  reg_expect(RC_CHIRP_COUNT, '1, 32'h0, "chirp_regs: CHIRP_COUNT after a second reset");
  check_log();
  summary = "chirp registers: reset values, strobes, privilege, lock, window bit, forced count and its clear";
endtask

task automatic t_dispatch_regs(input string name, inout bit found);
  case (name)
    "apb_regs", "apb_regs_small": t_apb_regs();
    "qch_reset_stopped": t_qch_hold();
    "qch_deny": t_qch_deny();
    "model_fix6": t_model_fix6();
    "cfg_mismatch": t_cfg_mismatch();
    "cfg_flip_netlist": t_cfg_flip_netlist();
    "qch_queued": t_qch_queued();
    "qch_word_behind_full_encoder": t_qch_word_behind_full_encoder();
    "qch_address_hold": t_qch_address_hold();
    "chirp_regs": t_chirp_regs();
    default: return;
  endcase
  found = 1;
endtask

endclass
