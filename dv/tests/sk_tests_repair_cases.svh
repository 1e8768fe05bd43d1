// spare-row repair: the design-review cases and the races of a repair with other requests

localparam logic [11:0] RC_HARD_INFO = 12'h058;
localparam logic [11:0] RC_HARD_CLEAR = 12'h05c;
localparam logic [11:0] RC_INJ_KEY = 12'h080;
localparam logic [11:0] RC_INJ_CTRL = 12'h084;
localparam logic [11:0] RC_INJ_MATCH = 12'h088;
localparam logic [11:0] RC_INJ_MATCH_MASK = 12'h08c;
localparam logic [11:0] RC_INJ_NTH = 12'h090;
localparam logic [11:0] RC_INJ_ROW_FLIP = 12'h098;
localparam logic [11:0] RC_INJ_FOLD_FLIP = 12'h09c;
localparam logic [11:0] RC_INJ_MASK0 = 12'h0a0;
localparam logic [11:0] RC_INJ_STATUS = 12'h0c4;
localparam logic [11:0] RC_INJ_FIRED = 12'h0c8;
localparam logic [11:0] RC_INJ_LAST = 12'h0cc;
localparam logic [31:0] RC_KEY1 = 32'h494E4A31;
localparam logic [31:0] RC_KEY2 = 32'h494E4A32;
localparam int RC_HARD_N = 8;
localparam int RC_KIND_STORED = 0;
localparam int RC_KIND_RETURN = 1;
localparam int RC_KIND_ADDR = 2;
localparam int RC_STATUS_REFUSED = 6;
localparam int RC_STATUS_PARITY = 7;

// The bank checker holds the rows of valid remap entries distinct, which an upset that the test
// deposits breaks on purpose, so that one assertion is turned off in the bank until its reset.
int   rc_chk_bank;
bit   rc_chk_on;
event rc_chk_go;

`ifndef SK_NETLIST
for (genvar b = 0; b < BANKS; b++) begin : g_rc_chk
  always @(rc_chk_go) begin
    if (rc_chk_bank == b) begin
      if (rc_chk_on) $asserton(0, u_dut.g_bank[b].u_bank.u_bank_chk.a_map_unique);
      else $assertoff(0, u_dut.g_bank[b].u_bank.u_bank_chk.a_map_unique);
    end
  end
end
`endif

class sk_tests_repair_cases extends sk_tb_steps;

// spares each bank is known to hold, reserved or installed, since the last reset
int rc_used     [32];
// results seen while polling since the last clear: command results by code, repairs by trigger
bit rc_cmd_code [16];
bit rc_trig_seen[2];

task automatic t_dispatch_repair_cases(input string name, inout bit found);
  found = 1;
  case (name)
    "repair_race_ports": t_race_ports();
    "repair_case14_two_faults": t_case14_two_faults();
    "repair_case15_lanes": t_case15_lanes();
    "repair_case16_campaign": t_case16_campaign();
    "repair_case17_drain": t_case17_drain();
    "repair_case18_retained": t_case18_retained();
    "repair_case19_addr_fault": t_case19_addr_fault();
    "repair_case20_patrol_race": t_case20_patrol_race();
    "repair_case21_remap_flip": t_case21_remap_flip();
    default: found = 0;
  endcase
endtask

// ---------------------------------------------------------------------------------------------
// steps

task automatic rc_start();
  start_all();
  foreach (rc_used[b]) rc_used[b] = 0;
  rc_clear_seen();
endtask

task automatic rc_clear_seen();
  foreach (rc_cmd_code[c]) rc_cmd_code[c] = 0;
  rc_trig_seen = '{0, 0};
endtask

// one REPAIR_RESULT read, noted by trigger and, for commands, by code
task automatic rc_note_result();
  logic [31:0] v;
  apb_rd(REG_REPAIR_RESULT, v);
  if (v[31] === 1'b1) begin
    if (v[4] === 1'b1) rc_cmd_code[v[3:0]] = 1'b1;
    if (v[3:0] >= RP_COPIED && v[3:0] <= RP_POISONED) rc_trig_seen[v[4]] = 1'b1;
  end
endtask

// The check of a request waits up to 5 cycles after its event's entry cycle, which follows the R
// beat by a few cycles, so a short wait comes before the first poll.
task automatic rc_wait_idle(input int limit = 4000);
  repeat (16) @(posedge clk);
  repair_wait_idle(limit);
  rc_note_result();
endtask

// every repair register and the hard-fault registers; the model checks each read
task automatic rc_regs();
  logic [31:0] v;
  repair_regs();
  apb_rd(REG_HARD_FAULTS, v);
  apb_rd(RC_HARD_INFO, v);
endtask

task automatic rc_map_unique_check(input int b, input bit on);
  rc_chk_bank = b;
  rc_chk_on   = on;
  ->rc_chk_go;
  #0;
endtask

task automatic rc_spares(input int b, output int n);
  logic [31:0] v;
  apb_rd(REG_SPARES_USED0 + 12'(4 * (b / 8)), v);
  n = int'(v[4*(b%8)+:4]);
endtask

// the bank with the fewest spares taken, outside the banks in mask
function automatic int rc_pick_bank(input logic [31:0] mask);
  int best;
  best = -1;
  for (int b = 0; b < BANKS; b++)
    if (!mask[b] && rc_used[b] < SPARE_ROWS && (best < 0 || rc_used[b] < rc_used[best])) best = b;
  return (best < 0) ? 0 : best;
endfunction

task automatic rc_remap(input int b, input int s, output bit valid, output int row);
  logic [31:0] v;
  apb_rd(remap_reg(b, s), v);
  valid = v[31];
  row   = int'(v[ROW_W-1:0]);
endtask

// the hard-fault list entry of word w: found, and its REPAIRED and REFUSED marks
task automatic rc_hard_entry(input longint w, output bit found, output bit repaired,
                             output bit refused);
  logic [31:0] v;
  found = 0;
  repaired = 0;
  refused = 0;
  for (int k = 0; k < RC_HARD_N; k++) begin
    apb_rd(REG_HARD_ENTRY0 + 12'(4 * k), v);
    if (v[31] === 1'b1 && v[WORD_W-1:0] == fold_of_word(w)) begin
      found = 1;
      repaired = v[30];
      refused = v[29];
    end
  end
endtask

// Word w is rewritten, its error is seen once and the word rewritten again, and the error is put
// back, so the next read of w is a hard fault.
task automatic rc_prime(input longint w, input int i, input int p);
  write_word(p, 1, w, rand_data());
  quiesce();
  flip_word_bit(w, i);
  read_one(p, w);
  write_word(p, 1, w, rand_data());
  quiesce();
  flip_word_bit(w, i);
endtask

// a word of bank b in the run of 16 words from w0
function automatic longint rc_word_near(input longint w0, input int b);
  for (longint w = w0; w < w0 + 2 * BANKS; w++) if (u_model.bank_of(w % NWORDS) == b) return w % NWORDS;
  return w0;
endfunction

task automatic rc_read_all(input longint w);
  for (int p = 0; p < PORTS; p++) read_word(p, 9, w);
  quiesce();
endtask

// injection unit
task automatic rc_inj_unlock();
  if (inj_strap !== 1'b1) begin
    @(negedge clk);
    inj_strap = 1'b1;
    repeat (12) @(posedge clk);
  end
  apb_wr(RC_INJ_KEY, RC_KEY1);
  apb_wr(RC_INJ_KEY, RC_KEY2);
endtask

task automatic rc_inj_lock();
  apb_wr(RC_INJ_KEY, 32'h0);
endtask

task automatic rc_inj_mask(input int i);
  logic [STORED_W-1:0] m;
  m = '0;
  m[i] = 1'b1;
  for (int k = 0; k < 9; k++) apb_wr(RC_INJ_MASK0 + 12'(4 * k), 32'(m >> (32 * k)));
  apb_wr(RC_INJ_FOLD_FLIP, 32'h0);
endtask

task automatic rc_inj_target(input longint w, input int nth = 1);
  apb_wr(RC_INJ_MATCH, fold_of_word(w));
  apb_wr(RC_INJ_MATCH_MASK, 32'((longint'(1) << WORD_W) - 1));
  apb_wr(RC_INJ_NTH, nth);
endtask

function automatic logic [31:0] rc_inj_ctrl(input int kind, input bit every,
                                            input logic [3:0] ports);
  return {12'h0, ports, 13'h0, every, 2'(kind)};
endfunction

function automatic logic [3:0] rc_all_ports();
  return 4'((1 << PORTS) - 1);
endfunction

task automatic rc_inj_arm(input logic [31:0] ctrl);
  apb_wr(RC_INJ_CTRL, ctrl);
  apb_wr(RC_INJ_CTRL, ctrl | 32'h8000_0000);
endtask

task automatic rc_inj_wait_taken(input string what);
  logic [31:0] v;
  int n;
  n = 0;
  do begin
    apb_rd(RC_INJ_STATUS, v);
    n++;
  end while (v[4] === 1'b1 && n < 200);
  n_checks++;
  if (v[4] !== 1'b0) `SK_ERR(("%s: stored fault still waiting after %0d status reads", what, n));
  apb_rd(RC_INJ_FIRED, v);
  apb_rd(RC_INJ_LAST, v);
endtask

function automatic logic [STRB_W-1:0] rc_strobes(input int k);
  logic [STRB_W-1:0] s;
  s = '0;
  for (int i = 0; i < STRB_W; i++) s[i] = ((i + k) % 3 == 0);
  return s;
endfunction

// ---------------------------------------------------------------------------------------------
// A repair command of one word meets, in turn, a stored fault on the word, reads of every port,
// full writes of every port, partial writes of every port, a patrol visit that writes the word
// back, and all of them together, eight rounds of each. The command follows the traffic by a
// swept number of cycles, or, with the patrol, goes out with it at a swept distance of the patrol
// from the word. Each port reads the word again after its own B, so the model checks
// read-after-B across the repair, and each port keeps one ID, so it checks the order within an
// ID. In the stored-fault rounds, which come first while the model still places every hard
// fault, automatic repair is on and a second word of another bank makes a hard fault while the
// unit is unlocked, with no request. Later rounds keep automatic repair off, since their words
// with errors and racing writes leave hard faults that the model cannot place.
task automatic t_race_ports();
  int nround;
  int n_kind[6];
  int order[6];
  n_kind = '{default: 0};
  order = '{4, 0, 1, 2, 3, 5};
  if (!$value$plusargs("ROUNDS=%d", nround)) nround = 48;
  if (nround > SPARE_ROWS * BANKS) nround = SPARE_ROWS * BANKS;
  rc_start();
  for (int r = 0; r < nround; r++) begin
    int     kind;
    int     gap;
    int     b;
    int     b2;
    bit     patrol;
    bit     stored;
    longint w;
    longint w2;
    kind = order[(r / 8) % 6];
    gap = 3 * (r % 8);
    b = r % BANKS;
    patrol = (kind == 3 || kind == 5);
    stored = (kind == 4 || kind == 5);
    repair_auto(kind == 4);
    // the patrol starts at word 0 when enabled, so its word lies a fixed way in
    if (patrol) w = rc_word_near(64 + 16 * (r % 8), b);
    else w = u_model.word_at(b, (7 * r + 3) % ROWS);
    write_word(0, 1, w, rand_data());
    quiesce();
    if (kind % 2 == 1) flip_word_bit(w, (29 * r + 5) % DATA_W);
    b2 = (b + 1) % BANKS;
    w2 = u_model.word_at(b2, (7 * r + 5) % ROWS);
    if (stored) begin
      rc_prime(w2, (13 * r + 2) % DATA_W, 2 % PORTS);
      rc_inj_unlock();
      rc_inj_mask((41 * r + 9) % DATA_W);
      rc_inj_target(w);
      rc_inj_arm(rc_inj_ctrl(RC_KIND_STORED, 1'b0, 4'b0001));
    end
    // with the patrol the traffic and the command go out when it is a swept distance short of
    // the word, since it starts at word 0
    if (patrol) begin
      logic [31:0] v;
      longint t0;
      scrub_start(2, 0);
      t0 = cycle;
      do apb_rd(REG_PATROL_POS, v); while (longint'(v[WORD_W-1:0]) + gap + 4 < w && cycle - t0 < 4000);
    end
    for (int p = 0; p < PORTS; p++) begin
      fork
        automatic int pp = p;
        automatic int act = (kind == 5) ? p % 4 : kind;
        begin
          int b0;
          b0 = c_b_done[pp];
          case (act)
            0: begin
              for (int k = 0; k < 3; k++) begin
                read_word(pp, 1, w);
                read_word(pp, 1, u_model.word_at(b, (7 * r + 4) % ROWS));
              end
            end
            1: begin
              write_word(pp, 2, w, rand_data());
              read_word(pp, 2, w);
            end
            2: begin
              write_partial(pp, 3, w, rand_data(), rc_strobes(pp + r));
              read_word(pp, 3, w);
            end
            default: read_word(pp, 4, w);
          endcase
          if (act == 1 || act == 2) begin
            while (c_b_done[pp] == b0) @(posedge clk);
            read_word(pp, 2 + act, w);
            read_word((pp + 1) % PORTS, 6, w);
          end
        end
      join_none
    end
    if (stored) read_word(2 % PORTS, 7, w2);
    if (!patrol) repeat (gap) @(posedge clk);
    repair_cmd_word(w);
    wait fork;
    quiesce();
    // the words just past the position read before the stop are clean, so a visit or two more
    // changes nothing
    if (patrol) begin
      logic [31:0] v;
      apb_rd(REG_PATROL_POS, v);
      scrub_stop();
      quiesce();
      u_model.patrol_settle(1, 0, longint'(v[WORD_W-1:0]));
    end
    if (stored) begin
      rc_inj_wait_taken("repair_race_ports");
      rc_inj_lock();
    end
    rc_wait_idle();
    rc_used[b]++;
    spares_expect(b, rc_used[b], $sformatf("repair_race_ports round %0d", r));
    remap_expect(b, rc_used[b] - 1, 1, u_model.row_of(w), $sformatf("repair_race_ports round %0d", r));
    if (stored) spares_expect(b2, rc_used[b2], "repair_race_ports, hard fault while unlocked");
    rc_read_all(w);
    rc_regs();
    n_kind[kind]++;
    if (r % 8 == 7) check_log();
  end
  check_log();
  summary = $sformatf(
      "%0d repair commands racing reads (%0d), full writes (%0d), partial writes (%0d), a patrol write-back (%0d), a stored fault (%0d) and all together (%0d)",
      nround, n_kind[0], n_kind[1], n_kind[2], n_kind[3], n_kind[4], n_kind[5]);
endtask

// ---------------------------------------------------------------------------------------------
// Design-review case 14. A bank with one spare left takes two hard faults 0 to 7 cycles apart,
// from two ports: the first in check order is repaired, the second refused with code 7 and its
// list entry marked refused. Then a command meets the automatic request of one word at offsets
// from before the hard fault to after its repair: the word is repaired once, and the command's
// result is the repair's, code 6 while the repair is pending or in flight, or code 5 after it.
task automatic t_case14_two_faults();
  int b;
  int n_off;
  int n_auto;
  int n_by_cmd;
  int n_queued;
  int n_installed;
  b = 5 % BANKS;
  for (int g = 0; g < 8; g++) begin
    longint w1;
    longint w2;
    bit f1, rp1, rf1, f2, rp2, rf2;
    bit valid;
    int row;
    logic [31:0] v;
    rc_start();
    for (int s = 0; s < SPARE_ROWS - 1; s++) repair_cmd_word(u_model.word_at(b, ROWS - 1 - s));
    rc_wait_idle();
    rc_used[b] = SPARE_ROWS - 1;
    spares_expect(b, rc_used[b], "repair_case14_two_faults, one spare left");
    w1 = u_model.word_at(b, 10 + g);
    w2 = u_model.word_at(b, 40 + g);
    rc_prime(w1, 3 + 11 * g, 0);
    rc_prime(w2, 100 + 7 * g, 1 % PORTS);
    repair_auto(1'b1);
    read_word(0, 1, w1);
    repeat (g) @(posedge clk);
    read_word(1 % PORTS, 1, w2);
    // the refusal is recorded at its check and the repair's result later, at its retirement
    for (int k = 0; k < 12; k++) rc_note_result();
    quiesce();
    rc_wait_idle();
    rc_used[b] = SPARE_ROWS;
    spares_expect(b, rc_used[b], $sformatf("repair_case14_two_faults, %0d cycles apart", g));
    rc_regs();
    rc_hard_entry(w1, f1, rp1, rf1);
    rc_hard_entry(w2, f2, rp2, rf2);
    n_checks++;
    if (!f1 || !f2 || (rp1 == rp2) || (rf1 == rf2) || (rp1 && rf1) || (rp2 && rf2))
      `SK_ERR(("repair_case14_two_faults, %0d cycles apart: list entries found %0d %0d, repaired %0d %0d, refused %0d %0d; expected one repaired and one refused",
               g, f1, f2, rp1, rp2, rf1, rf2));
    rc_remap(b, SPARE_ROWS - 1, valid, row);
    n_checks++;
    if (!valid || row != u_model.row_of(rp1 ? w1 : w2))
      `SK_ERR(("repair_case14_two_faults, %0d cycles apart: last spare valid %0d row %0d, expected the repaired word's row %0d",
               g, valid, row, u_model.row_of(rp1 ? w1 : w2)));
    apb_rd(REG_STATUS, v);
    n_checks++;
    if (v[RC_STATUS_REFUSED] !== 1'b1)
      `SK_ERR(("repair_case14_two_faults: STATUS 0x%0h without REPAIR_REFUSED", v));
    rc_read_all(w1);
    rc_read_all(w2);
    check_log();
  end
  // a command and an automatic request for one word
  rc_start();
  repair_auto(1'b1);
  n_auto = 0;
  n_by_cmd = 0;
  n_queued = 0;
  n_installed = 0;
  n_off = 3 * BANKS < 48 ? 3 * BANKS : 48;
  for (int k = 0; k < n_off; k++) begin
    int     bk;
    longint w;
    longint t0;
    bk = k % BANKS;
    w = u_model.word_at(bk, 60 + k);
    rc_prime(w, (17 * k + 1) % DATA_W, k % PORTS);
    rc_clear_seen();
    t0 = cycle;
    read_word(k % PORTS, 2, w);
    while (cycle < t0 + k) @(posedge clk);
    repair_cmd_word(w);
    for (int j = 0; j < 8; j++) rc_note_result();
    quiesce();
    rc_wait_idle();
    rc_used[bk]++;
    spares_expect(bk, rc_used[bk], $sformatf("repair_case14_two_faults, command %0d cycles after the read", k));
    remap_expect(bk, rc_used[bk] - 1, 1, u_model.row_of(w), "repair_case14_two_faults, one repair");
    if (rc_used[bk] < SPARE_ROWS) remap_expect(bk, rc_used[bk], 0, 0, "repair_case14_two_faults, one repair");
    n_auto += rc_trig_seen[RP_AUTO];
    n_by_cmd += rc_trig_seen[RP_CMD];
    n_queued += rc_cmd_code[RP_QUEUED];
    n_installed += rc_cmd_code[RP_INSTALLED];
    rc_read_all(w);
    rc_regs();
    if (k % 8 == 7) check_log();
  end
  check_log();
  n_checks++;
  if (n_auto == 0 || n_by_cmd == 0 || n_queued + n_installed == 0)
    `SK_ERR(("repair_case14_two_faults: the command sweep saw a repair by request in %0d rounds and by command in %0d, and the command refused in %0d; each order is expected",
             n_auto, n_by_cmd, n_queued + n_installed));
  summary = $sformatf(
      "two hard faults for one spare 0 to 7 cycles apart; a command 0 to %0d cycles after the read of a hard fault, %0d rounds: the repair's result seen by request in %0d and by command in %0d, the command refused as pending in %0d and as installed in %0d",
      n_off - 1, n_off, n_auto, n_by_cmd, n_queued, n_installed);
endtask

// ---------------------------------------------------------------------------------------------
// Design-review case 15.
task automatic t_case15_lanes();
  int n_lanes;
  int n_clear;
  n_lanes = 0;
  n_clear = 0;
  rc_start();
  repair_auto(1'b1);
  // Every port reads its own stuck word of its own bank in one cycle. The lanes have one depth, so
  // the hard faults reach the error log together. The last round adds a partial write to a
  // fifth stuck word, whose engine read lands close to them.
  for (int r = 0; r < 3; r++) begin
    longint ws[$];
    longint wr;
    for (int p = 0; p < PORTS; p++) begin
      longint w;
      w = u_model.word_at((4 * r + p) % BANKS, 20 + r);
      rc_prime(w, (31 * p + 7 * r) % DATA_W, p);
      ws.push_back(w);
    end
    wr = u_model.word_at((4 * r + PORTS) % BANKS, 30 + r);
    if (r == 2) rc_prime(wr, 77, 0);
    if (r == 2) write_partial(0, 3, wr, rand_data(), rc_strobes(1));
    for (int p = 0; p < PORTS; p++) read_word(p, 1, ws[p]);
    quiesce();
    rc_wait_idle();
    foreach (ws[p]) begin
      int bk;
      bk = u_model.bank_of(ws[p]);
      rc_used[bk]++;
      spares_expect(bk, rc_used[bk], $sformatf("repair_case15_lanes round %0d", r));
      remap_expect(bk, rc_used[bk] - 1, 1, u_model.row_of(ws[p]), $sformatf("repair_case15_lanes round %0d", r));
      rc_read_all(ws[p]);
      n_lanes++;
    end
    if (r == 2) begin
      rc_used[u_model.bank_of(wr)]++;
      spares_expect(u_model.bank_of(wr), rc_used[u_model.bank_of(wr)], "repair_case15_lanes, partial write's read");
      rc_read_all(wr);
      n_lanes++;
    end
    rc_regs();
    check_log();
  end

  // HARD_CLEAR at offsets from before the hard fault of word a to after its repair, half of them
  // with three commands queued ahead so that the repair stays pending. Word c then makes a hard
  // fault with automatic repair off, and the retirement of a's repair must not mark c's entry.
  // In the first 16 rounds a's repair is automatic and the enable goes off once its spare is
  // reserved, in the last 8 the repair is a command after a's hard fault.
  rc_start();
  for (int it = 0; it < 24; it++) begin
    int     ba;
    int     bc;
    int     off;
    int     n;
    bit     by_cmd;
    longint wa;
    longint wc;
    longint t0;
    bit     fa, rpa, rfa, fc, rpc, rfc;
    by_cmd = (it >= 16);
    off = by_cmd ? 4 * (it - 16) : 8 * (it / 2);
    ba = rc_pick_bank(0);
    bc = (ba + 5) % BANKS;
    wa = u_model.word_at(ba, 100 + it);
    wc = u_model.word_at(bc, 130 + it);
    repair_auto(!by_cmd);
    rc_prime(wa, (19 * it + 4) % DATA_W, 0);
    rc_prime(wc, (23 * it + 6) % DATA_W, 1 % PORTS);
    if (it % 2 == 1) begin
      for (int j = 0; j < 3; j++) begin
        int bj;
        bj = rc_pick_bank((32'h1 << ba) | (32'h1 << bc));
        repair_cmd_word(u_model.word_at(bj, 160 + 3 * it + j));
        rc_used[bj]++;
      end
    end
    if (by_cmd) begin
      read_one(0, wa);
      t0 = cycle;
      repair_cmd_word(wa);
    end else begin
      t0 = cycle;
      read_word(0, 1, wa);
    end
    while (cycle < t0 + off) @(posedge clk);
    apb_wr(RC_HARD_CLEAR, 32'h1);
    if (!by_cmd) begin
      longint t1;
      t1 = cycle;
      do rc_spares(ba, n); while (n != rc_used[ba] + 1 && cycle - t1 < 1000);
      repair_auto(1'b0);
    end
    read_word(1 % PORTS, 1, wc);
    quiesce();
    rc_wait_idle();
    rc_used[ba]++;
    spares_expect(ba, rc_used[ba], $sformatf("repair_case15_lanes, HARD_CLEAR %0d cycles after the %s", off,
                                   by_cmd ? "command" : "read"));
    remap_expect(ba, rc_used[ba] - 1, 1, u_model.row_of(wa), "repair_case15_lanes, HARD_CLEAR");
    spares_expect(bc, rc_used[bc], "repair_case15_lanes, hard fault with automatic repair off");
    rc_hard_entry(wc, fc, rpc, rfc);
    rc_hard_entry(wa, fa, rpa, rfa);
    n_checks++;
    if (!fc || rpc || rfc)
      `SK_ERR(("repair_case15_lanes, HARD_CLEAR %0d cycles after the %s: entry of the unrepaired word found %0d repaired %0d refused %0d",
               off, by_cmd ? "command" : "read", fc, rpc, rfc));
    if (fa) n_clear++;
    rc_regs();
    apb_wr(RC_HARD_CLEAR, 32'h1);
    rc_read_all(wa);
    if (it % 4 == 3) check_log();
  end

  // the list full, then a ninth hard fault and a repeat of a listed one with automatic repair on
  rc_start();
  repair_auto(1'b0);
  begin
    longint ws[$];
    longint w9;
    logic [31:0] v;
    bit f, rp, rf;
    for (int k = 0; k < RC_HARD_N; k++) begin
      longint w;
      w = u_model.word_at(k % BANKS, 200 + k);
      rc_prime(w, (5 * k + 1) % DATA_W, k % PORTS);
      read_one(k % PORTS, w);
      ws.push_back(w);
    end
    reg_expect(RC_HARD_INFO, 32'h10f, RC_HARD_N, "repair_case15_lanes, list full");
    repair_auto(1'b1);
    w9 = u_model.word_at((RC_HARD_N + 1) % BANKS, 210);
    rc_prime(w9, 99, 0);
    read_one(0, w9);
    rc_wait_idle();
    reg_expect(RC_HARD_INFO, 32'h10f, 32'h100 | RC_HARD_N, "repair_case15_lanes, ninth hard fault");
    rc_used[u_model.bank_of(w9)]++;
    spares_expect(u_model.bank_of(w9), rc_used[u_model.bank_of(w9)], "repair_case15_lanes, ninth hard fault");
    remap_expect(u_model.bank_of(w9), 0, 1, u_model.row_of(w9), "repair_case15_lanes, ninth hard fault");
    rc_read_all(w9);
    // a listed word again
    rc_prime(ws[0], 150, 1 % PORTS);
    read_one(1 % PORTS, ws[0]);
    rc_wait_idle();
    rc_used[u_model.bank_of(ws[0])]++;
    spares_expect(u_model.bank_of(ws[0]), rc_used[u_model.bank_of(ws[0])], "repair_case15_lanes, listed word again");
    rc_hard_entry(ws[0], f, rp, rf);
    n_checks++;
    if (!f || !rp || rf)
      `SK_ERR(("repair_case15_lanes: listed word repaired, its entry found %0d repaired %0d refused %0d",
               f, rp, rf));
    rc_read_all(ws[0]);
    rc_regs();
  end
  check_log();
  summary = $sformatf(
      "%0d hard faults of one cycle on several lanes repaired; HARD_CLEAR at 24 points around a repair, %0d with the word listed again; a ninth hard fault and a listed one repaired with the list full",
      n_lanes, n_clear);
endtask

// ---------------------------------------------------------------------------------------------
// Design-review case 16. A campaign makes healthy words look like hard faults, a read-return
// fault on every read of the word with a full write between two reads, and likewise with an
// address fault on one port's reads and a stored fault. Automatic repair is on and no spare may
// be used. The unit is then locked at swept points of a read whose read-return or address fault
// makes a hard fault, so that the event's mark alone holds the request back. Last, with the unit
// locked, a real error is repaired.
task automatic t_case16_campaign();
  int n_fired;
  int n_dropped;
  rc_start();
  repair_auto(1'b1);
  rc_inj_unlock();
  for (int k = 0; k < 8; k++) begin
    longint w;
    int     p;
    int     q;
    p = k % PORTS;
    q = (k + 1) % PORTS;
    w = u_model.word_at((3 * k) % BANKS, 30 + k);
    write_word(p, 1, w, rand_data());
    quiesce();
    rc_inj_mask((37 * k + 3) % DATA_W);
    rc_inj_target(w);
    case (k % 3)
      0: begin
        rc_inj_arm(rc_inj_ctrl(RC_KIND_RETURN, 1'b1, rc_all_ports()));
        read_one(p, w);
        write_word(q, 1, w, rand_data());
        quiesce();
        read_one(q, w);
      end
      1: begin
        apb_wr(RC_INJ_ROW_FLIP, 32'h1 << (k % ROW_W));
        rc_inj_arm(rc_inj_ctrl(RC_KIND_ADDR, 1'b1, 4'(1 << p)));
        read_one(p, w);
        if (PORTS > 1) write_word(q, 1, w, rand_data());
        quiesce();
        read_one(p, w);
      end
      default: begin
        rc_inj_arm(rc_inj_ctrl(RC_KIND_STORED, 1'b0, rc_all_ports()));
        read_one(p, w);
        rc_inj_wait_taken("repair_case16_campaign");
        read_one(q, w);
        write_word(q, 1, w, rand_data());
        quiesce();
        rc_inj_arm(rc_inj_ctrl(RC_KIND_STORED, 1'b0, rc_all_ports()));
        read_one(p, w);
        rc_inj_wait_taken("repair_case16_campaign");
        read_one(q, w);
      end
    endcase
    apb_wr(RC_INJ_CTRL, 32'h0);
    quiesce();
  end
  rc_wait_idle();
  for (int b = 0; b < BANKS; b++) spares_expect(b, rc_used[b], "repair_case16_campaign");
  rc_regs();
  check_log();

  // the lock at swept points of the read whose fault makes the hard fault
  n_fired = 0;
  n_dropped = 0;
  for (int d = 0; d < 32; d++) begin
    longint      w;
    int          p;
    int          q;
    bit          addr_kind;
    logic [31:0] f0;
    logic [31:0] f1;
    p = d % PORTS;
    q = (d + 1) % PORTS;
    addr_kind = (d >= 16);
    w = u_model.word_at((d + 7) % BANKS, 60 + d);
    write_word(p, 1, w, rand_data());
    quiesce();
    rc_inj_unlock();
    rc_inj_mask((13 * d + 2) % DATA_W);
    rc_inj_target(w);
    if (addr_kind) begin
      apb_wr(RC_INJ_ROW_FLIP, 32'h1 << (d % ROW_W));
      rc_inj_arm(rc_inj_ctrl(RC_KIND_ADDR, 1'b1, 4'(1 << p)));
    end else rc_inj_arm(rc_inj_ctrl(RC_KIND_RETURN, 1'b1, 4'(1 << p)));
    read_one(p, w);
    if (PORTS > 1) write_word(q, 1, w, rand_data());
    quiesce();
    apb_rd(RC_INJ_FIRED, f0);
    read_word(p, 2, w);
    repeat (d % 16) @(posedge clk);
    rc_inj_lock();
    quiesce();
    apb_rd(RC_INJ_FIRED, f1);
    if (f1 != f0) n_fired++;
    else n_dropped++;
    rc_wait_idle();
    spares_expect((d + 7) % BANKS, 0, $sformatf("repair_case16_campaign, lock %0d cycles after the read", d % 16));
    if (d % 8 == 7) check_log();
  end
  n_checks++;
  if (n_fired == 0 || n_dropped == 0)
    `SK_ERR(("repair_case16_campaign: the lock sweep fired %0d faults and dropped %0d; both are expected",
             n_fired, n_dropped));
  rc_regs();

  // locked, a real error
  begin
    longint w;
    int     b;
    b = 9 % BANKS;
    w = u_model.word_at(b, 90);
    rc_prime(w, 21, 0);
    read_one(1 % PORTS, w);
    rc_wait_idle();
    rc_used[b]++;
    spares_expect(b, rc_used[b], "repair_case16_campaign, real error after the lock");
    remap_expect(b, 0, 1, u_model.row_of(w), "repair_case16_campaign, real error after the lock");
    rc_read_all(w);
    rc_regs();
  end
  check_log();
  summary = $sformatf(
      "a campaign of read-return, address and stored faults made hard faults with automatic repair on and used no spare; the lock swept over 32 faulted reads (%0d fired, %0d dropped) used none; a real error after the lock was repaired",
      n_fired, n_dropped);
endtask

// ---------------------------------------------------------------------------------------------
// Design-review case 17. QREQn of the bank falls in each cycle of a window around the read of a
// stuck word, from well before the read's issue to after its repair can have finished. Whenever
// the bank is retained, no repair of it may be pending then or be requested while it stays
// retained, and a hard fault seen by then must already be repaired. A calibration run gives the
// cycles from the read's issue to alarm_hard, and the window is placed by it, so its margin does
// not depend on the exact latency.
task automatic t_case17_drain();
  int     b;
  longint t_cal;
  int     n_acc;
  int     n_den;
  int     n_den_hard;
  int     n_acc_wait;
  b = 6 % BANKS;
  t_cal = -1;
  n_acc = 0;
  n_den = 0;
  n_den_hard = 0;
  n_acc_wait = 0;
  for (int d = -1; d < 48; d++) begin
    longint      w;
    longint      t0;
    bit          acc;
    bit          den;
    bit          hard_at;
    logic [31:0] v;
    rc_start();
    repair_auto(1'b1);
    w = u_model.word_at(b, 77 + (d + 1) % 8);
    rc_prime(w, (11 * (d + 1) + 3) % DATA_W, 0);
    if (d < 0) begin
      t0 = cycle;
      read_word(0, 1, w);
      while (alarm_hard !== 1'b1 && cycle - t0 < 400) @(posedge clk);
      t_cal = cycle - t0;
      $display("repair_case17_drain: alarm_hard %0d cycles after the read's issue", t_cal);
      n_checks++;
      if (alarm_hard !== 1'b1) begin
        `SK_ERR(("repair_case17_drain: calibration read made no hard fault in 400 cycles"));
        break;
      end
    end else begin
      longint tb0;
      longint rel;
      // qreqn falls from 40 cycles before the alarm to 7 after, before the read's issue too
      rel = t_cal - 40 + d;
      tb0 = cycle + 2;
      t0 = tb0 + ((rel < 0) ? -rel : 0);
      u_model.bank_run_known = 0;
      fork
        begin
          while (cycle < t0) @(posedge clk);
          read_word(0, 1, w);
        end
        begin
          while (cycle < t0 + rel - 1) @(posedge clk);
          q_request_stop(b, acc, den);
        end
      join
      if (acc) begin
        bit valid;
        int row;
        n_acc++;
        hard_at = alarm_hard;
        repeat (40) @(posedge clk);
        apb_rd(REG_REPAIR_STATUS, v);
        n_checks++;
        if (v[7:4] != 0 || v[8] !== 1'b0)
          `SK_ERR(("repair_case17_drain: bank %0d retained with QREQn falling %0d cycles from the read's issue, REPAIR_STATUS 0x%0h 40 cycles later",
                   b, rel, v));
        if (alarm_hard !== hard_at)
          `SK_ERR(("repair_case17_drain: a hard fault of retained bank %0d appeared after the accept (QREQn %0d cycles from the read's issue)",
                   b, rel));
        if (hard_at) begin
          rc_remap(b, 0, valid, row);
          if (!valid || row != u_model.row_of(w))
            `SK_ERR(("repair_case17_drain: bank %0d retained after its hard fault with the repair not installed (QREQn %0d cycles from the read's issue)",
                     b, rel));
        end else n_acc_wait++;
        exit_bank(b, 0);
      end else begin
        n_den++;
        if (alarm_hard === 1'b1) n_den_hard++;
        q_request_run(b);
      end
    end
    quiesce();
    rc_wait_idle();
    rc_used[b] = 1;
    spares_expect(b, rc_used[b], $sformatf("repair_case17_drain, QREQn %0d cycles from the alarm", d - 40));
    remap_expect(b, 0, 1, u_model.row_of(w), "repair_case17_drain");
    rc_read_all(w);
    rc_regs();
    if (d % 8 == 7) check_log();
  end
  check_log();
  n_checks++;
  if (n_den_hard == 0)
    `SK_ERR(("repair_case17_drain: no retention request was denied after the hard fault; the window missed the read"));
  summary = $sformatf(
      "QREQn fell in 48 cycles around the read of a stuck word (alarm_hard %0d cycles after issue): %0d denied, %0d of them after the hard fault, %0d accepted (%0d before the read was served)",
      t_cal, n_den, n_den_hard, n_acc, n_acc_wait);
endtask

// ---------------------------------------------------------------------------------------------
// Design-review case 18. A command for a retained bank is pending before commands for two running
// banks. The running banks' repairs complete while the retained bank's waits with QACTIVE high.
// When the bank exits, its repair completes. The second round retains the bank with a spare
// already installed and exits it by a zero fill, which writes the spare through the lookup.
task automatic t_case18_retained();
  int     a;
  int     c;
  int     e;
  longint wa0;
  longint wa1;
  rc_start();
  a = 3 % BANKS;
  c = 10 % BANKS;
  e = 12 % BANKS;
  wa0 = u_model.word_at(a, 50);
  wa1 = u_model.word_at(a, 53);
  for (int round = 0; round < 2; round++) begin
    longint      wa;
    longint      wc;
    longint      we;
    longint      t0;
    bit          vc;
    bit          ve;
    int          row;
    logic [31:0] v;
    wa = round ? wa1 : wa0;
    wc = u_model.word_at(c, 51 + round);
    we = u_model.word_at(e, 52 + round);
    write_word(0, 1, wa, rand_data());
    write_word(1 % PORTS, 1, wc, rand_data());
    write_word(2 % PORTS, 1, we, rand_data());
    quiesce();
    retain_bank(a);
    repair_cmd_word(wa);
    repair_cmd_word(wc);
    repair_cmd_word(we);
    rc_used[a]++;
    rc_used[c]++;
    rc_used[e]++;
    // the repairs of the running banks finish while the retained bank's waits
    t0 = cycle;
    do begin
      repeat (8) @(posedge clk);
      rc_remap(c, rc_used[c] - 1, vc, row);
      rc_remap(e, rc_used[e] - 1, ve, row);
    end while (!(vc && ve) && cycle - t0 < 4000);
    n_checks++;
    if (!(vc && ve))
      `SK_ERR(("repair_case18_retained round %0d: running banks' repairs not installed after %0d cycles (%0d %0d)",
               round, cycle - t0, vc, ve));
    repeat (100) @(posedge clk);
    remap_expect(a, rc_used[a] - 1, 0, 0, "repair_case18_retained, retained bank");
    spares_expect(a, rc_used[a], "repair_case18_retained, reserved for the retained bank");
    apb_rd(REG_REPAIR_STATUS, v);
    n_checks++;
    if (v[0] !== 1'b1 || v[7:4] != 1 || v[8] !== 1'b0)
      `SK_ERR(("repair_case18_retained round %0d: REPAIR_STATUS 0x%0h, expected busy with one pending and none in flight",
               round, v));
    n_checks++;
    if (q_active[a] !== 1'b1)
      `SK_ERR(("repair_case18_retained: QACTIVE of bank %0d low with its repair pending", a));
    reg_expect(REG_RETAINED, 32'h1 << a, 32'h1 << a, "repair_case18_retained, bank still retained");
    rc_regs();
    exit_bank(a, round == 1);
    rc_wait_idle();
    remap_expect(a, rc_used[a] - 1, 1, u_model.row_of(wa), "repair_case18_retained, after the exit");
    spares_expect(a, rc_used[a], "repair_case18_retained, after the exit");
    rc_read_all(wa0);
    rc_read_all(wa1);
    rc_read_all(wc);
    rc_read_all(we);
    rc_regs();
    check_log();
  end
  summary = "repairs of a retained bank wait without holding back those of running banks and complete after the exit, by a scrub pass and by a zero fill with a spare installed";
endtask

// ---------------------------------------------------------------------------------------------
// Design-review case 19. Address faults on the reads and full writes of a repaired word, over
// every row bit: a read takes the spare whatever the flip, and a write lands in the spare and its
// macro copy in the flipped row, which then reads as an address error. In the mirror case the
// flipped row is the repaired one: a read of the other word reads the repaired row's macro copy
// and sees an address error, and a write lands in that macro row while the repaired word keeps
// reading its spare.
task automatic t_case19_addr_fault();
  int n;
  rc_start();
  n = 0;
  for (int k = 0; k < 4 * ROW_W && k < SPARE_ROWS * BANKS; k++) begin
    int               b;
    int               p;
    int               row;
    bit               mirror;
    bit               wr;
    logic [ROW_W-1:0] flip;
    longint           w;
    longint           v;
    longint           at;
    logic [31:0]      r;
    b = k % BANKS;
    p = k % PORTS;
    flip = ROW_W'(1) << (k % ROW_W);
    wr = (k / ROW_W) % 2;
    mirror = (k / (2 * ROW_W)) % 2;
    row = (37 * k + 11) % ROWS;
    w = u_model.word_at(b, row);
    v = u_model.word_at(b, row ^ int'(flip));
    write_word(p, 1, w, rand_data());
    write_word(p, 1, v, rand_data());
    quiesce();
    repair_cmd_word(w);
    rc_wait_idle();
    rc_used[b]++;
    remap_expect(b, rc_used[b] - 1, 1, u_model.row_of(w), "repair_case19_addr_fault");
    // the faulted access is to the repaired word, or in the mirror case to the other one
    at = mirror ? v : w;
    rc_inj_unlock();
    apb_wr(RC_INJ_ROW_FLIP, 32'(flip));
    rc_inj_target(at);
    rc_inj_arm(rc_inj_ctrl(RC_KIND_ADDR, 1'b0, 4'(1 << p)));
    if (wr) begin
      write_word(p, 2, at, rand_data());
      quiesce();
    end else read_one(p, at);
    rc_inj_lock();
    apb_rd(RC_INJ_FIRED, r);
    apb_rd(RC_INJ_LAST, r);
    rc_read_all(w);
    rc_read_all(v);
    // a full write of the other word clears the victim for the next round's reads
    write_word((p + 1) % PORTS, 3, v, rand_data());
    quiesce();
    rc_read_all(v);
    rc_read_all(w);
    n++;
    if (k % 8 == 7) check_log();
  end
  check_log();
  summary = $sformatf(
      "%0d address faults over %0d row bits on reads and full writes of repaired words and of the words whose flipped row is repaired",
      n, ROW_W);
endtask

// ---------------------------------------------------------------------------------------------
// Design-review repair case 20. A stuck data bit keeps a word's error through every rewrite of its
// macro row. The error is seen once, so the word is in the repeat list with its flag clear. The
// patrol then runs over the word while a command repairs it, the command going out when the
// patrol's position is at a swept distance from the word, from 15 words short of it to 12 past
// it, where the write-back has long been done. In either order HARD_COUNT stays: a write-back's
// write sets the flag, and the copy read that finds the error again takes no part in the
// detection. For coverage the bank's correctable count tells the orders apart: three events when
// the write-back ran first (patrol read, write-back read, copy read), one when the repair ran
// before the patrol read, two in between.
task automatic t_case20_patrol_race();
  int n_order[4];
  int n;
  n_order = '{default: 0};
  n = (2 * BANKS < SPARE_ROWS * BANKS) ? 2 * BANKS : SPARE_ROWS * BANKS;
  rc_start();
  for (int k = 0; k < n; k++) begin
    int                b;
    int                lead;
    longint            w;
    longint            t0;
    logic [DATA_W-1:0] d;
    logic [31:0]       h0;
    logic [31:0]       h1;
    logic [31:0]       c0;
    logic [31:0]       c1;
    logic [31:0]       v;
    b = k % BANKS;
    lead = 15 - (5 * k) % 28;
    w = rc_word_near(64 + 16 * (k / BANKS), b);
    d = rand_data();
    write_word(0, 1, w, d);
    quiesce();
    stick_data_bit(w, (53 * k + 7) % DATA_W);
    read_one(1 % PORTS, w);
    apb_rd(REG_HARD_FAULTS, h0);
    apb_rd(REG_CE_COUNT0 + 12'(4 * b), c0);
    scrub_start(4, 0);
    t0 = cycle;
    do apb_rd(REG_PATROL_POS, v); while (longint'(v[WORD_W-1:0]) + lead < w && cycle - t0 < 8000);
    repair_cmd_word(w);
    t0 = cycle;
    do apb_rd(REG_PATROL_POS, v); while (longint'(v[WORD_W-1:0]) < w + 8 && cycle - t0 < 4000);
    apb_rd(REG_PATROL_POS, v);
    scrub_stop();
    quiesce();
    u_model.patrol_settle(1, 0, longint'(v[WORD_W-1:0]));
    rc_wait_idle();
    rc_used[b]++;
    spares_expect(b, rc_used[b], $sformatf("repair_case20_patrol_race, %0d words ahead", lead));
    remap_expect(b, rc_used[b] - 1, 1, u_model.row_of(w), "repair_case20_patrol_race");
    apb_rd(REG_HARD_FAULTS, h1);
    apb_rd(REG_CE_COUNT0 + 12'(4 * b), c1);
    n_checks++;
    if (h1 != h0)
      `SK_ERR(("repair_case20_patrol_race, %0d words ahead: HARD_COUNT %0d before the race and %0d after it",
               lead, h0, h1));
    if (c1 - c0 >= 1 && c1 - c0 <= 3) n_order[c1-c0]++;
    rc_read_all(w);
    rc_regs();
    if (k % 8 == 7) check_log();
  end
  unstick_all();
  check_log();
  n_checks++;
  if (n_order[3] == 0 || n_order[1] == 0)
    `SK_ERR(("repair_case20_patrol_race: write-back first %0d times, repair first %0d times; both orders are expected",
             n_order[3], n_order[1]));
  summary = $sformatf(
      "%0d repairs racing a patrol write-back of a stuck word: write-back first %0d, repair first %0d, between %0d; HARD_COUNT unchanged",
      n, n_order[3], n_order[1], n_order[2]);
endtask

// ---------------------------------------------------------------------------------------------
// Design-review repair case 21. A remap entry of a bank with two installed entries is upset in one
// of six ways: an empty entry turns valid (for row 0), an installed entry loses its valid bit, an
// installed entry's row changes, an empty entry's row changes, and a row bit makes the two
// installed entries name one row, once in each direction. STATUS.REMAP_PARITY and alarm_cfg
// rise, and every row the entries named before or after the upset is read from every port,
// written and read again: each read returns the row's data or an error response, as the model
// predicts. The upset stays until reset, so each way starts from a reset.
task automatic t_case21_remap_flip();
  string ways[6];
  ways = '{"empty entry made valid", "installed entry made empty", "installed entry's row changed",
           "empty entry's row changed", "second entry moved onto the first's row",
           "first entry moved onto the second's row"};
  for (int c = 0; c < 6; c++) begin
    int          b;
    int          r0;
    int          r1;
    int          dbit;
    int          kbit;
    longint      ws[$];
    logic [31:0] v;
    rc_start();
    apb_wr(REG_IRQ_ENABLE, 32'h80);
    b = (3 + 5 * c) % BANKS;
    dbit = (c + 3) % ROW_W;
    kbit = (c + 5) % ROW_W;
    r0 = 40 + c;
    r1 = r0 ^ (1 << dbit);
    ws = '{u_model.word_at(b, r0), u_model.word_at(b, r1), u_model.word_at(b, 0),
           u_model.word_at(b, r0 ^ (1 << kbit)), u_model.word_at(b, 1 << kbit)};
    foreach (ws[i]) write_word(i % PORTS, 1, ws[i], rand_data());
    quiesce();
    repair_cmd_word(ws[0]);
    repair_cmd_word(ws[1]);
    rc_wait_idle();
    remap_expect(b, 0, 1, r0, "repair_case21_remap_flip, before the upset");
    remap_expect(b, 1, 1, r1, "repair_case21_remap_flip, before the upset");
    write_word(0, 2, ws[0], rand_data());
    write_word(1 % PORTS, 2, ws[1], rand_data());
    quiesce();
    if (c >= 4) rc_map_unique_check(b, 1'b0);
    case (c)
      0: remap_flip(b, 2, REMAP_VALID);
      1: remap_flip(b, 0, REMAP_VALID);
      2: remap_flip(b, 0, kbit);
      3: remap_flip(b, 3, kbit);
      4: remap_flip(b, 1, dbit);
      default: remap_flip(b, 0, dbit);
    endcase
    repeat (4) @(posedge clk);
    n_checks++;
    if (alarm_cfg !== 1'b1)
      `SK_ERR(("repair_case21_remap_flip, %s: alarm_cfg low 4 cycles after the upset", ways[c]));
    apb_rd(REG_STATUS, v);
    n_checks++;
    if (v[RC_STATUS_PARITY] !== 1'b1)
      `SK_ERR(("repair_case21_remap_flip, %s: STATUS 0x%0h without REMAP_PARITY", ways[c], v));
    for (int s = 0; s < SPARE_ROWS; s++) apb_rd(remap_reg(b, s), v);
    foreach (ws[i]) rc_read_all(ws[i]);
    check_log();
    foreach (ws[i]) write_word(i % PORTS, 3, ws[i], rand_data());
    quiesce();
    foreach (ws[i]) rc_read_all(ws[i]);
    // the mismatch stays, so a clear of the status bit does not hold
    apb_wr(REG_STATUS, 32'h1 << RC_STATUS_PARITY);
    repeat (4) @(posedge clk);
    apb_rd(REG_STATUS, v);
    n_checks++;
    if (v[RC_STATUS_PARITY] !== 1'b1 || alarm_cfg !== 1'b1)
      `SK_ERR(("repair_case21_remap_flip, %s: STATUS 0x%0h alarm_cfg %b after a clear with the entry still upset",
               ways[c], v, alarm_cfg));
    rc_regs();
    check_log();
    if (c >= 4) begin
      rc_start();
      rc_map_unique_check(b, 1'b1);
    end
  end
  summary = "six upsets of remap entries: REMAP_PARITY and alarm_cfg set, every affected row read, written and read again with its data or an error response";
endtask

endclass
