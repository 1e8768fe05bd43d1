// q-channel retention, exit and withdrawal

// QREQn passes three synchronizer flops before the state machine sees it; the drain length is
// the specification's DRAIN_CYCLES = LANE_LAT + 10
localparam int PWR_SYNC = 3;
localparam int PWR_SLACK = 4;

class sk_tests_dev_pwr extends sk_tb_steps;

function automatic int pwr_drain_cycles();
`ifdef SK_NETLIST
  `SK_ERR(("tb: the drain length is read from the rtl hierarchy, which a netlist lacks"));
  return 0;
`else
  return u_dut.g_bank[0].u_pwr.LANE_LAT + 10;
`endif
endfunction

// request retention, return the response and the cycles from QREQn low to it
task automatic pwr_stop(input int b, output bit accepted, output bit denied, output int lat);
  longint t0;
  t0 = cycle + 1;
  q_request_stop(b, accepted, denied);
  lat = int'(cycle - t0);
endtask

// q-channel outputs of bank b hold for n cycles
task automatic pwr_hold(input int b, input bit acceptn, input bit deny, input int n,
                        input string what);
  for (int k = 0; k < n; k++) begin
    @(posedge clk);
    if (q_acceptn[b] !== acceptn || q_deny[b] !== deny) begin
      `SK_ERR(("qch: bank %0d %s, cycle %0d: qacceptn %b qdeny %b, expected %b %b", b, what, k,
               q_acceptn[b], q_deny[b], acceptn, deny));
      break;
    end
  end
  n_checks++;
endtask

// idle bank accepts after the drain within the specification's bound
task automatic pwr_expect_accept(input int b, input string what);
  bit acc;
  bit den;
  int lat;
  int lo;
  lo = PWR_SYNC + pwr_drain_cycles();
  pwr_stop(b, acc, den, lat);
  n_checks++;
  if (!acc || den)
    `SK_ERR(("qch: idle bank %0d %s: accepted %0d denied %0d, expected an accept", b, what, acc,
             den));
  else if (lat < lo || lat > lo + PWR_SLACK)
    `SK_ERR(("qch: bank %0d %s accepted %0d cycles after qreqn fell, expected %0d to %0d", b, what,
             lat, lo, lo + PWR_SLACK));
  else $display("qch: bank %0d %s accepted %0d cycles after qreqn fell", b, what, lat);
endtask

// a read of a retained or stopped bank raises qactive and waits
task automatic pwr_read_waits(input int b, input int p, input int id, input longint w);
  bit seen;
  read_word(p, id, w);
  seen = 0;
  for (int k = 0; k < 300; k++) begin
    @(posedge clk);
    if (q_active[b] === 1'b1) seen = 1;
  end
  n_checks++;
  if (!seen) `SK_ERR(("qch: qactive of bank %0d never rose with a read waiting", b));
  if (q_active[b] !== 1'b1) `SK_ERR(("qch: qactive of bank %0d fell with a read waiting", b));
  if (q_acceptn[b] !== 1'b0) `SK_ERR(("qch: bank %0d left retention on its own", b));
  if (pending(p) == 0) `SK_ERR(("qch: read of bank %0d completed while it was retained", b));
endtask

// after a zero fill every row of bank b holds the encoded zero word of its row
task automatic pwr_check_zero_rows(input int b, input longint words[$]);
  logic [STORED_W-1:0] ph;
  logic [STORED_W-1:0] exp;
  foreach (words[i]) begin
    bd_peek(b, u_model.row_of(words[i]), ph);
    exp = u_model.gf_encode('0, u_model.fold_of(words[i]));
    n_checks++;
    if (phys_to_logical(ph) !== exp)
      `SK_ERR(("qch: bank %0d row %0d after the zero fill holds %h, expected %h", b,
               u_model.row_of(words[i]), phys_to_logical(ph), exp));
  end
endtask

// retention of an idle bank, a read that waits, exit by zero fill
task automatic t_qch_accept_exit();
  int     bank;
  longint w_old[$];
  longint w_new;
  longint t0;
  bank = 6 % BANKS;
  start_all();
  apb_wr(REG_EXIT_MODE, 32'h1 << bank);
  for (int k = 0; k < 4; k++) begin
    w_old.push_back(u_model.word_at(bank, 5 + 7 * k));
    write_word(k % PORTS, 1, w_old[k], rand_data());
  end
  w_new = u_model.word_at(bank, 9);
  quiesce();
  // other banks keep serving while the bank drains
  read_word(0, 2, u_model.word_at((bank + 1) % BANKS, 3));
  pwr_expect_accept(bank, "after writes");
  u_model.bank_run_expect = all_banks() & ~(32'h1 << bank);
  pwr_hold(bank, 1'b0, 1'b0, 50, "retained");
  if (q_active[bank] !== 1'b0) `SK_ERR(("qch: qactive of idle retained bank %0d high", bank));
  quiesce();
  // a read waits in retention, then is served after the fill
  pwr_read_waits(bank, PORTS - 1, 3, w_new);
  t0 = cycle;
  q_request_run(bank);
  n_checks++;
  if (cycle - t0 > PWR_SYNC + PWR_SLACK)
    `SK_ERR(("qch: bank %0d raised qacceptn %0d cycles after qreqn rose", bank, cycle - t0));
  u_model.bank_run_known = 0;
  quiesce(ROWS + 2000);
  wait_running(all_banks());
  pwr_check_zero_rows(bank, w_old);
  // served again, with a second retention in the same mode
  write_word(0, 4, w_new, rand_data());
  quiesce();
  read_word(1, 5, w_new);
  quiesce();
  pwr_expect_accept(bank, "second time");
  q_request_run(bank);
  quiesce(ROWS + 2000);
  wait_running(all_banks());
  pwr_check_zero_rows(bank, '{w_new});
  check_log();
  summary = $sformatf("bank %0d retained twice after its drain, read waited, zero-fill exits", bank);
endtask

// retention request while partial writes of the bank are in flight through the hazard table
task automatic t_qch_deny_rmw();
  int     bank;
  bit     acc;
  bit     den;
  int     lat;
  int     denies;
  longint w;
  start_all();
  apb_wr(REG_EXIT_MODE, all_banks());
  denies = 0;
  for (int k = 0; k < 4; k++) begin
    bank = (2 + 5 * k) % BANKS;
    for (int i = 0; i < 8; i++) begin
      logic [STRB_W-1:0] s;
      w = u_model.word_at(bank, 16 * k + i % 4);
      s = '0;
      for (int j = 0; j < STRB_W; j++) s[j] = $urandom_range(1);
      write_partial(i % PORTS, 1 + i / PORTS, w, rand_data(), s);
    end
    // the hazard table holds the bank when the request falls
`ifdef SK_NETLIST
    `SK_ERR(("qch: the hazard table's bank flags are rtl signals, which a netlist lacks"));
`else
    wait (u_dut.haz_bank_busy[bank] === 1'b1);
`endif
    pwr_stop(bank, acc, den, lat);
    n_checks++;
    if (acc || !den)
      `SK_ERR(("qch: bank %0d with partial writes in flight accepted %0d denied %0d", bank, acc,
               den));
    else $display("qch: bank %0d with partial writes denied %0d cycles after qreqn fell", bank, lat);
    denies += den;
    // running, denying: the writes complete
    quiesce();
    if (q_deny[bank] !== 1'b1 || q_acceptn[bank] !== 1'b1)
      `SK_ERR(("qch: bank %0d left running, denying while qreqn stayed low", bank));
    for (int i = 0; i < 4; i++) read_word(i % PORTS, 3, u_model.word_at(bank, 16 * k + i));
    quiesce();
    q_request_run(bank);
    quiesce();
  end
  wait_running(all_banks());
  check_log();
  summary = $sformatf("%0d retention requests with partial writes in flight denied", denies);
endtask

// qreqn withdrawn at points of the drain: no response, back to running, requests served
task automatic t_pwr_withdraw();
  int     bank;
  int     dc;
  int     offsets[$];
  longint w;
  start_all();
  dc = pwr_drain_cycles();
  // the last offset leaves one cycle before the decision for the synchronizer's edge
  offsets = '{1, 2, 5, dc / 2, dc - 4};
  foreach (offsets[i]) begin
    bank = (1 + 3 * i) % BANKS;
    w = u_model.word_at(bank, 20 + i);
    write_word(i % PORTS, 1, w, rand_data());
    quiesce();
    @(posedge clk);
    qreqn_set[bank] <= 1'b0;
    // a read that arrives in the drain waits for the withdrawal
    read_word((i + 1) % PORTS, 2, w);
    pwr_hold(bank, 1'b1, 1'b0, PWR_SYNC + offsets[i], "in the drain");
    qreqn_set[bank] <= 1'b1;
    pwr_hold(bank, 1'b1, 1'b0, dc + 2 * PWR_SYNC, "after withdrawal");
    quiesce();
    write_word((i + 2) % PORTS, 3, w, rand_data());
    quiesce();
    read_word((i + 3) % PORTS, 4, w);
    quiesce();
  end
  wait_running(all_banks());
  // a one-cycle qreqn pulse and a withdrawal under traffic on every bank
  set_rand_knobs(7, 30, 0);
  for (int r = 0; r < 3; r++) begin
    for (int i = 0; i < 16; i++) begin
      axi_rand_write(i % PORTS, i, 0, CUBE_BYTES);
      axi_rand_read(i % PORTS, i, 0, CUBE_BYTES);
    end
    repeat (20) @(posedge clk);
    bank = (4 + r) % BANKS;
    @(posedge clk);
    qreqn_set[bank] <= 1'b0;
    @(posedge clk);
    qreqn_set[bank] <= 1'b1;
    pwr_hold(bank, 1'b1, 1'b0, dc + 4 * PWR_SYNC, "after a one-cycle request");
    @(posedge clk);
    qreqn_set[bank] <= 1'b0;
    repeat (PWR_SYNC + dc / 2) @(posedge clk);
    qreqn_set[bank] <= 1'b1;
    pwr_hold(bank, 1'b1, 1'b0, dc + 2 * PWR_SYNC, "after a withdrawal under traffic");
    quiesce();
  end
  wait_running(all_banks());
  check_log();
  summary = $sformatf("qreqn withdrawn %0d times in the drain of %0d cycles, no response",
                      offsets.size() + 6, dc);
endtask

// block reset while retained: stopped with qacceptn low, fills when qreqn is seen high
task automatic t_pwr_reset_held();
  int     bank;
  longint w;
  bank = 9 % BANKS;
  start_all();
  w = u_model.word_at(bank, 11);
  write_word(0, 1, w, rand_data());
  quiesce();
  pwr_expect_accept(bank, "before reset");
  // reset with qreqn held low
  @(negedge clk);
  rst_n = 1'b0;
  repeat (4) @(negedge clk);
  if (q_acceptn[bank] !== 1'b0 || q_deny[bank] !== 1'b0)
    `SK_ERR(("qch: bank %0d in reset: qacceptn %b qdeny %b", bank, q_acceptn[bank], q_deny[bank]));
  rst_n = 1'b1;
  // first cycle after reset
  for (int p = 0; p < PORTS; p++) read_word(p, 2, u_model.word_at((bank + 1 + p) % BANKS, 2));
  wait_running(all_banks() & ~(32'h1 << bank));
  quiesce();
  pwr_hold(bank, 1'b0, 1'b0, ROWS + 100, "stopped after reset");
  n_checks++;
`ifdef SK_NETLIST
  `SK_ERR(("qch: the macro clock enables are rtl signals, which a netlist lacks"));
`else
  if (u_dut.bank_clk_en[bank] !== 1'b0)
    `SK_ERR(("qch: macro clock of bank %0d enabled while stopped", bank));
`endif
  // the word of before the reset is gone; the read waits, then the fill makes it zero
  pwr_read_waits(bank, PORTS - 1, 3, w);
  q_request_run(bank);
  u_model.bank_run_known = 0;
  quiesce(ROWS + 2000);
  wait_running(all_banks());
  write_word(1, 4, w, rand_data());
  quiesce();
  read_word(2, 5, w);
  // retention and reset again, qreqn high across the reset
  quiesce();
  pwr_expect_accept(bank, "second time");
  @(posedge clk);
  qreqn_set[bank] <= 1'b1;
  @(negedge clk);
  rst_n = 1'b0;
  repeat (4) @(negedge clk);
  rst_n = 1'b1;
  read_word(0, 6, w);
  u_model.bank_run_known = 0;
  quiesce(ROWS + 2000);
  wait_running(all_banks());
  check_log();
  summary = $sformatf("bank %0d reset while retained, stopped with qacceptn low, then filled",
                      bank);
endtask

// retention and exit by the scrub pass: data kept, the waiting read returns it
task automatic t_qch_exit_scrub();
  int     bank;
  longint w[$];
  bank = 3 % BANKS;
  start_all();
  apb_wr(REG_EXIT_MODE, 32'h0);
  for (int k = 0; k < 4; k++) begin
    w.push_back(u_model.word_at(bank, 2 + 9 * k));
    write_word(k % PORTS, 1, w[k], rand_data());
  end
  quiesce();
  pwr_expect_accept(bank, "for a scrub exit");
  u_model.bank_run_expect = all_banks() & ~(32'h1 << bank);
  pwr_read_waits(bank, PORTS - 1, 2, w[0]);
  q_request_run(bank);
  u_model.bank_run_known = 0;
  quiesce(4 * ROWS + 2000);
  wait_running(all_banks());
  for (int k = 0; k < 4; k++) read_word(k % PORTS, 3, w[k]);
  quiesce();
  check_log();
  summary = $sformatf("bank %0d retained and left through the scrub pass with its data", bank);
endtask

// power state registers across retention and a zero-fill exit
task automatic t_qch_regs();
  localparam logic [11:0] REG_BANK_RETAINED = 12'h304;
  localparam logic [11:0] REG_BANK_PASS = 12'h308;
  int          bank;
  logic [31:0] v;
  bit          seen_pass;
  bank = 12 % BANKS;
  start_all();
  apb_wr(REG_EXIT_MODE, 32'h1 << bank);
  apb_rd(REG_BANK_RETAINED, v);
  if (v !== 32'h0) `SK_ERR(("qch: BANK_RETAINED 0x%0h with every bank running", v));
  pwr_expect_accept(bank, "for the registers");
  u_model.bank_run_expect = all_banks() & ~(32'h1 << bank);
  apb_rd(REG_BANK_RUN, v);
  apb_rd(REG_BANK_RETAINED, v);
  n_checks++;
  if (v !== (32'h1 << bank))
    `SK_ERR(("qch: BANK_RETAINED 0x%0h, expected 0x%0h", v, 32'h1 << bank));
  apb_rd(REG_BANK_PASS, v);
  if (v !== 32'h0) `SK_ERR(("qch: BANK_PASS 0x%0h while retained", v));
  q_request_run(bank);
  u_model.bank_run_known = 0;
  seen_pass = 0;
  for (int k = 0; k < 8; k++) begin
    apb_rd(REG_BANK_PASS, v);
    if (v === (32'h1 << bank)) seen_pass = 1;
  end
  n_checks++;
  if (!seen_pass) `SK_ERR(("qch: BANK_PASS never showed the zero fill of bank %0d", bank));
  wait_running(all_banks());
  apb_rd(REG_BANK_RETAINED, v);
  if (v !== 32'h0) `SK_ERR(("qch: BANK_RETAINED 0x%0h after the exit", v));
  apb_rd(REG_BANK_PASS, v);
  if (v !== 32'h0) `SK_ERR(("qch: BANK_PASS 0x%0h after the exit", v));
  check_log();
  summary = $sformatf("BANK_RUN, BANK_RETAINED and BANK_PASS of bank %0d through retention",
                      bank);
endtask

task automatic t_dispatch_dev_pwr(input string name, inout bit found);
  case (name)
    "qch_accept_exit": t_qch_accept_exit();
    "qch_deny_rmw": t_qch_deny_rmw();
    "qch_withdraw": t_pwr_withdraw();
    "qch_reset_held": t_pwr_reset_held();
    "qch_exit_scrub": t_qch_exit_scrub();
    "qch_regs": t_qch_regs();
    default: return;
  endcase
  found = 1;
endtask

endclass
