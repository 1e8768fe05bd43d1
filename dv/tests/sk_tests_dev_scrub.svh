// patrol scrubber and exit passes

localparam logic [11:0] REG_SCRUB_CTRL = 12'h030;
localparam logic [11:0] REG_SCRUB_PASSES = 12'h034;
localparam logic [11:0] REG_SCRUB_LAST = 12'h038;
localparam logic [11:0] REG_SCRUB_POS = 12'h03c;
localparam int SC_LANE_SCRUB = PORTS + 1;
localparam int SC_LANE_RMW = PORTS;

class sk_tests_dev_scrub extends sk_tb_steps;

// The model and the register checker's refusal rule do not know the patrol registers yet, so
// these accesses are made with both paused.
task automatic sc_pause(input bit on);
  @(negedge clk);
  armed = !on;
`ifndef SK_NETLIST
  if (on) $assertoff(0, u_dut.u_regs.u_sk_regs_chk.a_refuse);
  else $asserton(0, u_dut.u_regs.u_sk_regs_chk.a_refuse);
`endif
endtask

task automatic sc_wr(input logic [11:0] a, input logic [31:0] d);
  sc_pause(1);
  apb_wr(a, d);
  sc_pause(0);
endtask

task automatic sc_rd(input logic [11:0] a, output logic [31:0] d);
  sc_pause(1);
  apb_rd(a, d);
  sc_pause(0);
endtask

// outcome of a decode of quiet word w, by the model
function automatic logic [4:0] sc_outcome(input longint w);
  u_model.touch(w);
  return u_model.classify(u_model.sts[w][0], w);
endfunction

// a decode of quiet word w on lane src, told to the model as an event
function automatic void sc_event(input longint w, input int src);
  logic [4:0] om;
  om = sc_outcome(w);
  if (om == 5'b00001) return;
  u_model.event_in(u_model.make_event(u_model.sts[w][0], w, src, om), cycle + 8);
endfunction

// the patrol's read of w and its write-back, by the outcome the model gives
function automatic void sc_visit(input longint w);
  logic [4:0] om;
  om = sc_outcome(w);
  sc_event(w, SC_LANE_SCRUB);
  if (om == 5'b00001 || om == 5'b10000) return;
  // the engine reads the word again under its lock, with the same outcome
  sc_event(w, SC_LANE_RMW);
  if (om == 5'b00010) begin
    u_model.sts[w][0].flips = '0;
  end else if ((om & 5'b10011) == 5'b00000) begin
    u_model.sts[w][0].val = u_model.sts[w][0].val ^ u_model.sts[w][0].flips[DATA_W-1:0];
    u_model.sts[w][0].flips = '0;
    u_model.sts[w][0].poison = 1'b1;
  end else begin
    u_model.make_uncertain("a patrol read of unpredictable outcome");
  end
endfunction

// the stored word in the macro against the model
task automatic sc_check_stored(input longint w, input string what);
  logic [STORED_W-1:0] ph;
  logic [STORED_W-1:0] exp;
  bd_peek(u_model.bank_of(w), u_model.row_of(w), ph);
  exp = u_model.stored_of(w);
  n_checks++;
  if (phys_to_logical(ph) !== exp)
    `SK_ERR(("%s: word 0x%0h stored %h, expected %h", what, w, phys_to_logical(ph), exp));
endtask

// one patrol pass at the given period, then the patrol is turned off
task automatic sc_one_pass(input int period, input string what);
  logic   [31:0] v;
  longint        t0;
  longint        limit;
  apb_wr(REG_SCRUB_PERIOD, period);
  sc_wr(REG_SCRUB_CTRL, 32'h1);
  t0 = cycle;
  limit = longint'(NWORDS) * period * 2;
  repeat (200) @(posedge clk);
  sc_rd(REG_SCRUB_POS, v);
  n_checks++;
  if (v[31] !== 1'b1 || v[30:0] >= NWORDS)
    `SK_ERR(("%s: SCRUB_POS 0x%0h while on, expected bit 31 set and a word address", what, v));
  do begin
    repeat (64) @(posedge clk);
    sc_rd(REG_SCRUB_PASSES, v);
  end while (v == 0 && cycle - t0 < limit);
  sc_wr(REG_SCRUB_CTRL, 32'h0);
  n_checks++;
  if (v != 1) `SK_ERR(("%s: SCRUB_PASSES %0d after %0d cycles, expected 1", what, v, cycle - t0));
  sc_rd(REG_SCRUB_LAST, v);
  n_checks++;
  // one credit every period cycles, the first at once; late past period x words
  if (v < longint'(NWORDS - 1) * period + 1 || v > longint'(NWORDS) * period)
    `SK_ERR(("%s: SCRUB_LAST %0d, expected %0d to %0d", what, v,
             longint'(NWORDS - 1) * period + 1, longint'(NWORDS) * period));
  sc_rd(REG_SCRUB_POS, v);
  if (v[31] !== 1'b0) `SK_ERR(("%s: SCRUB_POS 0x%0h after the patrol was turned off", what, v));
  sc_rd(REG_STATUS, v);
  if (v[5] !== 1'b0) `SK_ERR(("%s: STATUS.SCRUB_LATE set after a pass on time", what));
  repeat (100) @(posedge clk);
endtask

// the exit pass reads every row with at most four reads in flight; its length is not specified,
// so the wait allows eight cycles a row
task automatic sc_wait_exit(input int bank);
  logic   [31:0] v;
  longint        t0;
  t0 = cycle;
  u_model.bank_run_known = 0;
  do begin
    repeat (16) @(posedge clk);
    apb_rd(REG_BANK_RUN, v);
  end while (v[bank] !== 1'b1 && cycle - t0 < 8 * ROWS + 200);
  n_checks++;
  if (v != all_banks())
    `SK_ERR(("exit pass: BANK_RUN 0x%0h %0d cycles after release, expected 0x%0h", v, cycle - t0,
             all_banks()));
  $display("exit pass: bank %0d running %0d cycles after release", bank, cycle - t0);
  u_model.bank_run_expect = all_banks();
  u_model.bank_run_known  = 1;
endtask

// words far apart and clear of the first words, which the next pass reaches before the stop
function automatic longint sc_spread(input int k, input int n);
  return 256 + longint'(k) * ((NWORDS - 512) / n) + $urandom_range(64);
endfunction

// flipped words are corrected in the macro by one pass; the patrol and engine reads are logged
task automatic t_sc_patrol_basic();
  longint ws  [$];
  int     bits[$];
  start_all();
  for (int k = 0; k < 8; k++) begin
    longint w;
    w = sc_spread(k, 8);
    if (k % 2) begin
      write_word(k % PORTS, 1, w, rand_data());
      quiesce();
    end
    pick_bits(1 + k % ECC_T, bits);
    foreach (bits[i]) flip_word_bit(w, bits[i]);
    ws.push_back(w);
  end
  sc_one_pass(5, "patrol_basic");
  foreach (ws[k]) sc_visit(ws[k]);
  foreach (ws[k]) sc_check_stored(ws[k], "patrol_basic");
  check_log();
  foreach (ws[k]) read_word(k % PORTS, 2, ws[k]);
  quiesce();
  check_log();
  summary = $sformatf("%0d words with 1 to %0d flips corrected by one pass", ws.size(), ECC_T);
endtask

// uncorrectable words become poison, poison words are left as they are
task automatic t_sc_patrol_poison();
  longint              ue  [$];
  longint              po  [$];
  int                  bits[$];
  logic   [STRB_W-1:0] s;
  start_all();
  for (int b = 0; b < STRB_W; b++) s[b] = (b % 2 == 0);
  for (int k = 0; k < 8; k++) begin
    longint w;
    w = sc_spread(k, 8);
    write_word(k % PORTS, 1, w, rand_data());
    quiesce();
    pick_bits(ECC_T + 1, bits);
    foreach (bits[i]) flip_word_bit(w, bits[i]);
    // every second word is made poison by a partial write first
    if (k % 2) begin
      write_partial(k % PORTS, 3, w, rand_data(), s);
      quiesce();
      po.push_back(w);
    end else begin
      ue.push_back(w);
    end
  end
  check_log();
  sc_one_pass(6, "patrol_poison");
  for (int k = 0; k < 8; k++) begin
    longint w;
    w = (k % 2) ? po[k/2] : ue[k/2];
    sc_visit(w);
  end
  foreach (ue[k]) sc_check_stored(ue[k], "patrol_poison");
  foreach (po[k]) sc_check_stored(po[k], "patrol_poison");
  check_log();
  foreach (ue[k]) read_word(k % PORTS, 2, ue[k]);
  foreach (po[k]) read_word(k % PORTS, 2, po[k]);
  quiesce();
  check_log();
  summary = $sformatf("%0d uncorrectable words written as poison, %0d poison words left",
                      ue.size(), po.size());
endtask

// a period below the patrol's read rate: credits pile up, the slot turns urgent, the pass is late
task automatic t_sc_patrol_late();
  logic   [31:0] v;
  longint        t0;
  start_all();
  apb_wr(REG_SCRUB_BACKLOG, 2);
  apb_wr(REG_SCRUB_PERIOD, 1);
  sc_wr(REG_SCRUB_CTRL, 32'h1);
  t0 = cycle;
  do begin
    repeat (64) @(posedge clk);
    sc_rd(REG_SCRUB_PASSES, v);
  end while (v == 0 && cycle - t0 < 16 * NWORDS);
  sc_wr(REG_SCRUB_CTRL, 32'h0);
  n_checks++;
  if (v != 1) `SK_ERR(("patrol_late: SCRUB_PASSES %0d, expected 1", v));
  sc_rd(REG_SCRUB_LAST, v);
  n_checks++;
  if (v <= NWORDS) `SK_ERR(("patrol_late: SCRUB_LAST %0d, expected more than %0d", v, NWORDS));
  sc_rd(REG_STATUS, v);
  n_checks++;
  if (v[5] !== 1'b1) `SK_ERR(("patrol_late: STATUS 0x%0h, expected SCRUB_LATE set", v));
  sc_wr(REG_STATUS, 32'h20);
  sc_rd(REG_STATUS, v);
  if (v[5] !== 1'b0) `SK_ERR(("patrol_late: STATUS 0x%0h after its clear", v));
  summary = "period 1: urgent slot, pass late and SCRUB_LATE set once";
endtask

// a bank retained and released runs its exit pass: corrected words rewritten, uncorrectable
// words written as poison over their raw data, poison and clean words left; one event each
task automatic t_sc_exit_scrub();
  int     bank;
  longint ws  [$];
  int     bits[$];
  bit     acc;
  bit     den;
  start_all();
  bank = 3 % BANKS;
  // rows in increasing order, so the events are told to the model in pass order
  for (int k = 0; k < 8; k++) begin
    longint w;
    w = u_model.word_at(bank, 5 + k * (ROWS / 8 - 1));
    write_word(k % PORTS, 1, w, rand_data());
    ws.push_back(w);
  end
  quiesce();
  // corrected, uncorrectable, poison and clean words
  for (int k = 0; k < 8; k++) begin
    case (k % 4)
      0: pick_bits(1 + (k / 4) % ECC_T, bits);
      1, 2: pick_bits(ECC_T + 1, bits);
      default: bits.delete();
    endcase
    foreach (bits[i]) flip_word_bit(ws[k], bits[i]);
    if (k % 4 == 2) begin
      write_partial(0, 3, ws[k], rand_data(), STRB_W'(1));
      quiesce();
    end
  end
  check_log();
  u_model.bank_run_known = 0;
  q_request_stop(bank, acc, den);
  if (!acc || den)
    `SK_ERR(("exit_scrub: idle bank %0d accepted %0d denied %0d, expected an accept", bank, acc,
             den));
  repeat (50) @(posedge clk);
  // a flip while retained is found by the pass as well
  flip_word_bit(ws[3], 0);
  q_request_run(bank);
  sc_wait_exit(bank);
  foreach (ws[k]) begin
    logic [4:0] om;
    om = sc_outcome(ws[k]);
    sc_event(ws[k], SC_LANE_SCRUB);
    if (om == 5'b00010) begin
      u_model.sts[ws[k]][0].flips = '0;
    end else if (om != 5'b00001 && (om & 5'b10011) == 5'b00000) begin
      u_model.sts[ws[k]][0].val = u_model.sts[ws[k]][0].val ^
          u_model.sts[ws[k]][0].flips[DATA_W-1:0];
      u_model.sts[ws[k]][0].flips = '0;
      u_model.sts[ws[k]][0].poison = 1'b1;
    end else if (om != 5'b00001 && om != 5'b10000) begin
      u_model.make_uncertain("an exit-pass read of unpredictable outcome");
    end
  end
  foreach (ws[k]) sc_check_stored(ws[k], "exit_scrub");
  check_log();
  foreach (ws[k]) read_word(k % PORTS, 2, ws[k]);
  quiesce();
  check_log();
  summary = $sformatf("bank %0d retained and released: exit pass over %0d rows", bank, ROWS);
endtask

task automatic t_dispatch_dev_scrub(input string name, inout bit found);
  case (name)
    "patrol_basic": begin t_sc_patrol_basic(); found = 1; end
    "patrol_poison": begin t_sc_patrol_poison(); found = 1; end
    "patrol_late_urgent": begin t_sc_patrol_late(); found = 1; end
    "exit_scrub": begin t_sc_exit_scrub(); found = 1; end
    default: ;
  endcase
endtask

endclass
