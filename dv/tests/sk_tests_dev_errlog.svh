// repeat-address detection, the hard-fault list and interrupt spacing

localparam int EL_HARD_N = 8;
localparam logic [11:0] REG_HARD_COUNT = 12'h054;
localparam logic [11:0] REG_HARD_INFO = 12'h058;
localparam logic [11:0] REG_HARD_CLEAR = 12'h05c;
localparam logic [11:0] REG_HARD_ADDR0 = 12'h180;

class sk_tests_dev_errlog extends sk_tb_steps;

// The model does not predict hard faults or the interrupt spacing, so these tests check them
// from the interface specification.
task automatic el_expect(input logic [11:0] a, input logic [31:0] exp, input string what);
  logic [31:0] v;
  apb_rd(a, v);
  n_checks++;
  if (v !== exp) `SK_ERR(("%s: register 0x%03h read 0x%08h, expected 0x%08h", what, a, v, exp));
endtask

task automatic el_expect_bit(input logic [11:0] a, input int i, input logic exp,
                             input string what);
  logic [31:0] v;
  apb_rd(a, v);
  n_checks++;
  if (v[i] !== exp) `SK_ERR(("%s: register 0x%03h bit %0d is %b, expected %b", what, a, i, v[i], exp));
endtask

task automatic el_expect_pin(input logic lv, input logic exp, input string what);
  n_checks++;
  if (lv !== exp) `SK_ERR(("%s: level %b, expected %b", what, lv, exp));
endtask

// one stuck data bit: error seen, word rewritten, error seen again
task automatic el_stuck_round(input longint w, input int i, input int p, input bit rewrite);
  flip_word_bit(w, i);
  read_one(p, w);
  if (rewrite) begin
    write_word((p + 1) % PORTS, 1, w, rand_data());
    quiesce();
    flip_word_bit(w, i);
    read_one((p + 2) % PORTS, w);
  end
endtask

task automatic el_hard_list_expect(input longint words[$], input int n, input bit ovf,
                                   input string what);
  el_expect(REG_HARD_INFO, {23'h0, ovf, 4'h0, 4'(n)}, what);
  for (int k = 0; k < EL_HARD_N; k++)
    el_expect(REG_HARD_ADDR0 + 12'(4 * k), (k < n) ? {1'b1, 31'(u_model.fold_of(words[k]))} : '0,
              what);
endtask

task automatic t_hard_fault_repeat();
  longint w;
  int i;
  longint words[$];
  start_all();
  w = $urandom_range(NWORDS - 1);
  i = $urandom_range(DATA_W - 1);
  words.push_back(w);
  write_word(0, 1, w, rand_data());
  quiesce();
  // first error: entered, no hard fault
  el_stuck_round(w, i, 0, 0);
  el_expect(REG_HARD_COUNT, 0, "after the first error");
  el_expect_pin(alarm_hard, 0, "alarm_hard after the first error");
  // seen again before any rewrite: still no hard fault
  read_one(1 % PORTS, w);
  el_expect(REG_HARD_COUNT, 0, "after a second read without a rewrite");
  el_hard_list_expect(words, 0, 0, "no hard fault yet");
  // rewritten in full, the bit fails again: hard fault
  write_word(1 % PORTS, 1, w, rand_data());
  quiesce();
  flip_word_bit(w, i);
  read_one(2 % PORTS, w);
  el_expect(REG_HARD_COUNT, 1, "after the repeat");
  el_hard_list_expect(words, 1, 0, "after the repeat");
  el_expect_pin(alarm_hard, 1, "alarm_hard after the repeat");
  el_expect_bit(REG_STATUS, 2, 1'b1, "STATUS.HARD_FAULT after the repeat");
  el_expect_bit(REG_ALARM, 2, 1'b1, "ALARM bit alarm_hard after the repeat");
  // the flag was cleared by the fault: another read is no new fault
  read_one(3 % PORTS, w);
  el_expect(REG_HARD_COUNT, 1, "after a read with the flag cleared");
  // clears
  apb_wr(REG_STATUS, 32'h4);
  repeat (2) @(posedge clk);
  el_expect_pin(alarm_hard, 0, "alarm_hard after the status clear");
  el_expect_bit(REG_STATUS, 2, 1'b0, "STATUS.HARD_FAULT after its clear");
  apb_wr(REG_HARD_COUNT, 0);
  el_expect(REG_HARD_COUNT, 0, "after the count clear");
  el_hard_list_expect(words, 1, 0, "the count clear leaves the list");
  apb_wr(REG_HARD_CLEAR, 1);
  el_hard_list_expect(words, 0, 0, "after the list clear");
  check_log();
  summary = "a stuck bit seen, rewritten and seen again is one hard fault with its fold address";
endtask

task automatic t_hard_list_overflow();
  longint words[$];
  int bits[$];
  start_all();
  while (words.size() < EL_HARD_N + 1) begin
    longint w;
    bit dup;
    w = $urandom_range(NWORDS - 1);
    dup = 0;
    foreach (words[j]) if (words[j] == w) dup = 1;
    if (!dup) begin
      words.push_back(w);
      bits.push_back($urandom_range(DATA_W - 1));
    end
  end
  for (int k = 0; k < EL_HARD_N; k++) begin
    el_stuck_round(words[k], bits[k], k % PORTS, 1);
    el_expect(REG_HARD_COUNT, k + 1, "filling the list");
  end
  el_hard_list_expect(words, EL_HARD_N, 0, "full list");
  // a repeat of an address in the full list: counted, no overflow
  write_word(0, 1, words[0], rand_data());
  quiesce();
  flip_word_bit(words[0], bits[0]);
  read_one(1 % PORTS, words[0]);
  el_expect(REG_HARD_COUNT, EL_HARD_N + 1, "a listed address again");
  el_hard_list_expect(words, EL_HARD_N, 0, "a listed address again");
  // the ninth distinct address overflows
  el_stuck_round(words[EL_HARD_N], bits[EL_HARD_N], 2 % PORTS, 1);
  el_expect(REG_HARD_COUNT, EL_HARD_N + 2, "the ninth address");
  el_hard_list_expect(words, EL_HARD_N, 1, "the ninth address");
  apb_wr(REG_HARD_CLEAR, 1);
  el_hard_list_expect(words, 0, 0, "after the list clear");
  el_expect(REG_HARD_COUNT, EL_HARD_N + 2, "the list clear leaves the count");
  check_log();
  summary = "nine distinct hard faults fill the list of eight and set its overflow";
endtask

// irq level sampled between edges
task automatic el_wait_irq(input logic lv, input int limit, input string what);
  for (int c = 0; c < limit; c++) begin
    @(negedge clk);
    if (irq === lv) return;
  end
  `SK_ERR(("%s: irq not %b within %0d cycles", what, lv, limit));
endtask

task automatic t_irq_spacing();
  localparam int SPACING = 200;
  longint w;
  int bits[$];
  int low;
  bit ue_seen;
  start_all();
  apb_wr(REG_IRQ_SPACING, SPACING);
  apb_wr(REG_IRQ_ENABLE, 32'h2);
  w = $urandom_range(NWORDS - 1);
  pick_bits(ECC_T + 1, bits);
  foreach (bits[j]) flip_word_bit(w, bits[j]);
  read_one(0, w);
  el_wait_irq(1'b1, 50, "first uncorrectable read");
  check_log();
  // clear, then a second uncorrectable read right away
  fork
    apb_wr(REG_STATUS, 32'h2);
    el_wait_irq(1'b0, 50, "the status clear");
  join
  read_word(1 % PORTS, 0, w);
  low = 1;
  ue_seen = 0;
  while (irq === 1'b0 && low <= SPACING + 100) begin
    @(negedge clk);
    if (alarm_ue) ue_seen = 1;
    if (irq === 1'b0) low++;
  end
  n_checks++;
  // low in the falling cycle and the IRQ_SPACING cycles after it
  if (low != SPACING + 1)
    `SK_ERR(("irq_spacing: irq low for %0d cycles after the fall, expected %0d", low, SPACING + 1));
  n_checks++;
  if (!ue_seen) `SK_ERR(("irq_spacing: alarm_ue not set during the spacing"));
  quiesce();
  check_log();
  // spacing 0: unlimited
  apb_wr(REG_IRQ_SPACING, 0);
  fork
    apb_wr(REG_STATUS, 32'h2);
    el_wait_irq(1'b0, 50, "the second status clear");
  join
  read_one(2 % PORTS, w);
  el_expect_pin(irq, 1, "irq with no spacing");
  check_log();
  summary = "irq held low for IRQ_SPACING cycles after it fell, then raised by a pending UE";
endtask

task automatic t_dispatch_dev_errlog(input string name, inout bit found);
  case (name)
    "hard_fault_repeat": begin
      found = 1;
      t_hard_fault_repeat();
    end
    "hard_list_overflow": begin
      found = 1;
      t_hard_list_overflow();
    end
    "irq_spacing": begin
      found = 1;
      t_irq_spacing();
    end
    default: ;
  endcase
endtask

endclass
