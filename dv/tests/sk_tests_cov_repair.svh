// automatic repair requests dropped with the pending set full, counted in REPAIR_DROPPED up to
// and past its saturation, and automatic requests for an uncorrectable and an installed word

localparam logic [11:0] CR_INJ_KEY = 12'h080;
localparam logic [11:0] CR_INJ_CTRL = 12'h084;
localparam logic [11:0] CR_INJ_MATCH = 12'h088;
localparam logic [11:0] CR_INJ_MATCH_MASK = 12'h08c;
localparam logic [11:0] CR_INJ_NTH = 12'h090;
localparam logic [11:0] CR_INJ_FOLD_FLIP = 12'h09c;
localparam logic [11:0] CR_INJ_MASK0 = 12'h0a0;
localparam logic [11:0] CR_INJ_STATUS = 12'h0c4;
localparam int CR_PEND_N = 8;
localparam int CR_REPEAT_N = 8;
localparam int CR_DROP_MAX = 16'hffff;

class sk_tests_cov_repair extends sk_tb_steps;

// Commands for rows of banks held in retention fill the pending set, because a request for a bank
// that does not serve requests is never handed off. The banks are taken from the top.
task automatic cr_fill_pending(output int held[$]);
  int n;
  held.delete();
  for (int b = BANKS - 1; held.size() * SPARE_ROWS < CR_PEND_N; b--) begin
    retain_bank(b);
    held.push_back(b);
  end
  n = 0;
  for (int r = 0; n < CR_PEND_N; r++)
  foreach (held[i])
  if (n < CR_PEND_N) begin
    repair_cmd_word(u_model.word_at(held[i], 40 + r));
    n++;
  end
  repeat (8) @(posedge clk);
  reg_expect(REG_REPAIR_STATUS, 32'h1ff, 32'h001 | (32'(CR_PEND_N) << 4),
             "repair_dropped: pending set full");
endtask

// Words of the running banks, one a bank up to the size of the repeat list, each with a stuck
// data bit. Every write keeps that bit at the opposite of its stuck value, so every read corrects.
task automatic cr_stuck_words(input int held[$], output longint words[$], output int pos[$],
                              output bit keep[$]);
  words.delete();
  pos.delete();
  keep.delete();
  for (int b = 0; b < BANKS && words.size() < CR_REPEAT_N; b++) begin
    bit h;
    h = 0;
    foreach (held[i]) if (held[i] == b) h = 1;
    if (!h) begin
      words.push_back(u_model.word_at(b, 3 + b));
      pos.push_back((29 * b + 5) % DATA_W);
    end
  end
  foreach (words[k]) begin
    logic [DATA_W-1:0] d;
    d = rand_data();
    keep.push_back(d[pos[k]]);
    write_word(k % PORTS, 1, words[k], d);
  end
  quiesce();
  foreach (words[k]) stick_data_bit(words[k], pos[k]);
endtask

function automatic bit cr_backlog(input int limit);
  for (int p = 0; p < PORTS; p++) if (pending(p) > limit) return 1;
  return 0;
endfunction

// One round rewrites every word on one port and reads it on the next. The first two rounds go
// one access at a time, so that each word enters the repeat list alone. Later rounds stream, with
// at most a few rounds queued at each port, and a read that follows a rewrite at the bank is a
// hard fault.
task automatic cr_round(input int r, input longint words[$], input int pos[$], input bit keep[$]);
  foreach (words[k]) begin
    logic [DATA_W-1:0] d;
    d = rand_data();
    d[pos[k]] = keep[k];
    write_word(k % PORTS, 1, words[k], d);
  end
  if (r < 2) quiesce();
  foreach (words[k]) begin
    read_word((k + 1) % PORTS, 2, words[k]);
    if (r < 2) quiesce();
  end
  while (cr_backlog(3 * words.size() / PORTS * 2)) @(posedge clk);
endtask

// The pending set is filled with commands for retained banks, automatic repair is on, and stuck
// words are rewritten and read until the model has counted DROPS dropped requests. The default
// goes past the saturation of REPAIR_DROPPED, and CLEAR_AT clears the counter under traffic at
// that round. The register is then cleared, and the retained banks leave retention so that the
// eight commanded repairs complete.
task automatic t_dropped();
  int          held  [$];
  longint      words [$];
  int          pos   [$];
  bit          keep  [$];
  int          target;
  int          clear_at;
  int          rounds;
  int          limit;
  int          drops0;
  int          dropped;
  logic [31:0] v;
  logic [31:0] seen;
  longint      t_rd;
  if (!$value$plusargs("DROPS=%d", target)) target = CR_DROP_MAX + 64;
  if (!$value$plusargs("CLEAR_AT=%d", clear_at)) clear_at = -1;
  start_all();
  cr_fill_pending(held);
  repair_auto(1);
  cr_stuck_words(held, words, pos, keep);
  drops0 = u_model.sr_drops;
  // every streaming round makes one hard fault a word at best, and about as many at worst
  limit = 2 + 4 * target / words.size() + 64;
  for (rounds = 0; u_model.sr_drops - drops0 < target && rounds < limit; rounds++) begin
    cr_round(rounds, words, pos, keep);
    if (rounds == clear_at) apb_wr(REG_REPAIR_DROPPED, 32'h0);
    if (rounds % 256 == 255) begin
      quiesce();
      $display("tb: round %0d, %0d drops in the model, REPAIR_DROPPED %0d in the model, cycle %0d",
               rounds + 1, u_model.sr_drops - drops0, u_model.rs_dropped, cycle);
    end
  end
  quiesce();
  n_checks++;
  if (u_model.sr_drops - drops0 < target)
    `SK_ERR(("repair_dropped: %0d drops after %0d rounds, %0d wanted", u_model.sr_drops - drops0,
             rounds, target));
  n_checks++;
  if (u_model.sr_lost || u_model.el_unsure)
    `SK_ERR(("repair_dropped: the model stopped predicting the drops (%s%s)", u_model.sr_why,
             u_model.el_why));

  // the count, and saturation when no clear came, once the last drops are counted and stepped
  repeat (2 * (PORTS + 2) + 16) @(posedge clk);
  apb_rd(REG_REPAIR_DROPPED, seen);
  t_rd = cycle;
  while (!u_model.repair_stepped(t_rd)) @(posedge clk);
  dropped = u_model.sr_drops - drops0;
  n_checks++;
  if (seen !== 32'(u_model.rs_dropped))
    `SK_ERR(("repair_dropped: REPAIR_DROPPED 0x%0h, model 0x%0h", seen, u_model.rs_dropped));
  n_checks++;
  if (clear_at < 0 && dropped > CR_DROP_MAX && seen !== 32'(CR_DROP_MAX))
    `SK_ERR(("repair_dropped: REPAIR_DROPPED 0x%0h after %0d drops, expected it saturated at 0x%0h",
             seen, dropped, CR_DROP_MAX));
  reg_expect(REG_REPAIR_STATUS, 32'h1ff, 32'h001 | (32'(CR_PEND_N) << 4),
             "repair_dropped: the pending set still full");
  repair_regs();
  check_log();

  // a write clears, and the next drop counts from zero
  apb_wr(REG_REPAIR_DROPPED, 32'h0);
  reg_expect(REG_REPAIR_DROPPED, 32'hffff_ffff, 32'h0, "repair_dropped: cleared");
  drops0 = u_model.sr_drops;
  for (int r = 0; r < 2; r++) cr_round(2 + r, words, pos, keep);
  quiesce();
  // a hard fault is dropped at its holder or at its check up to 2 x LANES + 2 cycles after it, and
  // the model steps the repair unit some cycles behind, so the count is compared once both are done
  repeat (2 * (PORTS + 2) + 16) @(posedge clk);
  apb_rd(REG_REPAIR_DROPPED, v);
  t_rd = cycle;
  while (!u_model.repair_stepped(t_rd)) @(posedge clk);
  n_checks++;
  if (v !== 32'(u_model.sr_drops - drops0) || v == 32'h0)
    `SK_ERR(("repair_dropped: REPAIR_DROPPED %0d after the clear, model %0d", v,
             u_model.sr_drops - drops0));

  // the commanded repairs complete once their banks leave retention
  foreach (held[i]) u_model.bank_pass(held[i], 0, 8 * ROWS + 2000);
  foreach (held[i]) q_request_run(held[i]);
  wait_running(all_banks(), 10 * ROWS + 400);
  repair_wait_idle();
  foreach (held[i])
    spares_expect(held[i], (i < CR_PEND_N % held.size()) ? CR_PEND_N / held.size() + 1 :
                  CR_PEND_N / held.size(), "repair_dropped: after the exits");
  repair_regs();
  check_log();
  unstick_all();
  summary = $sformatf("%0d rounds of %0d stuck words with the pending set full: %0d requests dropped%s, REPAIR_DROPPED 0x%0h, then %0d after a clear",
                      rounds, words.size(), dropped,
                      (clear_at >= 0) ? $sformatf(" with a clear under traffic in round %0d", clear_at) : "",
                      seen, v);
endtask

// A stored fault of logical bit i on word w, fired by a port read and taken by the engine, with
// the injection unit locked again before it returns.
task automatic cr_stored_fault(input longint w, input int i);
  logic [31:0] v;
  int          n;
  if (inj_strap !== 1'b1) begin
    @(negedge clk);
    inj_strap = 1'b1;
    repeat (12) @(posedge clk);
  end
  apb_wr(CR_INJ_KEY, 32'h494E4A31);
  apb_wr(CR_INJ_KEY, 32'h494E4A32);
  for (int k = 0; k < 9; k++)
    apb_wr(CR_INJ_MASK0 + 12'(4 * k), (i / 32 == k) ? 32'h1 << (i % 32) : 32'h0);
  apb_wr(CR_INJ_FOLD_FLIP, 32'h0);
  apb_wr(CR_INJ_MATCH, fold_of_word(w));
  apb_wr(CR_INJ_MATCH_MASK, (32'h1 << WORD_W) - 1);
  apb_wr(CR_INJ_NTH, 32'h1);
  apb_wr(CR_INJ_CTRL, 32'h8001_0000);
  read_one(0, w);
  n = 0;
  do begin
    apb_rd(CR_INJ_STATUS, v);
    n++;
  end while (v[4] === 1'b1 && n < 100);
  n_checks++;
  if (v[4] !== 1'b0) `SK_ERR(("cov_repair_auto: stored fault on word 0x%0h still waiting", w));
  quiesce();
  apb_wr(CR_INJ_KEY, 32'h0);
endtask

// Automatic repairs of the two kinds that the directed repair tests leave out. A word with
// ECC_T + 1 stuck data bits reads uncorrectable before and after a rewrite, and its hard fault is
// repaired with poison (code 3). A word already repaired by command gets two stored faults in
// its spare with the unit locked between them, the second one's engine write setting the repeat
// flag, so its next corrected read is a hard fault whose request is refused as installed (code 5).
task automatic t_auto_outcomes();
  longint            w;
  longint            x;
  int                bits[$];
  logic [DATA_W-1:0] d;
  logic [DATA_W-1:0] d0;
  start_all();
  repair_auto(1);

  // uncorrectable word, poison in the spare
  w = u_model.word_at(4 % BANKS, 21);
  d = rand_data();
  write_word(0, 1, w, d);
  quiesce();
  for (int n = 0; n <= ECC_T; n++) begin
    bits.push_back(13 + 41 * n);
    stick_data_bit(w, bits[n]);
  end
  read_one(0, w);
  d0 = d;
  d = rand_data();
  foreach (bits[n]) d[bits[n]] = d0[bits[n]];
  write_word(1 % PORTS, 2, w, d);
  quiesce();
  read_one(2 % PORTS, w);
  repair_wait_idle();
  repair_expect(RP_POISONED, RP_AUTO, fold_of_word(w), "cov_repair_auto: uncorrectable word");
  remap_expect(u_model.bank_of(w), 0, 1, u_model.row_of(w), "cov_repair_auto: uncorrectable word");
  read_one(3 % PORTS, w);
  d = rand_data();
  write_word(0, 3, w, d);
  quiesce();
  read_one(1 % PORTS, w);
  check_log();
  unstick_all();

  // installed word, refused
  x = u_model.word_at(7 % BANKS, 30);
  write_word(0, 1, x, rand_data());
  quiesce();
  repair_cmd_word(x);
  repair_wait_idle();
  repair_expect(RP_COPIED, RP_CMD, fold_of_word(x), "cov_repair_auto: command");
  cr_stored_fault(x, 45);
  read_one(1 % PORTS, x);
  cr_stored_fault(x, 101);
  read_one(2 % PORTS, x);
  repair_wait_idle();
  repair_expect(RP_INSTALLED, RP_AUTO, fold_of_word(x), "cov_repair_auto: installed word");
  spares_expect(u_model.bank_of(x), 1, "cov_repair_auto: installed word");
  repair_regs();
  check_log();
  summary = "automatic repairs of an uncorrectable word (poison, code 3) and of a word already installed (refused, code 5)";
endtask

task automatic t_dispatch_cov_repair(input string name, inout bit found);
  case (name)
    "cov_repair_auto": t_auto_outcomes();
    "repair_dropped_saturate", "repair_dropped_count": t_dropped();
    default: return;
  endcase
  found = 1;
endtask

endclass
