// the read-modify-write intake's bound on a waiting patrol write-back or stored fault

localparam logic [11:0] IT_INJ_KEY = 12'h080;
localparam logic [11:0] IT_INJ_CTRL = 12'h084;
localparam logic [11:0] IT_INJ_MATCH = 12'h088;
localparam logic [11:0] IT_INJ_MATCH_MASK = 12'h08c;
localparam logic [11:0] IT_INJ_NTH = 12'h090;
localparam logic [11:0] IT_INJ_MASK0 = 12'h0a0;

// a waiting source sees its word locked by other requests at most this often
localparam int IT_LOCK_BOUND = PORTS + 3;

class sk_tests_intake extends sk_tb_steps;

// offers of word x by one intake source, the word locks each met, and the worst
int     it_offers;
int     it_waits;
int     it_worst;
bit     it_open;
int     it_locks;
bit     it_stop;

// One intake source's offers of word x, sampled at the intake inside the engine in the middle of
// each cycle. An offer not taken in its first cycle counts the lock it found, and then every
// allocation of x to another source while it is offered.
task automatic it_watch(input bit scrub, input longint x);
  logic             valid;
  logic             ready;
  logic [WORD_W-1:0] word;
  it_offers = 0;
  it_waits  = 0;
  it_worst  = 0;
  it_open   = 1'b0;
  while (!it_stop) begin
    @(negedge clk);
    valid = scrub ? u_dut.u_rmw.in_scrub_valid : u_dut.u_rmw.in_inj_valid;
    ready = scrub ? u_dut.u_rmw.in_scrub_ready : u_dut.u_rmw.in_inj_ready;
    word  = scrub ? u_dut.u_rmw.in_scrub_word : u_dut.u_rmw.in_inj_word;
    if (!valid || word != WORD_W'(x)) begin
      it_open = 1'b0;
      continue;
    end
    if (!it_open) begin
      it_open  = 1'b1;
      it_locks = ready ? 0 : 1;
      it_offers++;
    end
    if (u_dut.u_rmw.alloc_fire && !ready && u_dut.u_rmw.alloc_word == word) it_locks++;
    if (ready) begin
      it_open = 1'b0;
      if (it_locks > 0) it_waits++;
      if (it_locks > it_worst) it_worst = it_locks;
      n_checks++;
      if (it_locks > IT_LOCK_BOUND)
        `SK_ERR(("intake: offer of word 0x%0h met %0d locks of it, bound %0d", x, it_locks,
                 IT_LOCK_BOUND));
    end
  end
  if (it_open && it_locks > IT_LOCK_BOUND)
    `SK_ERR(("intake: offer of word 0x%0h still open after %0d locks of it, bound %0d", x, it_locks,
             IT_LOCK_BOUND));
endtask

// The last port relocks word x with partial writes at every release, and the other ports keep
// the intake busy with partial writes to other words of the same bank. The round-robin pointer
// then sits below the last port at most releases, which hands x back to it.
task automatic it_relock(input longint x, input int n);
  fork
    begin
      for (int i = 0; i < n; i++) begin
        logic [STRB_W-1:0] s;
        while (pending(PORTS - 1) > 12) @(posedge clk);
        s = '0;
        s[i%STRB_W] = 1'b1;
        s[(i*7+3)%STRB_W] = 1'b1;
        write_partial(PORTS - 1, i % 4, x, rand_data(), s);
      end
    end
    begin
      for (int i = 0; i < n && PORTS > 1; i++) begin
        int                p;
        logic [STRB_W-1:0] s;
        p = i % (PORTS - 1);
        while (pending(p) > 12) @(posedge clk);
        s = '0;
        s[(i*5)%STRB_W] = 1'b1;
        write_partial(p, i % 4, u_model.word_at(u_model.bank_of(x), 1 + i % 6), rand_data(), s);
      end
    end
  join
endtask

function automatic string it_figures(input string what);
  return $sformatf("%s: %0d offers of the word, %0d waited, worst %0d locks (bound %0d)", what,
                   it_offers, it_waits, it_worst, IT_LOCK_BOUND);
endfunction

// (a) a stuck data bit makes every patrol visit of x write back a corrected word
task automatic t_intake_patrol();
  longint x;
  start_all();
  x = u_model.word_at(5 % BANKS, 9);
  stick_data_bit(x, 37);
  it_stop = 1'b0;
  fork
    it_watch(1'b1, x);
    begin
      scrub_start(1);
      it_relock(x, 3000);
      scrub_stop();
      quiesce();
      it_stop = 1'b1;
    end
  join
  unstick_all();
  write_word(0, 1, x, rand_data());
  quiesce();
  read_word(0, 2, x);
  quiesce();
  check_log();
  if (it_offers == 0) `SK_ERR(("intake_patrol: the patrol never wrote back word 0x%0h", x));
  summary = it_figures("patrol write-back under a relocking port");
endtask

// (b) a stored fault on x with a single-bit mask, armed for every read of x by port 0, which
// reads x now and then while the last port relocks it
task automatic t_intake_fault();
  longint x;
  inj_strap = 1'b1;
  start_all();
  x = u_model.word_at(6 % BANKS, 11);
  apb_wr(IT_INJ_KEY, 32'h494E4A31);
  apb_wr(IT_INJ_KEY, 32'h494E4A32);
  for (int k = 0; k < 9; k++) apb_wr(IT_INJ_MASK0 + 4 * k, (k == 0) ? 32'h0000_0010 : 32'h0);
  apb_wr(IT_INJ_MATCH, 32'(u_model.fold_of(x)));
  apb_wr(IT_INJ_MATCH_MASK, 32'(WORD_W'('1)));
  apb_wr(IT_INJ_NTH, 1);
  // stored kind, every access, mask registers, port 0
  apb_wr(IT_INJ_CTRL, 32'h0001_0004);
  apb_wr(IT_INJ_CTRL, 32'h8001_0004);
  repeat (60) @(posedge clk);
  it_stop = 1'b0;
  fork
    it_watch(1'b0, x);
    begin
      fork
        it_relock(x, 1500);
        for (int i = 0; i < 150; i++) begin
          repeat (150) @(posedge clk);
          while (pending(0) > 12) @(posedge clk);
          read_word(0, 5, x);
        end
      join
      quiesce();
      apb_wr(IT_INJ_CTRL, 32'h0);
      quiesce();
      it_stop = 1'b1;
    end
  join
  write_word(0, 1, x, rand_data());
  quiesce();
  read_word(0, 2, x);
  quiesce();
  check_log();
  if (it_offers == 0) `SK_ERR(("intake_fault: no stored fault was offered on word 0x%0h", x));
  summary = it_figures("stored fault under a relocking port");
endtask

task automatic t_dispatch_intake(input string name, inout bit found);
  found = 1;
  case (name)
    "intake_patrol": t_intake_patrol();
    "intake_fault": t_intake_fault();
    default: found = 0;
  endcase
endtask

endclass
