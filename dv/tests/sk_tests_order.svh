// ordering tests: shared words, read after b, hazard table, same-id order, reads held across a
// partial write

class sk_tests_order extends sk_tb_steps;

// partial and narrow writes from every port on a few shared words, with full writes and reads
task automatic t_shared_partial();
  longint words[8];
  int     n;
  if (!$value$plusargs("N=%d", n)) n = 120;
  start_all();
  set_backpressure(90, 80, 80);
  for (int i = 0; i < 8; i++) words[i] = (i < 4) ? u_model.word_at(3, i) : 40 + i;
  for (int p = 0; p < PORTS; p++) begin
    fork
      automatic int pp = p;
      begin
        for (int i = 0; i < n; i++) begin
          longint w;
          int     kind;
          while (pending(pp) > 4) @(posedge clk);
          w = words[$urandom_range(7)];
          kind = $urandom_range(9);
          if (kind < 4) begin
            // partial: this port's own byte lanes, some of them
            logic [STRB_W-1:0] s;
            for (int b = 0; b < STRB_W; b++) s[b] = (b % PORTS == pp) && $urandom_range(1);
            write_partial(pp, $urandom_range(3), w, rand_data(), s);
          end else if (kind < 6) begin
            // narrow beats inside the word
            data_q_t dq;
            strb_q_t sq;
            int size;
            int len;
            longint a;
            size = $urandom_range(MAX_SIZE - 1);
            len  = (STRB_W >> size) - 1;
            if (len > 7) len = 7;
            a = byte_of(w);
            for (int k = 0; k <= len; k++) begin
              dq.push_back(rand_data());
              sq.push_back(axb_lanes(a, len, size, B_INCR, k));
            end
            axi_write(pp, $urandom_range(3), a, len, size, B_INCR, 0, dq, sq);
          end else if (kind < 7) begin
            write_word(pp, $urandom_range(3), w, rand_data());
          end else begin
            read_word(pp, $urandom_range(3), w);
          end
        end
      end
    join_none
  end
  wait fork;
  quiesce();
  for (int p = 0; p < PORTS; p++) for (int i = 0; i < 8; i++) read_word(p, 0, words[i]);
  quiesce();
  check_log();
  summary = $sformatf("%0d partial, narrow and full writes and reads a port on 8 shared words", n);
endtask

// a read issued the cycle after a b on another port sees the write
task automatic t_read_after_b();
  int n;
  if (!$value$plusargs("N=%d", n)) n = 200;
  start_all();
  for (int i = 0; i < n; i++) begin
    int                  pw;
    int                  pr;
    int                  b0;
    longint              w;
    logic   [STRB_W-1:0] s;
    pw = $urandom_range(PORTS - 1);
    pr = (pw + 1 + $urandom_range(PORTS - 1)) % PORTS;
    if (PORTS == 1) pr = 0;
    w = $urandom_range(63);
    // background traffic on the same bank from the other ports
    for (int p = 0; p < PORTS; p++)
    if (p != pw && p != pr)
      read_word(p, 5, u_model.word_at(u_model.bank_of(w), $urandom_range(15)));
    b0 = c_b_done[pw];
    s  = '1;
    if ($urandom_range(1)) for (int b = 0; b < STRB_W; b++) s[b] = $urandom_range(1);
    if (s == '0) s[0] = 1'b1;
    write_partial(pw, 1, w, rand_data(), s);
    forever begin
      int bd;
      @(posedge clk);
      bd = c_b_done[pw];
      if (bd != b0) break;
    end
    read_word(pr, 2, w);
    quiesce();
  end
  check_log();
  summary = $sformatf("%0d writes, each read on another port right after its b", n);
endtask

// many partial writes to one bank at once fill the hazard table
task automatic t_rmw_full_table();
  int bank;
  start_all();
  bank = 6 % BANKS;
  for (int round = 0; round < 3; round++) begin
    for (int k = 0; k < 48; k++) begin
      logic [STRB_W-1:0] s;
      for (int b = 0; b < STRB_W; b++) s[b] = $urandom_range(1);
      s[0] = 1'b1;
      s[STRB_W-1] = 1'b0;
      write_partial(k % PORTS, k % 4, u_model.word_at(bank, k), rand_data(), s);
    end
    // reads and full writes to the same words meet them
    for (int k = 0; k < 16; k++) begin
      read_word((k + 1) % PORTS, 7, u_model.word_at(bank, k));
      if (round == 1) write_word((k + 2) % PORTS, 8, u_model.word_at(bank, k + 16), rand_data());
    end
    quiesce();
    for (int k = 0; k < 48; k++) read_word(k % PORTS, 9, u_model.word_at(bank, k));
    quiesce();
  end
  check_log();
  summary = "48 partial writes to one bank from every port, three rounds";
endtask

// same id: full then partial and partial then full to one word, bank busy (design review finding 1)
task automatic t_same_id_order();
  int bank;
  start_all();
  bank = 2 % BANKS;
  for (int round = 0; round < 8; round++) begin
    longint x;
    logic [STRB_W-1:0] s;
    x = u_model.word_at(bank, 100 % ROWS + round);
    for (int b = 0; b < STRB_W; b++) s[b] = $urandom_range(1);
    s[1] = 1'b1;
    s[0] = 1'b0;
    // contention: the other ports load the bank, half the rounds with partial writes
    for (int p = 1; p < PORTS; p++) begin
      for (int k = 0; k < 10; k++) begin
        longint o;
        o = u_model.word_at(bank, (200 + 16 * p + k) % ROWS);
        if (round % 2) write_partial(p, 3, o, rand_data(), s);
        else begin
          read_word(p, 3, o);
          write_word(p, 4, o, rand_data());
        end
      end
    end
    if (round % 4 < 2) begin
      write_word(0, 2, x, rand_data());
      write_partial(0, 2, x, rand_data(), s);
    end else begin
      write_partial(0, 2, x, rand_data(), s);
      write_word(0, 2, x, rand_data());
    end
    quiesce();
    read_word(0, 2, x);
    if (PORTS > 1) read_word(1, 2, x);
    quiesce();
  end
  check_log();
  summary = "same-id full-then-partial and partial-then-full to one word under contention";
endtask

// a stream of partial writes to one word does not hold off reads of it from another port
task automatic t_partial_stream();
  longint              x;
  int                  worst;
  int                  reads;
  logic   [STRB_W-1:0] s;
  start_all();
  x = u_model.word_at(7 % BANKS, 9);
  for (int b = 0; b < STRB_W; b++) s[b] = (b % 2 == 0);
  worst = 0;
  reads = 0;
  fork
    begin
      for (int i = 0; i < 400; i++) begin
        while (pending(0) > 12) @(posedge clk);
        write_partial(0, i % 4, x, rand_data(), s);
      end
    end
    begin
      repeat (50) @(posedge clk);
      for (int k = 0; k < 12; k++) begin
        longint t0;
        int     done0;
        done0 = c_rlast_done[PORTS-1];
        t0 = cycle;
        read_word(PORTS - 1, 1, x);
        while (c_rlast_done[PORTS-1] == done0 && cycle - t0 < 5000) @(posedge clk);
        if (c_rlast_done[PORTS-1] == done0)
          `SK_ERR(("partial stream: read of word 0x%0h not served in 5000 cycles", x));
        if (cycle - t0 > worst) worst = int'(cycle - t0);
        reads++;
        repeat ($urandom_range(30)) @(posedge clk);
      end
    end
  join
  quiesce();
  check_log();
  summary = $sformatf("%0d reads of a word under a stream of partial writes, worst %0d cycles",
                      reads, worst);
endtask

// cycles from the aw handshake of a lone partial write to its b
task automatic measure_partial(input int p, input longint w, input logic [STRB_W-1:0] s,
                               output int lat);
  longint t0;
  int     b0;
  b0 = c_b_done[p];
  t0 = -1;
  write_partial(p, 0, w, rand_data(), s);
  while (c_b_done[p] == b0 && (t0 < 0 || cycle - t0 < 2000)) begin
    @(posedge clk);
    if (t0 < 0 && s_axi_awvalid[p] && s_axi_awready[p]) t0 = cycle;
  end
  lat = int'(cycle - t0);
  quiesce();
endtask

// ordering-model counterexample: a stream of partial writes relocks a word while a read of it
// from another port waits; the word may be locked at most once more before the read
task automatic t_model_starve();
  longint              x;
  int                  lock_lat;
  int                  bound;
  int                  worst;
  logic   [STRB_W-1:0] s;
  start_all();
  set_backpressure(100, 100, 100);
  x = u_model.word_at(4 % BANKS, 21);
  for (int b = 0; b < STRB_W; b++) s[b] = (b < 4);
  measure_partial(0, x, s, lock_lat);
  // the lock the read finds, one more, then the read's own path
  bound = 2 * lock_lat + LAT_CLEAN_MAX + 8;
  worst = 0;
  fork
    begin
      for (int i = 0; i < 300; i++) begin
        while (pending(0) > 10) @(posedge clk);
        write_partial(0, 1, x, rand_data(), s);
      end
    end
    begin
      repeat (40) @(posedge clk);
      for (int k = 0; k < 16; k++) begin
        longint t0;
        longint t1;
        t0 = -1;
        t1 = -1;
        read_word(PORTS - 1, 2, x);
        while (t1 < 0 && (t0 < 0 || cycle - t0 < 5000)) begin
          @(posedge clk);
          if (t0 < 0 && s_axi_arvalid[PORTS-1] && s_axi_arready[PORTS-1]) t0 = cycle;
          if (t0 >= 0 && s_axi_rvalid[PORTS-1]) t1 = cycle;
        end
        if (t1 < 0 || t1 - t0 > bound)
          `SK_ERR(
              ("model_starve: read %0d of word 0x%0h took %0d cycles, bound %0d (two locks of %0d and a read)",
                   k, x, (t1 < 0) ? 5000 : t1 - t0, bound, lock_lat));
        if (t1 >= 0 && t1 - t0 > worst) worst = int'(t1 - t0);
        repeat ($urandom_range(20)) @(posedge clk);
      end
    end
  join
  quiesce();
  check_log();
  summary = $sformatf(
      "reads under a partial-write stream: worst %0d cycles, bound %0d (lock %0d)",
      worst,
      bound,
      lock_lat
  );
endtask

// ordering-model counterexample of design-review fix 1: same-id full and partial writes to one
// word while its bank is busy or the hazard table is full
task automatic t_model_fix1();
  int bank;
  start_all();
  bank = 9 % BANKS;
  for (int round = 0; round < 32; round++) begin
    longint x;
    logic [STRB_W-1:0] s;
    int gap;
    x = u_model.word_at(bank, 30 + round);
    for (int b = 0; b < STRB_W; b++) s[b] = $urandom_range(1);
    s[2] = 1'b1;
    s[3] = 1'b0;
    for (int p = 1; p < PORTS; p++) begin
      for (int k = 0; k < 6; k++) begin
        longint o;
        o = u_model.word_at(bank, (100 + 8 * p + k) % ROWS);
        case ((round + p) % 3)
          0: read_word(p, 1, o);
          1: write_partial(p, 1, o, rand_data(), s);
          default: write_word(p, 1, o, rand_data());
        endcase
      end
    end
    gap = $urandom_range(3);
    if (round % 2 == 0) begin
      write_word(0, 5, x, rand_data());
      repeat (gap) @(posedge clk);
      write_partial(0, 5, x, rand_data(), s);
    end else begin
      write_partial(0, 5, x, rand_data(), s);
      repeat (gap) @(posedge clk);
      write_word(0, 5, x, rand_data());
    end
    quiesce();
    read_word(PORTS - 1, 2, x);
    quiesce();
  end
  check_log();
  summary = "32 same-id full and partial write pairs to one word under bank contention";
endtask

// every read beat of the port accepted at its bank
function automatic bit reads_at_banks(input int p);
  for (int j = 0; j < u_model.inj_ra[p].size(); j++) if (u_model.inj_ra[p][j].acc < 0) return 0;
  return 1;
endfunction

// A read decoded before a partial write's read-modify-write of its word, its R held until the
// write's B: the old data, the B meanwhile, then the merged word. The write comes from the same
// port (variant 0) or another (1), or the read is a burst over the word (2).
task automatic t_rmw_held_read(input int variant);
  int rounds;
  int held_cycles;
  rounds = 8;
  held_cycles = 0;
  start_all();
  for (int i = 0; i < rounds; i++) begin
    int                p;
    int                q;
    int                len;
    int                n;
    int                b0;
    int                r0;
    longint            w;
    longint            first;
    logic [DATA_W-1:0] old     [4];
    logic [DATA_W-1:0] nd;
    logic [DATA_W-1:0] merged;
    logic [STRB_W-1:0] s;
    logic [DATA_W-1:0] seen    [$];
    logic [       1:0] seen_rsp[$];
    p = i % PORTS;
    q = (variant == 1) ? (p + 1) % PORTS : p;
    len = (variant == 2) ? 3 : 0;

    // the burst runs from the word before to two words after, inside one 4 KiB page
    w = longint'($urandom_range(NWORDS / (4096 / STRB_W) - 1)) * (4096 / STRB_W) + 1 +
        $urandom_range(4096 / STRB_W - 4);
    first = (variant == 2) ? w - 1 : w;
    for (int k = 0; k <= len; k++) begin
      old[k] = rand_data();
      write_word(p, 1, first + k, old[k]);
    end
    quiesce();
    s = '0;
    while (s == '0 || s == '1) for (int b = 0; b < STRB_W; b++) s[b] = $urandom_range(1);
    nd = rand_data();
    merged = old[w-first];
    for (int b = 0; b < STRB_W; b++) if (s[b]) merged[b*8+:8] = nd[b*8+:8];

    // every beat read at its bank and decoded, the first one waiting in R
    k_rready_pct[p] = 0;
    r0 = c_r_done[p];
    axi_read(p, 2, byte_of(first), len, MAX_SIZE, B_INCR);
    n = 0;
    while ((c_ar_done[p] != c_ar_pushed[p] || !reads_at_banks(p)) && n < 1000) begin
      @(posedge clk);
      n++;
    end
    repeat (30) @(posedge clk);
    n_checks++;
    if (!reads_at_banks(p) || s_axi_rvalid[p] !== 1'b1 || c_r_done[p] != r0) begin
      `SK_ERR(("rmw_held_read: port %0d read of word 0x%0h not performed and held in R after %0d cycles",
               p, w, n + 30));
      k_rready_pct[p] = 100;
      quiesce();
      continue;
    end

    // the partial write and its B while R is held
    b0 = c_b_done[q];
    write_partial(q, 3, w, nd, s);
    n = 0;
    while (c_b_done[q] == b0 && n < 4000) begin
      @(posedge clk);
      n++;
    end
    held_cycles += n;
    n_checks++;
    if (c_b_done[q] == b0)
      `SK_ERR(("rmw_held_read: port %0d partial write of word 0x%0h had no B after %0d cycles while port %0d held R",
               q, w, n, p));
    n_checks++;
    if (c_r_done[p] != r0 || s_axi_rvalid[p] !== 1'b1)
      `SK_ERR(("rmw_held_read: port %0d R beat left or dropped while RREADY was low", p));

    // R released: the held beats carry the words as they were before the write
    repeat (5) @(posedge clk);
    k_rready_pct[p] = 100;
    n = 0;
    while (seen.size() <= len && n < 2000) begin
      @(negedge clk);
      if (s_axi_rvalid[p] === 1'b1 && s_axi_rready[p] === 1'b1) begin
        seen.push_back(s_axi_rdata[p*DATA_W+:DATA_W]);
        seen_rsp.push_back(s_axi_rresp[p*2+:2]);
      end
      n++;
    end
    quiesce();
    n_checks++;
    if (seen.size() != len + 1)
      `SK_ERR(("rmw_held_read: port %0d returned %0d beats of the held read, expected %0d", p,
               seen.size(), len + 1));
    foreach (seen[k])
    if (seen[k] !== old[k] || seen_rsp[k] !== 2'b00)
      `SK_ERR(("rmw_held_read: port %0d held beat %0d (word 0x%0h) resp %0d data %h, expected OKAY with the data before the partial write %h",
               p, k, first + k, seen_rsp[k], seen[k], old[k]));

    // reads after the B
    read_one(p, w);
    n_checks++;
    if (u_model.inj_rx_data[p] !== merged || u_model.inj_rx_resp[p] !== 2'b00)
      `SK_ERR(("rmw_held_read: port %0d read of word 0x%0h after the B returned %h, expected the merged word %h",
               p, w, u_model.inj_rx_data[p], merged));
    if (q != p) begin
      read_one(q, w);
      n_checks++;
      if (u_model.inj_rx_data[q] !== merged || u_model.inj_rx_resp[q] !== 2'b00)
        `SK_ERR(("rmw_held_read: port %0d read of word 0x%0h after the B returned %h, expected the merged word %h",
                 q, w, u_model.inj_rx_data[q], merged));
    end
  end
  check_log();
  summary = $sformatf("%0d reads held in R across a partial write of %s, %s; B after %0d cycles on average",
                      rounds, (variant == 1) ? "another port" : "the same port",
                      (variant == 2) ? "4-beat bursts over the word" : "single beats",
                      held_cycles / rounds);
endtask

task automatic t_dispatch_order(input string name, inout bit found);
  case (name)
    "rmw_random": t_shared_partial();
    "read_after_b": t_read_after_b();
    "rmw_full_table": t_rmw_full_table();
    "rmw_same_id_order": t_same_id_order();
    "rmw_starve": t_partial_stream();
    "model_starve": t_model_starve();
    "model_fix1": t_model_fix1();
    "rmw_held_read": t_rmw_held_read(0);
    "rmw_held_read_port": t_rmw_held_read(1);
    "rmw_held_read_burst": t_rmw_held_read(2);
    default: return;
  endcase
  found = 1;
endtask

endclass
