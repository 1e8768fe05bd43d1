// races and rules of the interface specification that no other directed test reaches

localparam logic [11:0] HU_HARD_COUNT = 12'h054;
localparam logic [11:0] HU_HARD_INFO = 12'h058;
localparam logic [11:0] HU_HARD_CLEAR = 12'h05c;
localparam logic [11:0] HU_INJ_KEY = 12'h080;
localparam logic [11:0] HU_INJ_CTRL = 12'h084;
localparam logic [11:0] HU_INJ_MATCH = 12'h088;
localparam logic [11:0] HU_INJ_MATCH_MASK = 12'h08c;
localparam logic [11:0] HU_INJ_NTH = 12'h090;
localparam logic [11:0] HU_INJ_SEED = 12'h094;
localparam logic [11:0] HU_INJ_ROW_FLIP = 12'h098;
localparam logic [11:0] HU_INJ_FOLD_FLIP = 12'h09c;
localparam logic [11:0] HU_INJ_MASK0 = 12'h0a0;
localparam logic [11:0] HU_INJ_STATUS = 12'h0c4;
localparam logic [11:0] HU_INJ_FIRED = 12'h0c8;
localparam logic [11:0] HU_INJ_LAST = 12'h0cc;
localparam logic [4:0] HU_OM_CORR = 5'b00010;
localparam logic [4:0] HU_OM_UE = 5'b00100;
localparam logic [4:0] HU_OM_ADDR = 5'b01000;
localparam logic [4:0] HU_OM_POISON = 5'b10000;
localparam int HU_LANES = PORTS + 2;
localparam int HU_OC_UE = 2;
// the block leaves reset on this rising edge after rst_n rises
localparam int HU_LEAVE_EDGE = 3;
localparam logic [31:0] HU_CE_THRESH_RESET = 32'h10;

class sk_tests_hunt extends sk_tb_steps;

// ---------------------------------------------------------------------------------------------
// steps

// outcome of a decode of quiet word w, by the model
function automatic logic [4:0] hu_outcome(input longint w);
  u_model.touch(w);
  return u_model.classify(u_model.sts[w][0], w);
endfunction

// word w rewritten with ECC_T + 1 flipped data bits that the decoder of the specification
// finds uncorrectable, not an address error
task automatic hu_make_ue(input longint w);
  logic [STORED_W-1:0] fix_unused;
  for (int tries = 0; tries < 16; tries++) begin
    int bits[$];
    write_word(0, 7, w, rand_data());
    quiesce();
    for (int draw = 0; draw < 64; draw++) begin
      logic [STORED_W-1:0] e;
      logic [STORED_W-1:0] fix;
      bits.delete();
      e = '0;
      while (bits.size() < ECC_T + 1) begin
        int i;
        i = $urandom_range(DATA_W - 1);
        if (!e[i]) bits.push_back(i);
        e[i] = 1'b1;
      end
      if (u_model.dec_exact(e, '0, fix) == HU_OC_UE) break;
    end
    foreach (bits[j]) flip_word_bit(w, bits[j]);
    n_checks++;
    if (u_model.dec_exact(u_model.err_of(u_model.sts[w][0]), '0, fix_unused) == HU_OC_UE) return;
  end
  `SK_ERR(("hunt: no flips of word 0x%0h decode as uncorrectable alone", w));
endtask

// word w holds the codeword of the word one row bit away in its bank: an address error
task automatic hu_make_addr(input longint w);
  logic [STORED_W-1:0] cw;
  longint              src;
  int                  b;
  int                  r;
  b = u_model.bank_of(w);
  r = u_model.row_of(w);
  src = u_model.word_at(b, r ^ 1);
  write_word(0, 7, src, rand_data());
  write_word(1 % PORTS, 7, w, rand_data());
  quiesce();
  bd_peek(b, r ^ 1, cw);
  bd_poke(b, r, cw);
  u_model.copy_stored(src, w);
  n_checks++;
  if (hu_outcome(w) != HU_OM_ADDR)
    `SK_ERR(("hunt: word 0x%0h with its neighbour's codeword decodes as %b, not an address error",
             w, hu_outcome(w)));
endtask

// kind 0 uncorrectable, 1 poison, 2 address error, 3 corrected
task automatic hu_make_bad(input longint w, input int kind);
  case (kind)
    3: begin
      write_word(0, 7, w, rand_data());
      quiesce();
      flip_word_bit(w, $urandom_range(DATA_W - 1));
    end
    0: hu_make_ue(w);
    1: begin
      make_poison(w);
      n_checks++;
      if (hu_outcome(w) != HU_OM_POISON)
        `SK_ERR(("hunt: word 0x%0h is not poison after a partial write over t + 1 errors", w));
    end
    default: hu_make_addr(w);
  endcase
endtask

// strobes of beat n of a burst that cover exactly its active lanes
function automatic logic [STRB_W-1:0] hu_lanes(input longint a, input int len, input int size,
                                               input int burst, input int n);
  return axb_lanes(a, len, size, burst, n);
endfunction

// the unlock sequence with the strap high
task automatic hu_unlock();
  if (inj_strap !== 1'b1) begin
    @(negedge clk);
    inj_strap = 1'b1;
    repeat (12) @(posedge clk);
  end
  apb_wr(HU_INJ_KEY, 32'h494E4A31);
  apb_wr(HU_INJ_KEY, 32'h494E4A32);
endtask

// every injection register, for the model to check
task automatic hu_inj_regs();
  logic [31:0] v;
  apb_rd(HU_INJ_KEY, v);
  apb_rd(HU_INJ_CTRL, v);
  apb_rd(HU_INJ_MATCH, v);
  apb_rd(HU_INJ_MATCH_MASK, v);
  apb_rd(HU_INJ_NTH, v);
  apb_rd(HU_INJ_SEED, v);
  apb_rd(HU_INJ_ROW_FLIP, v);
  apb_rd(HU_INJ_FOLD_FLIP, v);
  for (int k = 0; k < 9; k++) apb_rd(HU_INJ_MASK0 + 12'(4 * k), v);
  apb_rd(HU_INJ_STATUS, v);
  apb_rd(HU_INJ_FIRED, v);
  apb_rd(HU_INJ_LAST, v);
endtask

// ---------------------------------------------------------------------------------------------
// Counters saturate at 0xFFFF also when several lanes report in one cycle. Every port streams
// 16-beat FIXED reads of its own bad word, one word in each of banks 0 to PORTS - 1, so that up
// to PORTS events of one kind arrive in a cycle while the count nears 0xFFFF. The model's
// saturating count is the expected value. The interrupt is enabled for every STATUS bit, and the
// model checks it in every cycle, also where the partial write that makes a poison word raises it
// before its B.
//
// Under the same stream, a counter clear takes effect before the events of its cycle are added,
// and a status bit set by an event wins over its write-one-to-clear. A read whose setup cycle is
// two cycles after the clear's access cycle holds the events of those two cycles alone, at least
// one and at most 2 x HU_LANES (2 for a bank's CE_COUNT), and never the saturated value or zero.
// A W1C of STATUS.UE, or of STATUS.CE_THRESH at a threshold of 1, in a cycle with an event leaves
// the bit set, so its alarm, which stays set until the bit is cleared, never falls while every
// cycle has an event. Every cycle of a window has an event when at least PORTS - 1 ports, port 0
// among them for CE_COUNT[0], take an R beat in each of its cycles; other samples are not counted.
int     hu_rb_at   [longint];
bit     hu_r0_at   [longint];
bit     hu_ue_at   [longint];
bit     hu_ce_at   [longint];
bit     hu_rec_on;
// shared with the forked streams, so kept in the object rather than in the task
bit     hu_stop;
int     hu_sent    [4];

task automatic hu_record();
  forever begin
    int n;
    @(posedge clk);
    if (!hu_rec_on) continue;
    n = 0;
    for (int p = 0; p < PORTS; p++) if (s_axi_rvalid[p] === 1'b1 && s_axi_rready[p] === 1'b1) n++;
    hu_rb_at[cycle] = n;
    hu_r0_at[cycle] = s_axi_rvalid[0] === 1'b1 && s_axi_rready[0] === 1'b1;
    hu_ue_at[cycle] = alarm_ue;
    hu_ce_at[cycle] = alarm_ce;
  end
endtask

function automatic bit hu_dense(input longint lo, input longint hi, input bit port0);
  for (longint c = lo; c <= hi; c++) begin
    if (!hu_rb_at.exists(c)) return 0;
    if (hu_rb_at[c] < ((PORTS > 1) ? PORTS - 1 : 1)) return 0;
    if (port0 && !hu_r0_at[c]) return 0;
  end
  return 1;
endfunction

task automatic t_count_saturate();
  logic   [11:0] regs [4];
  string         names[4];
  longint        words[4];
  int            bursts;
  int            races;
  int            w1c_samples;
  int            clr_samples;
  if (!$value$plusargs("BURSTS=%d", bursts)) bursts = 65536 / (16 * PORTS) + 8;
  regs  = '{REG_UE_COUNT, REG_POISON_COUNT, REG_ADDR_COUNT, REG_CE_COUNT0};
  names = '{"UE_COUNT", "POISON_COUNT", "ADDR_COUNT", "CE_COUNT[0]"};
  start_all();
  races = 0;
  w1c_samples = 0;
  clr_samples = 0;
  hu_rec_on = 0;
  fork
    hu_record();
  join_none
  // CE_THRESH of 1, so that every corrected event sets STATUS.CE_THRESH
  apb_wr(REG_CE_THRESH, 32'h1);
  apb_wr(REG_IRQ_ENABLE, 32'hff);
  for (int kind = 0; kind < 4; kind++) begin
    logic [31:0] v;
    int          most;
    int          first;
    // one bank takes one access a cycle, so a bank's CE_COUNT gains one event a cycle at most
    most  = (kind == 3) ? 2 : 2 * HU_LANES;
    first = (kind == 3) ? 40 : bursts;
    for (int p = 0; p < PORTS; p++) begin
      words[p] = u_model.word_at(p % BANKS, 40 + 9 * kind + p);
      hu_make_bad(words[p], kind);
    end
    check_log();
    // the stream: every port keeps a few FIXED bursts of its word queued
    hu_stop = 0;
    for (int p = 0; p < PORTS; p++) hu_sent[p] = 0;
    for (int p = 0; p < PORTS; p++) begin
      fork
        automatic int pp = p;
        begin
          while (!hu_stop) begin
            while (pending(pp) > 6 && !hu_stop) @(posedge clk);
            if (hu_stop) break;
            axi_read(pp, pp, byte_of(words[pp]), 15, MAX_SIZE, B_FIXED);
            hu_sent[pp]++;
          end
        end
      join_none
    end
    // saturation
    while (hu_sent[0] < first) @(posedge clk);
    hu_rec_on = 1;
    repeat (300) @(posedge clk);
    // clears and W1C under the stream
    for (int k = 0; k < 6; k++) begin
      longint t;
      logic [31:0] c;
      repeat ($urandom_range(40, 90)) @(posedge clk);
      apb_wr(regs[kind], 32'h0);
      t = cycle;
      apb_rd(regs[kind], c);
      repeat (12) @(posedge clk);
      if (hu_dense(t - 30, t + 8, kind == 3)) begin
        clr_samples++;
        n_checks++;
        if (c < 1 || c > most)
          `SK_ERR(("count_saturate: %s read 0x%0h two cycles after a clear under a stream of events, expected 1 to %0d",
                   names[kind], c, most));
      end
      if (kind == 1) continue;
      repeat ($urandom_range(40, 90)) @(posedge clk);
      apb_wr(REG_STATUS, (kind == 3) ? 32'h1 : 32'h2);
      t = cycle;
      repeat (12) @(posedge clk);
      if (hu_dense(t - 30, t + 8, kind == 3)) begin
        w1c_samples++;
        for (longint x = t - 4; x <= t + 8; x++) begin
          n_checks++;
          if (((kind == 3) ? hu_ce_at[x] : hu_ue_at[x]) !== 1'b1) begin
            `SK_ERR(("count_saturate: %s low in cycle %0d after a W1C of its STATUS bit in cycle %0d under a stream of events",
                     (kind == 3) ? "alarm_ce" : "alarm_ue", x, t));
            break;
          end
        end
      end
      races++;
    end
    hu_rec_on = 0;
    hu_stop = 1;
    quiesce();
    // the model counts by R beat, so the clears under the stream are settled again while quiet
    apb_wr(regs[kind], 32'h0);
    apb_wr(REG_STATUS, 32'h3f);
    for (int p = 0; p < PORTS; p++) write_word(p, 3, words[p], rand_data());
    quiesce();
    check_log();
    // a bank's CE_COUNT would need 65,535 cycles of one bank to saturate
    if (kind == 3) continue;
    // saturation from zero with the whole stream checked by the model
    for (int p = 0; p < PORTS; p++) begin
      hu_make_bad(words[p], kind);
      hu_sent[p] = 0;
    end
    apb_wr(regs[kind], 32'h0);
    apb_wr(REG_STATUS, 32'h3f);
    check_log();
    for (int p = 0; p < PORTS; p++) begin
      fork
        automatic int pp = p;
        begin
          for (int i = 0; i < bursts; i++) begin
            while (pending(pp) > 6) @(posedge clk);
            axi_read(pp, pp, byte_of(words[pp]), 15, MAX_SIZE, B_FIXED);
            hu_sent[pp]++;
          end
        end
      join_none
    end
    for (int p = 0; p < PORTS; p++) while (hu_sent[p] < bursts) @(posedge clk);
    quiesce();
    apb_rd(regs[kind], v);
    n_checks++;
    if (v !== 32'h0000_ffff)
      `SK_ERR(("count_saturate: %s 0x%0h after %0d events, expected 0xffff", names[kind], v,
               bursts * 16 * PORTS));
    check_log();
    for (int p = 0; p < PORTS; p++) write_word(p, 3, words[p], rand_data());
    quiesce();
  end
  n_checks++;
  if (clr_samples == 0 || w1c_samples == 0)
    `SK_ERR(("count_saturate: only %0d clear and %0d W1C samples with an event in every cycle",
             clr_samples, w1c_samples));
  summary = $sformatf(
      "UE, poison and address-error counts saturated by %0d ports at once; %0d clears and %0d W1C of STATUS.UE and CE_THRESH under an event every cycle",
      PORTS, clr_samples, w1c_samples);
endtask

// ---------------------------------------------------------------------------------------------
// Beats of one burst that fall in one word are merged before the word is classed as full,
// partial or empty, strobes outside a beat's lanes are ignored, and AxLOCK changes nothing. Each
// case runs over a clean, a corrected, an uncorrectable and a poison word: a merged full word
// replaces any of them with OKAY, a merged partial word over a bad one is SLVERR and poison, an
// empty word is dropped and keeps its error. Every B, R and stored word is checked by the model.
task automatic hu_merge_case(input int c, input longint w, input int p, input bit lock);
  data_q_t           dq;
  strb_q_t           sq;
  longint            a;
  int                len;
  int                size;
  int                burst;
  int                wlast_at;
  a        = byte_of(w);
  wlast_at = -1;
  burst    = B_INCR;
  case (c)
    // 4-byte beats covering the word, all strobes set
    0: begin
      size = 2;
      len  = STRB_W / 4 - 1;
      for (int n = 0; n <= len; n++) sq.push_back('1);
    end
    // the same with one beat's strobes clear: a partial word
    1: begin
      size = 2;
      len  = STRB_W / 4 - 1;
      for (int n = 0; n <= len; n++) sq.push_back((n == 2) ? '0 : '1);
    end
    // one 4-byte beat with every strobe set: only its lanes count, a partial word
    2: begin
      size = 2;
      len  = 0;
      a    = a + 8;
      sq.push_back('1);
    end
    // FIXED full-width beats: full, partial, empty, partial; merged, a full word
    3: begin
      burst = B_FIXED;
      size  = MAX_SIZE;
      len   = 3;
      sq.push_back('1);
      sq.push_back(STRB_W'($urandom()) | STRB_W'(1));
      sq.push_back('0);
      sq.push_back(STRB_W'($urandom()) | STRB_W'(2));
    end
    // FIXED beats whose strobes only together cover the word
    4: begin
      burst = B_FIXED;
      size  = MAX_SIZE;
      len   = 3;
      for (int n = 0; n < 4; n++) begin
        logic [STRB_W-1:0] s;
        for (int b = 0; b < STRB_W; b++) s[b] = (b % 4 == n) || ($urandom_range(3) == 0);
        sq.push_back(s);
      end
    end
    // FIXED beats that together miss one byte
    5: begin
      burst = B_FIXED;
      size  = MAX_SIZE;
      len   = 3;
      for (int n = 0; n < 4; n++) begin
        logic [STRB_W-1:0] s;
        for (int b = 0; b < STRB_W; b++) s[b] = (b % 4 == n) && (b != 5);
        sq.push_back(s);
      end
    end
    // FIXED beats with no strobe: dropped
    6: begin
      burst = B_FIXED;
      size  = MAX_SIZE;
      len   = 7;
      for (int n = 0; n <= len; n++) sq.push_back('0);
    end
    // FIXED byte beats on one lane, the last one wins
    7: begin
      burst = B_FIXED;
      size  = 0;
      len   = 15;
      a     = a + 3;
      for (int n = 0; n <= len; n++) sq.push_back('1);
    end
    // 4-byte beats over the word with WLAST early on beat 3: the first half only, SLVERR
    8: begin
      size     = 2;
      len      = STRB_W / 4 - 1;
      wlast_at = 3;
      for (int n = 0; n <= 3; n++) sq.push_back('1);
    end
    // 8-byte beats from the middle of the word into the next, the next word's beats empty
    default: begin
      size = 3;
      len  = STRB_W / 8 + 1;
      a    = a + STRB_W / 2;
      for (int n = 0; n <= len; n++) sq.push_back((n >= STRB_W / 16) ? '0 : '1);
    end
  endcase
  for (int n = 0; n < sq.size(); n++) dq.push_back(rand_data());
  axi_write(p, c, a, len, size, burst, lock, dq, sq, wlast_at);
  quiesce();
  read_word((p + 1) % PORTS, 1, w);
  read_word(p, 2, w + 1);
  axi_read((p + 2) % PORTS, 3, a, len, size, burst, lock);
  quiesce();
endtask

task automatic t_merge_beats();
  int count;
  start_all();
  count = 0;
  for (int c = 0; c < 10; c++) begin
    for (int state = 0; state < 4; state++) begin
      longint w;
      longint wn;
      w  = 64 + 40 * c + 8 * state;
      wn = w + 1;
      write_word(0, 5, w, rand_data());
      write_word(1 % PORTS, 5, wn, rand_data());
      quiesce();
      case (state)
        1: flip_word_bit(w, $urandom_range(DATA_W - 1));
        2: hu_make_ue(w);
        3: make_poison(w);
        default: ;
      endcase
      // the neighbour of the last case holds an error too, which its empty beats keep
      if (c == 9 && state != 0) flip_word_bit(wn, 11);
      hu_merge_case(c, w, count % PORTS, count % 3 == 1);
      count++;
    end
    check_log();
  end
  summary = $sformatf(
      "%0d bursts of merged narrow, FIXED, zero-strobe, exclusive and early-WLAST beats over clean, corrected, uncorrectable and poison words",
      count);
endtask

// ---------------------------------------------------------------------------------------------
// WRAP bursts whose container is at the top of the cube, across banks, with a start inside the
// container, partial and empty strobes and bad words inside: a partial word over an uncorrectable
// word is poison and the B SLVERR, a full word replaces it, the other words are written. Narrow
// wraps visit the first word twice, at the start and after the wrap, as two partial words that
// must both land. Read wraps over the same words answer SLVERR with poison on the bad beats only.
task automatic t_wrap_top_bad();
  int count;
  start_all();
  count = 0;
  for (int round = 0; round < 12; round++) begin
    int     size;
    int     len;
    longint span;
    longint base;
    longint start;
    longint w0;
    longint nw;
    int     bad;
    data_q_t dq;
    strb_q_t sq;
    case (round % 4)
      0: begin
        size = MAX_SIZE;
        len  = 15;
      end
      1: begin
        size = MAX_SIZE;
        len  = 7;
      end
      2: begin
        size = MAX_SIZE - 1;
        len  = 3;
      end
      default: begin
        size = MAX_SIZE - 2;
        len  = 15;
      end
    endcase
    span  = longint'(len + 1) << size;
    base  = CUBE_BYTES - span;
    start = base + (longint'($urandom_range(1, len)) << size);
    w0    = base >> OFF_W;
    nw    = (span + STRB_W - 1) / STRB_W;
    for (longint k = 0; k < nw; k++) write_word(k % PORTS, 6, w0 + k, rand_data());
    quiesce();
    // bad words: one uncorrectable in the middle, one poison, one corrected
    bad = (nw > 2) ? 1 + $urandom_range(nw - 2) : 1;
    hu_make_ue(w0 + bad);
    if (nw > 3) make_poison(w0 + ((bad + 2) % nw));
    if (nw > 2) flip_word_bit(w0 + ((bad + 1) % nw), $urandom_range(DATA_W - 1));
    if (nw <= 2) hu_make_ue(w0 + 1 - bad);
    // a read wrap first, then the write with mixed strobes
    axi_read(round % PORTS, 1, start, len, size, B_WRAP);
    quiesce();
    for (int n = 0; n <= len; n++) begin
      logic [STRB_W-1:0] s;
      s = hu_lanes(start, len, size, B_WRAP, n);
      case ((n + round) % 5)
        0: s = '0;
        1: for (int b = 0; b < STRB_W; b++) if ($urandom_range(1)) s[b] = 1'b0;
        default: ;
      endcase
      // strobes outside the lanes are ignored
      if (n % 3 == 2) s = s | ~hu_lanes(start, len, size, B_WRAP, n);
      dq.push_back(rand_data());
      sq.push_back(s);
    end
    axi_write((round + 1) % PORTS, 2, start, len, size, B_WRAP, round % 2, dq, sq);
    quiesce();
    axi_read((round + 2) % PORTS, 3, start, len, size, B_WRAP);
    axi_read((round + 3) % PORTS, 4, byte_of(w0), 15 < nw - 1 ? 15 : nw - 1, MAX_SIZE, B_INCR);
    quiesce();
    check_log();
    count++;
  end
  summary = $sformatf(
      "%0d WRAP bursts at the top of the cube over uncorrectable, poison and corrected words with partial, empty and out-of-lane strobes",
      count);
endtask

// ---------------------------------------------------------------------------------------------
// A block reset in the middle of each kind of work, then accesses in the first cycle after it:
// partial writes filling the hazard table, repairs pending and in flight with a bank retained,
// stored faults armed on every access and waiting for the engine, a position draw, and an
// exit scrub pass. After each reset every register and remap entry holds its reset value, as the
// model has them, the injection unit is locked, and every word written before reads zero.
task automatic hu_reset_now(input int hold);
  qreqn_set = '1;
  @(negedge clk);
  rst_n = 1'b0;
  repeat (hold) @(negedge clk);
  rst_n = 1'b1;
endtask

// accesses issued as rst_n rises, and an APB read in the first cycles after reset: with early
// set its setup cycle is the last reset cycle, so it waits one cycle, otherwise its setup cycle is
// the first after reset and it completes in its first access cycle
task automatic hu_first_cycle(input longint w0, input bit early);
  logic [31:0] v;
  for (int p = 0; p < PORTS; p++) begin
    write_word(p, 1, w0 + 4 * p + 1, rand_data());
    read_word(p, 2, w0 + 4 * p);
    read_word(p, 3, w0 + 4 * p + 1);
  end
  u_model.bank_run_known = 0;
  // rst_n rose at a falling edge and the block leaves reset on the third rising edge after it;
  // the transfer's setup cycle starts at the second rising edge after the call
  if (!early) @(posedge clk);
  @(posedge clk);
  apb_rd(REG_ID, v);
  n_checks++;
  if (v !== 32'h534B4543)
    `SK_ERR(("reset: ID read 0x%0h in the first access cycle after reset", v));
  n_checks++;
  if (apb_q_waits != int'(early))
    `SK_ERR(("reset: ID read set up %s took %0d wait states, expected %0d",
             early ? "in the last reset cycle" : "in the first cycle after reset", apb_q_waits,
             int'(early)));
endtask

// wait states of the last APB access, which was set up after reset
task automatic hu_no_wait(input string what);
  n_checks++;
  if (apb_q_waits != 0) `SK_ERR(("%s: %0d wait states, expected none", what, apb_q_waits));
endtask

task automatic hu_after_reset(input string what, input longint words[$]);
  logic [31:0] v;
  wait_running(all_banks());
  quiesce();
  repair_regs();
  hu_inj_regs();
  apb_rd(REG_PATROL_CTRL, v);
  reg_expect(REG_PATROL_PASSES, '1, 0, what);
  reg_expect(REG_RETAINED, '1, 0, what);
  reg_expect(REG_IN_PASS, '1, 0, what);
  reg_expect(HU_HARD_COUNT, '1, 0, what);
  reg_expect(HU_HARD_INFO, '1, 0, what);
  reg_expect(REG_REPAIR_STATUS, '1, 0, what);
  reg_expect(REG_REPAIR_RESULT, '1, 0, what);
  reg_expect(HU_INJ_STATUS, 32'h1b, 32'h0, what);
  reg_expect(HU_INJ_FIRED, '1, 0, what);
  for (int b = 0; b < BANKS; b++)
    for (int s = 0; s < SPARE_ROWS; s++) remap_expect(b, s, 0, 0, what);
  foreach (words[i]) read_word(i % PORTS, 5, words[i]);
  quiesce();
  check_log();
endtask

task automatic t_reset_kinds();
  longint words[$];
  start_all();
  for (int kind = 0; kind < 5; kind++) begin
    longint w0;
    int     c;
    w0 = 2000 % NWORDS + 64 * kind;
    c  = (6 + kind) % BANKS;
    words.delete();
    for (int k = 0; k < 8; k++) begin
      words.push_back(u_model.word_at(c, 30 + k));
      write_word(k % PORTS, 1, words[k], rand_data());
    end
    quiesce();
    case (kind)
      // partial writes of every port on one bank, with reads behind them
      0: begin
        for (int i = 0; i < 40; i++) begin
          logic [STRB_W-1:0] s;
          for (int b = 0; b < STRB_W; b++) s[b] = $urandom_range(1);
          s[0] = 1'b0;
          write_partial(i % PORTS, i % 4, words[i % 8], rand_data(), s);
          read_word((i + 1) % PORTS, 4, words[(i + 3) % 8]);
        end
        repeat (25) @(posedge clk);
      end
      // repairs: one for a retained bank pending, others pending and in flight
      1: begin
        int rb;
        rb = (c + 1) % BANKS;
        words.push_back(u_model.word_at(rb, 12));
        write_word(0, 1, words[8], rand_data());
        quiesce();
        retain_bank(rb);
        repair_cmd_word(words[8]);
        for (int k = 0; k < 4; k++) repair_cmd_word(words[k]);
        repeat (3) @(posedge clk);
        for (int p = 0; p < PORTS; p++) read_word(p, 6, words[4 + p % 4]);
        repeat (4) @(posedge clk);
      end
      // stored faults on every access of port 0, one waiting behind a partial write's lock
      2: begin
        hu_unlock();
        apb_wr(HU_INJ_MASK0, 32'h5);
        apb_wr(HU_INJ_MATCH_MASK, 32'h0);
        apb_wr(HU_INJ_NTH, 32'h1);
        apb_wr(HU_INJ_CTRL, 32'h8001_0004);
        for (int i = 0; i < 12; i++) begin
          write_partial(0, 1, words[i % 8], rand_data(), STRB_W'(32'h0f0f_f0f0));
          read_word(0, 2, words[i % 8]);
        end
        repeat (20) @(posedge clk);
      end
      // a position draw under way
      3: begin
        for (int p = 0; p < PORTS; p++) read_word(p, 2, words[p]);
        hu_unlock();
        apb_wr(HU_INJ_SEED, 32'h1234);
        apb_wr(HU_INJ_CTRL, 32'h8001_0738);
      end
      // an exit scrub pass with the patrol on
      default: begin
        scrub_start(3);
        flip_word_bit(words[0], 3);
        retain_bank(c);
        qreqn_set[c] <= 1'b1;
        while (q_acceptn[c] !== 1'b1) @(posedge clk);
        repeat (ROWS / 2) @(posedge clk);
        for (int p = 0; p < PORTS; p++) read_word(p, 2, words[p]);
      end
    endcase
    hu_reset_now(3);
    hu_first_cycle(w0, 0);
    hu_after_reset($sformatf("reset_kinds: after reset %0d", kind), words);
  end
  summary = "resets with partial writes, repairs, stored faults, a draw and an exit pass in flight; accesses in the first cycle after each";
endtask

// ---------------------------------------------------------------------------------------------
// A zero-fill exit of a bank with two remapped rows while accesses of those rows wait: reads of
// every port, full writes and a partial write. The fill writes the zero word into the spares of
// the remapped rows through the lookup, so the waiting reads return zero or a waiting write's
// data from the spare, never the old data or the macro row, whose stuck bit would make a
// corrected event. The first remapped row and a plain row are only read while the bank is
// retained, so each of their reads waits through the exit and must return zero after a fill and
// the old data after a scrub pass, which the model and the read-after-B checker both hold it to.
// The same runs first with an exit scrub pass, which reads the spares, and then with a second fill.
task automatic t_fill_remap_wait();
  int                c;
  longint            wr [2];
  longint            wp;
  longint            wz;
  logic [DATA_W-1:0] d;
  logic [31:0]       v;
  c = 11 % BANKS;
  start_all();
  wr[0] = u_model.word_at(c, 17);
  wr[1] = u_model.word_at(c, 200 % ROWS);
  wp    = u_model.word_at(c, 90);
  wz    = u_model.word_at(c, 130 % ROWS);
  for (int k = 0; k < 2; k++) begin
    write_word(k, 1, wr[k], rand_data());
    quiesce();
    repair_cmd_word(wr[k]);
    repair_wait_idle();
    remap_expect(c, k, 1, u_model.row_of(wr[k]), "fill_remap_wait: installed");
    stick_data_bit(wr[k], 40 + k);
  end
  write_word(2 % PORTS, 1, wp, rand_data());
  write_word(3 % PORTS, 1, wz, rand_data());
  quiesce();
  for (int round = 0; round < 3; round++) begin
    bit fill;
    fill = (round != 0);
    retain_bank(c);
    for (int p = 0; p < PORTS; p++) begin
      read_word(p, 1, wr[p % 2]);
      read_word(p, 2, wp);
      read_word(p, 5, wz);
    end
    write_word(0, 3, wp, rand_data());
    write_word(1 % PORTS, 3, wr[1], rand_data());
    read_word(1 % PORTS, 4, wr[1]);
    write_partial(2 % PORTS, 3, wr[1], rand_data(), STRB_W'(32'h00ff_00ff));
    read_word(3 % PORTS, 4, wr[1]);
    repeat (40) @(posedge clk);
    n_checks++;
    if (q_active[c] !== 1'b1)
      `SK_ERR(("fill_remap_wait: QACTIVE of bank %0d low with accesses waiting", c));
    exit_bank(c, fill);
    quiesce();
    for (int p = 0; p < PORTS; p++) begin
      read_word(p, 5, wr[0]);
      read_word(p, 5, wr[1]);
      read_word(p, 5, wz);
    end
    quiesce();
    remap_expect(c, 0, 1, u_model.row_of(wr[0]), "fill_remap_wait: kept by the exit");
    remap_expect(c, 1, 1, u_model.row_of(wr[1]), "fill_remap_wait: kept by the exit");
    check_log();
  end
  unstick_all();
  repair_regs();
  apb_rd(REG_BANK_RUN, v);
  check_log();
  summary = "zero-fill and scrub exits of a bank with remapped rows under waiting reads, full and partial writes of those rows";
endtask

// ---------------------------------------------------------------------------------------------
// CFG_LOCK against every writable register. Every configuration register, CTRL, SCRUB_CTRL and
// REPAIR_CTRL included, refuses writes of every strobe pattern, privileged or not, keeps its
// value in both copies (no CFG_MISMATCH) and its effect: the patrol stays off, the exit pass
// keeps its mode, the threshold and the interrupt enable hold. Every other writable register
// keeps working: STATUS, the counters, CE_COUNT of every bank, HARD_COUNT, HARD_CLEAR,
// CAPTURE_CLEAR, REPAIR_CMD, REPAIR_DROPPED and the injection registers. Unprivileged writes to
// each of them are refused and change nothing.
task automatic hu_events();
  longint w;
  for (int b = 0; b < BANKS; b++) begin
    w = u_model.word_at(b, 70);
    write_word(b % PORTS, 1, w, rand_data());
  end
  quiesce();
  for (int b = 0; b < BANKS; b++) begin
    w = u_model.word_at(b, 70);
    flip_word_bit(w, b);
    read_word(b % PORTS, 1, w);
  end
  quiesce();
  w = u_model.word_at(1 % BANKS, 71);
  hu_make_ue(w);
  read_one(0, w);
  w = u_model.word_at(2 % BANKS, 72);
  make_poison(w);
  read_one(1 % PORTS, w);
  w = u_model.word_at(3 % BANKS, 72);
  hu_make_addr(w);
  read_one(2 % PORTS, w);
endtask

task automatic t_lock_all();
  logic [11:0] cfg [$];
  logic [11:0] ctl [$];
  logic [31:0] v;
  logic [31:0] vals[$];
  longint      w;
  int          e;
  start_all();
  cfg = '{REG_WRR0, REG_WRR1, REG_CE_THRESH, REG_SCRUB_PERIOD, REG_SCRUB_BACKLOG,
          REG_EXIT_MODE, REG_IRQ_SPACING, REG_IRQ_ENABLE, REG_PATROL_CTRL, REG_REPAIR_CTRL};
  ctl = '{REG_STATUS, REG_UE_COUNT, REG_ADDR_COUNT, REG_POISON_COUNT, HU_HARD_COUNT,
          HU_HARD_CLEAR, REG_CAPTURE_CLEAR, REG_REPAIR_CMD, REG_REPAIR_DROPPED};
  for (int b = 0; b < BANKS; b++) ctl.push_back(REG_CE_COUNT0 + 12'(4 * b));
  // values before the lock
  e = 5 % BANKS;
  apb_wr(REG_CE_THRESH, 32'h3);
  apb_wr(REG_IRQ_ENABLE, 32'h2);
  apb_wr(REG_EXIT_MODE, 32'h0);
  apb_wr(REG_SCRUB_PERIOD, 32'h10);
  apb_wr(REG_WRR0, 32'h2345_6789);
  apb_wr(REG_CTRL, 32'h1);
  foreach (cfg[i]) begin
    apb_rd(cfg[i], v);
    vals.push_back(v);
  end
  // refused with every strobe pattern, privileged or not
  for (int s = 0; s < 16; s++) begin
    foreach (cfg[i]) apb_wr(cfg[i], $urandom(), 4'(s), (s % 2) ? 3'b001 : 3'b011);
    apb_wr(REG_CTRL, 32'h0, 4'(s));
    apb_wr(REG_CTRL, 32'h0, 4'(s), 3'b000);
  end
  foreach (cfg[i]) apb_wr(cfg[i], 32'hffff_ffff, 4'hf, 3'b000);
  foreach (cfg[i]) reg_expect(cfg[i], '1, vals[i], "lock_all: config register under the lock");
  reg_expect(REG_CTRL, '1, 32'h1, "lock_all: CTRL under the lock");
  repeat (8) @(posedge clk);
  reg_expect(REG_STATUS, 32'h8, 32'h0, "lock_all: no copy mismatch after refused writes");
  n_checks++;
  if (alarm_cfg !== 1'b0) `SK_ERR(("lock_all: alarm_cfg high after refused writes under the lock"));
  // the patrol stays off
  reg_expect(REG_PATROL_POS, 32'h8000_0000, 32'h0, "lock_all: patrol enable refused");
  // the events and their effects follow the configuration before the lock
  hu_events();
  check_log();
  // unprivileged writes to the other writable registers change nothing
  foreach (ctl[i]) begin
    if (ctl[i] == REG_REPAIR_CMD) apb_wr(ctl[i], fold_of_word(u_model.word_at(4 % BANKS, 9)), 4'hf, 3'b000);
    else apb_wr(ctl[i], 32'hffff_ffff, 4'hf, 3'b010);
  end
  repeat (8) @(posedge clk);
  check_log();
  apb_rd(HU_HARD_COUNT, v);
  apb_rd(HU_HARD_INFO, v);
  repair_regs();
  // writes without PSTRB change nothing either
  apb_wr(REG_STATUS, 32'hff, 4'h0);
  apb_wr(REG_CAPTURE_CLEAR, 32'h3, 4'h0);
  apb_wr(REG_UE_COUNT, 32'h0, 4'h0);
  apb_wr(REG_CE_COUNT0 + 12'(4 * e), 32'h0, 4'h0);
  apb_wr(REG_REPAIR_CMD, fold_of_word(u_model.word_at(4 % BANKS, 9)), 4'h0);
  repeat (8) @(posedge clk);
  check_log();
  repair_regs();
  // privileged writes act under the lock
  apb_wr(REG_STATUS, 32'h02, 4'h1);
  apb_wr(REG_CAPTURE_CLEAR, 32'h1);
  apb_wr(REG_UE_COUNT, 32'h0, 4'h8);
  apb_wr(REG_POISON_COUNT, 32'h0, 4'h2);
  apb_wr(REG_ADDR_COUNT, 32'h0);
  for (int b = 0; b < BANKS; b += 2) apb_wr(REG_CE_COUNT0 + 12'(4 * b), 32'h0, 4'h4);
  check_log();
  apb_wr(HU_HARD_COUNT, 32'h0);
  apb_wr(HU_HARD_CLEAR, 32'h1);
  apb_rd(HU_HARD_COUNT, v);
  apb_rd(HU_HARD_INFO, v);
  w = u_model.word_at(4 % BANKS, 9);
  write_word(0, 1, w, rand_data());
  quiesce();
  repair_cmd_word(w);
  repair_wait_idle();
  repair_expect(RP_COPIED, RP_CMD, fold_of_word(w), "lock_all: REPAIR_CMD under the lock");
  apb_wr(REG_REPAIR_DROPPED, 32'h0);
  repair_regs();
  // the injection registers are not frozen, and refuse unprivileged writes
  hu_unlock();
  apb_wr(HU_INJ_MATCH, 32'h55, 4'hf, 3'b000);
  apb_wr(HU_INJ_NTH, 32'h3, 4'hf, 3'b000);
  apb_wr(HU_INJ_CTRL, 32'h800f_0001, 4'hf, 3'b000);
  hu_inj_regs();
  apb_wr(HU_INJ_MATCH, 32'h66);
  apb_wr(HU_INJ_MATCH_MASK, 32'h3);
  apb_wr(HU_INJ_NTH, 32'h2);
  apb_wr(HU_INJ_SEED, 32'hbeef);
  apb_wr(HU_INJ_ROW_FLIP, 32'h1);
  apb_wr(HU_INJ_FOLD_FLIP, 32'h2);
  for (int k = 0; k < 9; k++) apb_wr(HU_INJ_MASK0 + 12'(4 * k), $urandom());
  apb_wr(HU_INJ_CTRL, 32'h000f_0001);
  hu_inj_regs();
  apb_wr(HU_INJ_KEY, 32'h0);
  hu_inj_regs();
  // the exit pass keeps the locked mode: a scrub pass corrects the word, a zero fill would not
  w = u_model.word_at(e, 77);
  write_word(0, 2, w, rand_data());
  quiesce();
  flip_word_bit(w, 9);
  retain_bank(e);
  u_model.bank_pass(e, 0, 4 * ROWS + 2000);
  q_request_run(e);
  wait_running(all_banks(), 5 * ROWS + 200);
  read_one(1 % PORTS, w);
  check_stored(w, "lock_all: exit pass in the locked mode");
  reg_expect(REG_STATUS, 32'h8, 32'h0, "lock_all: no copy mismatch at the end");
  check_log();
  summary = "CFG_LOCK against every configuration register at every strobe and privilege, and every other writable register under it";
endtask

// An APB transfer whose setup cycle is the last cycle of reset holds PREADY low in its first
// access cycle, the first cycle after reset, and completes in the next. The transfers behind it
// complete in their first access cycle. Reads of ID and of a configuration register and a write
// of one, after resets of several lengths, with AXI traffic issued as rst_n rises.
task automatic t_reset_apb();
  logic [31:0] v;
  longint      none[$];
  start_all();
  for (int k = 0; k < 4; k++) begin
    apb_wr(REG_CE_THRESH, 32'h20 + k);
    hu_reset_now(1 + 3 * k);
    hu_first_cycle(3000 % NWORDS + 32 * k, 1);
    apb_rd(REG_CE_THRESH, v);
    hu_no_wait("reset_apb: CE_THRESH read after the ID read");
    apb_wr(REG_IRQ_SPACING, 32'h40 + k);
    hu_no_wait("reset_apb: IRQ_SPACING write");
    apb_rd(REG_IRQ_SPACING, v);
    hu_no_wait("reset_apb: IRQ_SPACING read");
    hu_after_reset($sformatf("reset_apb: after reset %0d", k), none);
  end
  summary = "APB transfers with their setup cycle in the last reset cycle, one wait state each, after four resets";
endtask

// An APB access held open through reset, with PSEL and PENABLE high while rst_n is low and through
// its release. It completes in the second cycle after the block leaves reset, on the fifth rising
// edge after rst_n rises, decoded after reset: a read of CE_THRESH returns its reset value and a
// write of IRQ_SPACING is applied. The reset is asserted before the setup cycle, in it, or in the
// first access cycle.
// rising edges from the rise of rst_n to the one that ends the completing cycle, and the access
// cycles of the transfer
task automatic hu_apb_watch(output int done_edge, output int access_n);
  done_edge = 0;
  access_n  = 0;
  forever begin
    @(posedge clk);
    if (rst_n !== 1'b1) done_edge = 0;
    else done_edge++;
    if (apb_psel === 1'b1 && apb_penable === 1'b1) begin
      access_n++;
      if (apb_pready === 1'b1) break;
    end
  end
endtask

task automatic hu_apb_held(input int when, input int hold, input bit write, input logic [11:0] a,
                           input logic [31:0] d, output logic [31:0] rd, input string what);
  int done_edge;
  int access_n;
  qreqn_set = '1;
  if (when == 0) begin
    @(negedge clk);
    rst_n = 1'b0;
  end
  fork
    apb_xfer(write, a, d, 4'hf, 3'b001, rd);
    hu_apb_watch(done_edge, access_n);
    begin
      // reset in the setup cycle (when 1) or in the first access cycle (when 2)
      if (when != 0) begin
        wait (apb_psel === 1'b1);
        if (when == 2) wait (apb_penable === 1'b1);
        @(negedge clk);
        rst_n = 1'b0;
      end
      repeat (hold) @(negedge clk);
      rst_n = 1'b1;
    end
  join
  u_model.bank_run_known = 0;
  n_checks++;
  if (done_edge != HU_LEAVE_EDGE + 2)
    `SK_ERR(("%s: completed on rising edge %0d after rst_n rose, expected %0d", what, done_edge,
             HU_LEAVE_EDGE + 2));
  n_checks++;
  if (access_n < 2 || apb_q_waits != access_n - 1)
    `SK_ERR(("%s: %0d access cycles and %0d wait states reported", what, access_n, apb_q_waits));
  n_checks++;
  if (apb_q_err !== 1'b0) `SK_ERR(("%s: refused", what));
endtask

task automatic t_reset_apb_held();
  logic [31:0] v;
  longint      none[$];
  start_all();
  for (int k = 0; k < 6; k++) begin
    int    when;
    int    hold;
    string what;
    when = k % 3;
    hold = 2 + k;
    what = $sformatf("reset_apb_held: reset %0d", k);
    apb_wr(REG_CE_THRESH, 32'h20 + k);
    apb_wr(REG_IRQ_SPACING, 32'h40 + k);
    if (k < 3) begin
      hu_apb_held(when, hold, 1'b0, REG_CE_THRESH, 32'h0, v, what);
      n_checks++;
      if (v !== HU_CE_THRESH_RESET)
        `SK_ERR(("%s: CE_THRESH read 0x%08h, expected the reset value 0x%08h", what, v,
                 HU_CE_THRESH_RESET));
      apb_rd(REG_IRQ_SPACING, v);
    end else begin
      hu_apb_held(when, hold, 1'b1, REG_IRQ_SPACING, 32'h60 + k, v, what);
      apb_rd(REG_IRQ_SPACING, v);
      n_checks++;
      if (v !== 32'h60 + k)
        `SK_ERR(("%s: IRQ_SPACING read 0x%08h after the held write of 0x%08h", what, v,
                 32'h60 + k));
    end
    hu_no_wait($sformatf("%s: IRQ_SPACING read after it", what));
    hu_after_reset(what, none);
  end
  summary = "APB reads and writes held open through reset from before, in and after their setup cycle, completed in the second cycle after reset";
endtask

// ---------------------------------------------------------------------------------------------
// The interrupt rate limit against the hard-fault registers. With only STATUS.HARD_FAULT enabled,
// a hard fault raises irq, and HARD_CLEAR, which empties the list, leaves the STATUS bit and so
// irq alone. Once a W1C of the bit lets irq fall, a new hard fault inside IRQ_SPACING waits out
// the spacing, whatever HARD_CLEAR or HARD_COUNT writes come in between, and then raises irq.
// The model checks the level of irq and every rise against the spacing loaded at the last fall.

// a hard fault at word w: a corrected read, a rewrite and the error again
task automatic hu_hard_fault(input longint w, input int p);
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

task automatic t_irq_hard_clear();
  int spacings[3];
  int rises0;
  logic [31:0] v;
  start_all();
  spacings = '{40, 300, 1000};
  apb_wr(REG_IRQ_ENABLE, 32'h4);
  rises0 = u_model.irq_rises;
  foreach (spacings[k]) begin
    longint w;
    apb_wr(REG_IRQ_SPACING, spacings[k]);
    // a hard fault raises irq; HARD_CLEAR leaves the STATUS bit and irq
    w = u_model.word_at((3 * k) % BANKS, 100 + 4 * k);
    hu_hard_fault(w, k % PORTS);
    repeat (10) @(posedge clk);
    apb_wr(HU_HARD_CLEAR, 32'h1);
    repeat (10) @(posedge clk);
    n_checks++;
    if (irq !== 1'b1) `SK_ERR(("irq_hard_clear: irq low after HARD_CLEAR with STATUS.HARD_FAULT set"));
    apb_rd(HU_HARD_INFO, v);
    reg_expect(REG_STATUS, 32'h4, 32'h4, "irq_hard_clear: HARD_FAULT kept by HARD_CLEAR");
    // the fall loads the spacing; a new hard fault within it waits, HARD_CLEAR in between
    apb_wr(REG_STATUS, 32'h4);
    w = u_model.word_at((3 * k + 1) % BANKS, 101 + 4 * k);
    fork
      hu_hard_fault(w, (k + 1) % PORTS);
      begin
        repeat ($urandom_range(5, 30)) @(posedge clk);
        apb_wr(HU_HARD_CLEAR, 32'h1);
        apb_wr(HU_HARD_COUNT, 32'h0);
        apb_wr(HU_HARD_CLEAR, 32'h1);
      end
    join
    repeat (spacings[k] + 40) @(posedge clk);
    n_checks++;
    if (irq !== 1'b1) `SK_ERR(("irq_hard_clear: irq low %0d cycles after a hard fault within IRQ_SPACING %0d",
                               spacings[k] + 40, spacings[k]));
    check_log();
    // a fall, then HARD_CLEAR alone inside the spacing and a hard fault after it
    apb_wr(REG_STATUS, 32'h4);
    repeat (spacings[k] / 2) @(posedge clk);
    apb_wr(HU_HARD_CLEAR, 32'h1);
    w = u_model.word_at((3 * k + 2) % BANKS, 102 + 4 * k);
    hu_hard_fault(w, (k + 2) % PORTS);
    repeat (spacings[k] + 40) @(posedge clk);
    apb_rd(HU_HARD_INFO, v);
    apb_rd(HU_HARD_COUNT, v);
    check_log();
    apb_wr(REG_STATUS, 32'h4);
    repeat (spacings[k] + 20) @(posedge clk);
  end
  check_log();
  n_checks += u_model.irq_spacing_checked;
  if (u_model.irq_spacing_checked == 0) `SK_ERR(("irq_hard_clear: no interrupt rise followed a fall"));
  summary = $sformatf("%0d interrupt rises from hard faults against IRQ_SPACING 40 to 1000 with HARD_CLEAR and HARD_COUNT writes in between, %0d checked",
                      u_model.irq_rises - rises0, u_model.irq_spacing_checked);
endtask

// ---------------------------------------------------------------------------------------------
// A repair command that arrives while its bank runs an exit pass waits, since a repair is handed
// off only to a bank that serves requests, so its copy read sees the word the pass left: the zero
// word after a fill, and the corrected word after a scrub pass, both clean (code 1). A retention
// request in the middle of the pass is denied at once and withdrawn, and the pass goes on.
task automatic hu_exit_with_repair(input int c, input bit fill, input longint w, input string what);
  logic [31:0] m;
  bit          acc;
  bit          den;
  retain_bank(c);
  apb_rd(REG_EXIT_MODE, m);
  m[c] = fill;
  apb_wr(REG_EXIT_MODE, m);
  u_model.bank_pass(c, fill, 5 * ROWS + 2000);
  @(posedge clk);
  qreqn_set[c] <= 1'b1;
  while (q_acceptn[c] !== 1'b1) @(posedge clk);
  repeat (ROWS / 4) @(posedge clk);
  repair_cmd_word(w);
  repeat (8) @(posedge clk);
  n_checks++;
  if (q_active[c] !== 1'b1)
    `SK_ERR(("%s: QACTIVE of bank %0d low with a repair pending in its exit pass", what, c));
  q_request_stop(c, acc, den);
  n_checks++;
  if (acc || !den) `SK_ERR(("%s: retention asked in the exit pass: accepted %0d denied %0d", what, acc, den));
  q_request_run(c, 5 * ROWS + 200);
  wait_running(all_banks(), 5 * ROWS + 200);
  repair_wait_idle();
  repair_expect(RP_COPIED, RP_CMD, fold_of_word(w), what);
endtask

task automatic t_repair_exit();
  int                c;
  longint            w [3];
  logic [DATA_W-1:0] d [3];
  start_all();
  c = 13 % BANKS;
  for (int k = 0; k < 3; k++) begin
    w[k] = u_model.word_at(c, 60 + 7 * k);
    d[k] = rand_data();
    write_word(k % PORTS, 1, w[k], d[k]);
  end
  quiesce();
  // zero fill
  hu_exit_with_repair(c, 1, w[0], "repair_exit: command in a zero fill");
  remap_expect(c, 0, 1, u_model.row_of(w[0]), "repair_exit: after the fill");
  for (int p = 0; p < PORTS; p++) read_word(p, 2, w[0]);
  quiesce();
  check_log();
  // scrub pass over a corrected word and the remapped row
  write_word(1 % PORTS, 1, w[1], d[1]);
  write_word(2 % PORTS, 1, w[0], d[0]);
  quiesce();
  flip_word_bit(w[1], 77);
  hu_exit_with_repair(c, 0, w[1], "repair_exit: command in a scrub pass");
  remap_expect(c, 1, 1, u_model.row_of(w[1]), "repair_exit: after the scrub pass");
  for (int p = 0; p < PORTS; p++) begin
    read_word(p, 2, w[0]);
    read_word(p, 2, w[1]);
  end
  quiesce();
  check_log();
  // a second fill with two rows remapped and a third repair waiting
  hu_exit_with_repair(c, 1, w[2], "repair_exit: command in a fill with rows remapped");
  spares_expect(c, 3, "repair_exit: three spares");
  for (int p = 0; p < PORTS; p++)
    for (int k = 0; k < 3; k++) read_word(p, 3, w[k]);
  quiesce();
  repair_regs();
  check_log();
  summary = "repair commands during zero-fill and scrub exit passes wait for the pass and copy the word it left";
endtask

task automatic t_dispatch_hunt(input string name, inout bit found);
  case (name)
    "hunt_count_saturate": t_count_saturate();
    "hunt_merge_beats": t_merge_beats();
    "hunt_wrap_top_bad": t_wrap_top_bad();
    "hunt_reset_kinds": t_reset_kinds();
    "hunt_fill_remap_wait": t_fill_remap_wait();
    "hunt_lock_all": t_lock_all();
    "hunt_reset_apb": t_reset_apb();
    "hunt_reset_apb_held": t_reset_apb_held();
    "hunt_irq_hard_clear": t_irq_hard_clear();
    "hunt_repair_exit": t_repair_exit();
    default: return;
  endcase
  found = 1;
endtask

endclass
