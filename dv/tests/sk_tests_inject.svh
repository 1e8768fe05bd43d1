// fault campaigns through the injection unit, and the hard-fault list and interrupt spacing

localparam logic [11:0] IR_HARD_COUNT = 12'h054;
localparam logic [11:0] IR_HARD_INFO = 12'h058;
localparam logic [11:0] IR_HARD_CLEAR = 12'h05c;
localparam logic [11:0] IR_INJ_KEY = 12'h080;
localparam logic [11:0] IR_INJ_CTRL = 12'h084;
localparam logic [11:0] IR_INJ_MATCH = 12'h088;
localparam logic [11:0] IR_INJ_MATCH_MASK = 12'h08c;
localparam logic [11:0] IR_INJ_NTH = 12'h090;
localparam logic [11:0] IR_INJ_SEED = 12'h094;
localparam logic [11:0] IR_INJ_ROW_FLIP = 12'h098;
localparam logic [11:0] IR_INJ_FOLD_FLIP = 12'h09c;
localparam logic [11:0] IR_INJ_MASK0 = 12'h0a0;
localparam logic [11:0] IR_INJ_STATUS = 12'h0c4;
localparam logic [11:0] IR_INJ_FIRED = 12'h0c8;
localparam logic [11:0] IR_INJ_LAST = 12'h0cc;
localparam logic [11:0] IR_HARD_ADDR0 = 12'h180;
localparam int INJ_CHECK_W = GF_M * ECC_T;
localparam int INJ_PARITY = DATA_W + INJ_CHECK_W;
localparam int KIND_STORED = 0;
localparam int KIND_RETURN = 1;
localparam int KIND_ADDR = 2;
typedef logic [STORED_W-1:0] smask_t;
typedef logic [WORD_W-1:0] fmask_t;

class sk_tests_inject extends sk_tb_steps;

// shortened sweeps on the sweep builds
function automatic bit inj_short();
  return $test$plusargs("SHORT");
endfunction

task automatic strap_set(input bit v);
  @(negedge clk);
  inj_strap = v;
  repeat (12) @(posedge clk);
endtask

task automatic inj_unlock();
  if (inj_strap !== 1'b1) strap_set(1'b1);
  apb_wr(IR_INJ_KEY, 32'h494E4A31);
  apb_wr(IR_INJ_KEY, 32'h494E4A32);
endtask

task automatic inj_set_masks(input smask_t m, input fmask_t f);
  for (int k = 0; k < 9; k++) apb_wr(IR_INJ_MASK0 + 4 * k, 32'(m >> (32 * k)));
  apb_wr(IR_INJ_FOLD_FLIP, 32'(f));
endtask

function automatic logic [31:0] inj_ctrl_of(input int kind, input bit every, input bit lfsr,
                                            input int bits, input int region,
                                            input logic [3:0] ports);
  return {12'h0, ports, 5'h0, 3'(region), 1'b0, 3'(bits), lfsr, every, 2'(kind)};
endfunction

function automatic logic [3:0] port_bit(input int p);
  return 4'(1 << p);
endfunction

// match exactly word w
task automatic inj_target(input longint w, input int nth = 1);
  apb_wr(IR_INJ_MATCH, 32'(u_model.fold_of(w)));
  apb_wr(IR_INJ_MATCH_MASK, 32'(fmask_t'('1)));
  apb_wr(IR_INJ_NTH, nth);
endtask

// configure disarmed, then arm, and let a position draw end
task automatic inj_arm(input logic [31:0] ctrl);
  logic [31:0] v;
  apb_wr(IR_INJ_CTRL, ctrl);
  apb_wr(IR_INJ_CTRL, ctrl | 32'h8000_0000);
  repeat (60) @(posedge clk);
  apb_rd(IR_INJ_STATUS, v);
  for (int k = 0; k < 9; k++) apb_rd(IR_INJ_MASK0 + 4 * k, v);
  apb_rd(IR_INJ_FOLD_FLIP, v);
endtask

task automatic inj_disarm();
  apb_wr(IR_INJ_CTRL, 32'h0);
endtask

// wait for the read-modify-write engine to take a stored fault
task automatic inj_wait_taken();
  logic [31:0] v;
  int n;
  n = 0;
  do begin
    apb_rd(IR_INJ_STATUS, v);
    n++;
  end while (v[4] === 1'b1 && n < 100);
  if (v[4] !== 1'b0) `SK_ERR(("inject: stored fault still waiting after %0d status reads", n));
  apb_rd(IR_INJ_FIRED, v);
  apb_rd(IR_INJ_LAST, v);
  quiesce();
endtask

// k distinct stored positions for sweep step i, spread over data, check and parity bits
function automatic smask_t sweep_mask(input int k, input int i);
  smask_t m;
  int     j;
  int     tries;
  m = '0;
  j = 0;
  tries = 0;
  while (j < k && tries < 100) begin
    int pos;
    case ((i + j) % 4)
      0: pos = (i * 37 + j * 101) % DATA_W;
      1: pos = DATA_W + (i * 7 + j * 5) % INJ_CHECK_W;
      2: pos = INJ_PARITY;
      default: pos = DATA_W - 1 - (i * 13 + j * 3) % 16;
    endcase
    if (!m[pos]) begin
      m[pos] = 1'b1;
      j++;
    end else i++;
    tries++;
  end
  return m;
endfunction

function automatic fmask_t sweep_fold(input int k, input int i);
  fmask_t f;
  int     j;
  f = '0;
  j = 0;
  while (j < k) begin
    int pos;
    pos = (i * 3 + j * 5 + j) % WORD_W;
    if (!f[pos]) begin
      f[pos] = 1'b1;
      j++;
    end else i++;
  end
  return f;
endfunction

function automatic int popc(input smask_t m);
  int n;
  n = 0;
  for (int i = 0; i < STORED_W; i++) n += m[i];
  return n;
endfunction

// a read checked against the model's exact decode, stored plus the given extra errors
task automatic read_exact(input int p, input longint w, input smask_t extra, input fmask_t fextra,
                          input string what);
  int                oc;
  logic [DATA_W-1:0] d;
  bit                ok;
  u_model.dec_expect(w, extra, fextra, oc, d);
  read_word(p, 5, w);
  quiesce();
  n_checks++;
  if (oc <= 1)
    ok = u_model.inj_rx_resp[p] == 2'b00 && !u_model.inj_rx_poison[p] && u_model.inj_rx_data[p] == d;
  else ok = u_model.inj_rx_resp[p] == 2'b10 && u_model.inj_rx_poison[p];
  if (!ok)
    `SK_ERR(("%s: port %0d word 0x%0h: resp %0d poison %0d data %h; model decode outcome %0d data %h",
             what, p, w, u_model.inj_rx_resp[p], u_model.inj_rx_poison[p], u_model.inj_rx_data[p],
             oc, d));
endtask

function automatic longint rand_word_in_bank(input int b);
  return u_model.word_at(b, $urandom_range(ROWS - 1));
endfunction

// ---------------------------------------------------------------------------------------------
// stored faults of 1, 2 and t + 1 bits on every port and bank
task automatic t_inj_stored_sweep();
  int n;
  int kinds[3];
  int bstep;
  start_all();
  inj_unlock();
  kinds = '{1, 2, ECC_T + 1};
  bstep = inj_short() ? 3 : 1;
  n = 0;
  for (int p = 0; p < PORTS; p++) begin
    for (int b = p % bstep; b < BANKS; b += bstep) begin
      foreach (kinds[ki]) begin
        longint w;
        bit     lfsr;
        w = rand_word_in_bank(b);
        write_word(p, 1, w, rand_data());
        quiesce();
        lfsr = (n % 2 == 1);
        if (!lfsr) inj_set_masks(sweep_mask(kinds[ki], n), '0);
        inj_target(w);
        inj_arm(inj_ctrl_of(KIND_STORED, 0, lfsr, kinds[ki], (n / 2) % 4, port_bit(p)));
        // the trigger is a read or a full write of this port
        if (n % 3 == 2) write_word(p, 2, w, rand_data());
        else read_word(p, 2, w);
        quiesce();
        inj_wait_taken();
        read_one((p + 1) % PORTS, w);
        read_one(p, w);
        if (n % 8 == 7) check_log();
        n++;
      end
    end
  end
  check_log();
  summary = $sformatf("%0d stored faults of 1, 2 and %0d bits, explicit and drawn, on every port",
                      n, ECC_T + 1);
endtask

// read-return faults, fold bits included
task automatic t_inj_return_sweep();
  int n;
  int kinds[3];
  int bstep;
  start_all();
  inj_unlock();
  kinds = '{1, 2, ECC_T + 1};
  bstep = inj_short() ? 3 : 1;
  n = 0;
  for (int p = 0; p < PORTS; p++) begin
    for (int b = p % bstep; b < BANKS; b += bstep) begin
      foreach (kinds[ki]) begin
        longint w;
        bit     lfsr;
        int     region;
        w = rand_word_in_bank(b);
        if (n % 2) write_word(p, 1, w, rand_data());
        quiesce();
        lfsr = (n % 2 == 1);
        region = (n / 2) % 5;
        if (!lfsr) begin
          // a quarter of the explicit masks put some of their bits on the fold address
          if (n % 8 == 6) begin
            int kf;
            kf = 1 + (n / 8) % kinds[ki];
            inj_set_masks(sweep_mask(kinds[ki] - kf, n), sweep_fold(kf, n));
          end else inj_set_masks(sweep_mask(kinds[ki], n), '0);
        end
        inj_target(w);
        inj_arm(inj_ctrl_of(KIND_RETURN, 0, lfsr, kinds[ki], region, port_bit(p)));
        read_one(p, w);
        read_one((p + 1) % PORTS, w);
        if (n % 8 == 7) check_log();
        n++;
      end
    end
  end
  check_log();
  summary = $sformatf("%0d read-return faults of 1, 2 and %0d bits, fold bits included", n,
                      ECC_T + 1);
endtask

// every row-address bit flipped on reads and full writes, then t and t + 1 bits at once
task automatic t_inj_addr_sweep();
  int n;
  int nflip;
  logic [31:0] v;
  start_all();
  inj_unlock();
  n = 0;
  nflip = ROW_W + 2 * ((ROW_W > ECC_T) ? 1 : 0);
  for (int k = 0; k < nflip; k++) begin
    logic [ROW_W-1:0] flip;
    if (k < ROW_W) flip = ROW_W'(1) << k;
    else begin
      flip = '0;
      for (int j = 0; j < ((k == ROW_W) ? ECC_T : ECC_T + 1); j++) flip[(k + 2 * j) % ROW_W] = 1'b1;
    end
    for (int op = 0; op < 2; op++) begin
      int     p;
      int     b;
      int     row;
      longint w;
      longint vw;
      p = n % PORTS;
      b = $urandom_range(BANKS - 1);
      row = $urandom_range(ROWS - 1);
      w = u_model.word_at(b, row);
      vw = u_model.word_at(b, row ^ int'(flip));
      write_word(p, 1, w, rand_data());
      write_word(p, 1, vw, rand_data());
      quiesce();
      apb_wr(IR_INJ_ROW_FLIP, 32'(flip));
      inj_target(w);
      inj_arm(inj_ctrl_of(KIND_ADDR, 0, 0, 0, 0, port_bit(p)));
      if (op == 0) begin
        // the read returns the flipped row's word, checked against the intended address
        read_one(p, w);
        read_one((p + 1) % PORTS, w);
        read_one(p, vw);
      end else begin
        // design-review finding 11: the victim takes the word, the intended row keeps the old one
        write_word(p, 2, w, rand_data());
        quiesce();
        read_one((p + 1) % PORTS, w);
        read_one(p, vw);
        write_word(p, 3, vw, rand_data());
        quiesce();
        read_one(p, vw);
      end
      apb_rd(IR_INJ_FIRED, v);
      apb_rd(IR_INJ_LAST, v);
      n++;
    end
    if (k % 4 == 3) check_log();
  end
  check_log();
  summary = $sformatf("%0d address faults over %0d row bits, on reads and full writes", n, ROW_W);
endtask

// ---------------------------------------------------------------------------------------------
// injection on top of a real stored error
task automatic t_inj_on_error();
  int n;
  int kmax;
  start_all();
  inj_unlock();
  n = 0;
  kmax = inj_short() ? ECC_T + 2 : ECC_T + 3;
  for (int k1 = 1; k1 <= kmax - 1; k1++) begin
    for (int k2 = 1; k2 <= ECC_T + 1 && k1 + k2 <= kmax + 1; k2++) begin
      for (int kind = 0; kind < 2; kind++) begin
        longint w;
        int     p;
        int     bits[$];
        smask_t real_err;
        smask_t m;
        p = n % PORTS;
        w = $urandom_range(NWORDS - 1);
        write_word(p, 1, w, rand_data());
        quiesce();
        pick_bits(k1, bits);
        real_err = '0;
        foreach (bits[i]) begin
          flip_word_bit(w, bits[i]);
          real_err[bits[i]] = 1'b1;
        end
        // disjoint from the real error, except one case in four that overlaps it
        m = '0;
        if (n % 4 == 3) m[bits[0]] = 1'b1;
        while (popc(m) < k2) begin
          int i;
          i = $urandom_range(STORED_W - 1);
          if (!real_err[i]) m[i] = 1'b1;
        end
        inj_set_masks(m, '0);
        inj_target(w);
        if (kind == KIND_STORED) begin
          inj_arm(inj_ctrl_of(KIND_STORED, 0, 0, 0, 0, port_bit(p)));
          read_exact(p, w, '0, '0, "inj_on_error trigger read");
          inj_wait_taken();
          read_exact((p + 1) % PORTS, w, '0, '0, "inj_on_error stored");
        end else begin
          inj_arm(inj_ctrl_of(KIND_RETURN, 0, 0, 0, 0, port_bit(p)));
          read_exact(p, w, m, '0, "inj_on_error read return");
          read_exact((p + 1) % PORTS, w, '0, '0, "inj_on_error after the return fault");
        end
        n++;
      end
    end
    // counters only while every outcome is predictable
    if (k1 <= 1) check_log();
  end
  summary = $sformatf("%0d faults over real errors, totals up to %0d bits, checked against the model's decode",
                      n, kmax);
endtask

// ---------------------------------------------------------------------------------------------
// a stored fault for bank b fired by a port read just before b's drain, so that it can wait
// through the drain for the engine. Retention of b is asked for at several offsets from the
// read's issue. Whenever it is accepted no stored fault may still wait, and the fault is
// applied and read back as the model has it. At least one offset must find the fault waiting in
// the last drain cycle, so that the deny for it is exercised.

task automatic t_qch_stored_fault_waits();
  int b;
  int waited;
  int accepted;
  start_all();
  inj_unlock();
  b = 5 % BANKS;
  waited = 0;
  accepted = 0;
  for (int k = 0; k < 12; k++) begin
    longint      w;
    smask_t      m;
    bit          acc;
    bit          den;
    logic [31:0] v;
    w = u_model.word_at(b, 30 + k);
    write_word(0, 1, w, rand_data());
    quiesce();
    m = '0;
    m[(37 * k) % DATA_W] = 1'b1;
    inj_set_masks(m, '0);
    inj_target(w);
    inj_arm(inj_ctrl_of(KIND_STORED, 0, 0, 1, 0, port_bit(0)));
    read_word(0, 2, w);
    repeat (k) @(posedge clk);
    q_request_stop(b, acc, den);
    // coverage only: the fault still offered to the engine as the deny comes out
    if (den && u_dut.inj_valid === 1'b1) waited++;
    if (acc) begin
      accepted++;
      apb_rd(IR_INJ_STATUS, v);
      n_checks++;
      if (v[4] !== 1'b0)
        `SK_ERR(("qch_stored_fault_waits: bank %0d retained, asked %0d cycles after the read, with a stored fault waiting",
                 b, k));
      exit_bank(b, 0);
    end else q_request_run(b);
    quiesce();
    inj_wait_taken();
    read_one(1 % PORTS, w);
    check_stored(w, "qch_stored_fault_waits");
  end
  n_checks++;
  if (waited == 0)
    `SK_ERR(("qch_stored_fault_waits: no offset left the fault waiting in the last drain cycle"));
  check_log();
  summary = $sformatf("%0d retention requests around a stored fault, %0d denied with it waiting, %0d accepted",
                      12, waited, accepted);
endtask

// ---------------------------------------------------------------------------------------------
// a stored fault racing a partial write to the same word
task automatic t_inj_race();
  int n;
  int nrun;
  start_all();
  inj_unlock();
  nrun = inj_short() ? 12 : 40;
  n = 0;
  for (int i = 0; i < nrun; i++) begin
    longint w;
    int     p;
    int     q;
    int     gap;
    logic [STRB_W-1:0] s;
    p = i % PORTS;
    q = (i + 1) % PORTS;
    w = $urandom_range(NWORDS - 1);
    write_word(p, 1, w, rand_data());
    quiesce();
    inj_set_masks(sweep_mask(1 + i % (ECC_T + 1), i), '0);
    inj_target(w);
    inj_arm(inj_ctrl_of(KIND_STORED, 0, 0, 0, 0, port_bit(p)));
    s = '0;
    for (int b = 0; b < STRB_W; b++) s[b] = $urandom_range(1);
    if (s == '0 || s == '1) s = STRB_W'(1);
    gap = i % 12;
    read_word(p, 2, w);
    repeat (gap) @(posedge clk);
    write_partial(q, 3, w, rand_data(), s);
    quiesce();
    inj_wait_taken();
    read_one((p + 2) % PORTS, w);
    n++;
  end
  summary = $sformatf("%0d stored faults racing a partial write of another port", n);
endtask

// ---------------------------------------------------------------------------------------------
// the lock
task automatic t_inj_locked();
  logic [31:0] v;
  logic [11:0] regs[$];
  longint w;
  start_all();
  regs = '{IR_INJ_CTRL, IR_INJ_MATCH, IR_INJ_MATCH_MASK, IR_INJ_NTH, IR_INJ_SEED,
           IR_INJ_ROW_FLIP, IR_INJ_FOLD_FLIP, IR_INJ_MASK0, 12'h0c0};
  // reset values
  for (logic [11:0] a = 12'h080; a <= 12'h0cc; a += 4) apb_rd(a, v);
  apb_rd(12'h0d0, v);
  apb_wr(12'h0fc, 32'h0);
  // strap low: the keys do nothing, every write refused
  apb_wr(IR_INJ_KEY, 32'h494E4A31);
  apb_wr(IR_INJ_KEY, 32'h494E4A32);
  apb_rd(IR_INJ_KEY, v);
  foreach (regs[i]) apb_wr(regs[i], 32'hffffffff);
  foreach (regs[i]) apb_rd(regs[i], v);
  // strap high, no keys
  strap_set(1'b1);
  apb_rd(IR_INJ_KEY, v);
  apb_rd(IR_INJ_STATUS, v);
  foreach (regs[i]) apb_wr(regs[i], 32'hffffffff);
  apb_wr(IR_INJ_CTRL, inj_ctrl_of(KIND_RETURN, 1, 0, 0, 0, 4'hf) | 32'h8000_0000);
  w = 77 % NWORDS;
  for (int p = 0; p < PORTS; p++) read_one(p, w);
  // wrong sequences
  apb_wr(IR_INJ_KEY, 32'h494E4A31);
  apb_wr(REG_CE_THRESH, 32'h10);
  apb_wr(IR_INJ_KEY, 32'h494E4A32);
  apb_rd(IR_INJ_KEY, v);
  apb_wr(IR_INJ_KEY, 32'h494E4A31);
  apb_wr(12'h0fc, 32'h0);
  apb_wr(IR_INJ_KEY, 32'h494E4A32);
  apb_rd(IR_INJ_KEY, v);
  apb_wr(IR_INJ_KEY, 32'h494E4A31);
  apb_wr(IR_INJ_CTRL, 32'h1);
  apb_wr(IR_INJ_KEY, 32'h494E4A32);
  apb_rd(IR_INJ_KEY, v);
  apb_wr(IR_INJ_KEY, 32'h494E4A32);
  apb_wr(IR_INJ_KEY, 32'h494E4A31);
  apb_rd(IR_INJ_KEY, v);
  apb_wr(IR_INJ_KEY, 32'h494E4A31, 4'h7);
  apb_wr(IR_INJ_KEY, 32'h494E4A32);
  apb_rd(IR_INJ_KEY, v);
  apb_wr(IR_INJ_KEY, 32'h494E4A31);
  apb_wr(IR_INJ_KEY, 32'h494E4A32, 4'he);
  apb_rd(IR_INJ_KEY, v);
  foreach (regs[i]) apb_wr(regs[i], 32'h1);
  // the strap falling between the keys cancels the sequence
  apb_wr(IR_INJ_KEY, 32'h494E4A31);
  strap_set(1'b0);
  strap_set(1'b1);
  apb_wr(IR_INJ_KEY, 32'h494E4A32);
  apb_rd(IR_INJ_KEY, v);
  // an unprivileged first key cancels, the first key twice then the second unlocks
  apb_wr(IR_INJ_KEY, 32'h494E4A31);
  apb_wr(IR_INJ_KEY, 32'h494E4A31, 4'hf, 3'b000);
  apb_wr(IR_INJ_KEY, 32'h494E4A32);
  apb_rd(IR_INJ_KEY, v);
  apb_wr(IR_INJ_KEY, 32'h494E4A31);
  apb_wr(IR_INJ_KEY, 32'h494E4A31);
  apb_wr(IR_INJ_KEY, 32'h494E4A32);
  apb_rd(IR_INJ_KEY, v);
  apb_wr(IR_INJ_KEY, 32'h0);
  apb_rd(IR_INJ_KEY, v);
  // a read between the keys does not cancel
  apb_wr(IR_INJ_KEY, 32'h494E4A31);
  apb_rd(IR_INJ_CTRL, v);
  apb_wr(IR_INJ_KEY, 32'h494E4A32);
  apb_rd(IR_INJ_KEY, v);
  apb_rd(IR_INJ_STATUS, v);
  // unlocked: registers written, unprivileged writes refused, read-only writes ignored
  foreach (regs[i]) apb_wr(regs[i], $urandom());
  foreach (regs[i]) apb_rd(regs[i], v);
  foreach (regs[i]) apb_wr(regs[i], $urandom(), 4'hf, 3'b000);
  foreach (regs[i]) apb_rd(regs[i], v);
  apb_wr(IR_INJ_FIRED, 32'hffffffff);
  apb_wr(IR_INJ_LAST, 32'hffffffff);
  apb_rd(IR_INJ_FIRED, v);
  // the configuration lock does not freeze the unit
  apb_wr(REG_CTRL, 32'h1);
  inj_set_masks(smask_t'(1) << 5, '0);
  apb_wr(IR_INJ_MATCH_MASK, 32'h0);
  apb_wr(IR_INJ_NTH, 1);
  inj_arm(inj_ctrl_of(KIND_RETURN, 1, 0, 0, 0, 4'hf));
  for (int p = 0; p < PORTS; p++) read_one(p, w);
  apb_rd(IR_INJ_FIRED, v);
  // relock in mid-campaign by a write to INJ_KEY
  apb_wr(IR_INJ_KEY, 32'h0);
  apb_rd(IR_INJ_CTRL, v);
  apb_rd(IR_INJ_STATUS, v);
  for (int p = 0; p < PORTS; p++) read_one(p, w);
  foreach (regs[i]) apb_wr(regs[i], 32'h0);
  apb_rd(IR_INJ_FIRED, v);
  // unlock again and arm; the strap falling locks
  inj_unlock();
  inj_arm(inj_ctrl_of(KIND_RETURN, 1, 0, 0, 0, 4'hf));
  read_one(0, w);
  strap_set(1'b0);
  apb_rd(IR_INJ_KEY, v);
  apb_rd(IR_INJ_CTRL, v);
  for (int p = 0; p < PORTS; p++) read_one(p, w);
  apb_wr(IR_INJ_CTRL, 32'h8000_0001);
  // the strap back high: still locked
  strap_set(1'b1);
  apb_rd(IR_INJ_KEY, v);
  for (int p = 0; p < PORTS; p++) read_one(p, w);
  // relock by the first key, and its new sequence
  inj_unlock();
  inj_arm(inj_ctrl_of(KIND_RETURN, 1, 0, 0, 0, 4'hf));
  apb_wr(IR_INJ_KEY, 32'h494E4A31);
  apb_rd(IR_INJ_KEY, v);
  read_one(0, w);
  apb_wr(IR_INJ_KEY, 32'h494E4A32);
  apb_rd(IR_INJ_KEY, v);
  apb_rd(IR_INJ_CTRL, v);
  // a reset locks
  reset_dut();
  wait_running(all_banks());
  apb_rd(IR_INJ_KEY, v);
  for (logic [11:0] a = 12'h080; a <= 12'h0cc; a += 4) apb_rd(a, v);
  read_one(0, w);
  check_log();
  summary = "strap low, keys missing, broken sequences, relock by key, strap and reset";
endtask

// ---------------------------------------------------------------------------------------------
// triggers: every Nth, one-shot, match mask, port selection, draw seeds
task automatic t_inj_nth();
  logic [31:0] v;
  longint w;
  int b;
  start_all();
  inj_unlock();
  b = 1 % BANKS;
  w = u_model.word_at(b, 3 % ROWS);
  write_word(0, 1, w, rand_data());
  quiesce();
  inj_set_masks(smask_t'(1) << 9, '0);
  // third access, one-shot
  inj_target(w, 3);
  inj_arm(inj_ctrl_of(KIND_RETURN, 0, 0, 0, 0, 4'hf));
  for (int k = 0; k < 7; k++) read_one(k % PORTS, w);
  apb_rd(IR_INJ_FIRED, v);
  apb_rd(IR_INJ_CTRL, v);
  // every second access
  inj_target(w, 2);
  inj_arm(inj_ctrl_of(KIND_RETURN, 1, 0, 0, 0, 4'hf));
  for (int k = 0; k < 8; k++) read_one(k % PORTS, w);
  apb_rd(IR_INJ_FIRED, v);
  inj_disarm();
  // N of 0 taken as 1, on a multi-beat burst of one word per beat
  inj_target(w, 0);
  apb_wr(IR_INJ_MATCH_MASK, 32'h0);
  inj_arm(inj_ctrl_of(KIND_RETURN, 1, 0, 0, 0, 4'hf));
  axi_read(0, 1, byte_of(w & ~longint'(3)), 3, MAX_SIZE, B_INCR);
  quiesce();
  inj_disarm();
  // match mask on the bank bits: every row of the bank, no other bank
  apb_wr(IR_INJ_MATCH, b);
  apb_wr(IR_INJ_MATCH_MASK, BANKS - 1);
  apb_wr(IR_INJ_NTH, 1);
  inj_arm(inj_ctrl_of(KIND_RETURN, 1, 0, 0, 0, 4'hf));
  for (int k = 0; k < 12; k++) begin
    longint x;
    x = (k % 2) ? u_model.word_at(b, $urandom_range(ROWS - 1)) : $urandom_range(NWORDS - 1);
    read_one(k % PORTS, x);
  end
  inj_disarm();
  // port selection
  for (int p = 0; p < PORTS; p++) begin
    inj_target(w, 1);
    inj_arm(inj_ctrl_of(KIND_RETURN, 1, 0, 0, 0, port_bit(p)));
    for (int q = 0; q < PORTS; q++) read_one(q, w);
    inj_disarm();
  end
  // no port selected: nothing matches
  inj_arm(inj_ctrl_of(KIND_RETURN, 1, 0, 0, 0, 4'h0));
  for (int q = 0; q < PORTS; q++) read_one(q, w);
  inj_disarm();
  // stored, one-shot on the second full write
  inj_target(w, 2);
  inj_arm(inj_ctrl_of(KIND_STORED, 0, 0, 0, 0, 4'hf));
  write_word(0, 1, w, rand_data());
  quiesce();
  write_word(PORTS - 1, 1, w, rand_data());
  quiesce();
  inj_wait_taken();
  read_one(0, w);
  write_word(0, 1, w, rand_data());
  quiesce();
  read_one(0, w);
  apb_rd(IR_INJ_FIRED, v);
  // draws: every region, every count, seeds 0 and others, redrawn after each firing
  for (int k = 0; k < (inj_short() ? 12 : 40); k++) begin
    apb_wr(IR_INJ_SEED, (k % 5 == 0) ? 0 : $urandom());
    inj_target(w, 1);
    inj_arm(inj_ctrl_of(KIND_RETURN, k % 3 == 0, 1, k % 8, k % 8, 4'hf));
    read_one(k % PORTS, w);
    for (int j = 0; j < 9; j++) apb_rd(IR_INJ_MASK0 + 4 * j, v);
    apb_rd(IR_INJ_FOLD_FLIP, v);
    apb_rd(IR_INJ_SEED, v);
    inj_disarm();
  end
  apb_rd(IR_INJ_FIRED, v);
  check_log();
  summary = "every Nth, one-shot, match mask, port selection and position draws";
endtask

// ---------------------------------------------------------------------------------------------
// repeat-address detection and the hard-fault list
// a correctable error at w seen by a read, rewritten, and seen again: a hard fault
task automatic hard_fault_at(input longint w, input int p, input int how);
  int i;
  i = $urandom_range(DATA_W - 1);
  flip_word_bit(w, i);
  read_one(p, w);
  read_one(p, w);
  case (how)
    0: write_word(p, 1, w, rand_data());
    default: write_partial(p, 1, w, rand_data(), STRB_W'(1));
  endcase
  quiesce();
  flip_word_bit(w, i);
  read_one((p + 1) % PORTS, w);
endtask

task automatic t_errlog_hard();
  logic [31:0] v;
  longint ws[$];
  start_all();
  apb_wr(REG_IRQ_ENABLE, 32'h4);
  apb_rd(IR_HARD_COUNT, v);
  apb_rd(IR_HARD_INFO, v);
  // rewritten by a full write, then by a partial write
  for (int k = 0; k < 4; k++) begin
    longint w;
    w = $urandom_range(NWORDS - 1);
    ws.push_back(w);
    write_word(k % PORTS, 1, w, rand_data());
    quiesce();
    hard_fault_at(w, k % PORTS, k % 2);
    check_log();
    for (int j = 0; j < 8; j++) apb_rd(IR_HARD_ADDR0 + 4 * j, v);
    apb_rd(IR_HARD_INFO, v);
  end
  // an error seen again with no rewrite is not a hard fault
  begin
    longint w;
    w = (ws[0] + 1) % NWORDS;
    flip_word_bit(w, 3);
    read_one(0, w);
    read_one(0, w);
    read_one(0, w);
    check_log();
  end
  // the same address again: counted, not entered twice
  flip_word_bit(ws[0], 11);
  read_one(0, ws[0]);
  write_word(0, 1, ws[0], rand_data());
  quiesce();
  flip_word_bit(ws[0], 12);
  read_one(0, ws[0]);
  check_log();
  // uncorrectable and address errors take part, poison does not
  begin
    longint w;
    int bits[$];
    w = (ws[1] + 3) % NWORDS;
    pick_bits(ECC_T + 1, bits);
    foreach (bits[i]) flip_word_bit(w, bits[i]);
    read_one(0, w);
    write_word(0, 1, w, rand_data());
    quiesce();
    foreach (bits[i]) flip_word_bit(w, bits[i]);
    read_one(0, w);
    // partial over it writes poison; the poison reads do not make a hard fault
    write_partial(0, 1, w, rand_data(), STRB_W'(1));
    quiesce();
    read_one(0, w);
    read_one(0, w);
  end
  check_log();
  // a rewrite by a stored fault sets the flag too
  inj_unlock();
  begin
    longint w;
    w = (ws[2] + 5) % NWORDS;
    flip_word_bit(w, 20);
    read_one(0, w);
    inj_set_masks(smask_t'(1) << 40, '0);
    inj_target(w);
    inj_arm(inj_ctrl_of(KIND_STORED, 0, 0, 0, 0, 4'hf));
    read_one(0, w);
    inj_wait_taken();
    read_one(0, w);
  end
  check_log();
  // counter clear, status clear, list clear
  apb_wr(IR_HARD_COUNT, 32'h0, 4'h0);
  apb_wr(IR_HARD_COUNT, 32'h0, 4'hf, 3'b000);
  apb_wr(IR_HARD_CLEAR, 32'h1, 4'hf, 3'b000);
  apb_wr(IR_HARD_CLEAR, 32'h0);
  check_log();
  apb_wr(IR_HARD_COUNT, 32'h0);
  apb_wr(REG_STATUS, 32'h4);
  apb_wr(IR_HARD_CLEAR, 32'h1);
  for (int j = 0; j < 8; j++) apb_rd(IR_HARD_ADDR0 + 4 * j, v);
  apb_rd(IR_HARD_INFO, v);
  check_log();
  summary = "hard faults after full, partial and injected rewrites; repeats without rewrite ignored";
endtask

task automatic t_errlog_hard_overflow();
  logic [31:0] v;
  longint ws[$];
  start_all();
  // ten distinct hard faults, the list holds eight
  while (ws.size() < 10) begin
    longint w;
    bit dup;
    w = $urandom_range(NWORDS - 1);
    dup = 0;
    foreach (ws[j]) if (ws[j] == w) dup = 1;
    if (!dup) ws.push_back(w);
  end
  foreach (ws[k]) begin
    hard_fault_at(ws[k], k % PORTS, 0);
    apb_rd(IR_HARD_INFO, v);
  end
  for (int j = 0; j < 8; j++) apb_rd(IR_HARD_ADDR0 + 4 * j, v);
  check_log();
  apb_rd(IR_HARD_COUNT, v);
  // a listed address again: counted, no overflow change
  hard_fault_at(ws[1], 0, 0);
  apb_rd(IR_HARD_INFO, v);
  apb_rd(IR_HARD_COUNT, v);
  apb_wr(IR_HARD_CLEAR, 32'h1);
  apb_rd(IR_HARD_INFO, v);
  for (int j = 0; j < 8; j++) apb_rd(IR_HARD_ADDR0 + 4 * j, v);
  // refills from index 0
  hard_fault_at(ws[9], 0, 0);
  for (int j = 0; j < 2; j++) apb_rd(IR_HARD_ADDR0 + 4 * j, v);
  apb_rd(IR_HARD_INFO, v);
  // nine distinct words push the first out of the repeat list: no hard fault for it
  begin
    longint xs[$];
    int bitn;
    while (xs.size() < 9) begin
      longint w;
      bit dup;
      w = $urandom_range(NWORDS - 1);
      dup = 0;
      foreach (ws[j]) if (ws[j] == w) dup = 1;
      foreach (xs[j]) if (xs[j] == w) dup = 1;
      if (!dup) xs.push_back(w);
    end
    foreach (xs[k]) begin
      flip_word_bit(xs[k], 7);
      read_one(0, xs[k]);
    end
    write_word(0, 1, xs[0], rand_data());
    write_word(0, 1, xs[8], rand_data());
    quiesce();
    flip_word_bit(xs[0], 8);
    read_one(0, xs[0]);
    flip_word_bit(xs[8], 8);
    read_one(0, xs[8]);
  end
  check_log();
  summary = "ten hard faults into eight entries: overflow, clear and refill; repeat-list replacement";
endtask

// ---------------------------------------------------------------------------------------------
// interrupt spacing and the counters
task automatic t_errlog_irq_spacing();
  logic [31:0] v;
  int spacings[4];
  int rises0;
  start_all();
  spacings = '{0, 20, 150, 600};
  apb_wr(REG_IRQ_ENABLE, 32'h2);
  rises0 = u_model.irq_rises;
  foreach (spacings[s]) begin
    apb_wr(REG_IRQ_SPACING, spacings[s]);
    for (int k = 0; k < 6; k++) begin
      longint w;
      int bits[$];
      w = $urandom_range(NWORDS - 1);
      pick_bits(ECC_T + 1, bits);
      foreach (bits[i]) flip_word_bit(w, bits[i]);
      read_one(k % PORTS, w);
      // the status is cleared at once, at a random point or after the spacing
      apb_wr(REG_STATUS, 32'h2);
      case (k % 3)
        0: ;
        1: repeat ($urandom_range(spacings[s])) @(posedge clk);
        default: repeat (spacings[s] + 20) @(posedge clk);
      endcase
      apb_rd(REG_ALARM, v);
      write_word(0, 1, w, rand_data());
      quiesce();
    end
    repeat (spacings[s] + 20) @(posedge clk);
    check_log();
  end
  // the alarms are never held back
  apb_wr(REG_IRQ_SPACING, 2000);
  for (int k = 0; k < 3; k++) begin
    longint w;
    int bits[$];
    w = $urandom_range(NWORDS - 1);
    pick_bits(ECC_T + 1, bits);
    foreach (bits[i]) flip_word_bit(w, bits[i]);
    read_one(0, w);
    apb_wr(REG_STATUS, 32'h2);
    write_word(0, 1, w, rand_data());
    quiesce();
  end
  repeat (2100) @(posedge clk);
  check_log();
  n_checks += u_model.irq_spacing_checked;
  if (u_model.irq_spacing_checked == 0) `SK_ERR(("irq_spacing: no interrupt rise followed a fall"));
  summary = $sformatf("%0d interrupt rises, %0d checked against IRQ_SPACING of 0 to 2000",
                      u_model.irq_rises - rises0, u_model.irq_spacing_checked);
endtask

// counters, captures and thresholds fed by read-return faults with their source bit
task automatic t_errlog_counters();
  logic [31:0] v;
  int n;
  start_all();
  inj_unlock();
  apb_wr(REG_CE_THRESH, 3);
  apb_wr(REG_IRQ_ENABLE, 32'h3f);
  n = 0;
  for (int k = 0; k < (inj_short() ? 24 : 64); k++) begin
    longint w;
    int p;
    int kb;
    p = k % PORTS;
    w = rand_word_in_bank((k / PORTS) % BANKS);
    kb = 1 + k % (ECC_T + 1);
    inj_set_masks(sweep_mask(kb, k), (k % 7 == 6) ? sweep_fold(1, k) : '0);
    inj_target(w);
    inj_arm(inj_ctrl_of(KIND_RETURN, 0, 0, 0, 0, port_bit(p)));
    read_one(p, w);
    if (k % 4 == 3) check_log();
    if (k % 16 == 15) begin
      apb_wr(REG_CAPTURE_CLEAR, 32'h1);
      apb_wr(REG_STATUS, 32'h3f);
      for (int b = 0; b < BANKS; b += 3) apb_wr(REG_CE_COUNT0 + 4 * b, 0);
      apb_wr(REG_UE_COUNT, 0);
      check_log();
    end
    n++;
  end
  // a threshold of 0 never fires
  apb_wr(REG_CE_THRESH, 0);
  apb_wr(REG_STATUS, 32'h3f);
  for (int k = 0; k < 4; k++) begin
    longint w;
    w = rand_word_in_bank(0);
    inj_set_masks(smask_t'(1), '0);
    inj_target(w);
    inj_arm(inj_ctrl_of(KIND_RETURN, 0, 0, 0, 0, 4'hf));
    read_one(0, w);
  end
  check_log();
  summary = $sformatf("%0d injected events into counters, captures with source 8 + p, thresholds",
                      n);
endtask

// ---------------------------------------------------------------------------------------------
// a stored fault racing a patrol write-back of the same word
task automatic t_inj_race_patrol();
  int n;
  int nrun;
  int met;
  logic [31:0] v;
  start_all();
  inj_unlock();
  scrub_start(1, 0);
  nrun = inj_short() ? 12 : 32;
  n = 0;
  met = 0;
  for (int i = 0; i < nrun; i++) begin
    longint w;
    longint pos0;
    longint pos1;
    int     p;
    smask_t m;
    p = i % PORTS;
    // a word a little ahead of the patrol, so that its visit falls near the trigger
    apb_rd(REG_PATROL_POS, v);
    w = (longint'(v[WORD_W-1:0]) + 40 + 7 * (i % 12)) % NWORDS;
    write_word(p, 1, w, rand_data());
    quiesce();
    // a real correctable error for the patrol to write back
    flip_word_bit(w, (i * 29) % DATA_W);
    m = '0;
    m[(i * 53 + 7) % DATA_W] = 1'b1;
    if (i % 4 == 3) m[DATA_W+(i % INJ_CHECK_W)] = 1'b1;
    inj_set_masks(m, '0);
    inj_target(w);
    inj_arm(inj_ctrl_of(KIND_STORED, 0, 0, 0, 0, port_bit(p)));
    apb_rd(REG_PATROL_POS, v);
    pos0 = v[WORD_W-1:0];
    read_word(p, 2, w);
    quiesce();
    inj_wait_taken();
    apb_rd(REG_PATROL_POS, v);
    pos1 = v[WORD_W-1:0];
    if ((pos0 <= pos1) ? (w >= pos0 && w < pos1) : (w >= pos0 || w < pos1)) met++;
    read_one((p + 1) % PORTS, w);
    n++;
  end
  scrub_stop();
  n_checks++;
  if (met == 0) `SK_ERR(("inj_race_patrol: the patrol never visited a word while its fault was pending"));
  summary = $sformatf("%0d stored faults near a patrol write-back, %0d visited by the patrol meanwhile",
                      n, met);
endtask

// ---------------------------------------------------------------------------------------------
// a stored fault waiting on a word locked by a partial write, dropped by a relock
task automatic t_inj_relock_drop();
  int n;
  int nrun;
  int seen_wait;
  int dropped;
  logic [31:0] v;
  logic [31:0] f0;
  start_all();
  nrun = inj_short() ? 8 : 24;
  n = 0;
  seen_wait = 0;
  dropped = 0;
  for (int i = 0; i < nrun; i++) begin
    longint w;
    int     p;
    int     q;
    int     polls;
    logic [STRB_W-1:0] s;
    p = i % PORTS;
    q = (i + 1) % PORTS;
    w = $urandom_range(NWORDS - 1);
    write_word(p, 1, w, rand_data());
    quiesce();
    inj_unlock();
    inj_set_masks(sweep_mask(1 + i % 2, i), '0);
    inj_target(w);
    inj_arm(inj_ctrl_of(KIND_STORED, 0, 0, 0, 0, port_bit(p)));
    apb_rd(IR_INJ_FIRED, f0);
    s = '0;
    for (int b = 0; b < STRB_W; b++) s[b] = $urandom_range(1);
    if (s == '0 || s == '1) s = STRB_W'(3);
    // partial writes of another port keep the word locked while the read triggers the fault
    for (int k = 0; k < 4; k++) write_partial(q, 3, w, rand_data(), s);
    repeat (i % 4) @(posedge clk);
    read_word(p, 2, w);
    polls = 0;
    do begin
      apb_rd(IR_INJ_STATUS, v);
      polls++;
    end while (v[4] !== 1'b1 && v[0] === 1'b1 && polls < 200);
    // relock: by a key write, by the strap or by the first key
    case (i % 3)
      0: apb_wr(IR_INJ_KEY, 32'h0);
      1: strap_set(1'b0);
      default: apb_wr(IR_INJ_KEY, 32'h494E4A31);
    endcase
    if (v[4] === 1'b1) seen_wait++;
    apb_rd(IR_INJ_STATUS, v);
    n_checks++;
    if (v[4] !== 1'b0) `SK_ERR(("inj_relock_drop: stored fault still waiting after the lock"));
    apb_rd(IR_INJ_FIRED, v);
    quiesce();
    apb_rd(IR_INJ_FIRED, v);
    if (v == f0) dropped++;
    read_one((p + 2) % PORTS, w);
    n++;
  end
  check_log();
  n_checks++;
  if (seen_wait == 0 || dropped == 0)
    `SK_ERR(("inj_relock_drop: %0d stored faults seen waiting, %0d dropped", seen_wait, dropped));
  summary = $sformatf("%0d relocks near a stored fault, %0d seen waiting, %0d dropped", n, seen_wait,
                      dropped);
endtask

// ---------------------------------------------------------------------------------------------
// every Nth access with EVERY set, each fault kind, and INJ_NTH written below the count
task automatic t_inj_every();
  logic [31:0] v;
  longint w;
  longint vw;
  int fired;
  int nth;
  start_all();
  inj_unlock();
  w = u_model.word_at(2 % BANKS, 5 % ROWS);
  vw = u_model.word_at(2 % BANKS, (5 % ROWS) ^ 1);
  write_word(0, 1, w, rand_data());
  write_word(0, 1, vw, rand_data());
  quiesce();
  inj_set_masks(smask_t'(1) << 17, '0);
  apb_wr(IR_INJ_ROW_FLIP, 32'h1);
  for (int kind = 0; kind < 3; kind++) begin
    nth = 2 + kind;
    inj_target(w, nth);
    inj_arm(inj_ctrl_of(kind, 1, 0, 0, 0, 4'hf));
    for (int k = 0; k < 3 * nth + 1; k++) begin
      read_one(k % PORTS, w);
      if (kind == KIND_STORED) begin
        apb_rd(IR_INJ_STATUS, v);
        if (v[4] === 1'b1) inj_wait_taken();
        // the stored fault is undone by a full write, so every firing meets a clean word
        write_word(0, 1, w, rand_data());
        quiesce();
      end
      apb_rd(IR_INJ_FIRED, v);
      apb_rd(IR_INJ_CTRL, v);
    end
    // still armed after its firings
    apb_rd(IR_INJ_STATUS, v);
    n_checks++;
    if (v[0] !== 1'b1) `SK_ERR(("inj_every: kind %0d disarmed with EVERY set", kind));
    inj_disarm();
    apb_rd(IR_INJ_LAST, v);
    read_one(0, vw);
    check_log();
  end
  // INJ_NTH written below the count: the next matching access fires
  inj_target(w, 6);
  inj_arm(inj_ctrl_of(KIND_RETURN, 1, 0, 0, 0, 4'hf));
  for (int k = 0; k < 4; k++) read_one(k % PORTS, w);
  apb_rd(IR_INJ_FIRED, v);
  fired = v;
  apb_wr(IR_INJ_NTH, 2);
  read_one(0, w);
  apb_rd(IR_INJ_FIRED, v);
  n_checks++;
  if (v != fired + 1) `SK_ERR(("inj_every: INJ_NTH below the count did not fire the next access"));
  // then every second again
  for (int k = 0; k < 4; k++) read_one(k % PORTS, w);
  apb_rd(IR_INJ_FIRED, v);
  inj_disarm();
  // a write with ARM set while armed restarts the count
  inj_target(w, 3);
  inj_arm(inj_ctrl_of(KIND_RETURN, 1, 0, 0, 0, 4'hf));
  read_one(0, w);
  read_one(0, w);
  apb_wr(IR_INJ_CTRL, inj_ctrl_of(KIND_RETURN, 1, 0, 0, 0, 4'hf) | 32'h8000_0000);
  read_one(0, w);
  read_one(0, w);
  apb_rd(IR_INJ_FIRED, v);
  read_one(0, w);
  apb_rd(IR_INJ_FIRED, v);
  inj_disarm();
  check_log();
  summary = "every Nth with EVERY set for stored, read-return and address faults; NTH below the count; re-arm";
endtask

// the model's exact decoder against the galois vector files of this build
task automatic t_inj_model_decode();
  string dir;
  string files[2];
  int    n;
  dir = $sformatf("build/vectors/m%0d_t%0d_d%0d_f%0d", GF_M, ECC_T, DATA_W, WORD_W);
  void'($value$plusargs("VECTORS=%s", dir));
  files = '{"directed.hex", "sweep.hex"};
  n = 0;
  foreach (files[f]) begin
    int fd;
    fd = $fopen({dir, "/", files[f]}, "r");
    if (fd == 0) begin
      `SK_ERR(("inj_model_decode: cannot open %s/%s (make vectors)", dir, files[f]));
      continue;
    end
    while (!$feof(fd)) begin
      logic [  DATA_W-1:0] d;
      logic [  DATA_W-1:0] dout;
      logic [  WORD_W-1:0] fold;
      logic [  WORD_W-1:0] ferr;
      logic [STORED_W-1:0] cw;
      logic [STORED_W-1:0] err;
      logic [STORED_W-1:0] fix;
      logic [GF_M*ECC_T:0] syn;
      int                  poison;
      int                  outcome;
      int                  nfix;
      int                  oc;
      logic [  DATA_W-1:0] got;
      if ($fscanf(fd, "%h %h %d %h %h %h %d %d %h %h", d, fold, poison, cw, err, ferr, outcome, nfix,
                  dout, syn) != 10)
        break;
      oc = u_model.dec_exact(err ^ (poison ? u_model.poison_pat() : '0), ferr, fix);
      got = cw[DATA_W-1:0] ^ err[DATA_W-1:0] ^ fix[DATA_W-1:0];
      if (oc != outcome || (oc <= 1 && got != dout))
        `SK_ERR(("inj_model_decode: error %h fold error %h poison %0d: model outcome %0d, galois %0d%s",
                 err, ferr, poison, oc, outcome, (oc <= 1 && got != dout) ? ", data differs" : ""));
      n++;
    end
    $fclose(fd);
  end
  n_checks += n;
  summary = $sformatf("%0d galois vectors of %s against the model's exact decoder", n, dir);
endtask

// ---------------------------------------------------------------------------------------------
// injection matches back to back, a write and an event on one word in one cycle, HARD_COUNT
// saturation

// every beat of a streaming burst matches, so each firing is followed by a match in the next cycle
task automatic t_inj_back_to_back();
  logic   [31:0] v;
  longint        base;
  data_q_t       dq;
  strb_q_t       sq;
  start_all();
  inj_unlock();
  base = longint'($urandom_range(NWORDS / 16 - 1)) * 16;
  for (int k = 0; k < 16; k++) begin
    dq.push_back(rand_data());
    sq.push_back('1);
  end
  axi_write(0, 1, byte_of(base), 15, MAX_SIZE, B_INCR, 0, dq, sq);
  quiesce();

  // every address matches, every access fires
  apb_wr(IR_INJ_MATCH, 32'h0);
  apb_wr(IR_INJ_MATCH_MASK, 32'h0);
  apb_wr(IR_INJ_NTH, 32'h1);
  apb_wr(IR_INJ_ROW_FLIP, 32'h1);
  inj_set_masks(smask_t'(1) << 9, '0);

  // read-return and address faults on every beat
  for (int kind = KIND_RETURN; kind <= KIND_ADDR; kind++) begin
    inj_arm(inj_ctrl_of(kind, 1, 0, 0, 0, port_bit(0)));
    axi_read(0, 2, byte_of(base), 15, MAX_SIZE, B_INCR);
    quiesce();
    inj_disarm();
    apb_rd(IR_INJ_FIRED, v);
    $display("tb: kind %0d on every beat, INJ_FIRED %0d, model %0d", kind, v, u_model.inj_fired);
    apb_rd(IR_INJ_LAST, v);
    check_log();
  end

  summary = "16-beat bursts matching on every beat, read-return and address faults fired on each";
endtask

// the same burst with drawn positions, where each firing starts a one-cycle draw that hides the
// next match, and with a stored fault, which hides the matches until the engine takes it
task automatic t_inj_back_to_back_wait();
  logic   [31:0] v;
  longint        base;
  data_q_t       dq;
  strb_q_t       sq;
  start_all();
  inj_unlock();
  base = longint'($urandom_range(NWORDS / 16 - 1)) * 16;
  for (int k = 0; k < 16; k++) begin
    dq.push_back(rand_data());
    sq.push_back('1);
  end
  axi_write(0, 1, byte_of(base), 15, MAX_SIZE, B_INCR, 0, dq, sq);
  quiesce();
  apb_wr(IR_INJ_MATCH, 32'h0);
  apb_wr(IR_INJ_MATCH_MASK, 32'h0);
  apb_wr(IR_INJ_NTH, 32'h1);

  // one data position drawn after each firing: every second beat fires
  inj_arm(inj_ctrl_of(KIND_RETURN, 1, 1, 1, 1, port_bit(0)));
  axi_read(0, 3, byte_of(base), 15, MAX_SIZE, B_INCR);
  quiesce();
  inj_disarm();
  apb_rd(IR_INJ_FIRED, v);
  $display("tb: drawn positions, INJ_FIRED %0d, model %0d", v, u_model.inj_fired);
  check_log();

  // stored faults
  inj_set_masks(smask_t'(1) << 9, '0);
  inj_arm(inj_ctrl_of(KIND_STORED, 1, 0, 0, 0, port_bit(0)));
  axi_read(0, 4, byte_of(base), 15, MAX_SIZE, B_INCR);
  quiesce();
  inj_disarm();
  inj_wait_taken();
  apb_rd(IR_INJ_FIRED, v);
  $display("tb: stored faults, INJ_FIRED %0d, model %0d", v, u_model.inj_fired);
  for (int k = 0; k < 16; k++) read_one(1, base + k);
  check_log();
  summary = "16-beat bursts matching on every beat with drawn positions and with stored faults";
endtask

// a full write lands at the bank around the cycle of a listed word's next event; the write is
// taken first, so the event is a hard fault exactly when the write is accepted no later than the
// decode
task automatic t_write_event_same_cycle();
  logic [31:0] v;
  longint      w0;
  start_all();

  // a first hard fault sets alarm_hard, which then stays high through the sweep
  w0 = $urandom_range(NWORDS - 1);
  write_word(0, 1, w0, rand_data());
  quiesce();
  hard_fault_at(w0, 0, 0);
  check_log();

  // the model orders the write and the event by their cycles at the bank and the decoder
  for (int d = 0; d < 24; d++) begin
    longint w;
    w = (w0 + 1 + d * 37) % NWORDS;
    write_word(0, 1, w, rand_data());
    quiesce();
    flip_word_bit(w, $urandom_range(DATA_W - 1));
    read_one(0, w);
    quiesce();
    read_word(0, 2, w);
    repeat (d) @(posedge clk);
    write_word(1, 3, w, rand_data());
    quiesce();
    read_one(2, w);
    apb_rd(IR_HARD_COUNT, v);
    apb_rd(IR_HARD_INFO, v);
  end
  check_log();
  summary = "read and full write of one listed word swept over 24 offsets against the event cycle";
endtask

// eight listed words, each rewritten and read with a fresh error every round, eight hard faults
// a round, until HARD_COUNT saturates
task automatic t_hard_count_saturate();
  logic   [31:0] v;
  logic   [31:0] count;
  longint        words  [8];
  int            rounds;
  if (!$value$plusargs("ROUNDS=%d", rounds)) rounds = 8196;
  start_all();
  for (int k = 0; k < 8; k++) begin
    words[k] = u_model.word_at(k % BANKS, (3 + k) % ROWS);
    write_word(k % PORTS, 1, words[k], rand_data());
  end
  quiesce();
  for (int r = 0; r < rounds; r++) begin
    for (int k = 0; k < 8; k++) flip_word_bit(words[k], (r + 7 * k) % DATA_W);
    // The first two rounds read one word at a time, so that each word enters the repeat list and
    // then the hard-fault list alone. The model orders events by their R beats, and several
    // events in one decode cycle are taken by source number, which it cannot see.
    for (int k = 0; k < 8; k++) begin
      read_word(k % PORTS, 1, words[k]);
      if (r < 2) quiesce();
    end
    quiesce();
    for (int k = 0; k < 8; k++) write_word(k % PORTS, 2, words[k], rand_data());
    quiesce();
    if (r % 1024 == 0) begin
      apb_rd(IR_HARD_COUNT, v);
      $display("tb: round %0d, HARD_COUNT %0d at cycle %0d", r, v, cycle);
    end
  end
  quiesce();
  apb_rd(IR_HARD_COUNT, count);
  n_checks++;
  if (count !== 32'(u_model.hard_count))
    `SK_ERR(("hard_count_saturate: HARD_COUNT 0x%0h, model 0x%0h", count, u_model.hard_count));
  apb_rd(IR_HARD_INFO, v);
  for (int j = 0; j < 8; j++) apb_rd(IR_HARD_ADDR0 + 12'(4 * j), v);
  check_log();
  summary = $sformatf("%0d rounds of eight hard faults, HARD_COUNT 0x%0h (model 0x%0h)", rounds,
                      count, u_model.hard_count);
endtask

task automatic t_dispatch_inject(input string name, inout bit found);
  bit mine;
  mine = 1;
  case (name)
    "qch_stored_fault_waits": t_qch_stored_fault_waits();
    "inj_stored_sweep", "inj_stored_sweep_t3", "inj_stored_sweep_w128", "inj_stored_sweep_b4",
        "inj_stored_sweep_b32", "inj_stored_sweep_p1":
    t_inj_stored_sweep();
    "inj_return_sweep", "inj_return_sweep_t3", "inj_return_sweep_w128", "inj_return_sweep_b4",
        "inj_return_sweep_b32", "inj_return_sweep_p1":
    t_inj_return_sweep();
    "inj_addr_sweep", "inj_addr_sweep_full", "inj_addr_sweep_t3", "inj_addr_sweep_w128", "inj_addr_sweep_b4",
        "inj_addr_sweep_b32", "inj_addr_sweep_p1":
    t_inj_addr_sweep();
    "inj_on_error", "inj_on_error_t3", "inj_on_error_w128":
    t_inj_on_error();
    "inj_race", "inj_race_p1":
    t_inj_race();
    "inj_locked", "inj_locked_p1":
    t_inj_locked();
    "inj_nth", "inj_nth_t3", "inj_nth_w128", "inj_nth_b32":
    t_inj_nth();
    "errlog_hard", "errlog_hard_b4":
    t_errlog_hard();
    "inj_model_decode":
    t_inj_model_decode();
    "inj_race_patrol", "inj_race_patrol_p1":
    t_inj_race_patrol();
    "inj_relock_drop", "inj_relock_drop_p1":
    t_inj_relock_drop();
    "inj_every":
    t_inj_every();
    "errlog_hard_overflow":
    t_errlog_hard_overflow();
    "errlog_irq_spacing":
    t_errlog_irq_spacing();
    "errlog_counters", "errlog_counters_t3", "errlog_counters_b32", "errlog_counters_p1":
    t_errlog_counters();
    "inj_back_to_back":
    t_inj_back_to_back();
    "inj_back_to_back_wait":
    t_inj_back_to_back_wait();
    "write_event_same_cycle":
    t_write_event_same_cycle();
    "hard_count_saturate", "hard_count_saturate_short":
    t_hard_count_saturate();
    default: mine = 0;
  endcase
  if (mine) found = 1;
endtask

endclass
