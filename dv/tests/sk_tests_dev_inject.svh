// injection unit bring-up: lock, read-return, stored and address faults, position draws

localparam logic [11:0] IJD_KEY = 12'h080;
localparam logic [11:0] IJD_CTRL = 12'h084;
localparam logic [11:0] IJD_MATCH = 12'h088;
localparam logic [11:0] IJD_MATCH_MASK = 12'h08c;
localparam logic [11:0] IJD_NTH = 12'h090;
localparam logic [11:0] IJD_SEED = 12'h094;
localparam logic [11:0] IJD_ROW_FLIP = 12'h098;
localparam logic [11:0] IJD_FOLD_FLIP = 12'h09c;
localparam logic [11:0] IJD_MASK0 = 12'h0a0;
localparam logic [11:0] IJD_STATUS = 12'h0c4;
localparam logic [11:0] IJD_FIRED = 12'h0c8;
localparam logic [11:0] IJD_LAST = 12'h0cc;
localparam logic [31:0] IJD_KEY1 = 32'h494E4A31;
localparam logic [31:0] IJD_KEY2 = 32'h494E4A32;
localparam int IJD_MASK_N = 9;
localparam int IJD_FOLD_W = WORD_W;
localparam logic [31:0] IJD_FOLD_ALL = (32'h1 << IJD_FOLD_W) - 1;
localparam int IJD_KIND_STORED = 0;
localparam int IJD_KIND_RETURN = 1;
localparam int IJD_KIND_ADDR = 2;
localparam int IJD_KIND_NONE = 3;

class sk_tests_dev_inject extends sk_tb_steps;

function automatic logic [31:0] dinj_ctrl(input int kind, input int ports, input bit arm,
                                          input bit every = 0, input bit lfsr = 0,
                                          input int nbits = 0, input int region = 0);
  return {arm, 11'h0, 4'(ports), 5'h0, 3'(region), 1'b0, 3'(nbits), lfsr, every, 2'(kind)};
endfunction

// write and check the response
task automatic dinj_wr(input logic [11:0] a, input logic [31:0] d, input bit exp_err,
                       input logic [3:0] strb = 4'hf, input logic [2:0] prot = 3'b001);
  apb_wr(a, d, strb, prot);
  n_checks++;
  if (apb_q_err !== exp_err)
    `SK_ERR(
        ("inject: write 0x%03h data 0x%08h strb %b prot %b pslverr %0d, expected %0d", a, d,
             strb, prot, apb_q_err, exp_err));
endtask

task automatic dinj_expect(input logic [11:0] a, input logic [31:0] exp, input string what);
  logic [31:0] v;
  apb_rd(a, v);
  n_checks++;
  if (apb_q_err !== 1'b0) `SK_ERR(("inject: read 0x%03h (%s) refused", a, what));
  if (v !== exp) `SK_ERR(("inject: %s read 0x%08h, expected 0x%08h", what, v, exp));
endtask

// strap through its synchronizer
task automatic dinj_strap(input bit v);
  @(negedge clk) inj_strap = v;
  repeat (6) @(posedge clk);
endtask

task automatic dinj_unlock();
  dinj_wr(IJD_KEY, IJD_KEY1, 0);
  dinj_wr(IJD_KEY, IJD_KEY2, 0);
  dinj_expect(IJD_KEY, 32'h3, "INJ_KEY after the unlock sequence");
endtask

// stored mask with the given logical stored bits
task automatic dinj_mask(input int bits[$]);
  logic [IJD_MASK_N*32-1:0] m;
  m = '0;
  foreach (bits[i]) m[bits[i]] = 1'b1;
  for (int k = 0; k < IJD_MASK_N; k++) dinj_wr(IJD_MASK0 + 12'(4 * k), m[k*32+:32], 0);
endtask

// target one word, every fold bit compared
task automatic dinj_target(input longint w);
  dinj_wr(IJD_MATCH, 32'(u_model.fold_of(w)), 0);
  dinj_wr(IJD_MATCH_MASK, IJD_FOLD_ALL, 0);
endtask

task automatic dinj_wait_fired(input int n, input int limit = 2000);
  logic [31:0] v;
  longint t0;
  t0 = cycle;
  do apb_rd(IJD_FIRED, v); while (v < n && cycle - t0 < limit);
  n_checks++;
  if (v != n) `SK_ERR(("inject: INJ_FIRED %0d, expected %0d", v, n));
endtask

// the stored word in logical order, from the macro
task automatic dinj_peek(input longint w, output logic [STORED_W-1:0] lg);
  logic [STORED_W-1:0] ph;
  bd_peek(u_model.bank_of(w), u_model.row_of(w), ph);
  lg = phys_to_logical(ph);
endtask

// the lock: two-write unlock under the strap, what cancels it, what locks again
task automatic t_dinj_lock();
  logic [31:0] v;
  inj_strap = 1'b0;
  start_all();
  repeat (4) @(posedge clk);

  // reset values
  dinj_expect(IJD_KEY, 32'h0, "INJ_KEY at reset, strap low");
  dinj_expect(IJD_CTRL, 32'h0, "INJ_CTRL at reset");
  dinj_expect(IJD_MATCH, 32'h0, "INJ_MATCH at reset");
  dinj_expect(IJD_MATCH_MASK, 32'h0, "INJ_MATCH_MASK at reset");
  dinj_expect(IJD_NTH, 32'h0, "INJ_NTH at reset");
  dinj_expect(IJD_SEED, 32'h1, "INJ_SEED at reset");
  dinj_expect(IJD_ROW_FLIP, 32'h0, "INJ_ROW_FLIP at reset");
  dinj_expect(IJD_FOLD_FLIP, 32'h0, "INJ_FOLD_FLIP at reset");
  for (int k = 0; k < IJD_MASK_N; k++)
    dinj_expect(IJD_MASK0 + 12'(4 * k), 32'h0, "INJ_MASK at reset");
  dinj_expect(IJD_STATUS, 32'h0, "INJ_STATUS at reset");
  dinj_expect(IJD_FIRED, 32'h0, "INJ_FIRED at reset");
  dinj_expect(IJD_LAST, 32'h0, "INJ_LAST at reset");

  // strap low: the keys are taken without error and unlock nothing
  dinj_wr(IJD_KEY, IJD_KEY1, 0);
  dinj_wr(IJD_KEY, IJD_KEY2, 0);
  dinj_expect(IJD_KEY, 32'h0, "INJ_KEY after the keys with the strap low");
  dinj_wr(IJD_NTH, 32'h7, 1);

  // strap high, still locked: locked registers refused, key and read-only writes taken
  dinj_strap(1);
  dinj_expect(IJD_KEY, 32'h2, "INJ_KEY with the strap high");
  dinj_expect(IJD_STATUS, 32'h4, "INJ_STATUS with the strap high");
  dinj_wr(IJD_CTRL, dinj_ctrl(IJD_KIND_NONE, 1, 1), 1);
  for (int k = 0; k < IJD_MASK_N; k++) dinj_wr(IJD_MASK0 + 12'(4 * k), 32'hffffffff, 1);
  dinj_wr(IJD_FOLD_FLIP, 32'h1, 1);
  dinj_wr(IJD_STATUS, 32'hffffffff, 0);
  dinj_wr(IJD_FIRED, 32'hffffffff, 0);
  dinj_expect(IJD_CTRL, 32'h0, "INJ_CTRL after a refused write");
  dinj_expect(IJD_MASK0, 32'h0, "INJ_MASK0 after a refused write");
  dinj_expect(IJD_FIRED, 32'h0, "INJ_FIRED after a write to it");

  // unmapped offsets of the window
  apb_rd(12'h0d0, v);
  n_checks++;
  if (apb_q_err !== 1'b1) `SK_ERR(("inject: read of unmapped 0x0d0 not refused"));
  dinj_wr(12'h0fc, 32'h0, 1);

  // sequences that must not unlock
  dinj_wr(IJD_KEY, IJD_KEY2, 0);
  dinj_expect(IJD_KEY, 32'h2, "INJ_KEY after the second key alone");
  dinj_wr(IJD_KEY, IJD_KEY1, 0);
  dinj_wr(12'h000, 32'h0, 0);
  dinj_wr(IJD_KEY, IJD_KEY2, 0);
  dinj_expect(IJD_KEY, 32'h2, "INJ_KEY after a read-only write between the keys");
  dinj_wr(IJD_KEY, IJD_KEY1, 0);
  dinj_wr(IJD_NTH, 32'h3, 1);
  dinj_wr(IJD_KEY, IJD_KEY2, 0);
  dinj_expect(IJD_KEY, 32'h2, "INJ_KEY after a refused write between the keys");
  dinj_wr(IJD_KEY, IJD_KEY1, 0);
  dinj_wr(12'h0d4, 32'h0, 1);
  dinj_wr(IJD_KEY, IJD_KEY2, 0);
  dinj_expect(IJD_KEY, 32'h2, "INJ_KEY after an unmapped write between the keys");
  dinj_wr(IJD_KEY, IJD_KEY1, 0, 4'h7);
  dinj_wr(IJD_KEY, IJD_KEY2, 0);
  dinj_expect(IJD_KEY, 32'h2, "INJ_KEY after a first key without every strobe");
  dinj_wr(IJD_KEY, IJD_KEY1, 0);
  dinj_wr(IJD_KEY, IJD_KEY2, 0, 4'he);
  dinj_expect(IJD_KEY, 32'h2, "INJ_KEY after a second key without every strobe");
  dinj_wr(IJD_KEY, IJD_KEY1, 1, 4'hf, 3'b000);
  dinj_wr(IJD_KEY, IJD_KEY2, 1, 4'hf, 3'b000);
  dinj_expect(IJD_KEY, 32'h2, "INJ_KEY after unprivileged keys");
  dinj_wr(IJD_KEY, IJD_KEY1, 0);
  dinj_wr(IJD_KEY, IJD_KEY2, 1, 4'hf, 3'b000);
  dinj_wr(IJD_KEY, IJD_KEY2, 0);
  dinj_expect(IJD_KEY, 32'h2, "INJ_KEY after an unprivileged second key");

  // a repeated first key restarts the sequence
  dinj_wr(IJD_KEY, IJD_KEY1, 0);
  dinj_wr(IJD_KEY, IJD_KEY1, 0);
  dinj_wr(IJD_KEY, IJD_KEY2, 0);
  dinj_expect(IJD_KEY, 32'h3, "INJ_KEY after first, first, second key");
  dinj_expect(IJD_STATUS, 32'h6, "INJ_STATUS unlocked");

  // unlocked: registers written with strobes, reserved bits zero
  dinj_wr(IJD_NTH, 32'hffff_1234, 0);
  dinj_expect(IJD_NTH, 32'h0000_1234, "INJ_NTH");
  dinj_wr(IJD_NTH, 32'h0000_5600, 0, 4'h2);
  dinj_expect(IJD_NTH, 32'h0000_5634, "INJ_NTH after a byte write");
  dinj_wr(IJD_MASK0 + 12'(4 * (IJD_MASK_N - 1)), 32'hffffffff, 0);
  dinj_expect(IJD_MASK0 + 12'(4 * (IJD_MASK_N - 1)), 32'hffffffff >> (IJD_MASK_N * 32 - STORED_W),
              "INJ_MASK8 above the stored bits");
  dinj_wr(IJD_MATCH, 32'hffffffff, 0);
  dinj_expect(IJD_MATCH, IJD_FOLD_ALL, "INJ_MATCH");
  dinj_wr(IJD_ROW_FLIP, 32'hffffffff, 0);
  dinj_expect(IJD_ROW_FLIP, (32'h1 << ROW_W) - 1, "INJ_ROW_FLIP");
  dinj_wr(IJD_SEED, 32'h0001_beef, 0);
  dinj_expect(IJD_SEED, 32'h0000_beef, "INJ_SEED");
  dinj_wr(IJD_CTRL, 32'h7fff_ffff, 0);
  dinj_expect(IJD_CTRL, 32'h003f_077f, "INJ_CTRL fields");
  dinj_wr(IJD_CTRL, 32'h0, 0);
  dinj_wr(IJD_NTH, 32'h0, 0);
  dinj_wr(IJD_MATCH, 32'h0, 0);
  dinj_wr(IJD_ROW_FLIP, 32'h0, 0);
  dinj_wr(IJD_MASK0 + 12'(4 * (IJD_MASK_N - 1)), 32'h0, 0);

  // arm reads back; any key write locks and disarms
  dinj_wr(IJD_CTRL, dinj_ctrl(IJD_KIND_NONE, 1, 1), 0);
  dinj_expect(IJD_CTRL, dinj_ctrl(IJD_KIND_NONE, 1, 1), "INJ_CTRL armed");
  dinj_expect(IJD_STATUS, 32'h7, "INJ_STATUS armed");
  dinj_wr(IJD_KEY, 32'h0, 0);
  dinj_expect(IJD_KEY, 32'h2, "INJ_KEY after a key write while unlocked");
  dinj_expect(IJD_CTRL, dinj_ctrl(IJD_KIND_NONE, 1, 0), "INJ_CTRL after the lock");
  dinj_expect(IJD_STATUS, 32'h4, "INJ_STATUS after the lock");
  dinj_wr(IJD_NTH, 32'h9, 1);
  dinj_expect(IJD_NTH, 32'h0, "INJ_NTH after a refused write");

  // an unprivileged key write while unlocked is refused and does not lock
  dinj_unlock();
  dinj_wr(IJD_KEY, 32'h0, 1, 4'hf, 3'b000);
  dinj_expect(IJD_KEY, 32'h3, "INJ_KEY after an unprivileged key write");

  // the first key while unlocked locks and starts a new sequence
  dinj_wr(IJD_KEY, IJD_KEY1, 0);
  dinj_expect(IJD_KEY, 32'h2, "INJ_KEY after the first key while unlocked");
  dinj_wr(IJD_KEY, IJD_KEY2, 0);
  dinj_expect(IJD_KEY, 32'h3, "INJ_KEY after the second key");

  // the strap falling locks and disarms, rising again does not unlock
  dinj_wr(IJD_CTRL, dinj_ctrl(IJD_KIND_NONE, 1, 1), 0);
  dinj_strap(0);
  dinj_expect(IJD_KEY, 32'h0, "INJ_KEY after the strap fell");
  dinj_expect(IJD_STATUS, 32'h0, "INJ_STATUS after the strap fell");
  dinj_strap(1);
  dinj_expect(IJD_KEY, 32'h2, "INJ_KEY after the strap rose again");
  dinj_wr(IJD_CTRL, dinj_ctrl(IJD_KIND_NONE, 1, 1), 1);

  // reset locks
  dinj_unlock();
  start_all();
  repeat (4) @(posedge clk);
  dinj_expect(IJD_KEY, 32'h2, "INJ_KEY after reset");
  summary = "unlock, cancel and lock sequences of the injection unit over apb";
endtask

// one-shot read-return faults of one bit on every port: corrected, logged as source 8 + p
task automatic t_dinj_return();
  longint w;
  int     bit_i;
  int     bits  [$];
  int     fired;
  inj_strap = 1'b1;
  start_all();
  dinj_unlock();
  fired = 0;
  for (int p = 0; p < PORTS; p++) begin
    w = 37 + 101 * p;
    bit_i = (p % 2) ? DATA_W + p : 5 + 60 * p;
    write_word(p, 1, w, rand_data());
    quiesce();
    dinj_target(w);
    bits = '{bit_i};
    dinj_mask(bits);
    dinj_wr(IJD_FOLD_FLIP, 32'h0, 0);
    // another port's read does not match
    dinj_wr(IJD_CTRL, dinj_ctrl(IJD_KIND_RETURN, 1 << ((p + 1) % PORTS), 1), 0);
    if (PORTS > 1) begin
      read_one(p, w);
      dinj_expect(IJD_FIRED, 32'(fired), "INJ_FIRED after a read of an unselected port");
    end
    // the second matching read fires, with N = 2
    dinj_wr(IJD_NTH, 32'h2, 0);
    dinj_wr(IJD_CTRL, dinj_ctrl(IJD_KIND_RETURN, 1 << p, 1), 0);
    read_one(p, w);
    dinj_expect(IJD_FIRED, 32'(fired), "INJ_FIRED after the first matching read");
    read_one(p, w);
    fired++;
    dinj_expect(IJD_FIRED, 32'(fired), "INJ_FIRED after the fault");
    dinj_expect(IJD_LAST, {1'b1, 5'h0, 2'(IJD_KIND_RETURN), 24'(u_model.fold_of(w))}, "INJ_LAST");
    dinj_expect(IJD_CTRL, dinj_ctrl(IJD_KIND_RETURN, 1 << p, 0), "INJ_CTRL after a one-shot");
    check_log();
    // one-shot: the next read is clean
    read_one(p, w);
    dinj_expect(IJD_FIRED, 32'(fired), "INJ_FIRED after the one-shot");
    check_log();
    dinj_wr(IJD_NTH, 32'h0, 0);
  end
  summary = $sformatf("%0d one-shot read-return faults of one bit", fired);
endtask

// stored faults of two bits, triggered by a read and by a full write
task automatic t_dinj_stored();
  longint                w;
  int                    bits     [$];
  int                    fired;
  int                    p;
  int                    q;
  logic   [STORED_W-1:0] old_word;
  logic   [STORED_W-1:0] seen;
  logic   [STORED_W-1:0] m;
  inj_strap = 1'b1;
  start_all();
  dinj_unlock();
  fired = 0;
  for (int k = 0; k < 4; k++) begin
    p = k % PORTS;
    q = (k + 1) % PORTS;
    w = 300 + 77 * k;
    bits = '{3 + 50 * k, DATA_W + 2 * k};
    m = '0;
    foreach (bits[i]) m[bits[i]] = 1'b1;
    write_word(p, 1, w, rand_data());
    quiesce();
    dinj_target(w);
    dinj_mask(bits);
    dinj_wr(IJD_CTRL, dinj_ctrl(IJD_KIND_STORED, 1 << p, 1), 0);
    if (k % 2 == 0) begin
      // a read of the port matches; it returns the word before the fault
      read_one(p, w);
    end else begin
      // a full write matches; the fault lands on the new word
      write_word(p, 2, w, rand_data());
      quiesce();
    end
    old_word = u_model.stored_of(w);
    fired++;
    dinj_wait_fired(fired);
    repeat (100) @(posedge clk);
    dinj_expect(IJD_STATUS, 32'h6, "INJ_STATUS after the stored fault");
    dinj_expect(IJD_LAST, {1'b1, 5'h0, 2'(IJD_KIND_STORED), 24'(u_model.fold_of(w))}, "INJ_LAST");
    // the stored codeword is the old one with the mask applied
    dinj_peek(w, seen);
    n_checks++;
    if (seen !== (old_word ^ m))
      `SK_ERR(("inject: word 0x%0h stored %h, expected %h", w, seen, old_word ^ m));
    // a later read of another port returns corrected data, counted as correctable
    read_one(q, w);
    check_log();
  end
  summary = $sformatf("%0d stored faults of two bits, corrected on a later read", fired);
endtask

// address fault on a read: the flipped row is read and decodes as an address error
task automatic t_dinj_addr();
  longint w;
  longint v;
  int     p;
  int     flip;
  int     fired;
  inj_strap = 1'b1;
  start_all();
  dinj_unlock();
  fired = 0;
  for (int k = 0; k < 4; k++) begin
    p = k % PORTS;
    w = 900 + 211 * k;
    flip = 1 << ((3 * k) % ROW_W);
    v = u_model.word_at(u_model.bank_of(w), u_model.row_of(w) ^ flip);
    write_word(p, 1, w, rand_data());
    write_word(p, 1, v, rand_data());
    quiesce();
    dinj_target(w);
    dinj_wr(IJD_ROW_FLIP, 32'(flip), 0);
    dinj_wr(IJD_CTRL, dinj_ctrl(IJD_KIND_ADDR, 1 << p, 1), 0);
    read_one(p, w);
    fired++;
    dinj_expect(IJD_FIRED, 32'(fired), "INJ_FIRED after the address fault");
    dinj_expect(IJD_LAST, {1'b1, 5'h0, 2'(IJD_KIND_ADDR), 24'(u_model.fold_of(w))}, "INJ_LAST");
    check_log();
    // disarmed: both rows read back their own data
    read_one(p, w);
    read_one(p, v);
    check_log();
  end
  summary = $sformatf("%0d address faults on reads, answered slverr", fired);
endtask

// position draws: the masks hold the drawn count of bits inside the region and nothing else
task automatic t_dinj_draw();
  int sizes [5];
  int bases [5];
  int draws;
  sizes = '{STORED_W, DATA_W, GF_M * ECC_T, 1, IJD_FOLD_W};
  bases = '{0, 0, DATA_W, DATA_W + GF_M * ECC_T, 0};
  inj_strap = 1'b1;
  start_all();
  dinj_unlock();
  draws = 0;
  dinj_wr(IJD_SEED, 32'h0, 0);
  for (int region = 0; region < 8; region++) begin
    for (int nbits = 0; nbits < 8; nbits++) begin
      logic [IJD_MASK_N*32-1:0] m;
      logic [31:0] fold;
      logic [31:0] v;
      int r;
      int want;
      int n_inside;
      int n_outside;
      longint t0;
      r = (region > 4) ? 0 : region;
      want = (nbits == 0) ? 1 : nbits;
      if (want > ECC_T + 1) want = ECC_T + 1;
      if (want > sizes[r]) want = sizes[r];
      // the masks are cleared by the draw, so old contents must vanish
      dinj_wr(IJD_MASK0, 32'hffffffff, 0);
      dinj_wr(IJD_FOLD_FLIP, 32'hffffffff, 0);
      dinj_wr(IJD_CTRL, dinj_ctrl(IJD_KIND_NONE, 0, 1, 0, 1, nbits, region), 0);
      t0 = cycle;
      do apb_rd(IJD_STATUS, v); while (v[3] && cycle - t0 < 5000);
      n_checks++;
      if (v[3]) `SK_ERR(("inject: draw of region %0d still running", region));
      for (int k = 0; k < IJD_MASK_N; k++) begin
        apb_rd(IJD_MASK0 + 12'(4 * k), v);
        m[k*32+:32] = v;
      end
      apb_rd(IJD_FOLD_FLIP, fold);
      n_inside  = 0;
      n_outside = 0;
      for (int i = 0; i < IJD_MASK_N * 32; i++) begin
        if (m[i] && r != 4 && i >= bases[r] && i < bases[r] + sizes[r]) n_inside++;
        else if (m[i]) n_outside++;
      end
      for (int i = 0; i < 32; i++) begin
        if (fold[i] && r == 4 && i < IJD_FOLD_W) n_inside++;
        else if (fold[i]) n_outside++;
      end
      n_checks++;
      if (n_inside != want || n_outside != 0)
        `SK_ERR(
            ("inject: draw region %0d bits %0d: %0d positions inside, %0d outside, expected %0d",
                 region, nbits, n_inside, n_outside, want));
      draws++;
    end
  end
  dinj_expect(IJD_SEED, 32'h0, "INJ_SEED written as zero");
  summary = $sformatf("%0d position draws over every region and count", draws);
endtask

task automatic t_dispatch_dev_inject(input string name, inout bit found);
  case (name)
    "inj_dev_lock": begin
      t_dinj_lock();
      found = 1;
    end
    "inj_dev_return": begin
      t_dinj_return();
      found = 1;
    end
    "inj_dev_stored": begin
      t_dinj_stored();
      found = 1;
    end
    "inj_dev_addr": begin
      t_dinj_addr();
      found = 1;
    end
    "inj_dev_draw": begin
      t_dinj_draw();
      found = 1;
    end
    default: ;
  endcase
endtask

endclass
