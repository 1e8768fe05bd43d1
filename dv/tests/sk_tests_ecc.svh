// stored errors through the macro backdoor: correction, detection, poison, address faults

// reorder-buffer macros through their backdoor, one request at a time
localparam int ROB_SLOTS = 64;
localparam int ROB_TILE_W = 64;
int          rb_port;
int          rb_tile;
int          rb_addr;
logic [63:0] rb_mask;
bit          rb_done;
event        rb_go;

`ifndef SK_NO_BACKDOOR
for (genvar p = 0; p < PORTS; p++) begin : g_rob_bd
  for (genvar k = 0; k < DATA_W / ROB_TILE_W; k++) begin : g_tile
    always @(rb_go) begin
      if (rb_port == p && rb_tile == k) begin
        u_dut.g_port[p].u_rob.u_rf.g_macro.g_tile[k].u_macro.flip(6'(rb_addr), rb_mask);
        rb_done = 1'b1;
      end
    end
  end
end
`endif

class sk_tests_ecc extends sk_tb_steps;

// 1 and 2 bit flips corrected, 3 bits detected, alarms and the log against the model
task automatic t_flips();
  int            bits[$];
  longint        w;
  int            nw;
  logic   [31:0] v;
  start_all();
  apb_wr(REG_CE_THRESH, 5);
  apb_wr(REG_IRQ_ENABLE, 5'h13);
  nw = 0;
  // written and never-written words, every kind of stored bit
  for (int k = 0; k < 24; k++) begin
    w = $urandom_range(NWORDS - 1);
    if (k % 2) begin
      write_word(k % PORTS, 1, w, rand_data());
      quiesce();
    end
    case (k % 6)
      0: bits = '{$urandom_range(DATA_W - 1)};
      1: bits = '{STORED_CHECK0 + $urandom_range(GF_M * ECC_T - 1)};
      2: bits = '{STORED_PARITY};
      3: bits = '{$urandom_range(DATA_W - 1), STORED_PARITY};
      4: pick_bits(2, bits);
      default: pick_bits(ECC_T, bits);
    endcase
    foreach (bits[i]) flip_word_bit(w, bits[i]);
    read_one(k % PORTS, w);
    read_one((k + 1) % PORTS, w);
    nw++;
  end
  check_log();
  // t + 1 bits: slverr with poison, either uncorrectable or address error
  for (int k = 0; k < 8; k++) begin
    w = $urandom_range(NWORDS - 1);
    if (k % 2) begin
      write_word(k % PORTS, 1, w, rand_data());
      quiesce();
    end
    pick_bits(ECC_T + 1, bits);
    foreach (bits[i]) flip_word_bit(w, bits[i]);
    read_one(k % PORTS, w);
    nw++;
  end
  check_log();
  // refused and strobe-less writes change nothing
  apb_wr(REG_STATUS, 32'h1f, 4'hf, 3'b000);
  apb_wr(REG_STATUS, 32'h1f, 4'he);
  apb_wr(REG_UE_COUNT, 0, 4'h0);
  apb_wr(REG_ADDR_COUNT, 0, 4'hf, 3'b000);
  for (int b = 0; b < BANKS; b++) apb_wr(REG_CE_COUNT0 + 4 * b, 0, 4'h0);
  apb_wr(REG_CAPTURE_CLEAR, 32'h3, 4'he);
  check_log();
  // status is write-one-to-clear, counters clear on write, captures clear
  apb_wr(REG_STATUS, 32'h1);
  apb_rd(REG_STATUS, v);
  apb_rd(REG_ALARM, v);
  apb_wr(REG_STATUS, 32'h1f);
  apb_wr(REG_UE_COUNT, 0);
  apb_wr(REG_ADDR_COUNT, 0);
  for (int b = 0; b < BANKS; b++) apb_wr(REG_CE_COUNT0 + 4 * b, 0);
  apb_wr(REG_CAPTURE_CLEAR, 32'h3);
  check_log();
  // one more event after the clears
  w = 5;
  flip_word_bit(w, 3);
  read_one(0, w);
  check_log();
  // each alarm again from a read on every port, and from a read-modify-write
  apb_wr(REG_CE_THRESH, 1);
  for (int p = 0; p < PORTS; p++) begin
    apb_wr(REG_STATUS, 32'h3);
    w = 64 + 3 * p;
    flip_word_bit(w, 7);
    read_one(p, w);
    pick_bits(ECC_T + 1, bits);
    foreach (bits[i]) flip_word_bit(w + 1, bits[i]);
    read_one(p, w + 1);
    check_log();
  end
  apb_wr(REG_STATUS, 32'h3);
  flip_word_bit(200, 9);
  write_partial(0, 1, 200, rand_data(), STRB_W'(1));
  quiesce();
  pick_bits(ECC_T + 1, bits);
  foreach (bits[i]) flip_word_bit(201, bits[i]);
  write_partial(0, 1, 201, rand_data(), STRB_W'(1));
  quiesce();
  check_log();
  summary = $sformatf("%0d words with 1 to %0d stored errors read on every port", nw, ECC_T + 1);
endtask

// a row's codeword copied into another row of the same or another bank: address error
task automatic t_fold_fault();
  logic [STORED_W-1:0] cw;
  int n;
  start_all();
  n = 0;
  for (int k = 0; k < 12; k++) begin
    int     bank;
    int     row;
    int     drow;
    int     dbank;
    longint src;
    longint dst;
    bank = $urandom_range(BANKS - 1);
    row  = $urandom_range(ROWS - 1);
    case (k % 4)
      0: begin
        dbank = bank;
        drow  = row ^ (1 << $urandom_range(ROW_W - 1));
      end
      1: begin
        dbank = bank;
        drow  = row ^ 3;
      end
      2: begin
        dbank = bank ^ 1;
        drow  = row;
      end
      default: begin
        dbank = bank;
        drow  = row ^ 7;
      end
    endcase
    src = u_model.word_at(bank, row);
    dst = u_model.word_at(dbank, drow % ROWS);
    write_word(k % PORTS, 1, src, rand_data());
    write_word(k % PORTS, 1, dst, rand_data());
    quiesce();
    bd_peek(bank, row, cw);
    bd_poke(dbank, drow % ROWS, cw);
    u_model.copy_stored(src, dst);
    read_one(k % PORTS, dst);
    read_one(k % PORTS, src);
    n++;
  end
  check_log();
  summary = $sformatf("%0d codewords copied into another row: address errors", n);
endtask

// partial writes over corrected, uncorrectable and poison words
task automatic t_partial_bad();
  int                  bits[$];
  longint              w;
  logic   [STRB_W-1:0] s;
  start_all();
  for (int b = 0; b < STRB_W; b++) s[b] = (b % 3 == 0);
  for (int k = 0; k < 6; k++) begin
    w = 1000 % NWORDS + 17 * k;
    write_word(0, 1, w, rand_data());
    quiesce();
    // corrected: merged into the corrected data, logged by the read-modify-write lane
    pick_bits(1 + k % ECC_T, bits);
    foreach (bits[i]) flip_word_bit(w, bits[i]);
    write_partial(k % PORTS, 2, w, rand_data(), s);
    quiesce();
    read_one(k % PORTS, w);
    check_log();
    // uncorrectable: written as poison, b slverr
    pick_bits(ECC_T + 1, bits);
    foreach (bits[i]) flip_word_bit(w, bits[i]);
    write_partial(k % PORTS, 3, w, rand_data(), s);
    quiesce();
    read_one((k + 1) % PORTS, w);
    check_log();
    // poison stays poison under another partial write
    write_partial(k % PORTS, 4, w, rand_data(), ~s);
    quiesce();
    read_one(k % PORTS, w);
    // poison plus one upset reads uncorrectable
    if (k % 2) begin
      int u;
      u = $urandom_range(STORED_W - 1);
      flip_word_bit(w, u);
      read_one(k % PORTS, w);
      flip_word_bit(w, u);
    end
    check_log();
    // a full write clears it
    write_word((k + 2) % PORTS, 5, w, rand_data());
    quiesce();
    read_one(k % PORTS, w);
    check_log();
  end
  summary = "partial writes over corrected, uncorrectable and poison words";
endtask

// stored words in the macro against the model's encoder and the column order
task automatic t_codeword();
  logic [STORED_W-1:0] ph;
  logic [STORED_W-1:0] exp;
  int n;
  start_all();
  n = 0;
  // zero fill
  for (int k = 0; k < 32; k++) begin
    longint w;
    w = $urandom_range(NWORDS - 1);
    bd_peek(u_model.bank_of(w), u_model.row_of(w), ph);
    exp = u_model.stored_of(w);
    if (phys_to_logical(ph) !== exp)
      `SK_ERR(("codeword: fill word 0x%0h stored %h, expected %h", w, phys_to_logical(ph), exp));
    n++;
  end
  // written words
  for (int k = 0; k < 32; k++) begin
    longint w;
    w = $urandom_range(NWORDS - 1);
    write_word(k % PORTS, 0, w, rand_data());
    quiesce();
    bd_peek(u_model.bank_of(w), u_model.row_of(w), ph);
    exp = u_model.stored_of(w);
    if (phys_to_logical(ph) !== exp)
      `SK_ERR(("codeword: word 0x%0h stored %h, expected %h", w, phys_to_logical(ph), exp));
    n++;
  end
  summary = $sformatf("%0d stored codewords equal the specification's encoding", n);
endtask

// aligned sequential and strided runs put exactly one word in each bank
task automatic t_hash();
  logic [STORED_W-1:0] ph;
  int runs;
  start_all();
  runs = 0;
  for (int s = 0; s <= 4; s++) begin
    longint              base;
    longint              stride;
    int                  hits   [32];
    logic   [DATA_W-1:0] mark;
    stride = longint'(1) << s;
    base = ($urandom_range(NWORDS / (BANKS * stride) - 1)) * BANKS * stride;
    mark = rand_data();
    mark[31:0] = 32'h5a5a0000 + s;
    for (int k = 0; k < BANKS; k++) begin
      logic [DATA_W-1:0] d;
      d = mark;
      d[47:32] = k;
      write_word(k % PORTS, 0, base + k * stride, d);
    end
    quiesce();
    for (int b = 0; b < 32; b++) hits[b] = 0;
    for (int b = 0; b < BANKS; b++) begin
      for (int r = 0; r < ROWS; r++) begin
        logic [STORED_W-1:0] lg;
        bd_peek(b, r, ph);
        lg = phys_to_logical(ph);
        if (lg[31:0] == mark[31:0] && lg[DATA_W-1:48] == mark[DATA_W-1:48]) begin
          hits[b]++;
          if (u_model.bank_of(
                  base + lg[47:32] * stride
              ) != b || u_model.row_of(
                  base + lg[47:32] * stride
              ) != r)
            `SK_ERR(("hash: word %0d of the run found in bank %0d row %0d", lg[47:32], b, r));
        end
      end
    end
    for (int b = 0; b < BANKS; b++)
    if (hits[b] != 1)
      `SK_ERR(
          ("hash: stride %0d run at word 0x%0h puts %0d words in bank %0d", stride, base,
                 hits[b], b));
    runs++;
  end
  summary = $sformatf("%0d aligned runs (strides 1 to 16) hold one word in every bank", runs);
endtask

// the model's encoder, syndromes and outcomes against the galois vector files of this build
task automatic t_vectors();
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
      `SK_ERR(("vectors: cannot open %s/%s (make vectors)", dir, files[f]));
      continue;
    end
    while (!$feof(
        fd
    )) begin
      logic [  DATA_W-1:0] d;
      logic [  DATA_W-1:0] dout;
      logic [  WORD_W-1:0] fold;
      logic [  WORD_W-1:0] ferr;
      logic [STORED_W-1:0] cw;
      logic [STORED_W-1:0] err;
      logic [STORED_W-1:0] pat;
      logic [GF_M*ECC_T:0] syn;
      int                  poison;
      int                  outcome;
      int                  nfix;
      logic [         4:0] om;
      if ($fscanf(
              fd,
              "%h %h %d %h %h %h %d %d %h %h",
              d,
              fold,
              poison,
              cw,
              err,
              ferr,
              outcome,
              nfix,
              dout,
              syn
          ) != 10)
        break;
      pat = poison ? u_model.poison_pat() : '0;
      if ((u_model.gf_encode(d, fold) ^ pat) !== cw)
        `SK_ERR(("vectors: data %h fold %h encodes to %h, galois %h", d, fold, u_model.gf_encode(
                d, fold) ^ pat, cw));
      if (u_model.gf_syndrome(err ^ pat, ferr) !== syn)
        `SK_ERR(
            ("vectors: error %h fold error %h syndrome %h, galois %h", err ^ pat, ferr,
                 u_model.gf_syndrome(
            err ^ pat, ferr), syn));
      om = u_model.classify_err(err, poison, ferr);
      if (outcome > 4 || !om[outcome])
        `SK_ERR(
            ("vectors: error %h fold error %h poison %0d: galois outcome %0d, model allows %b",
                 err, ferr, poison, outcome, om));
      n++;
    end
    $fclose(fd);
  end
  n_checks += n;
  summary = $sformatf("%0d galois vectors of %s against the model", n, dir);
endtask

// flip data bit i of the entry at a slot address
task automatic rob_flip(input int p, input int addr, input int i);
`ifdef SK_NO_BACKDOOR
  `SK_ERR(("tb: built without the macro backdoor, the test cannot run"));
`else
  rb_port = p;
  rb_tile = i / ROB_TILE_W;
  rb_addr = addr;
  rb_mask = 64'h1 << (i % ROB_TILE_W);
  rb_done = 1'b0;
  ->rb_go;
  wait (rb_done);
`endif
endtask

// design-review finding 15: a parity error in a reorder-buffer entry answers SLVERR with poison.
// The specification fixes that a beat with a buffer parity error is SLVERR with RPOISON and that
// at most three beats of a port sit outside the buffer (the two R slice entries and the buffer's
// read register); a clean word read
// without one is OKAY with its data. Buffer parity is not a decode, so the model has no part in
// those beats: its monitor is paused while they drain, this task checks them against the model's
// word values, and the model's queue drops the 16 reads. The stored words are untouched, so later
// reads go through the model again.
task automatic t_rob_parity();
  localparam int P = 0;
  localparam int NREAD = 16;
  localparam int ID_RD = 2;
  longint      ws  [$];
  longint      t0;
  int          n;
  int          n_ok;
  int          n_bad;
  logic [1:0]  resp;
  start_all();
  while (ws.size() < NREAD) begin
    longint w;
    bit     dup;
    w   = $urandom_range(NWORDS - 1);
    dup = 0;
    foreach (ws[j]) if (ws[j] == w) dup = 1;
    if (!dup) begin
      ws.push_back(w);
      write_word(P, 1, w, rand_data());
    end
  end
  quiesce();
  // rready low, every read returned to the buffer
  k_rready_pct[P] = 0;
  repeat (4) @(posedge clk);
  foreach (ws[k]) read_word(P, ID_RD, ws[k]);
  t0 = cycle;
  while (c_ar_done[P] != c_ar_pushed[P] && cycle - t0 < 1000) @(posedge clk);
  if (c_ar_done[P] != c_ar_pushed[P])
    `SK_ERR(("rob_parity: %0d of %0d reads accepted", c_ar_done[P] - (c_ar_pushed[P] - NREAD),
             NREAD));
  repeat (200) @(posedge clk);
  if (s_axi_rvalid[P] !== 1'b1) `SK_ERR(("rob_parity: no r beat waiting after 200 cycles"));
  // one data bit of every slot address
  // a clock passes now and then, the iterations of a time step are bounded
  for (int s = 0; s < ROB_SLOTS; s++) begin
    if (s % 16 == 15) @(negedge clk);
    rob_flip(P, s, $urandom_range(DATA_W - 1));
  end
  // drain with the model paused, rready driven from the clock edge as the bfm does
  @(posedge clk);
  armed = 1'b0;
  g_axi[P].u_bfm.rready <= 1'b1;
  n = 0;
  n_ok = 0;
  n_bad = 0;
  t0 = cycle;
  while (n < NREAD && cycle - t0 < 2000) begin
    @(posedge clk);
    if (s_axi_rvalid[P] && s_axi_rready[P]) begin
      resp = s_axi_rresp[P*2+:2];
      n_checks++;
      if (s_axi_rid[P*ID_W+:ID_W] != ID_RD || s_axi_rlast[P] !== 1'b1)
        `SK_ERR(("rob_parity: beat %0d rid %0h rlast %0b, expected %0h and 1", n,
                 s_axi_rid[P*ID_W+:ID_W], s_axi_rlast[P], ID_RD));
      if (resp == 2'b10 && s_axi_rpoison[P] === 1'b1) n_bad++;
      else if (resp == 2'b00 && s_axi_rpoison[P] === 1'b0 && n < 3 &&
               s_axi_rdata[P*DATA_W+:DATA_W] == u_model.value_of(ws[n]))
        n_ok++;
      else
        `SK_ERR(("rob_parity: beat %0d word 0x%0h resp %0d poison %0b data %h; expected SLVERR with poison%s",
                 n, ws[n], resp, s_axi_rpoison[P], s_axi_rdata[P*DATA_W+:DATA_W],
                 (n < 3) ? $sformatf(" or OKAY data %h", u_model.value_of(ws[n])) :
                 $sformatf(" (written data %h)", u_model.value_of(ws[n]))));
      n++;
    end
  end
  g_axi[P].u_bfm.rready <= 1'b0;
  @(negedge clk);
  c_r_done[P] += n;
  c_rlast_done[P] += n;
  for (int k = 0; k < NREAD && u_model.rd_q[P].size() != 0; k++)
    void'(u_model.rd_q[P].pop_front());
  if (n != NREAD) `SK_ERR(("rob_parity: %0d of %0d beats after 2000 cycles", n, NREAD));
  if (s_axi_rvalid[P] !== 1'b0) `SK_ERR(("rob_parity: an r beat beyond the 16 reads"));
  if (n_bad < NREAD - 3)
    `SK_ERR(("rob_parity: %0d of %0d beats SLVERR with poison, expected at least %0d", n_bad,
             NREAD, NREAD - 2));
  k_rready_pct[P] = 100;
  @(posedge clk);
  armed = 1'b1;
  // the stored words are untouched
  foreach (ws[k]) read_word(P, 3, ws[k]);
  foreach (ws[k]) read_word((P + 1) % PORTS, 4, ws[k]);
  quiesce();
  summary = $sformatf(
      "%0d reads held in the reorder buffer, every slot flipped: %0d SLVERR with poison, %0d OKAY from the R slice; words read back clean",
      NREAD, n_bad, n_ok);
endtask

task automatic t_dispatch_ecc(input string name, inout bit found);
  case (name)
    "flips": t_flips();
    "flip_fold": t_fold_fault();
    "partial_bad": t_partial_bad();
    "codeword": t_codeword();
    "vectors": t_vectors();
    "hash_runs": t_hash();
    "rob_parity": t_rob_parity();
    default: return;
  endcase
  found = 1;
endtask

endclass
