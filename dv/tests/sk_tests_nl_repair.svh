// spare-row repair seen at the ports only, for the synthesized netlist as well as the rtl

// R beats, B responses and alarm pins, watched while a test of this file runs
bit                nr_watch;
bit                nr_irq_allowed;
logic [DATA_W-1:0] nr_rdata         [PORTS] [$];
logic [       1:0] nr_rresp         [PORTS] [$];
logic              nr_rpoison       [PORTS] [$];
int                nr_b_seen;
int                nr_b_bad;
longint            nr_alarm_cycles;
longint            nr_irq_cycles;

always @(posedge clk) begin
  if (nr_watch && armed && rst_n === 1'b1) begin
    for (int p = 0; p < PORTS; p++) begin
      if (s_axi_rvalid[p] === 1'b1 && s_axi_rready[p] === 1'b1) begin
        nr_rdata[p].push_back(s_axi_rdata[p*DATA_W+:DATA_W]);
        nr_rresp[p].push_back(s_axi_rresp[p*2+:2]);
        nr_rpoison[p].push_back(s_axi_rpoison[p]);
      end
      if (s_axi_bvalid[p] === 1'b1 && s_axi_bready[p] === 1'b1) begin
        nr_b_seen++;
        if (s_axi_bresp[p*2+:2] !== 2'b00) begin
          nr_b_bad++;
          `SK_ERR(("nl_repair: port %0d B response %b in cycle %0d, expected OKAY", p,
                   s_axi_bresp[p*2+:2], cycle));
        end
      end
    end
    // one message at the first cycle of each stretch, the count at the end
    if ({alarm_cfg, alarm_hard, alarm_ue, alarm_ce} !== 4'b0000) begin
      if (nr_alarm_cycles == 0)
        `SK_ERR(("nl_repair: alarms {cfg, hard, ue, ce} = %b in cycle %0d, expected all low",
                 {alarm_cfg, alarm_hard, alarm_ue, alarm_ce}, cycle));
      nr_alarm_cycles++;
    end
    if (irq !== 1'b0 && !nr_irq_allowed) begin
      if (nr_irq_cycles == 0)
        `SK_ERR(("nl_repair: irq %b in cycle %0d with no refusal outstanding", irq, cycle));
      nr_irq_cycles++;
    end
  end
end

class sk_tests_nl_repair extends sk_tb_steps;

logic [DATA_W-1:0] expect_data[longint];
int                irq_lag[2];

// bank hash of the address map: the word address cut into BANK_W-bit fields, XORed
function automatic int hash_bank(input longint w);
  int b;
  b = 0;
  for (int k = 0; k < WORD_W; k += BANK_W) b ^= int'((w >> k) & (BANKS - 1));
  return b;
endfunction

// the word of bank b and row r: the low field is chosen to cancel the row's fields
function automatic longint word_of(input int b, input int r);
  longint high;
  high = longint'(r) << BANK_W;
  return high | longint'(b ^ hash_bank(high));
endfunction

function automatic logic [31:0] fold_at(input int b, input int r);
  return (32'(r) << BANK_W) | 32'(b);
endfunction

function automatic logic [DATA_W-1:0] merged(input logic [DATA_W-1:0] old,
                                             input logic [DATA_W-1:0] d,
                                             input logic [STRB_W-1:0] strb);
  logic [DATA_W-1:0] m;
  m = old;
  for (int k = 0; k < STRB_W; k++) if (strb[k]) m[8*k+:8] = d[8*k+:8];
  return m;
endfunction

// full-word writes of fresh data, spread over the ports
task automatic write_words(input longint ws[$]);
  foreach (ws[i]) begin
    expect_data[ws[i]] = rand_data();
    write_word((i + 1) % PORTS, i % 16, ws[i], expect_data[ws[i]]);
  end
  quiesce();
endtask

// one read of each word, spread over the ports; every beat OKAY, not poison, with the data expected
task automatic check_words(input longint ws[$], input string what);
  int ports[$];
  foreach (ws[i]) begin
    ports.push_back((i + 2) % PORTS);
    read_word(ports[i], i % 16, ws[i]);
  end
  quiesce();
  foreach (ws[i]) begin
    int p;
    p = ports[i];
    n_checks++;
    if (nr_rdata[p].size() == 0) begin
      `SK_ERR(("%s: no R beat on port %0d for word 0x%0h", what, p, ws[i]));
      continue;
    end
    if (nr_rresp[p][0] !== 2'b00 || nr_rpoison[p][0] !== 1'b0 || nr_rdata[p][0] !== expect_data[ws[i]])
      `SK_ERR(("%s: word 0x%0h on port %0d read resp %b poison %b data %h, expected OKAY with %h",
               what, ws[i], p, nr_rresp[p][0], nr_rpoison[p][0], nr_rdata[p][0], expect_data[ws[i]]));
    void'(nr_rdata[p].pop_front());
    void'(nr_rresp[p].pop_front());
    void'(nr_rpoison[p].pop_front());
  end
  for (int p = 0; p < PORTS; p++) begin
    n_checks++;
    if (nr_rdata[p].size() != 0)
      `SK_ERR(("%s: %0d R beats on port %0d beyond the reads issued", what, nr_rdata[p].size(), p));
  end
endtask

// A command and the polls of REPAIR_STATUS until BUSY clears. An accepted repair retires well
// after the first poll, whose setup cycle follows the command's access cycle, so that poll reads
// BUSY. A refusal may already be recorded by then.
task automatic command(input logic [31:0] value, input bit accepted, input string what,
                       output longint took);
  logic [31:0] v;
  longint      t0;
  int          n;
  t0 = cycle;
  repair_cmd(value);
  n = 0;
  do begin
    apb_rd(REG_REPAIR_STATUS, v);
    n++;
    n_checks++;
    if ((v & ~32'h0000_01f1) !== 32'h0)
      `SK_ERR(("%s: REPAIR_STATUS 0x%08h has reserved bits set", what, v));
    if (n == 1 && accepted && v[0] !== 1'b1)
      `SK_ERR(("%s: REPAIR_STATUS 0x%08h in the first read after the command, expected BUSY", what, v));
    if (v[0] === 1'b0 && v[8:4] !== 5'h0)
      `SK_ERR(("%s: REPAIR_STATUS 0x%08h not busy with a repair pending or in flight", what, v));
  end while (v[0] !== 1'b0 && cycle - t0 < 4000);
  n_checks++;
  if (v !== 32'h0) `SK_ERR(("%s: REPAIR_STATUS 0x%08h after %0d cycles, expected 0", what, v, cycle - t0));
  took = cycle - t0;
endtask

// a refused command: its code and address, REPAIR_REFUSED and irq until cleared
task automatic refused(input logic [31:0] value, input int code, input logic [31:0] fold,
                       input string what);
  longint took;
  nr_irq_allowed = 1'b1;
  command(value, 1'b0, what, took);
  repair_expect(code, RP_CMD, fold, what);
  refusal_irq(what);
endtask

// REPAIR_REFUSED set and enabled holds irq high until a write of 1 clears it
task automatic refusal_irq(input string what);
  reg_expect(REG_STATUS, 32'hff, 32'h40, {what, ": STATUS"});
  irq_wait(1'b1, what);
  repeat (40) @(posedge clk);
  n_checks++;
  if (irq !== 1'b1) `SK_ERR(("%s: irq fell with REPAIR_REFUSED still set", what));
  reg_expect(REG_ALARM, 32'h1f, 32'h10, {what, ": ALARM"});
  apb_wr(REG_STATUS, 32'h40);
  reg_expect(REG_STATUS, 32'hff, 32'h0, {what, ": STATUS after the clear"});
  irq_wait(1'b0, {what, ", after the clear"});
  reg_expect(REG_ALARM, 32'h1f, 32'h0, {what, ": ALARM after the clear"});
  nr_irq_allowed = 1'b0;
endtask

// The specification gives no latency from a STATUS bit to irq, so a few cycles are allowed.
task automatic irq_wait(input bit level, input string what);
  int n;
  n = 0;
  while (irq !== level && n < 16) begin
    @(posedge clk);
    n++;
  end
  n_checks++;
  if (irq !== level) `SK_ERR(("%s: irq %b 16 cycles on, expected %b", what, irq, level));
  if (n > irq_lag[level]) irq_lag[level] = n;
endtask

// an accepted clean-word repair: code 1, the bank's count and its remap entry
task automatic repaired(input int b, input int r, input int spare, input string what,
                        output longint took);
  command(fold_at(b, r), 1'b1, what, took);
  repair_expect(RP_COPIED, RP_CMD, fold_at(b, r), what);
  spares_expect(b, spare + 1, what);
  // the register copy of an entry is up to 3 cycles behind it
  repeat (4) @(posedge clk);
  remap_expect(b, spare, 1'b1, r, what);
  if (spare + 1 < SPARE_ROWS) remap_expect(b, spare + 1, 1'b0, 0, {what, ": next spare unused"});
  reg_expect(REG_STATUS, 32'hff, 32'h0, {what, ": STATUS"});
endtask

task automatic t_nl_repair();
  int                bank_a;
  int                bank_b;
  int                rows_a        [$];
  int                rows_b        [$];
  longint            repair_a      [$];
  longint            repair_b      [$];
  longint            neighbours    [$];
  longint            all           [$];
  longint            repaired_words[$];
  longint            took;
  longint            longest;
  logic        [31:0] v;
  logic        [31:0] last;
  bit                seen_queued;
  longint            t1;

  nr_watch = 1'b1;
  nr_irq_allowed = 1'b0;
  start_all();
  // the netlist runs have no bank-access monitor, without which the model cannot place repairs
  if (!u_model.inj_mon)
    u_model.repair_unpredicted("no bank-access monitor, nl_repair checks the repairs itself");
  n_checks++;
  if (SPARE_ROWS < 3 || BANKS < 4) `SK_ERR(("nl_repair: needs at least 3 spares and 4 banks"));

  // reset values
  reg_expect(REG_REPAIR_CTRL, 32'hffff_ffff, 32'h0, "nl_repair: automatic repair off after reset");
  reg_expect(REG_REPAIR_STATUS, 32'hffff_ffff, 32'h0, "nl_repair: REPAIR_STATUS after reset");
  reg_expect(REG_REPAIR_RESULT, 32'hffff_ffff, 32'h0, "nl_repair: no result since reset");
  reg_expect(REG_REPAIR_ADDR, 32'hffff_ffff, 32'h0, "nl_repair: REPAIR_ADDR after reset");
  reg_expect(REG_STATUS, 32'hffff_ffff, 32'h0, "nl_repair: STATUS after reset");
  apb_wr(REG_IRQ_ENABLE, 32'h40);

  // words of two banks: even rows to repair, the odd row above each as a neighbour
  bank_a = 1;
  bank_b = BANKS - 2;
  for (int k = 0; k <= SPARE_ROWS; k++) rows_a.push_back((6 + 58 * k) % ROWS);
  rows_b = '{10, 12};
  foreach (rows_a[k]) begin
    repair_a.push_back(word_of(bank_a, rows_a[k]));
    neighbours.push_back(word_of(bank_a, rows_a[k] + 1));
  end
  foreach (rows_b[k]) begin
    repair_b.push_back(word_of(bank_b, rows_b[k]));
    neighbours.push_back(word_of(bank_b, rows_b[k] + 1));
  end
  all = {repair_a, repair_b, neighbours};
  foreach (all[i]) begin
    int b;
    b = (i < repair_a.size() || (i >= repair_a.size() + repair_b.size() &&
                                 i < 2 * repair_a.size() + repair_b.size())) ? bank_a : bank_b;
    n_checks++;
    if (hash_bank(all[i]) != b || u_model.bank_of(all[i]) != b)
      `SK_ERR(("nl_repair: word 0x%0h hashes to bank %0d, the model's bank %0d, expected %0d",
               all[i], hash_bank(all[i]), u_model.bank_of(all[i]), b));
  end
  write_words(all);
  check_words(all, "nl_repair: written words");

  // two clean words of one bank and one of the other
  longest = 0;
  repaired(bank_a, rows_a[0], 0, "nl_repair: first repair of bank A", took);
  if (took > longest) longest = took;
  repaired(bank_a, rows_a[1], 1, "nl_repair: second repair of bank A", took);
  if (took > longest) longest = took;
  repaired(bank_b, rows_b[0], 0, "nl_repair: first repair of bank B", took);
  if (took > longest) longest = took;
  spares_expect(bank_a, 2, "nl_repair: bank A after the repair in bank B");
  repaired_words = {repair_a[0], repair_a[1], repair_b[0]};

  // the spares serve the words as written, then full, partial and narrow writes
  check_words(repaired_words, "nl_repair: repaired words");
  check_words(neighbours, "nl_repair: neighbours after the repairs");
  write_words(repaired_words);
  check_words(repaired_words, "nl_repair: full writes of repaired words");
  begin
    logic [STRB_W-1:0] strb[3];
    logic [DATA_W-1:0] d;
    data_q_t           dq;
    strb_q_t           sq;
    strb[0] = (STRB_W'(1) << (STRB_W / 2)) - 1;
    for (int k = 0; k < STRB_W; k++) strb[1][k] = k[0];
    strb[2] = STRB_W'(1) << (STRB_W - 1);
    foreach (repaired_words[i]) begin
      d = rand_data();
      expect_data[repaired_words[i]] = merged(expect_data[repaired_words[i]], d, strb[i]);
      write_partial(i % PORTS, 8 + i, repaired_words[i], d, strb[i]);
    end
    quiesce();
    check_words(repaired_words, "nl_repair: partial writes of repaired words");
    // four bytes at byte 8 of the first repaired word
    d = rand_data();
    dq.push_back(d);
    sq.push_back(STRB_W'(4'hf) << 8);
    axi_write(1 % PORTS, 3, byte_of(repaired_words[0]) + 8, 0, 2, B_INCR, 0, dq, sq);
    expect_data[repaired_words[0]] = merged(expect_data[repaired_words[0]], d, STRB_W'(4'hf) << 8);
    quiesce();
    check_words(repaired_words, "nl_repair: narrow write of a repaired word");
  end
  check_words(neighbours, "nl_repair: neighbours after writes of the repaired words");

  // a repaired word again: refused with code 5
  refused(fold_at(bank_a, rows_a[0]), RP_INSTALLED, fold_at(bank_a, rows_a[0]),
          "nl_repair: repaired word again");
  spares_expect(bank_a, 2, "nl_repair: bank A after code 5");

  // Two commands for one word back to back: the second is checked a few cycles after the first,
  // long before the first can retire (its copy read decodes 12 cycles after its bank access), so
  // it is refused with code 6, and the first's result is recorded after that refusal.
  nr_irq_allowed = 1'b1;
  last = {1'b1, 26'h0, 1'b1, 4'(RP_INSTALLED)};
  t1 = cycle;
  repair_cmd(fold_at(bank_a, rows_a[2]));
  repair_cmd(fold_at(bank_a, rows_a[2]));
  n_checks++;
  if (cycle - t1 > 10)
    `SK_ERR(("nl_repair: two commands took %0d cycles, too far apart to meet", cycle - t1));
  seen_queued = 0;
  do begin
    apb_rd(REG_REPAIR_RESULT, v);
    n_checks++;
    if (v == {1'b1, 26'h0, 1'b1, 4'(RP_QUEUED)}) seen_queued = 1;
    else if (v == {1'b1, 26'h0, 1'b1, 4'(RP_COPIED)}) begin
      if (!seen_queued)
        `SK_ERR(("nl_repair: REPAIR_RESULT showed code 1 without the second command's code 6"));
    end else if (v != last || seen_queued)
      `SK_ERR(("nl_repair: REPAIR_RESULT 0x%08h while two commands for one word were checked", v));
  end while (v != {1'b1, 26'h0, 1'b1, 4'(RP_COPIED)} && cycle - t1 < 4000);
  n_checks++;
  if (!seen_queued) `SK_ERR(("nl_repair: code 6 of the second command never read"));
  do begin
    apb_rd(REG_REPAIR_STATUS, v);
  end while (v[0] !== 1'b0 && cycle - t1 < 4000);
  reg_expect(REG_REPAIR_STATUS, 32'hffff_ffff, 32'h0, "nl_repair: two commands for one word");
  repair_expect(RP_COPIED, RP_CMD, fold_at(bank_a, rows_a[2]), "nl_repair: two commands for one word");
  spares_expect(bank_a, 3, "nl_repair: two commands for one word");
  repeat (4) @(posedge clk);
  remap_expect(bank_a, 2, 1'b1, rows_a[2], "nl_repair: two commands for one word");
  refusal_irq("nl_repair: code 6");

  // the rest of bank A's spares, then one too many
  for (int k = 3; k < SPARE_ROWS; k++) begin
    repaired(bank_a, rows_a[k], k, $sformatf("nl_repair: repair %0d of bank A", k + 1), took);
    if (took > longest) longest = took;
  end
  refused(fold_at(bank_a, rows_a[SPARE_ROWS]), RP_NO_SPARE, fold_at(bank_a, rows_a[SPARE_ROWS]),
          "nl_repair: no spare left");
  spares_expect(bank_a, SPARE_ROWS, "nl_repair: bank A full");
  for (int s = 0; s < SPARE_ROWS; s++) remap_expect(bank_a, s, 1'b1, rows_a[s], "nl_repair: bank A full");

  // the other bank still repairs; a value above the fold address is refused with code 4
  repaired(bank_b, rows_b[1], 1, "nl_repair: second repair of bank B", took);
  if (took > longest) longest = took;
  refused((32'h1 << WORD_W) | fold_at(bank_a, rows_a[SPARE_ROWS]), RP_OUTSIDE,
          fold_at(bank_a, rows_a[SPARE_ROWS]), "nl_repair: row outside the build");
  spares_expect(bank_a, SPARE_ROWS, "nl_repair: bank A at the end");
  spares_expect(bank_b, 2, "nl_repair: bank B at the end");

  // every word again: repaired, refused and neighbours
  check_words(all, "nl_repair: every word at the end");
  write_words(all);
  check_words(all, "nl_repair: every word rewritten");

  // no event, alarm or other entry anywhere
  for (int b = 0; b < BANKS; b++) begin
    int n;
    n = (b == bank_a) ? SPARE_ROWS : (b == bank_b) ? 2 : 0;
    spares_expect(b, n, "nl_repair: spares of every bank");
    for (int s = 0; s < SPARE_ROWS; s++)
      if (s >= n) remap_expect(b, s, 1'b0, 0, "nl_repair: unused entries");
    reg_expect(REG_CE_COUNT0 + 12'(4 * b), 32'hffff_ffff, 32'h0, "nl_repair: CE_COUNT");
  end
  reg_expect(REG_UE_COUNT, 32'hffff_ffff, 32'h0, "nl_repair: UE_COUNT");
  reg_expect(REG_ADDR_COUNT, 32'hffff_ffff, 32'h0, "nl_repair: ADDR_COUNT");
  reg_expect(REG_POISON_COUNT, 32'hffff_ffff, 32'h0, "nl_repair: POISON_COUNT");
  reg_expect(REG_HARD_FAULTS, 32'hffff_ffff, 32'h0, "nl_repair: HARD_COUNT");
  reg_expect(REG_FIRST_INFO, 32'hffff_ffff, 32'h0, "nl_repair: first capture empty");
  reg_expect(REG_REPAIR_DROPPED, 32'hffff_ffff, 32'h0, "nl_repair: REPAIR_DROPPED");
  reg_expect(REG_STATUS, 32'hffff_ffff, 32'h0, "nl_repair: STATUS at the end");
  reg_expect(REG_ALARM, 32'hffff_ffff, 32'h0, "nl_repair: ALARM at the end");
  check_log();
  n_checks++;
  if (nr_b_seen == 0 || nr_b_bad != 0 || nr_alarm_cycles != 0 || nr_irq_cycles != 0)
    `SK_ERR(("nl_repair: %0d B responses with %0d not OKAY, %0d cycles of alarms, %0d of stray irq",
             nr_b_seen, nr_b_bad, nr_alarm_cycles, nr_irq_cycles));
  $display("nl_repair: %0d repairs, longest from command to idle %0d cycles, %0d B responses, irq up to %0d cycles after the STATUS read and %0d after the clear",
           SPARE_ROWS + 2, longest, nr_b_seen, irq_lag[1], irq_lag[0]);
  nr_watch = 1'b0;
  summary = $sformatf("%0d command repairs of clean words in two banks at the ports: codes 1, 5, 6, 7 and 4, spares, entries, irq, data through the spares", SPARE_ROWS + 2);
endtask

task automatic t_dispatch_nl_repair(input string name, inout bit found);
  case (name)
    "nl_repair": t_nl_repair();
    default: return;
  endcase
  found = 1;
endtask

endclass
