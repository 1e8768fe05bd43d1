// directed closure of the covergroups: burst shapes by port, decode outcomes by source and bank,
// and injection kinds by target and trigger

localparam logic [11:0] CV_INJ_KEY = 12'h080;
localparam logic [11:0] CV_INJ_CTRL = 12'h084;
localparam logic [11:0] CV_INJ_MATCH = 12'h088;
localparam logic [11:0] CV_INJ_MATCH_MASK = 12'h08c;
localparam logic [11:0] CV_INJ_NTH = 12'h090;
localparam logic [11:0] CV_INJ_SEED = 12'h094;
localparam logic [11:0] CV_INJ_ROW_FLIP = 12'h098;
localparam logic [11:0] CV_INJ_FOLD_FLIP = 12'h09c;
localparam logic [11:0] CV_INJ_MASK0 = 12'h0a0;
localparam logic [11:0] CV_INJ_STATUS = 12'h0c4;
localparam logic [11:0] CV_INJ_FIRED = 12'h0c8;
localparam logic [11:0] CV_INJ_LAST = 12'h0cc;
localparam int CV_MASK_REGS = 9;
localparam logic [31:0] CV_FOLD_ALL = (WORD_W >= 32) ? 32'hffffffff : ((32'h1 << WORD_W) - 1);
localparam int CV_KIND_STORED = 0;
localparam int CV_KIND_RETURN = 1;
localparam int CV_KIND_ADDR = 2;
localparam int CV_REGION_DATA = 1;

// decode outcomes of the model
localparam int CV_OC_CLEAN = 0;
localparam int CV_OC_CORR = 1;
localparam int CV_OC_UE = 2;
localparam int CV_OC_ADDR = 3;
localparam int CV_OC_POISON = 4;

// rows of one set of planted words, from its base row: a clean word, a corrected one, the target
// of the address fault and its victim one row above, an uncorrectable word and a poison word
localparam int CV_ROW_CLEAN = 0;
localparam int CV_ROW_CORR = 1;
localparam int CV_ROW_TARGET = 2;
localparam int CV_ROW_VICTIM = 3;
localparam int CV_ROW_UE = 4;
localparam int CV_ROW_POISON = 5;

// length classes of the burst covergroup
localparam int CV_LEN_SINGLE = 0;
localparam int CV_LEN_POW2 = 1;
localparam int CV_LEN_SHORT = 2;
localparam int CV_LEN_LONG = 3;

typedef logic [STORED_W-1:0] cv_smask_t;

class sk_tests_cov extends sk_tb_steps;

task automatic t_dispatch_cov(input string name, inout bit found);
  found = 1;
  case (name)
    "cov_bursts": t_cov_bursts();
    "cov_decode": t_cov_decode();
    "cov_inject": t_cov_inject();
    default: found = 0;
  endcase
endtask

// ---------------------------------------------------------------------------------------------
// burst type, size and length class on every port

// a length of the class: single beat, 2 to 16 beats a power of two, other lengths up to 16
// beats, and more than 16 beats within a 4 KiB page
function automatic int cv_len_of(input int cls, input int size);
  int beats;
  int most;
  case (cls)
    CV_LEN_SINGLE: beats = 1;
    CV_LEN_POW2: beats = 2 << $urandom_range(3);
    CV_LEN_SHORT: begin
      do beats = $urandom_range(15, 3); while ((beats & (beats - 1)) == 0);
    end
    default: begin
      most  = 4096 >> size;
      if (most > 256) most = 256;
      beats = $urandom_range(most, 17);
    end
  endcase
  return beats - 1;
endfunction

// a legal start in a random page: a WRAP start aligned to its size anywhere in its container,
// an INCR start that keeps the burst in the page and is unaligned one time in three, a FIXED
// start anywhere, unaligned one time in three
function automatic longint cv_start_of(input int burst, input int len, input int size);
  longint pg;
  longint nbytes;
  longint span;
  longint a;
  pg     = longint'($urandom_range(int'(CUBE_BYTES / 4096) - 1)) * 4096;
  nbytes = longint'(1) << size;
  span   = nbytes * (len + 1);
  if (burst == B_WRAP) return pg + longint'($urandom_range(int'(4096 / nbytes) - 1)) * nbytes;
  if (burst == B_INCR) a = pg + longint'($urandom_range(int'((4096 - span) / nbytes))) * nbytes;
  else a = pg + longint'($urandom_range(int'(4096 / nbytes) - 1)) * nbytes;
  if (size > 0 && $urandom_range(2) == 0) a = a + $urandom_range(int'(nbytes) - 1);
  return a;
endfunction

task automatic t_cov_bursts();
  int count;
  int beats;
  start_all();
  count = 0;
  beats = 0;
  for (int p = 0; p < PORTS; p++) begin
    for (int burst = 0; burst < 3; burst++) begin
      for (int size = 0; size <= MAX_SIZE; size++) begin
        for (int cls = CV_LEN_SINGLE; cls <= CV_LEN_LONG; cls++) begin
          int      len;
          longint  addr;
          data_q_t dq;
          strb_q_t sq;
          // a WRAP burst has 2, 4, 8 or 16 beats, and a FIXED burst at most 16
          if (burst == B_WRAP && cls != CV_LEN_POW2) continue;
          if (burst == B_FIXED && cls == CV_LEN_LONG) continue;
          len  = cv_len_of(cls, size);
          addr = cv_start_of(burst, len, size);
          dq.delete();
          sq.delete();
          for (int n = 0; n <= len; n++) begin
            dq.push_back(rand_data());
            sq.push_back(axb_lanes(addr, len, size, burst, n));
          end
          axi_write(p, count % (1 << ID_W), addr, len, size, burst, 0, dq, sq);
          quiesce();
          axi_read(p, (count + 1) % (1 << ID_W), addr, len, size, burst);
          quiesce();
          count++;
          beats += len + 1;
        end
      end
    end
  end
  check_log();
  summary = $sformatf(
      "%0d bursts written and read back on the same port, every legal type, size and length class on %0d ports, %0d beats each way",
      count, PORTS, beats);
endtask

// ---------------------------------------------------------------------------------------------
// injection unit steps

task automatic cv_unlock();
  logic [31:0] v;
  if (inj_strap !== 1'b1) begin
    @(negedge clk);
    inj_strap = 1'b1;
    repeat (12) @(posedge clk);
  end
  apb_wr(CV_INJ_KEY, 32'h494E4A31);
  apb_wr(CV_INJ_KEY, 32'h494E4A32);
  apb_rd(CV_INJ_KEY, v);
  n_checks++;
  if (v[0] !== 1'b1)
    `SK_ERR(("cov: injection unit still locked after the keys, INJ_KEY 0x%08h", v));
endtask

function automatic logic [31:0] cv_ctrl(input int kind, input bit every, input bit lfsr,
                                        input int bits, input int region, input int port);
  return {12'h0, 4'(1 << port), 5'h0, 3'(region), 1'b0, 3'(bits), lfsr, every, 2'(kind)};
endfunction

task automatic cv_set_mask(input cv_smask_t m);
  logic [CV_MASK_REGS*32-1:0] all;
  all = '0;
  all[STORED_W-1:0] = m;
  for (int k = 0; k < CV_MASK_REGS; k++) apb_wr(CV_INJ_MASK0 + 12'(4 * k), all[k*32+:32]);
  apb_wr(CV_INJ_FOLD_FLIP, 32'h0);
endtask

// no draw running and no stored fault waiting for the engine
task automatic cv_wait_idle();
  logic [31:0] v;
  int          n;
  n = 0;
  do begin
    apb_rd(CV_INJ_STATUS, v);
    n++;
  end while ((v[3] === 1'b1 || v[4] === 1'b1) && n < 200);
  n_checks++;
  if (v[3] !== 1'b0 || v[4] !== 1'b0)
    `SK_ERR(("cov: INJ_STATUS 0x%08h after %0d reads, a draw or a stored fault never ended", v, n));
endtask

// configured disarmed, then armed; the registers are read back for the model
task automatic cv_arm(input logic [31:0] ctrl);
  logic [31:0] v;
  apb_wr(CV_INJ_CTRL, ctrl);
  apb_wr(CV_INJ_CTRL, ctrl | 32'h8000_0000);
  cv_wait_idle();
  for (int k = 0; k < CV_MASK_REGS; k++) apb_rd(CV_INJ_MASK0 + 12'(4 * k), v);
  apb_rd(CV_INJ_FOLD_FLIP, v);
endtask

task automatic cv_fired(output logic [31:0] n);
  apb_rd(CV_INJ_FIRED, n);
endtask

// the injection unit's address fault on a full write of port p: the word goes to the victim row
// one row above the target, where it decodes as an address error
task automatic cv_make_victim(input longint target, input longint victim, input int p);
  logic [31:0]       f0;
  logic [31:0]       f1;
  int                oc;
  logic [DATA_W-1:0] d;
  write_word(p, 1, target, rand_data());
  write_word(p, 1, victim, rand_data());
  quiesce();
  apb_wr(CV_INJ_ROW_FLIP, 32'(u_model.row_of(target) ^ u_model.row_of(victim)));
  apb_wr(CV_INJ_MATCH, 32'(u_model.fold_of(target)));
  apb_wr(CV_INJ_MATCH_MASK, CV_FOLD_ALL);
  apb_wr(CV_INJ_NTH, 1);
  cv_fired(f0);
  cv_arm(cv_ctrl(CV_KIND_ADDR, 0, 0, 0, 0, p));
  write_word(p, 2, target, rand_data());
  quiesce();
  cv_fired(f1);
  u_model.dec_expect(victim, '0, '0, oc, d);
  n_checks += 2;
  if (f1 != f0 + 1)
    `SK_ERR(("cov: address fault on the write of word 0x%0h: INJ_FIRED %0d to %0d, expected one firing",
             target, f0, f1));
  if (oc != CV_OC_ADDR)
    `SK_ERR(("cov: victim word 0x%0h has model outcome %0d, expected an address error", victim,
             oc));
endtask

// ---------------------------------------------------------------------------------------------
// decode outcome, source and bank

// t + 1 stored data bits that the model decodes as uncorrectable, from a first bit on
task automatic cv_plant_ue(input longint w, input int from);
  int                first;
  int                oc;
  cv_smask_t         e;
  cv_smask_t         fix;
  logic [DATA_W-1:0] d;
  first = -1;
  for (int f = from; f < from + DATA_W && first < 0; f++) begin
    e = '0;
    for (int k = 0; k <= ECC_T; k++) e[(f + 37 * k) % DATA_W] = 1'b1;
    if (u_model.dec_exact(e, '0, fix) == CV_OC_UE) first = f % DATA_W;
  end
  if (first < 0) begin
    `SK_ERR(("cov: no uncorrectable pattern of %0d data bits found", ECC_T + 1));
    first = from;
  end
  plant_data(w, ECC_T + 1, first);
  u_model.dec_expect(w, '0, '0, oc, d);
  n_checks++;
  if (oc != CV_OC_UE) `SK_ERR(("cov: word 0x%0h planted uncorrectable, model outcome %0d", w, oc));
endtask

function automatic longint cv_word(input int b, input int base, input int k);
  return u_model.word_at(b, base + k);
endfunction

// every outcome in bank b from row base on, the address fault's write on port p
task automatic cv_plant_set(input int b, input int base, input int p);
  int                oc;
  logic [DATA_W-1:0] d;
  write_word(p, 1, cv_word(b, base, CV_ROW_CLEAN), rand_data());
  quiesce();
  plant_data(cv_word(b, base, CV_ROW_CORR), 1, 7 * b + base);
  u_model.dec_expect(cv_word(b, base, CV_ROW_CORR), '0, '0, oc, d);
  n_checks++;
  if (oc != CV_OC_CORR)
    `SK_ERR(("cov: word 0x%0h planted correctable, model outcome %0d",
             cv_word(b, base, CV_ROW_CORR), oc));
  cv_make_victim(cv_word(b, base, CV_ROW_TARGET), cv_word(b, base, CV_ROW_VICTIM), p);
  cv_plant_ue(cv_word(b, base, CV_ROW_UE), 11 * b + base);
  make_poison(cv_word(b, base, CV_ROW_POISON));
  u_model.dec_expect(cv_word(b, base, CV_ROW_POISON), '0, '0, oc, d);
  n_checks++;
  if (oc != CV_OC_POISON)
    `SK_ERR(("cov: word 0x%0h made poison, model outcome %0d", cv_word(b, base, CV_ROW_POISON),
             oc));
endtask

// Each bank gets three sets of planted words. The first is read through every port lane and
// then by the bank's exit scrub pass, the second takes a partial write each on the
// read-modify-write lane, and the third is read by one patrol pass over the cube, whose
// write-backs decode on the read-modify-write lane again.
task automatic t_cov_decode();
  int          rows[$];
  logic [31:0] passes;
  start_all();
  cv_unlock();
  rows = '{CV_ROW_CLEAN, CV_ROW_CORR, CV_ROW_VICTIM, CV_ROW_UE, CV_ROW_POISON};
  for (int b = 0; b < BANKS; b++) begin
    cv_plant_set(b, 8, b % PORTS);
    for (int p = 0; p < PORTS; p++)
      foreach (rows[k]) read_word(p, k, cv_word(b, 8, rows[k]));
    quiesce();
    retain_bank(b);
    exit_bank(b, 0);
    quiesce();
    foreach (rows[k]) check_stored(cv_word(b, 8, rows[k]), "cov_decode: after the exit pass");
    if (b % 4 == 3) check_log();
  end
  for (int b = 0; b < BANKS; b++) begin
    cv_plant_set(b, 24, (b + 1) % PORTS);
    foreach (rows[k]) begin
      logic [STRB_W-1:0] s;
      s = '0;
      s[(3 * k + b) % STRB_W] = 1'b1;
      s[STRB_W-1-k] = 1'b1;
      write_partial((b + k) % PORTS, k, cv_word(b, 24, rows[k]), rand_data(), s);
    end
    quiesce();
    foreach (rows[k]) check_stored(cv_word(b, 24, rows[k]), "cov_decode: after the partial write");
    if (b % 4 == 3) check_log();
  end
  for (int b = 0; b < BANKS; b++) cv_plant_set(b, 40, (b + 2) % PORTS);
  check_log();
  scrub_start(4);
  scrub_wait_passes(1, 2 * 4 * NWORDS, passes);
  scrub_stop();
  quiesce();
  u_model.patrol_settle(1);
  for (int b = 0; b < BANKS; b++)
    foreach (rows[k]) check_stored(cv_word(b, 40, rows[k]), "cov_decode: after the patrol pass");
  check_log();
  summary = $sformatf(
      "clean, corrected, address-error, uncorrectable and poison words of %0d banks read by %0d ports, exit passes, partial writes and a patrol pass",
      BANKS, PORTS);
endtask

// ---------------------------------------------------------------------------------------------
// injection kind, target and trigger

// Every kind with an exact or a bank-wide match, explicit or drawn masks, one-shot or every
// access, on the first or a later matching access. The triggers are reads of one word on the
// selected port. The unit must fire once a one-shot and twice every-access, and a one-shot must
// not fire again.
task automatic t_cov_inject();
  int n;
  int fired;
  start_all();
  cv_unlock();
  n = 0;
  fired = 0;
  for (int kind = CV_KIND_STORED; kind <= CV_KIND_ADDR; kind++) begin
    for (int target = 0; target < 4; target++) begin
      for (int trigger = 0; trigger < 4; trigger++) begin
        bit          wide;
        bit          lfsr;
        bit          every;
        int          nth;
        int          want;
        int          p;
        int          b;
        longint      w;
        logic [31:0] f0;
        logic [31:0] f1;
        logic [31:0] last;
        wide  = target >= 2;
        lfsr  = target % 2;
        every = trigger >= 2;
        nth   = (trigger % 2) ? 2 + n % 2 : n % 2;
        want  = every ? 2 : 1;
        p     = n % PORTS;
        b     = (5 * n) % BANKS;
        w     = u_model.word_at(b, 16 + 2 * n);
        write_word(p, 1, w, rand_data());
        quiesce();
        if (kind == CV_KIND_ADDR) apb_wr(CV_INJ_ROW_FLIP, 32'h1 << (n % ROW_W));
        else if (!lfsr) begin
          cv_smask_t m;
          m = '0;
          m[(29 * n) % DATA_W] = 1'b1;
          cv_set_mask(m);
        end
        apb_wr(CV_INJ_MATCH, 32'(u_model.fold_of(w)));
        apb_wr(CV_INJ_MATCH_MASK, wide ? 32'(BANKS - 1) : CV_FOLD_ALL);
        apb_wr(CV_INJ_NTH, nth);
        if (lfsr) apb_wr(CV_INJ_SEED, 32'(1 + 97 * n));
        cv_fired(f0);
        cv_arm(cv_ctrl(kind, every, lfsr, 1, CV_REGION_DATA, p));
        for (int k = 0; k < want * ((nth < 2) ? 1 : nth); k++) begin
          read_one(p, w);
          cv_wait_idle();
        end
        if (!every) begin
          read_one(p, w);
          cv_wait_idle();
        end
        apb_wr(CV_INJ_CTRL, 32'h0);
        quiesce();
        cv_fired(f1);
        apb_rd(CV_INJ_LAST, last);
        n_checks += 2;
        if (f1 - f0 != want)
          `SK_ERR(("cov_inject: kind %0d target %0d trigger %0d (N %0d) fired %0d times, expected %0d",
                   kind, target, trigger, nth, f1 - f0, want));
        if (last[31] !== 1'b1 || last[25:24] !== 2'(kind) ||
            last[WORD_W-1:0] !== u_model.fold_of(w))
          `SK_ERR(("cov_inject: INJ_LAST 0x%08h, expected kind %0d at fold address 0x%0h", last,
                   kind, u_model.fold_of(w)));
        fired += f1 - f0;
        // the word as the faults left it, read on another port, then written clean
        read_one((p + 1) % PORTS, w);
        write_word(p, 3, w, rand_data());
        quiesce();
        if (n % 8 == 7) check_log();
        n++;
      end
    end
  end
  check_log();
  summary = $sformatf("%0d injection set-ups, every kind, target and trigger, %0d faults applied",
                      n, fired);
endtask

endclass
