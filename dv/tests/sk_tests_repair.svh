// spare-row repair: automatic and command repairs, results, spares, retention, reset, registers

localparam logic [11:0] RR_INJ_KEY = 12'h080;
localparam logic [11:0] RR_INJ_CTRL = 12'h084;
localparam logic [11:0] RR_INJ_MATCH = 12'h088;
localparam logic [11:0] RR_INJ_MATCH_MASK = 12'h08c;
localparam logic [11:0] RR_INJ_NTH = 12'h090;
localparam logic [11:0] RR_INJ_FOLD_FLIP = 12'h09c;
localparam logic [11:0] RR_INJ_MASK0 = 12'h0a0;
localparam logic [11:0] RR_INJ_STATUS = 12'h0c4;

class sk_tests_repair extends sk_tb_steps;

// A stored fault of logical bit i on word w through the injection unit, fired by a port read of
// the word. The unit is locked again afterwards, so automatic repair applies as before.
task automatic rr_stored_fault(input longint w, input int i);
  logic [31:0] v;
  int          n;
  if (inj_strap !== 1'b1) begin
    @(negedge clk);
    inj_strap = 1'b1;
    repeat (12) @(posedge clk);
  end
  apb_wr(RR_INJ_KEY, 32'h494E4A31);
  apb_wr(RR_INJ_KEY, 32'h494E4A32);
  for (int k = 0; k < 9; k++)
    apb_wr(RR_INJ_MASK0 + 12'(4 * k), (i / 32 == k) ? 32'h1 << (i % 32) : 32'h0);
  apb_wr(RR_INJ_FOLD_FLIP, 32'h0);
  apb_wr(RR_INJ_MATCH, fold_of_word(w));
  apb_wr(RR_INJ_MATCH_MASK, (32'h1 << WORD_W) - 1);
  apb_wr(RR_INJ_NTH, 32'h1);
  apb_wr(RR_INJ_CTRL, 32'h000f_0000);
  apb_wr(RR_INJ_CTRL, 32'h800f_0000);
  read_one(0, w);
  n = 0;
  do begin
    apb_rd(RR_INJ_STATUS, v);
    n++;
  end while (v[4] === 1'b1 && n < 100);
  n_checks++;
  if (v[4] !== 1'b0) `SK_ERR(("repair: stored fault on word 0x%0h still waiting", w));
  quiesce();
  apb_wr(RR_INJ_KEY, 32'h0);
endtask

// a word of bank b and row r with known data, written and settled
task automatic rr_word(input int b, input int r, output longint w, output logic [DATA_W-1:0] d);
  w = u_model.word_at(b, r);
  d = rand_data();
  write_word(0, 1, w, d);
  quiesce();
endtask

task automatic rr_read_data(input int p, input longint w, input logic [DATA_W-1:0] d,
                            input string what);
  read_one(p, w);
  n_checks++;
  if (u_model.inj_rx_resp[p] !== 2'b00 || u_model.inj_rx_data[p] !== d)
    `SK_ERR(("%s: word 0x%0h read resp %0d, expected OKAY with its data", what, w,
             u_model.inj_rx_resp[p]));
endtask

task automatic rr_read_poison(input int p, input longint w, input string what);
  read_one(p, w);
  n_checks++;
  if (u_model.inj_rx_resp[p] !== 2'b10 || u_model.inj_rx_poison[p] !== 1'b1)
    `SK_ERR(("%s: word 0x%0h read resp %0d poison %0d, expected SLVERR with poison", what, w,
             u_model.inj_rx_resp[p], u_model.inj_rx_poison[p]));
endtask

// a hard fault at word w: an error read, the word rewritten, the error again and read
task automatic rr_hard_fault(input longint w, input int p);
  int i;
  i = $urandom_range(DATA_W - 1);
  write_word(p, 1, w, rand_data());
  quiesce();
  flip_word_bit(w, i);
  read_one(p, w);
  write_word(p, 2, w, rand_data());
  quiesce();
  flip_word_bit(w, i);
  read_one((p + 1) % PORTS, w);
endtask

// A stuck data bit makes a corrected read, a rewrite and a second corrected read, which is a hard
// fault and an automatic repair. The spare then serves clean reads, the bank's correctable count
// stays, the patrol finds nothing there, and the stuck bit is still in the macro row.
task automatic t_stuck_auto();
  longint              w;
  int                  b;
  int                  r;
  int                  i;
  bit                  v;
  logic [DATA_W-1:0]   d;
  logic [31:0]         ce0;
  logic [31:0]         ce1;
  logic [31:0]         passes;
  logic [STORED_W-1:0] ph;
  start_all();
  repair_auto(1);
  apb_wr(REG_IRQ_ENABLE, 32'h4);
  b = 3 % BANKS;
  r = 17;
  i = 45;
  rr_word(b, r, w, d);
  stick_data_bit(w, i);
  v = ~d[i];
  read_one(0, w);
  check_log();
  // a rewrite that the stuck bit spoils again
  d = rand_data();
  d[i] = ~v;
  write_word(1 % PORTS, 2, w, d);
  quiesce();
  read_one(2 % PORTS, w);
  repair_wait_idle();
  repair_expect(RP_CORRECTED, RP_AUTO, fold_of_word(w), "repair_stuck_auto");
  spares_expect(b, 1, "repair_stuck_auto");
  remap_expect(b, 0, 1, r, "repair_stuck_auto");
  reg_expect(REG_HARD_ENTRY0, 32'hffff_ffff, 32'hc000_0000 | fold_of_word(w),
             "repair_stuck_auto: the hard-fault entry marked repaired");
  check_log();
  apb_rd(REG_CE_COUNT0 + 12'(4 * b), ce0);
  for (int k = 0; k < 4; k++) rr_read_data(k % PORTS, w, d, "repair_stuck_auto: read of the spare");
  d = rand_data();
  d[i] = ~v;
  write_word(0, 3, w, d);
  quiesce();
  rr_read_data(1 % PORTS, w, d, "repair_stuck_auto: read after a write of the spare");
  check_stored(w, "repair_stuck_auto: macro row after a write");
  // the patrol reads the spare
  repair_auto(0);
  scrub_start(PATROL_PERIOD_TGT);
  scrub_wait_passes(1, 2 * PATROL_PERIOD_TGT * NWORDS, passes);
  scrub_stop();
  quiesce();
  u_model.patrol_settle(1);
  apb_rd(REG_CE_COUNT0 + 12'(4 * b), ce1);
  n_checks++;
  if (ce1 != ce0)
    `SK_ERR(("repair_stuck_auto: CE_COUNT of bank %0d went from %0d to %0d after the repair", b,
             ce0, ce1));
  // still stuck in the macro
  bd_peek(b, r, ph);
  n_checks++;
  if (ph[u_model.col_of(i)] !== v)
    `SK_ERR(("repair_stuck_auto: the stuck bit of bank %0d row %0d no longer holds %0d", b, r, v));
  check_stored(w, "repair_stuck_auto: macro row after the patrol");
  repair_regs();
  check_log();
  summary = "a stuck bit repaired automatically after its hard fault: clean reads, no new correctable events, the patrol clean, the macro still stuck";
endtask

// Command repairs of a clean, a corrected, an uncorrectable and a poison word give codes 1, 2, 3
// and 3, and a full write then replaces the poison.
task automatic t_cmd_kinds();
  longint            ws   [4];
  logic [DATA_W-1:0] ds   [4];
  int                codes[4];
  start_all();
  codes = '{RP_COPIED, RP_CORRECTED, RP_POISONED, RP_POISONED};
  for (int k = 0; k < 4; k++) rr_word((2 * k + 1) % BANKS, 5 + k, ws[k], ds[k]);
  flip_word_bit(ws[1], 77);
  for (int n = 0; n <= ECC_T; n++) flip_word_bit(ws[2], 13 + 41 * n);
  make_poison(ws[3]);
  check_log();
  for (int k = 0; k < 4; k++) begin
    repair_cmd_word(ws[k]);
    repair_wait_idle();
    repair_expect(codes[k], RP_CMD, fold_of_word(ws[k]), $sformatf("repair_cmd_kinds word %0d", k));
    remap_expect(u_model.bank_of(ws[k]), 0, 1, u_model.row_of(ws[k]), "repair_cmd_kinds");
    check_stored(ws[k], "repair_cmd_kinds: macro row");
  end
  check_log();
  rr_read_data(0, ws[0], ds[0], "repair_cmd_kinds: clean word");
  rr_read_data(1 % PORTS, ws[1], ds[1], "repair_cmd_kinds: corrected word");
  rr_read_poison(2 % PORTS, ws[2], "repair_cmd_kinds: uncorrectable word");
  rr_read_poison(3 % PORTS, ws[3], "repair_cmd_kinds: poison word");
  // a partial write keeps the poison, a full write replaces it
  write_partial(0, 4, ws[3], rand_data(), STRB_W'(3));
  quiesce();
  rr_read_poison(1 % PORTS, ws[3], "repair_cmd_kinds: poison after a partial write");
  for (int k = 2; k < 4; k++) begin
    ds[k] = rand_data();
    write_word(k % PORTS, 5, ws[k], ds[k]);
  end
  quiesce();
  for (int k = 2; k < 4; k++) begin
    rr_read_data((k + 1) % PORTS, ws[k], ds[k], "repair_cmd_kinds: full write over the poison");
    check_stored(ws[k], "repair_cmd_kinds: macro row after the full write");
  end
  repair_regs();
  check_log();
  summary = "command repairs of clean, corrected, uncorrectable and poison words: codes 1, 2, 3, 3, poison replaced by a full write";
endtask

// SPARE_ROWS + 1 repairs in one bank, the last refused with code 7, STATUS.REPAIR_REFUSED and irq;
// another bank still repairs, a repaired row is refused with code 5 and a row outside the build
// with code 4.
task automatic t_spares_exhaust();
  int                b;
  int                c;
  longint            ws[$];
  logic [DATA_W-1:0] ds[$];
  longint            x;
  logic [DATA_W-1:0] dx;
  logic [31:0]       outside;
  start_all();
  apb_wr(REG_IRQ_ENABLE, 32'h40);
  b = 6 % BANKS;
  c = 11 % BANKS;
  for (int k = 0; k <= SPARE_ROWS; k++) begin
    longint w;
    logic [DATA_W-1:0] d;
    rr_word(b, 10 + 3 * k, w, d);
    ws.push_back(w);
    ds.push_back(d);
    repair_cmd_word(w);
    repair_wait_idle();
    if (k < SPARE_ROWS) begin
      repair_expect(RP_COPIED, RP_CMD, fold_of_word(w), "repair_spares_exhaust");
      remap_expect(b, k, 1, 10 + 3 * k, "repair_spares_exhaust");
    end else repair_expect(RP_NO_SPARE, RP_CMD, fold_of_word(w), "repair_spares_exhaust: no spare left");
  end
  spares_expect(b, SPARE_ROWS, "repair_spares_exhaust: every spare of the bank");
  reg_expect(REG_STATUS, 32'h40, 32'h40, "repair_spares_exhaust: REPAIR_REFUSED");
  repeat (4) @(posedge clk);
  n_checks++;
  if (irq !== 1'b1) `SK_ERR(("repair_spares_exhaust: irq low with REPAIR_REFUSED set and enabled"));
  apb_wr(REG_STATUS, 32'h40);
  repeat (4) @(posedge clk);
  n_checks++;
  if (irq !== 1'b0) `SK_ERR(("repair_spares_exhaust: irq high after REPAIR_REFUSED was cleared"));
  // another bank
  rr_word(c, 40, x, dx);
  repair_cmd_word(x);
  repair_wait_idle();
  repair_expect(RP_COPIED, RP_CMD, fold_of_word(x), "repair_spares_exhaust: another bank");
  spares_expect(c, 1, "repair_spares_exhaust: another bank");
  // a repaired row again
  repair_cmd_word(ws[1]);
  repair_wait_idle();
  repair_expect(RP_INSTALLED, RP_CMD, fold_of_word(ws[1]), "repair_spares_exhaust: repaired row again");
  // outside the build, the top byte ignored
  outside = (32'h1 << WORD_W) | 32'h5;
  repair_cmd(outside | 32'hab00_0000);
  repair_wait_idle();
  repair_expect(RP_OUTSIDE, RP_CMD, 32'h5, "repair_spares_exhaust: row outside the build");
  reg_expect(REG_STATUS, 32'h40, 32'h40, "repair_spares_exhaust: REPAIR_REFUSED again");
  for (int k = 0; k <= SPARE_ROWS; k++) rr_read_data(k % PORTS, ws[k], ds[k], "repair_spares_exhaust");
  rr_read_data(0, x, dx, "repair_spares_exhaust");
  apb_wr(REG_STATUS, 32'h40);
  // a hard fault in the full bank: refused with code 7, its list entry marked REFUSED
  repair_auto(1);
  x = u_model.word_at(b, 50);
  rr_hard_fault(x, 1 % PORTS);
  repair_wait_idle();
  repair_expect(RP_NO_SPARE, RP_AUTO, fold_of_word(x), "repair_spares_exhaust: hard fault, no spare");
  reg_expect(REG_HARD_ENTRY0, 32'hffff_ffff, 32'ha000_0000 | fold_of_word(x),
             "repair_spares_exhaust: the hard-fault entry marked refused");
  apb_wr(REG_STATUS, 32'h44);
  repair_regs();
  check_log();
  summary = $sformatf("%0d repairs in one bank, the last refused for want of a spare, then codes 5 and 4",
                      SPARE_ROWS + 1);
endtask

// Commands for the rows of two retained banks fill the pending set: a hard fault elsewhere is
// then dropped and counted, and a command refused with code 8. The repairs complete after the
// exits.
task automatic t_pending_full();
  int     bs[2];
  longint x;
  longint y;
  bs = '{2 % BANKS, 5 % BANKS};
  start_all();
  repair_auto(1);
  foreach (bs[i]) retain_bank(bs[i]);
  for (int k = 0; k < 4; k++) foreach (bs[i]) repair_cmd_word(u_model.word_at(bs[i], 40 + k));
  repeat (8) @(posedge clk);
  reg_expect(REG_REPAIR_STATUS, 32'h1ff, 32'h081, "repair_pending_full: eight pending");
  x = u_model.word_at(12 % BANKS, 7);
  rr_hard_fault(x, 0);
  repeat (8) @(posedge clk);
  reg_expect(REG_REPAIR_DROPPED, 32'hffff_ffff, 32'h1, "repair_pending_full: hard fault dropped");
  reg_expect(REG_REPAIR_STATUS, 32'h1ff, 32'h081, "repair_pending_full: still eight pending");
  y = u_model.word_at(13 % BANKS, 9);
  repair_cmd_word(y);
  repeat (8) @(posedge clk);
  repair_expect(RP_FULL, RP_CMD, fold_of_word(y), "repair_pending_full: command refused");
  // both banks leave retention through their scrub passes, one after the other
  foreach (bs[i]) u_model.bank_pass(bs[i], 0, 8 * ROWS + 2000);
  foreach (bs[i]) q_request_run(bs[i]);
  wait_running(all_banks(), 10 * ROWS + 400);
  repair_wait_idle();
  foreach (bs[i]) spares_expect(bs[i], 4, "repair_pending_full: after the exits");
  apb_wr(REG_REPAIR_DROPPED, 32'h0);
  reg_expect(REG_REPAIR_DROPPED, 32'hffff_ffff, 32'h0, "repair_pending_full: cleared");
  apb_wr(REG_STATUS, 32'h44);
  repair_regs();
  check_log();
  summary = "a full pending set drops an automatic request and refuses a command with code 8";
endtask

// A command for a retained bank is pending, raises QACTIVE and completes after the exit. Exit
// scrub and zero-fill passes over the remapped row then act on its spare.
task automatic t_retained();
  int                c;
  int                r;
  longint            w;
  logic [DATA_W-1:0] d;
  logic [31:0]       v;
  c = 9 % BANKS;
  r = 21;
  start_all();
  // a repair that becomes pending in the drain is work for the bank, so the request is denied
  begin
    longint            x;
    logic [DATA_W-1:0] dx;
    bit                acc;
    bit                den;
    rr_word(c, 33, x, dx);
    fork
      q_request_stop(c, acc, den);
      begin
        repeat (2) @(posedge clk);
        repair_cmd_word(x);
      end
    join
    n_checks++;
    if (acc || !den)
      `SK_ERR(("repair_retained: retention of bank %0d with a repair pending: accepted %0d denied %0d",
               c, acc, den));
    q_request_run(c);
    repair_wait_idle();
    repair_expect(RP_COPIED, RP_CMD, fold_of_word(x), "repair_retained: repair pending in the drain");
    rr_read_data(0, x, dx, "repair_retained: repair pending in the drain");
  end
  rr_word(c, r, w, d);
  retain_bank(c);
  repair_cmd_word(w);
  repeat (12) @(posedge clk);
  n_checks++;
  if (q_active[c] !== 1'b1) `SK_ERR(("repair_retained: QACTIVE of bank %0d low with a repair pending", c));
  reg_expect(REG_REPAIR_STATUS, 32'h1ff, 32'h011, "repair_retained: one pending, none in flight");
  repeat (200) @(posedge clk);
  n_checks++;
  if (q_active[c] !== 1'b1 || q_acceptn[c] !== 1'b0)
    `SK_ERR(("repair_retained: bank %0d left retention or dropped QACTIVE by itself", c));
  reg_expect(REG_REPAIR_STATUS, 32'h1ff, 32'h011, "repair_retained: still pending");
  exit_bank(c, 0);
  repair_wait_idle();
  repair_expect(RP_COPIED, RP_CMD, fold_of_word(w), "repair_retained: after the exit");
  remap_expect(c, 1, 1, r, "repair_retained");
  repeat (8) @(posedge clk);
  n_checks++;
  if (q_active[c] !== 1'b0) `SK_ERR(("repair_retained: QACTIVE of bank %0d high after the repair", c));
  rr_read_data(0, w, d, "repair_retained: read of the spare");
  // An exit scrub pass reads the spare: a stuck bit of the macro row stays unseen, and a stored
  // fault in the spare is corrected there and in the macro row.
  stick_data_bit(w, 100);
  rr_stored_fault(w, 17);
  check_stored(w, "repair_retained: macro row with the stored fault and the stuck bit");
  check_log();
  retain_bank(c);
  exit_bank(c, 0);
  check_stored(w, "repair_retained: macro row after the exit scrub pass");
  rr_read_data(1 % PORTS, w, d, "repair_retained: read after the exit scrub pass");
  check_log();
  // a zero fill writes the zero word into the spare of the remapped row and its macro row
  retain_bank(c);
  exit_bank(c, 1);
  check_stored(w, "repair_retained: macro row after the zero fill");
  rr_read_data(2 % PORTS, w, '0, "repair_retained: read after the zero fill");
  remap_expect(c, 1, 1, r, "repair_retained: entry kept by the zero fill");
  unstick_all();
  apb_rd(REG_BANK_RUN, v);
  repair_regs();
  check_log();
  summary = {"a repair pending in the drain denies retention; one queued for a retained bank raises ",
             "QACTIVE and completes after the exit; exit scrub and zero-fill passes over the remapped row"};
endtask

// A block reset empties the map, the record and the results; the fill leaves poison of
// {0, bank} in the spares, and a repair installed again reads zeros.
task automatic t_reset();
  longint            ws[2];
  logic [DATA_W-1:0] ds[2];
  int                bs[2];
  int                rs[2];
  bs = '{2 % BANKS, 7 % BANKS};
  rs = '{9, 30};
  start_all();
  for (int k = 0; k < 2; k++) begin
    rr_word(bs[k], rs[k], ws[k], ds[k]);
    repair_cmd_word(ws[k]);
    repair_wait_idle();
    remap_expect(bs[k], 0, 1, rs[k], "repair_reset: before the reset");
  end
  reset_dut();
  wait_running(all_banks());
  repair_regs();
  reg_expect(REG_REPAIR_RESULT, 32'hffff_ffff, 32'h0, "repair_reset: no result after reset");
  reg_expect(REG_REPAIR_STATUS, 32'hffff_ffff, 32'h0, "repair_reset: idle after reset");
  for (int k = 0; k < 2; k++) begin
    remap_expect(bs[k], 0, 0, 0, "repair_reset: entry after the reset");
    spares_expect(bs[k], 0, "repair_reset: no spare used after the reset");
    rr_read_data(k % PORTS, ws[k], '0, "repair_reset: macro row after the fill");
    // each spare holds poison of {0, bank}: an upset entry for row 0 reads it
    for (int s = 0; s < SPARE_ROWS; s++) begin
      remap_flip(bs[k], s, REMAP_VALID);
      rr_read_poison(k % PORTS, u_model.word_at(bs[k], 0),
                     $sformatf("repair_reset: spare %0d after the fill", s));
      remap_flip(bs[k], s, REMAP_VALID);
    end
  end
  apb_wr(REG_STATUS, 32'h80);
  repair_cmd_word(ws[0]);
  repair_wait_idle();
  repair_expect(RP_COPIED, RP_CMD, fold_of_word(ws[0]), "repair_reset: repair installed again");
  remap_expect(bs[0], 0, 1, rs[0], "repair_reset: entry installed again");
  rr_read_data(1 % PORTS, ws[0], '0, "repair_reset: repair installed again");
  repair_regs();
  check_log();
  summary = "a block reset with repairs installed empties the map; the fill's poison in every spare; a repair again reads zeros";
endtask

// reset values, strobes, privilege, lock and unmapped offsets of the repair registers
task automatic t_regs();
  logic [11:0] unmapped[$];
  logic [11:0] ro      [$];
  logic [31:0] v;
  longint      w;
  logic [DATA_W-1:0] d;
  start_all();
  repair_regs();
  unmapped = '{12'h218, 12'h21c, 12'h230, 12'h2fc, 12'h3fc, 12'hffc};
  if (BANKS * SPARE_ROWS < 1024) unmapped.push_back(12'(12'h400 + 4 * BANKS * SPARE_ROWS));
  ro = '{REG_REPAIR_STATUS, REG_REPAIR_RESULT, REG_REPAIR_ADDR, REG_SPARES_USED0, REG_REMAP0};
  foreach (unmapped[i]) begin
    apb_wr(unmapped[i], $urandom());
    apb_rd(unmapped[i], v);
  end
  foreach (ro[i]) begin
    apb_wr(ro[i], $urandom());
    apb_rd(ro[i], v);
  end
  // IRQ_ENABLE and STATUS are eight bits wide
  apb_wr(REG_IRQ_ENABLE, 32'hffff_ffff);
  apb_rd(REG_IRQ_ENABLE, v);
  apb_wr(REG_IRQ_ENABLE, 32'h0);
  apb_wr(REG_STATUS, 32'hff);
  apb_rd(REG_STATUS, v);
  // REPAIR_CTRL strobes and privilege
  apb_wr(REG_REPAIR_CTRL, 32'hffff_ffff, 4'he);
  apb_rd(REG_REPAIR_CTRL, v);
  apb_wr(REG_REPAIR_CTRL, 32'h1, 4'hf, 3'b000);
  apb_rd(REG_REPAIR_CTRL, v);
  apb_wr(REG_REPAIR_CTRL, 32'hffff_ffff);
  apb_rd(REG_REPAIR_CTRL, v);
  apb_wr(REG_REPAIR_CTRL, 32'h0);
  // REPAIR_CMD: refused unprivileged, nothing without a strobe, unselected bytes zero; the low
  // byte of row 19's fold address names another row
  rr_word(4 % BANKS, 19, w, d);
  repair_cmd(fold_of_word(w), 4'hf, 3'b000);
  repair_cmd(fold_of_word(w), 4'h0);
  repeat (8) @(posedge clk);
  apb_rd(REG_REPAIR_STATUS, v);
  apb_rd(REG_REPAIR_RESULT, v);
  repair_cmd(fold_of_word(w) | 32'hff00_0000, 4'h1);
  repair_wait_idle();
  repair_expect(RP_COPIED, RP_CMD, fold_of_word(w) & 32'hff, "repair_regs: low byte only");
  repair_cmd(fold_of_word(w) | 32'hff00_0000);
  repair_wait_idle();
  repair_expect(RP_COPIED, RP_CMD, fold_of_word(w), "repair_regs: whole value, top byte ignored");
  // REPAIR_DROPPED clears on any strobed write, refused unprivileged
  apb_wr(REG_REPAIR_DROPPED, 32'h0, 4'h0);
  apb_wr(REG_REPAIR_DROPPED, 32'h0, 4'hf, 3'b000);
  apb_wr(REG_REPAIR_DROPPED, 32'hffff);
  apb_rd(REG_REPAIR_DROPPED, v);
  // the lock freezes REPAIR_CTRL but not REPAIR_CMD
  apb_wr(REG_CTRL, 32'h1);
  apb_wr(REG_REPAIR_CTRL, 32'h1);
  apb_rd(REG_REPAIR_CTRL, v);
  repair_cmd(fold_of_word(u_model.word_at(5 % BANKS, 7)));
  repair_wait_idle();
  apb_wr(REG_STATUS, 32'hc0);
  repair_regs();
  check_log();
  summary = "repair registers: reset values, read-only and unmapped offsets, strobes, privilege and lock";
endtask

// random traffic of every port in its own region from byte base on: bursts with partial writes,
// the port's stuck word read, rewritten whole or in part by its own port, and every stuck word
// read; commands for words of the regions, for the stuck words and outside the build come at
// random times; where set, the patrol is restarted at word 0 every restart cycles, and a share of
// sw_partial percent of each port's bursts are further partial writes of its stuck word
task automatic rr_traffic(input int n, input longint region, input longint sw[4], input int ncmd,
                          inout int cmds, input longint base = 0, input int restart = 0,
                          input int sw_partial = 0);
  bit     stop;
  longint last;
  stop = 0;
  last = cycle;
  fork
    begin
      while (!stop) begin
        logic [31:0] v;
        int          kind;
        repeat ($urandom_range(10, 100)) @(posedge clk);
        if (stop) break;
        if (restart > 0 && cycle - last >= restart) begin
          apb_wr(REG_PATROL_CTRL, 32'h0);
          apb_wr(REG_PATROL_CTRL, 32'h1);
          last = cycle;
        end
        kind = $urandom_range(9);
        if (cmds >= ncmd) kind = 9;
        if (kind < 6) begin
          int p;
          p = $urandom_range(PORTS - 1);
          repair_cmd_word((base + p * region) / STRB_W + $urandom_range(region / STRB_W - 129));
          cmds++;
        end else if (kind < 7) begin
          repair_cmd_word(sw[$urandom_range(PORTS - 1)]);
          cmds++;
        end else if (kind < 8) begin
          repair_cmd(32'h1 << WORD_W);
          cmds++;
        end else begin
          apb_rd(REG_REPAIR_STATUS, v);
          apb_rd(REG_REPAIR_RESULT, v);
          apb_rd(REG_REPAIR_ADDR, v);
          apb_rd(REG_SPARES_USED0, v);
          apb_rd(REG_STATUS, v);
        end
      end
    end
    begin
      for (int p = 0; p < PORTS; p++) begin
        fork
          automatic int pp = p;
          begin
            for (int i = 0; i < n; i++) begin
              int     id;
              int     kind;
              longint lo;
              longint hi;
              while (pending(pp) > 10) @(posedge clk);
              id = $urandom_range((1 << ID_W) - 1);
              lo = base + pp * region;
              hi = base + (pp + 1) * region - 4096;
              kind = $urandom_range(19);
              if (sw_partial > 0 && $urandom_range(99) < sw_partial) kind = 1;
              if (kind == 0) write_word(pp, id, sw[pp], rand_data());
              else if (kind == 1) begin
                logic [STRB_W-1:0] s;
                s = '0;
                while (s == '0 || s == '1) for (int k = 0; k < STRB_W; k++) s[k] = $urandom_range(1);
                write_partial(pp, id, sw[pp], rand_data(), s);
              end else if (kind <= 4) read_word(pp, id, sw[$urandom_range(PORTS - 1)]);
              else if (kind <= 11) axi_rand_read(pp, id, lo, hi);
              else axi_rand_write(pp, id, lo, hi);
              if ($urandom_range(15) == 0) repeat ($urandom_range(40)) @(posedge clk);
            end
          end
        join_none
      end
      wait fork;
      stop = 1;
    end
  join
  quiesce();
  repair_wait_idle();
  repair_regs();
  check_log();
endtask

// a fresh stuck word of each port for round k, in the last page of the port's region, which the
// bursts leave alone
task automatic rr_plant(input int k, input longint region, output longint sw[4]);
  for (int p = 0; p < 4; p++) sw[p] = 0;
  for (int p = 0; p < PORTS; p++) begin
    sw[p] = ((p + 1) * region - 4096) / STRB_W + 32 * p + 3 + 8 * k;
    write_word(p, 1, sw[p], rand_data());
    quiesce();
    stick_data_bit(sw[p], $urandom_range(DATA_W - 1));
  end
endtask

// Repairs at random times and addresses among random traffic with partial writes and
// backpressure: commands, and stuck bits that become hard faults and automatic repairs. The
// traffic runs three times: with automatic repair and no patrol, with the patrol and commands
// only, and with both, where the model does not place the patrol's hard faults and leaves the
// repair state to the repair unit's bound checker. Each round has fresh stuck words, and the
// patrol rounds wait for PASSES passes after their traffic. Each stuck word is written by one port
// only, so that the model keeps the order of its events and writes.
task automatic t_random();
  int          n;
  int          rpct;
  int          ppct;
  int          ncmd;
  int          npass;
  longint      region;
  longint      sw     [4];
  int          cmds;
  logic [31:0] passes;
  if (!$value$plusargs("N=%d", n)) n = 200;
  if (!$value$plusargs("BP=%d", rpct)) rpct = 70;
  if (!$value$plusargs("PARTIAL=%d", ppct)) ppct = 25;
  if (!$value$plusargs("CMDS=%d", ncmd)) ncmd = 3 * BANKS;
  if (!$value$plusargs("PASSES=%d", npass)) npass = 1;
  start_all();
  region = ((CUBE_BYTES - 4096) / PORTS / 4096) * 4096;
  set_backpressure(85, rpct, rpct);
  set_rand_knobs(15, ppct, 5);
  cmds = 0;
  repair_auto(1);
  rr_plant(0, region, sw);
  rr_traffic(n, region, sw, ncmd / 2, cmds);
  // the patrol, commands only
  repair_auto(0);
  rr_plant(1, region, sw);
  scrub_start(2, 4);
  rr_traffic(n / 2, region, sw, 3 * ncmd / 4, cmds);
  if (npass > 0) scrub_wait_passes(npass, 4 * npass * NWORDS, passes);
  // the patrol and automatic repair
  rr_plant(2, region, sw);
  repair_auto(1);
  rr_traffic(n / 2, region, sw, ncmd, cmds);
  if (npass > 0) scrub_wait_passes(npass + 2, 4 * (npass + 2) * NWORDS, passes);
  scrub_stop();
  quiesce();
  repair_wait_idle();
  repair_regs();
  for (int p = 0; p < PORTS; p++) read_word(p, 1, sw[p]);
  quiesce();
  check_log();
  unstick_all();
  summary = $sformatf("%0d random bursts a port in three rounds with %0d repair commands and %0d stuck words a round, r and b stalled %0d%%, %0d%% partial beats, the patrol in the last two",
                      n, cmds, PORTS, 100 - rpct, ppct);
endtask

// Word w is entered in the repeat list, rewritten by port p and its error put back, so that its
// next read is a hard fault.
task automatic rr_prime(input longint w, input int p);
  int i;
  i = $urandom_range(DATA_W - 1);
  write_word(p, 1, w, rand_data());
  quiesce();
  flip_word_bit(w, i);
  read_one(p, w);
  write_word(p, 1, w, rand_data());
  quiesce();
  flip_word_bit(w, i);
endtask

// Rounds of random traffic with the patrol and automatic repair on, each with fresh stuck words
// in the low rows, which the patrol reads again each time the traffic restarts it at word 0 and
// which the ports' bursts leave alone. Every spare of one bank is first taken by commands, so the
// stuck words of that bank are refused and keep their errors, and their patrol write-backs meet
// their port's partial writes at the engine. Hard faults come on every lane: port reads of the
// stuck words, the engine's reads of their partial writes and of the write-backs, and patrol
// reads. Each round also primes one word for a partial write, whose engine read is a hard fault,
// and one for the patrol, whose first read of it is another. The model places the patrol's reads
// and write-backs, so it predicts every result, mark, count and interrupt, and the test fails
// where it gave one of them up. Interrupts are enabled for every STATUS bit but SCRUB_LATE,
// whose cycle the model does not place.
task automatic t_patrol_random();
  int          n;
  int          rounds;
  int          rpct;
  int          ppct;
  int          period;
  longint      base;
  longint      region;
  longint      sw     [4];
  int          cmds;
  int          lanes  [8];
  string       got;
  longint      irq0;
  longint      high0;
  if (!$value$plusargs("N=%d", n)) n = 100;
  if (!$value$plusargs("ROUNDS=%d", rounds)) rounds = 4;
  if (!$value$plusargs("BP=%d", rpct)) rpct = 70;
  if (!$value$plusargs("PARTIAL=%d", ppct)) ppct = 25;
  if (!$value$plusargs("PERIOD=%d", period)) period = 2;
  // the words of round k sit in rows 2k and 2k + 1, below the ports' regions
  if (rounds > 4) rounds = 4;
  start_all();
  base = ((8 * BANKS * STRB_W + 4095) / 4096) * 4096;
  region = ((CUBE_BYTES - base) / PORTS / 4096) * 4096;
  set_backpressure(85, rpct, rpct);
  set_rand_knobs(15, ppct, 5);
  apb_wr(REG_IRQ_SPACING, 32'd16);
  apb_wr(REG_IRQ_ENABLE, 32'h1df);
  repair_auto(1);
  scrub_start(period, 4);
  cmds = 0;
  irq0 = u_model.irq_checked;
  high0 = u_model.irq_checked_high;
  for (int k = 0; k < rounds; k++) begin
    int                bx;
    longint            wp;
    longint            we;
    int                p;
    logic [STRB_W-1:0] s;
    // the patrol's reads and write-backs end before the words are primed
    scrub_stop();
    quiesce();
    bx = (5 * k + 2) % BANKS;
    for (int i = 0; i < SPARE_ROWS; i++) repair_cmd_word(u_model.word_at(bx, ROWS - 1 - i));
    repair_wait_idle();
    for (int q = 0; q < 4; q++) sw[q] = 0;
    for (int q = 0; q < PORTS; q++) begin
      sw[q] = (q % 2 == 0) ? u_model.word_at(bx, 2 * k + q / 2) :
                             u_model.word_at((bx + 1 + q / 2) % BANKS, 2 * k);
      write_word(q, 1, sw[q], rand_data());
      quiesce();
      stick_data_bit(sw[q], $urandom_range(DATA_W - 1));
    end
    p  = k % PORTS;
    we = u_model.word_at((bx + 1) % BANKS, 2 * k + 1);
    wp = u_model.word_at((bx + 2) % BANKS, 2 * k + 1);
    rr_prime(we, p);
    rr_prime(wp, (p + 1) % PORTS);
    s = '0;
    while (s == '0 || s == '1) for (int i = 0; i < STRB_W; i++) s[i] = $urandom_range(1);
    write_partial(p, 2, we, rand_data(), s);
    apb_wr(REG_PATROL_CTRL, 32'h1);
    rr_traffic(n, region, sw, BANKS * (k + 1), cmds, base, 16 * BANKS + 200, 20);
    apb_wr(REG_STATUS, 32'h1ff);
  end
  scrub_stop();
  quiesce();
  u_model.patrol_settle(0);
  repair_wait_idle();
  repair_regs();
  check_log();
  unstick_all();

  // the model kept every prediction, and every lane made a hard fault
  n_checks++;
  if (u_model.sr_given_up != 0)
    `SK_ERR(("repair_patrol: the model gave up the repair state: %s", u_model.sr_why));
  if (u_model.el_unsure) `SK_ERR(("repair_patrol: the model gave up the hard-fault list: %s", u_model.el_why));
  if (u_model.uncertain)
    `SK_ERR(("repair_patrol: the model gave up the counters and captures: %s", u_model.uncertain_why));
  if (u_model.sr_reads_skipped != 0)
    `SK_ERR(("repair_patrol: %0d repair register reads not checked", u_model.sr_reads_skipped));
  foreach (u_model.sr_hf_log[i]) lanes[u_model.sr_hf_log[i].lane]++;
  got = "";
  for (int l = 0; l < PORTS + 2; l++) got = {got, $sformatf(" %0d", lanes[l])};
  $display("repair_patrol: hard faults by lane (ports, engine, scrubber):%s", got);
  for (int l = 0; l < PORTS + 2; l++)
    if (lanes[l] == 0) `SK_ERR(("repair_patrol: no hard fault on lane %0d", l));
  $display("repair_patrol: irq checked in %0d cycles, high in %0d of them",
           u_model.irq_checked - irq0, u_model.irq_checked_high - high0);
  if (u_model.irq_checked_high == high0) `SK_ERR(("repair_patrol: irq was never checked high"));
  summary = $sformatf("%0d rounds of %0d random bursts a port with the patrol and automatic repair on, %0d repair commands, hard faults by lane%s",
                      rounds, n, cmds, got);
endtask

task automatic t_dispatch_repair(input string name, inout bit found);
  case (name)
    "repair_stuck_auto": t_stuck_auto();
    "repair_cmd_kinds": t_cmd_kinds();
    "repair_spares_exhaust": t_spares_exhaust();
    "repair_retained": t_retained();
    "repair_reset": t_reset();
    "repair_regs": t_regs();
    "repair_pending_full": t_pending_full();
    "repair_random", "repair_random_full", "repair_random_w128", "repair_random_t3",
        "repair_random_b4", "repair_random_b32", "repair_random_p1":
    t_random();
    "repair_patrol", "repair_patrol_b4", "repair_patrol_b32": t_patrol_random();
    default: return;
  endcase
  found = 1;
endtask

endclass
