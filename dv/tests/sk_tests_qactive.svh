// qactive and the deny rule with accepted bursts still queued

// A retained bank holds every access to it in the port windows, so single-word accesses to it
// fill the window and stop the stream behind it; the AR or AW queue then fills from the port.
localparam int QA_QUEUE = 16;

int qa_cap;

class sk_tests_qactive extends sk_tb_steps;

// bursts accepted on the stream of port p: reads or writes
function automatic int qa_done(input int p, input bit wr);
  return wr ? c_aw_done[p] : c_ar_done[p];
endfunction

// one single-word access to bank c, n-th of its kind
function automatic void qa_filler(input int p, input bit wr, input int c, input int n);
  longint w;
  w = u_model.word_at(c, (3 * n + 1) % ROWS);
  if (wr) write_word(p, n % 16, w, rand_data());
  else read_word(p, n % 16, w);
endfunction

// wait until the stream stops accepting, return the count
task automatic qa_settle(input int p, input bit wr, output int n);
  int same;
  int last;
  last = -1;
  same = 0;
  while (same < 64) begin
    @(posedge clk);
    if (qa_done(p, wr) == last) same++;
    else same = 0;
    last = qa_done(p, wr);
  end
  n = last;
endtask

// the exit scrub pass of a retained bank, with the model told
task automatic qa_exit(input int b);
  u_model.bank_run_known = 0;
  u_model.bank_pass(b, 0, 12 * ROWS + 2000);
  q_request_run(b, 12 * ROWS + 2000);
endtask

// retention of bank b asked with its accesses held in a queue: deny expected when they touch it
task automatic qa_ask(input int b, input bit expect_deny, input string what, inout int misses);
  bit acc;
  bit den;
  bit miss;
  miss = 0;
  n_checks += 2;
  if (q_active[b] !== expect_deny) begin
    `SK_ERR(("qactive: %s: QACTIVE of bank %0d is %b, expected %b", what, b, q_active[b],
             expect_deny));
    miss = 1;
  end
  u_model.bank_run_known = 0;
  q_request_stop(b, acc, den);
  if (den !== expect_deny || acc !== !expect_deny) begin
    `SK_ERR(("qactive: %s: retention of bank %0d accepted %0d denied %0d, expected %s", what, b,
             acc, den, expect_deny ? "a deny" : "an accept"));
    miss = 1;
  end
  misses += miss;
  if (acc) qa_exit(b);
  else q_request_run(b);
endtask

// accesses of port p held behind retained bank c until the stream stops: the stream's capacity
task automatic qa_calibrate(input int p, input bit wr, input int c);
  int base;
  retain_bank(c);
  base = qa_done(p, wr);
  for (int n = 0; n < 8 * QA_QUEUE; n++) qa_filler(p, wr, c, n);
  qa_settle(p, wr, qa_cap);
  qa_cap -= base;
  if (qa_cap >= 8 * QA_QUEUE)
    `SK_ERR(("qactive: the %s stream took all %0d bursts for retained bank %0d", wr ? "write" :
             "read", qa_cap, c));
  $display("qactive: %s stream of port %0d holds %0d single-word bursts behind retained bank %0d",
           wr ? "write" : "read", p, qa_cap, c);
  n_checks++;
  if (qa_cap < QA_QUEUE + 1)
    `SK_ERR(("qactive: the %s stream took %0d bursts, fewer than its %0d-entry queue and one access",
             wr ? "write" : "read", qa_cap, QA_QUEUE));
  qa_exit(c);
  quiesce(20000);
  wait_running(all_banks(), 12 * ROWS + 400);
endtask

// a burst for bank b (or not touching b when other is set) at queue position pos (0 the head)
function automatic void qa_target(input int p, input bit wr, input int b, input int c,
                                  input int pos, input bit other, output logic [31:0] banks);
  longint  start;
  int      len;
  int      shape;
  int      btype;
  data_q_t dq;
  strb_q_t sq;
  shape = pos % 6;
  len   = 0;
  btype = B_INCR;
  if (other) begin
    // the bank after b and c, one word or four that skip b
    int d;
    d = (b + 1) % BANKS;
    if (d == c) d = (d + 1) % BANKS;
    start = byte_of(u_model.word_at(d, 40 + pos));
    if (shape == 1) begin
      longint w;
      w = longint'(2 + pos) * BANKS;
      while (u_model.burst_banks(byte_of(w), 3, MAX_SIZE, B_INCR) & (32'h1 << b)) w += 4;
      start = byte_of(w);
      len   = 3;
    end
  end else begin
    case (shape)
      // one word of b
      0: start = byte_of(u_model.word_at(b, 40 + pos));
      // four words, b the last
      1: begin
        longint w;
        int     row;
        row = 40 + pos;
        while (u_model.word_at(b, row) % BANKS < 3) row++;
        w = u_model.word_at(b, row);
        start = byte_of(w - 3);
        len   = 3;
      end
      // sixteen words from a run start, every bank once
      2: begin
        start = byte_of(longint'(3 + pos) * BANKS);
        len   = 15;
      end
      // one word of b, a partial write for the write stream
      3: start = byte_of(u_model.word_at(b, 60 + pos));
      // four-beat wrap from the second word of its container, b the first word and last beat
      4: begin
        int row;
        row = 40 + pos;
        while (u_model.word_at(b, row) % 4 != 0) row++;
        start = byte_of(u_model.word_at(b, row) + 1);
        len   = 3;
        btype = B_WRAP;
      end
      // four fixed beats on one word of b
      default: begin
        start = byte_of(u_model.word_at(b, 80 + pos));
        len   = 3;
        btype = B_FIXED;
      end
    endcase
  end
  banks = u_model.burst_banks(start, len, MAX_SIZE, btype);
  if (wr) begin
    for (int n = 0; n <= len; n++) begin
      logic [STRB_W-1:0] s;
      s = '1;
      if (shape == 3 && !other) s = {{(STRB_W - 4) {1'b0}}, 4'h9};
      dq.push_back(rand_data());
      sq.push_back(s);
    end
    axi_write(p, 20 + pos % 8, start, len, MAX_SIZE, btype, 0, dq, sq);
  end else begin
    axi_read(p, 20 + pos % 8, start, len, MAX_SIZE, btype);
  end
endfunction

// a burst accepted into each queue position, held there by the retained bank ahead of it
task automatic qa_queue_case(input int p, input bit wr, input int b, input int c, input int pos,
                             input bit other, inout int misses);
  int          n;
  int          base;
  logic [31:0] banks;
  string       what;
  retain_bank(c);
  base = qa_done(p, wr);
  n = 0;
  for (int k = 0; k < qa_cap - QA_QUEUE + pos; k++) qa_filler(p, wr, c, n++);
  qa_target(p, wr, b, c, pos, other, banks);
  for (int k = pos + 1; k < QA_QUEUE; k++) qa_filler(p, wr, c, n++);
  // one more that must stay at the port, so the queue is known full
  qa_filler(p, wr, c, n++);
  qa_settle(p, wr, n);
  n -= base;
  what = $sformatf("%s burst %s bank %0d (banks 0x%0h, shape %0d) at %s queue position %0d",
                   wr ? "write" : "read", other ? "not touching" : "touching", b, banks, pos % 6,
                   wr ? "AW" : "AR", pos);
  n_checks++;
  if (banks[b] === other)
    `SK_ERR(("qactive: %s: the test made a wrong burst", what));
  if (n != qa_cap)
    `SK_ERR(("qactive: %s: the stream took %0d bursts, %0d when calibrated, so the position is not known",
             what, n, qa_cap));
  qa_ask(b, !other, what, misses);
  qa_exit(c);
  quiesce(20000);
  wait_running(all_banks(), 12 * ROWS + 400);
endtask

// every AR or AW queue position, touching the requested bank and then not
task automatic t_qa_queue(input bit wr);
  int b;
  int c;
  int p;
  int misses;
  int other_misses;
  start_all();
  apb_wr(REG_EXIT_MODE, 32'h0);
  b = 9 % BANKS;
  c = 2 % BANKS;
  p = 1 % PORTS;
  misses = 0;
  other_misses = 0;
  qa_calibrate(p, wr, c);
  for (int pos = 0; pos < QA_QUEUE; pos++) qa_queue_case(p, wr, b, c, pos, 0, misses);
  for (int pos = 0; pos < QA_QUEUE; pos += 5) qa_queue_case(p, wr, b, c, pos, 1, other_misses);
  $display("qactive: %0d of %0d %s queue positions holding a burst for the bank missed QACTIVE or the deny; %0d of 4 with bursts for other banks missed",
           misses, QA_QUEUE, wr ? "AW" : "AR", other_misses);
  check_log();
  summary = $sformatf(
      "retention asked with a burst touching the bank at each of the %0d %s queue positions: %0d misses; with bursts for other banks: %0d misses",
      QA_QUEUE,
      wr ? "AW" : "AR",
      misses,
      other_misses
  );
endtask

// a write burst whose AW is taken while its W beats are withheld
task automatic qa_wait_w_case(input int b, input int mode, inout int misses);
  int          p;
  int          len;
  int          given;
  longint      start;
  logic [31:0] banks;
  data_q_t     dq;
  strb_q_t     sq;
  data_q_t     no_data;
  strb_q_t     no_strb;
  wbeat_t      beat;
  string       what;
  bit          touch;
  int          aw0;
  int          w0;
  p = (2 + mode) % PORTS;
  case (mode)
    // one word of b, no beat
    0: begin
      start = byte_of(u_model.word_at(b, 70));
      len   = 0;
      given = 0;
    end
    // sixteen words with b at beat 12, beats 0 to 7 given
    1: begin
      longint w;
      w = longint'(5) * BANKS;
      while (u_model.bank_of(w + 12) != b) w += BANKS;
      start = byte_of(w);
      len   = 15;
      given = 8;
    end
    // sixteen words with b at beat 3, beats 0 to 7 given: the range counts whole
    3: begin
      longint w;
      w = longint'(9) * BANKS;
      while (u_model.bank_of(w + 3) != b) w += BANKS;
      start = byte_of(w);
      len   = 15;
      given = 8;
    end
    // a burst that starts outside the cube, no beat
    4: begin
      start = CUBE_BYTES + byte_of(longint'(BANKS));
      len   = 3;
      given = 0;
    end
    // four words that skip b, no beat
    default: begin
      longint w;
      w = longint'(7) * BANKS;
      while (u_model.burst_banks(byte_of(w), 3, MAX_SIZE, B_INCR) & (32'h1 << b)) w += 4;
      start = byte_of(w);
      len   = 3;
      given = 0;
    end
  endcase
  banks = (start < CUBE_BYTES) ? u_model.burst_banks(start, len, MAX_SIZE, B_INCR) : '0;
  touch = banks[b];
  for (int n = 0; n <= len; n++) begin
    dq.push_back(rand_data());
    sq.push_back('1);
  end
  // the aw alone, then the beats given now
  aw0 = c_aw_done[p];
  w0  = c_w_done[p];
  axi_write(p, 30 + mode, start, len, MAX_SIZE, B_INCR, 0, no_data, no_strb);
  for (int n = 0; n < given; n++) begin
    beat.data = dq[n];
    beat.strb = sq[n];
    beat.last = 1'b0;
    q_w[p].push_back(beat);
  end
  while (c_aw_done[p] == aw0 || c_w_done[p] < w0 + given) @(posedge clk);
  repeat (40) @(posedge clk);
  what = $sformatf("write burst at 0x%0h of %0d beats (banks 0x%0h) with %0d of its W beats given, %s bank %0d",
                   start, len + 1, banks, given, touch ? "touching" : "not touching", b);
  qa_ask(b, touch, what, misses);
  for (int n = given; n <= len; n++) begin
    beat.data = dq[n];
    beat.strb = sq[n];
    beat.last = (n == len);
    q_w[p].push_back(beat);
  end
  quiesce(20000);
  wait_running(all_banks(), 12 * ROWS + 400);
endtask

task automatic t_qa_wait_w();
  int b;
  int misses;
  start_all();
  apb_wr(REG_EXIT_MODE, 32'h0);
  b = 12 % BANKS;
  misses = 0;
  for (int mode = 0; mode < 5; mode++) qa_wait_w_case(b, mode, misses);
  check_log();
  summary = $sformatf(
      "retention asked while write bursts wait for W beats (for the bank with no beat given, with half given before and after its word, for other banks, outside the cube): %0d of 5 missed",
      misses);
endtask

task automatic t_dispatch_qactive(input string name, inout bit found);
  found = 1;
  case (name)
    "qactive_ar_queue": t_qa_queue(0);
    "qactive_aw_queue": t_qa_queue(1);
    "qactive_w_wait": t_qa_wait_w();
    default: found = 0;
  endcase
endtask

endclass
