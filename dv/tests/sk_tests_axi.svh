// port-level tests: bursts, sizes, errors, reset

class sk_tests_axi extends sk_tb_steps;

task automatic t_smoke();
  start_all();
  for (int p = 0; p < PORTS; p++) begin
    for (int k = 0; k < 4; k++) begin
      longint w;
      w = p * 64 + k * 5;
      write_word(p, k, w, rand_data());
    end
  end
  quiesce();
  for (int p = 0; p < PORTS; p++) begin
    for (int k = 0; k < 4; k++) begin
      read_word((p + 1) % PORTS, k, p * 64 + k * 5);
      read_word(p, k, NWORDS - 1 - k);
    end
  end
  quiesce();
  check_log();
  summary = "full-word writes and reads on every port";
endtask

function automatic longint shared_lo_of();
  return CUBE_BYTES - 4096;
endfunction

// random bursts of every type, size and length on every port, private and shared regions
task automatic t_random();
  int     n;
  int     shared_words;
  longint region;
  longint shared_lo;
  int     rpct;
  int     depth;
  int     maxlen;
  int     ppct;
  int     nflips;
  if (!$value$plusargs("N=%d", n)) n = 300;
  if (!$value$plusargs("BP=%d", rpct)) rpct = 70;
  if (!$value$plusargs("DEPTH=%d", depth)) depth = 12;
  if (!$value$plusargs("MAXLEN=%d", maxlen)) maxlen = 63;
  if (!$value$plusargs("PARTIAL=%d", ppct)) ppct = 25;
  if (!$value$plusargs("FLIPS=%d", nflips)) nflips = 0;
  start_all();
  // stored errors ahead of the traffic, mostly correctable, every eighth t + 1 bits
  for (int i = 0; i < nflips; i++) begin
    int     bits[$];
    longint w;
    w = (i % 2) ? (shared_lo_of() >> OFF_W) + $urandom_range(31) : $urandom_range(NWORDS - 1);
    if (!u_model.word_clean(w)) continue;
    pick_bits((i % 8 == 7) ? ECC_T + 1 : 1 + i % ECC_T, bits);
    foreach (bits[j]) flip_word_bit(w, bits[j]);
  end
  set_backpressure(85, rpct, rpct);
  set_rand_knobs(maxlen, ppct, 5);
  // private regions of whole 4 KiB pages, the top page shared
  region = ((CUBE_BYTES - 4096) / PORTS / 4096) * 4096;
  shared_lo = shared_lo_of();
  for (int p = 0; p < PORTS; p++) begin
    fork
      automatic int pp = p;
      begin
        for (int i = 0; i < n; i++) begin
          int     id;
          bit     shared;
          longint lo;
          longint hi;
          while (pending(pp) > depth) @(posedge clk);
          id = $urandom_range((1 << ID_W) - 1);
          shared = ($urandom_range(9) == 0);
          lo = shared ? shared_lo : pp * region;
          hi = shared ? shared_lo + 1024 : (pp + 1) * region;
          if (shared) begin
            if ($urandom_range(1))
              axi_read(pp, id, lo + 32 * $urandom_range(31), 0, MAX_SIZE, B_INCR);
            else begin
              data_q_t dq;
              strb_q_t sq;
              logic [STRB_W-1:0] s;
              s = '1;
              if ($urandom_range(1))
                for (int b = 0; b < STRB_W; b++) s[b] = ($urandom_range(3) == 0);
              dq.push_back(rand_data());
              sq.push_back(s);
              axi_write(pp, id, lo + 32 * $urandom_range(31), 0, MAX_SIZE, B_INCR, 0, dq, sq);
            end
          end else if ($urandom_range(1)) axi_rand_read(pp, id, lo, hi);
          else axi_rand_write(pp, id, lo, hi);
          if ($urandom_range(15) == 0) repeat ($urandom_range(40)) @(posedge clk);
        end
      end
    join_none
  end
  wait fork;
  quiesce();
  check_log();
  summary = $sformatf(
      "%0d random bursts a port, r and b stalled %0d%%, up to %0d outstanding, %0d%% partial beats, %0d words with stored errors",
      n,
      100 - rpct,
      depth,
      ppct,
      nflips
  );
endtask

// Rounds of random single-word traffic from every port on ten words, a fresh correctable error
// put into every clean word before each round. A word read with an error, rewritten and read with
// its next error is a hard fault, so they come while the events and writes of several ports
// interleave. Each word is written by one port only, since the model keeps no order between a
// partial write and a write of another port, and would stop predicting hard faults there.
task automatic t_random_hard();
  longint words [10];
  int     rounds;
  int     hard0;
  if (!$value$plusargs("ROUNDS=%d", rounds)) rounds = 12;
  start_all();
  foreach (words[i]) begin
    bit dup;
    do begin
      words[i] = u_model.word_at(i % BANKS, $urandom_range(ROWS - 1));
      dup = 0;
      for (int j = 0; j < i; j++) if (words[j] == words[i]) dup = 1;
    end while (dup);
    write_word(i % PORTS, 1, words[i], rand_data());
  end
  quiesce();
  hard0 = u_model.hard_seen;
  set_backpressure(85, 70, 70);
  for (int r = 0; r < rounds; r++) begin
    foreach (words[i]) if (u_model.word_clean(words[i])) flip_word_bit(words[i], $urandom_range(DATA_W - 1));
    for (int p = 0; p < PORTS; p++) begin
      fork
        automatic int pp = p;
        begin
          for (int k = 0; k < 24; k++) begin
            int kind;
            int i;
            while (pending(pp) > 6) @(posedge clk);
            i = $urandom_range(9);
            kind = $urandom_range(9);
            if (kind == 9 && i % PORTS == pp) begin
              logic [STRB_W-1:0] s;
              s = '0;
              while (s == '0 || s == '1) for (int b = 0; b < STRB_W; b++) s[b] = $urandom_range(1);
              write_partial(pp, $urandom_range(3), words[i], rand_data(), s);
            end else if (kind >= 7 && i % PORTS == pp) write_word(pp, $urandom_range(3), words[i], rand_data());
            else read_word(pp, $urandom_range(3), words[i]);
            if ($urandom_range(7) == 0) repeat ($urandom_range(20)) @(posedge clk);
          end
        end
      join_none
    end
    wait fork;
    quiesce();
    if (r % 4 == 3) check_log();
  end
  check_log();
  summary = $sformatf("%0d rounds of reads from every port and full and partial writes of one port a word, on ten words with errors, %0d hard faults predicted",
                      rounds, u_model.hard_seen - hard0);
endtask

// one burst written then read back with the same shape
task automatic burst_pair(input int p, input int id, input longint addr, input int len,
                          input int size, input int burst);
  data_q_t dq;
  strb_q_t sq;
  for (int n = 0; n <= len; n++) begin
    dq.push_back(rand_data());
    sq.push_back(axb_lanes(addr, len, size, burst, n));
  end
  axi_write(p, id, addr, len, size, burst, 0, dq, sq);
  quiesce();
  axi_read((p + 1) % PORTS, id, addr, len, size, burst);
  axi_read(p, id + 1, addr - (addr % 4096), 15, MAX_SIZE, B_INCR);
  quiesce();
endtask

// a legal start for a burst shape inside page pg
function automatic longint place(input longint pg, input int len, input int size, input int burst,
                                 input bit unaligned);
  longint span;
  longint a;
  span = longint'(len + 1) << size;
  if (burst == B_FIXED) a = pg + ($urandom_range(4096 / (1 << size) - 1) << size);
  else if (burst == B_WRAP) a = pg + ($urandom_range(4096 / (1 << size) - 1) << size);
  else begin
    a = pg + (($urandom_range((4096 - span) / (1 << size))) << size);
    if (unaligned && size > 0) a = a + $urandom_range((1 << size) - 1);
  end
  return a;
endfunction

task automatic t_bursts();
  int lens_incr[$] = '{0, 1, 2, 3, 7, 15, 16, 31, 63, 127, 255};
  int count;
  start_all();
  count = 0;
  for (int size = 0; size <= MAX_SIZE; size++) begin
    for (int burst = 0; burst < 3; burst++) begin
      int lens[$];
      if (burst == B_FIXED) lens = '{0, 1, 3, 7, 15};
      else if (burst == B_WRAP) lens = '{1, 3, 7, 15};
      else lens = lens_incr;
      foreach (lens[i]) begin
        longint pg;
        if ((longint'(lens[i] + 1) << size) > 4096) continue;
        pg = ($urandom() % (CUBE_BYTES / 4096)) * 4096;
        burst_pair(count % PORTS, count % (1 << ID_W), place(pg, lens[i], size, burst, 0), lens[i],
                   size, burst);
        count++;
      end
    end
  end
  check_log();
  summary = $sformatf("%0d bursts of every type, size and length written and read back", count);
endtask

task automatic t_narrow();
  int count;
  start_all();
  count = 0;
  for (int size = 0; size < MAX_SIZE; size++) begin
    for (int k = 0; k < 6; k++) begin
      longint pg;
      int len;
      pg  = ($urandom() % (CUBE_BYTES / 4096)) * 4096;
      len = $urandom_range(40);
      if ((longint'(len + 1) << size) > 2048) len = 3;
      burst_pair(count % PORTS, count % (1 << ID_W), place(pg, len, size, B_INCR, 1), len, size,
                 B_INCR);
      count++;
    end
  end
  // narrow reads of full words
  for (int k = 0; k < 16; k++) begin
    longint pg;
    int size;
    size = $urandom_range(MAX_SIZE - 1);
    pg   = ($urandom() % (CUBE_BYTES / 4096)) * 4096;
    axi_read(k % PORTS, k, place(pg, 7, size, B_INCR, 1), 7, size, B_INCR);
    count++;
  end
  quiesce();
  check_log();
  summary = $sformatf("%0d narrow and unaligned bursts", count);
endtask

// wrap bursts at the top of the cube, across every bank of the last lines
task automatic t_wrap_top();
  int count;
  start_all();
  count = 0;
  for (int size = MAX_SIZE; size >= 0 && size >= MAX_SIZE - 2; size--) begin
    for (int i = 0; i < 4; i++) begin
      int lens[4] = '{1, 3, 7, 15};
      longint span;
      longint base;
      longint start;
      span  = longint'(lens[i] + 1) << size;
      base  = CUBE_BYTES - span;
      start = base + (longint'($urandom_range(lens[i])) << size);
      if (start == base) start = base + (longint'(1) << size);
      burst_pair(count % PORTS, count, start, lens[i], size, B_WRAP);
      count++;
    end
  end
  check_log();
  summary = $sformatf("%0d wrap bursts ending at the top of the cube", count);
endtask

task automatic t_decerr();
  longint outs[$];
  start_all();
  outs = '{CUBE_BYTES, CUBE_BYTES + 32, CUBE_BYTES + 4096 * 3 + 64, (longint'(1) << ADDR_W) - 4096};
  foreach (outs[i]) begin
    data_q_t dq;
    strb_q_t sq;
    for (int n = 0; n < 4; n++) begin
      dq.push_back(rand_data());
      sq.push_back('1);
    end
    axi_write(i % PORTS, i, outs[i], 3, MAX_SIZE, B_INCR, 0, dq, sq);
    axi_read(i % PORTS, i, outs[i], 3, MAX_SIZE, B_INCR);
    axi_read((i + 1) % PORTS, i, outs[i], 0, MAX_SIZE, B_FIXED);
  end
  // outside and illegal at once still gives decerr
  axi_read(0, 9, CUBE_BYTES + 4096 - 64, 15, MAX_SIZE, B_INCR);
  quiesce();
  // the aliased words inside the cube are untouched
  foreach (outs[i]) axi_read(0, 1, outs[i] % CUBE_BYTES, 3, MAX_SIZE, B_INCR);
  quiesce();
  check_log();
  summary = "reads and writes outside the cube answered DECERR with zero data";
endtask

task automatic t_exclusive();
  start_all();
  for (int k = 0; k < 8; k++) begin
    data_q_t dq;
    strb_q_t sq;
    longint  a;
    a = byte_of($urandom_range(NWORDS - 4));
    for (int n = 0; n < 2; n++) begin
      dq.push_back(rand_data());
      sq.push_back('1);
    end
    axi_read(k % PORTS, k, a, 1, MAX_SIZE, B_INCR, 1);
    axi_write(k % PORTS, k, a, 1, MAX_SIZE, B_INCR, 1, dq, sq);
    quiesce();
    axi_read(k % PORTS, k, a, 1, MAX_SIZE, B_INCR, 1);
  end
  quiesce();
  check_log();
  summary = "exclusive reads and writes behave as normal and answer OKAY";
endtask

task automatic t_zero_strobe();
  start_all();
  for (int k = 0; k < 8; k++) begin
    data_q_t dq;
    strb_q_t sq;
    longint  w;
    w = (k * 97) % (NWORDS - 8);
    for (int n = 0; n < 4; n++) write_word(k % PORTS, 0, w + n, rand_data());
    quiesce();
    for (int n = 0; n < 4; n++) begin
      dq.push_back(rand_data());
      sq.push_back((n == k % 4) ? '1 : ((k & 4) ? '0 : STRB_W'(1) << n));
    end
    axi_write(k % PORTS, 1, byte_of(w), 3, MAX_SIZE, B_INCR, 0, dq, sq);
    dq.delete();
    sq.delete();
    for (int n = 0; n < 4; n++) begin
      dq.push_back(rand_data());
      sq.push_back('0);
    end
    axi_write((k + 1) % PORTS, 2, byte_of(w), 3, MAX_SIZE, B_INCR, 0, dq, sq);
    quiesce();
    axi_read(k % PORTS, 3, byte_of(w), 3, MAX_SIZE, B_INCR);
    quiesce();
  end
  check_log();
  summary = "beats with no strobe dropped, partial and full beats written";
endtask

task automatic t_illegal();
  data_q_t dq;
  strb_q_t sq;
  longint  pg;
  int      k;
  start_all();
  pg = 4096 * 3;
  for (int n = 0; n < 20; n++) begin
    dq.push_back(rand_data());
    sq.push_back('1);
  end
  // size wider than the bus, where the bus is narrower than 128 bytes
  if (MAX_SIZE < 7) begin
    axi_read(0, 1, pg, 1, MAX_SIZE + 1, B_INCR);
    axi_write(0, 1, pg, 1, MAX_SIZE + 1, B_INCR, 0, dq[0:1], sq[0:1]);
  end
  // wrap of 3 and 5 beats, wrap not aligned to its size
  axi_read(1 % PORTS, 2, pg + 64, 2, MAX_SIZE, B_WRAP);
  axi_write(1 % PORTS, 2, pg + 64, 2, MAX_SIZE, B_WRAP, 0, dq[0:2], sq[0:2]);
  axi_read(2 % PORTS, 3, pg + 128, 4, MAX_SIZE, B_WRAP);
  axi_write(2 % PORTS, 3, pg + 128, 4, MAX_SIZE, B_WRAP, 0, dq[0:4], sq[0:4]);
  axi_read(3 % PORTS, 4, pg + 1, 3, 1, B_WRAP);
  axi_write(3 % PORTS, 4, pg + 1, 3, 1, B_WRAP, 0, dq[0:3], sq[0:3]);
  // fixed of 17 beats, incr across 4 KiB
  axi_read(0, 5, pg + 256, 16, MAX_SIZE, B_FIXED);
  axi_write(0, 5, pg + 256, 16, MAX_SIZE, B_FIXED, 0, dq[0:16], sq[0:16]);
  axi_read(1 % PORTS, 6, pg + 4096 - 2 * STRB_W, 3, MAX_SIZE, B_INCR);
  axi_write(1 % PORTS, 6, pg + 4096 - 2 * STRB_W, 3, MAX_SIZE, B_INCR, 0, dq[0:3], sq[0:3]);
  // the reserved burst type
  axi_read(2 % PORTS, 13, pg + 2048, 1, MAX_SIZE, 2'b11);
  axi_write(2 % PORTS, 13, pg + 2048, 1, MAX_SIZE, 2'b11, 0, dq[0:1], sq[0:1]);
  quiesce();
  // the words those bursts would have touched keep their data
  axi_read(0, 7, pg, 15, MAX_SIZE, B_INCR);
  axi_read(0, 7, pg + 4096, 3, MAX_SIZE, B_INCR);
  axi_read(0, 7, pg + 2048, 1, MAX_SIZE, B_INCR);
  quiesce();
  // wlast early on beat 1 of 4, and missing on beat 3 of 4 with one more beat carrying it
  axi_write(2 % PORTS, 8, pg + 512, 3, MAX_SIZE, B_INCR, 0, dq[0:1], sq[0:1], 1);
  quiesce();
  axi_write(3 % PORTS, 9, pg + 1024, 3, MAX_SIZE, B_INCR, 0, dq[4:8], sq[4:8], 4);
  quiesce();
  // a good burst after each, to see the framing recover
  axi_write(2 % PORTS, 10, pg + 1536, 1, MAX_SIZE, B_INCR, 0, dq[10:11], sq[10:11]);
  axi_write(3 % PORTS, 11, pg + 1600, 1, MAX_SIZE, B_INCR, 0, dq[12:13], sq[12:13]);
  quiesce();
  axi_read(0, 12, pg + 512, 3, MAX_SIZE, B_INCR);
  axi_read(0, 12, pg + 1024, 3, MAX_SIZE, B_INCR);
  axi_read(0, 12, pg + 1536, 3, MAX_SIZE, B_INCR);
  quiesce();
  check_log();
  summary = "illegal size, wrap, fixed, 4 KiB and reserved-type bursts, wlast early and late";
endtask

// reset in mid-traffic, then an access in the first cycle after reset
task automatic t_reset_traffic();
  start_all();
  set_backpressure(90, 80, 80);
  set_rand_knobs(31, 20, 0);
  for (int r = 0; r < 3; r++) begin
    for (int i = 0; i < 24; i++) begin
      axi_rand_write(i % PORTS, i, 0, CUBE_BYTES / 2);
      axi_rand_read(i % PORTS, i, 0, CUBE_BYTES / 2);
    end
    repeat (100 + 150 * r) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    // first cycle after reset
    for (int p = 0; p < PORTS; p++) begin
      write_word(p, 1, 4 * p + 1, rand_data());
      read_word(p, 2, 4 * p);
      read_word(p, 3, 4 * p + 1);
    end
    u_model.bank_run_known = 0;
    quiesce();
    wait_running(all_banks());
    for (int p = 0; p < PORTS; p++) axi_read(p, 4, 0, 15, MAX_SIZE, B_INCR);
    quiesce();
  end
  check_log();
  summary = "three resets under random traffic, accesses in the first cycle after each";
endtask

task automatic t_dispatch_axi(input string name, inout bit found);
  case (name)
    "smoke": t_smoke();
    "random": t_random();
    "random_hard": t_random_hard();
    "bursts": t_bursts();
    "narrow": t_narrow();
    "wrap_top": t_wrap_top();
    "decerr": t_decerr();
    "exclusive": t_exclusive();
    "zero_strobe": t_zero_strobe();
    "illegal": t_illegal();
    "reset_traffic": t_reset_traffic();
    default: return;
  endcase
  found = 1;
endtask

endclass
