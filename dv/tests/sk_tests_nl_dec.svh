// decoder comparison and the injection self-test seen at the ports and registers alone, for the
// synthesized netlist as well as the rtl

localparam int ND_PORT = (PORTS > 1) ? 1 : 0;
localparam int ND_ID = 5;
localparam int ND_LANE_RMW = PORTS;
localparam int ND_LANE_SCRUB = PORTS + 1;
localparam int ND_INJECTED = 8;
localparam int ND_READ_PORT = 0;
localparam int ND_READ_ENGINE = 1;
localparam int ND_READ_PATROL = 3;
localparam int ND_KIND_STORED = 0;
localparam int ND_KIND_SELF = 3;
localparam int ND_MASK_N = 9;
localparam logic [11:0] ND_INJ_KEY = 12'h080;
localparam logic [11:0] ND_INJ_CTRL = 12'h084;
localparam logic [11:0] ND_INJ_MATCH = 12'h088;
localparam logic [11:0] ND_INJ_MATCH_MASK = 12'h08c;
localparam logic [11:0] ND_INJ_NTH = 12'h090;
localparam logic [11:0] ND_INJ_FOLD_FLIP = 12'h09c;
localparam logic [11:0] ND_INJ_MASK0 = 12'h0a0;
localparam logic [11:0] ND_INJ_STATUS = 12'h0c4;
localparam logic [11:0] ND_INJ_FIRED = 12'h0c8;
localparam logic [11:0] ND_INJ_LAST = 12'h0cc;
localparam logic [11:0] ND_DEC_COUNT = 12'h240;
localparam logic [11:0] ND_DEC_FIRST_ADDR = 12'h244;
localparam logic [11:0] ND_DEC_FIRST_INFO = 12'h248;
localparam logic [11:0] ND_DEC_LAST_ADDR = 12'h24c;
localparam logic [11:0] ND_DEC_LAST_INFO = 12'h250;
localparam logic [31:0] ND_KEY1 = 32'h494E4A31;
localparam logic [31:0] ND_KEY2 = 32'h494E4A32;
localparam logic [31:0] ND_FOLD_ALL = (32'h1 << WORD_W) - 1;
localparam logic [31:0] ND_DEC_FAULT = 32'h100;

// alarm and irq pins while a test of this file runs; alarm_dec only where a flagged access allows it
bit     nd_watch;
bit     nd_dec_allowed;
longint nd_pin_cycles;
longint nd_dec_cycles;

always @(posedge clk) begin
  if (nd_watch && rst_n === 1'b1) begin
    if ({irq, alarm_cfg, alarm_hard, alarm_ue, alarm_ce} !== 5'b00000) begin
      if (nd_pin_cycles == 0)
        `SK_ERR(("nl_dec: {irq, cfg, hard, ue, ce} = %b in cycle %0d, expected all low",
                 {irq, alarm_cfg, alarm_hard, alarm_ue, alarm_ce}, cycle));
      nd_pin_cycles++;
    end
    if (alarm_dec !== 1'b0 && !nd_dec_allowed) begin
      if (nd_dec_cycles == 0)
        `SK_ERR(("nl_dec: alarm_dec %b in cycle %0d with no flagged access", alarm_dec, cycle));
      nd_dec_cycles++;
    end
  end
end

class sk_tests_nl_dec extends sk_tb_steps;

int     fired;
int     events;
longint dec_lag_max;

// The model cannot place self-test firings without the bank-access monitor, and the flagged beats
// and decoder-fault registers are checked here, so every step with the injection unit runs with
// the model and the bus-functional models paused and drives port ND_PORT itself.
task automatic pause(input bit on);
  @(negedge clk);
  armed = !on;
endtask

task automatic wr(input logic [11:0] a, input logic [31:0] d);
  apb_wr(a, d);
  n_checks++;
  if (apb_q_err !== 1'b0) `SK_ERR(("nl_dec: write 0x%03h data 0x%08h refused", a, d));
endtask

task automatic expect_reg(input logic [11:0] a, input logic [31:0] mask, input logic [31:0] exp,
                          input string what);
  logic [31:0] v;
  apb_rd(a, v);
  n_checks++;
  if (apb_q_err !== 1'b0) `SK_ERR(("%s: read 0x%03h refused", what, a));
  if ((v & mask) !== (exp & mask))
    `SK_ERR(("%s: register 0x%03h read 0x%08h, expected 0x%08h in mask 0x%08h", what, a, v, exp,
             mask));
endtask

function automatic logic [31:0] dec_info(input int source, input int reading, input bit slow);
  return {1'b1, 18'h0, slow, 1'b0, 3'(reading), 4'(source), 4'h0};
endfunction

function automatic logic [31:0] fold_of(input longint w);
  return 32'(u_model.fold_of(w));
endfunction

function automatic logic [DATA_W-1:0] merged(input logic [DATA_W-1:0] old,
                                             input logic [DATA_W-1:0] d,
                                             input logic [STRB_W-1:0] strb);
  logic [DATA_W-1:0] m;
  m = old;
  for (int k = 0; k < STRB_W; k++) if (strb[k]) m[8*k+:8] = d[8*k+:8];
  return m;
endfunction

// one single-beat read of word w on port ND_PORT, with RREADY held high
task automatic read(input longint w, output logic [1:0] resp, output bit poison,
                    output logic [DATA_W-1:0] data, output longint rvalid_at);
  longint t0;
  @(negedge clk);
  g_axi[ND_PORT].u_bfm.arid    <= ID_W'(ND_ID);
  g_axi[ND_PORT].u_bfm.araddr  <= ADDR_W'(byte_of(w));
  g_axi[ND_PORT].u_bfm.arlen   <= 8'h0;
  g_axi[ND_PORT].u_bfm.arsize  <= 3'(MAX_SIZE);
  g_axi[ND_PORT].u_bfm.arburst <= B_INCR;
  g_axi[ND_PORT].u_bfm.arlock  <= 1'b0;
  g_axi[ND_PORT].u_bfm.arvalid <= 1'b1;
  g_axi[ND_PORT].u_bfm.rready  <= 1'b1;
  t0 = cycle;
  do @(posedge clk); while (!(s_axi_arvalid[ND_PORT] === 1'b1 && s_axi_arready[ND_PORT] === 1'b1) &&
                            cycle - t0 < 200);
  @(negedge clk) g_axi[ND_PORT].u_bfm.arvalid <= 1'b0;
  n_checks++;
  if (cycle - t0 >= 200) `SK_ERR(("nl_dec: read of word 0x%0h not accepted in 200 cycles", w));
  t0 = cycle;
  do @(posedge clk); while (s_axi_rvalid[ND_PORT] !== 1'b1 && cycle - t0 < 200);
  rvalid_at = cycle;
  resp = s_axi_rresp[ND_PORT*2+:2];
  poison = s_axi_rpoison[ND_PORT];
  data = s_axi_rdata[ND_PORT*DATA_W+:DATA_W];
  n_checks++;
  if (s_axi_rvalid[ND_PORT] !== 1'b1)
    `SK_ERR(("nl_dec: no R beat for word 0x%0h in 200 cycles", w));
  else if (s_axi_rid[ND_PORT*ID_W+:ID_W] !== ID_W'(ND_ID) || s_axi_rlast[ND_PORT] !== 1'b1)
    `SK_ERR(("nl_dec: R beat for word 0x%0h with id %0h last %b, expected %0h and 1", w,
             s_axi_rid[ND_PORT*ID_W+:ID_W], s_axi_rlast[ND_PORT], ND_ID));
endtask

// a read that must return OKAY with the data given
task automatic read_good(input longint w, input logic [DATA_W-1:0] exp, input string what);
  logic [           1:0] resp;
  bit                    poison;
  logic [DATA_W-1:0] data;
  longint                t;
  read(w, resp, poison, data, t);
  n_checks++;
  if (resp !== 2'b00 || poison !== 1'b0 || data !== exp)
    `SK_ERR(("%s: word 0x%0h read resp %b poison %b data %h, expected OKAY with %h", what, w,
             resp, poison, data, exp));
  no_more_beats(what);
endtask

// A flagged port read returns SLVERR with RPOISON, and alarm_dec is high no later than 3 cycles
// after RVALID of the beat, RREADY being high with no older beat pending.
task automatic read_flagged(input longint w, input string what);
  logic [           1:0] resp;
  bit                    poison;
  logic [DATA_W-1:0] data;
  longint                t;
  int                    n;
  nd_dec_allowed = 1'b1;
  read(w, resp, poison, data, t);
  n_checks++;
  if (resp !== 2'b10 || poison !== 1'b1)
    `SK_ERR(("%s: word 0x%0h read resp %b poison %b, expected SLVERR with poison", what, w, resp,
             poison));
  n = 0;
  while (alarm_dec !== 1'b1 && n < 3) begin
    @(posedge clk);
    n++;
  end
  n_checks++;
  if (alarm_dec !== 1'b1)
    `SK_ERR(("%s: alarm_dec %b 3 cycles after RVALID in cycle %0d", what, alarm_dec, t));
  if (n > dec_lag_max) dec_lag_max = n;
  no_more_beats(what);
endtask

// exactly one beat a read
task automatic no_more_beats(input string what);
  repeat (40) begin
    @(posedge clk);
    n_checks++;
    if (s_axi_rvalid[ND_PORT] !== 1'b0) begin
      `SK_ERR(("%s: a second R beat on port %0d in cycle %0d", what, ND_PORT, cycle));
      break;
    end
  end
endtask

// one single-beat write of word w on port ND_PORT; the B response
task automatic write(input longint w, input logic [DATA_W-1:0] d, input logic [STRB_W-1:0] strb,
                     output logic [1:0] resp);
  bit     aw_done;
  bit     w_done;
  longint t0;
  @(negedge clk);
  g_axi[ND_PORT].u_bfm.awid    <= ID_W'(ND_ID);
  g_axi[ND_PORT].u_bfm.awaddr  <= ADDR_W'(byte_of(w));
  g_axi[ND_PORT].u_bfm.awlen   <= 8'h0;
  g_axi[ND_PORT].u_bfm.awsize  <= 3'(MAX_SIZE);
  g_axi[ND_PORT].u_bfm.awburst <= B_INCR;
  g_axi[ND_PORT].u_bfm.awlock  <= 1'b0;
  g_axi[ND_PORT].u_bfm.awvalid <= 1'b1;
  g_axi[ND_PORT].u_bfm.wdata   <= d;
  g_axi[ND_PORT].u_bfm.wstrb   <= strb;
  g_axi[ND_PORT].u_bfm.wlast   <= 1'b1;
  g_axi[ND_PORT].u_bfm.wvalid  <= 1'b1;
  g_axi[ND_PORT].u_bfm.bready  <= 1'b1;
  aw_done = 0;
  w_done = 0;
  t0 = cycle;
  while (!(aw_done && w_done) && cycle - t0 < 200) begin
    @(posedge clk);
    if (s_axi_awvalid[ND_PORT] === 1'b1 && s_axi_awready[ND_PORT] === 1'b1) aw_done = 1;
    if (s_axi_wvalid[ND_PORT] === 1'b1 && s_axi_wready[ND_PORT] === 1'b1) w_done = 1;
    @(negedge clk);
    if (aw_done) g_axi[ND_PORT].u_bfm.awvalid <= 1'b0;
    if (w_done) g_axi[ND_PORT].u_bfm.wvalid <= 1'b0;
  end
  n_checks++;
  if (!(aw_done && w_done)) `SK_ERR(("nl_dec: write of word 0x%0h not accepted in 200 cycles", w));
  t0 = cycle;
  do @(posedge clk); while (s_axi_bvalid[ND_PORT] !== 1'b1 && cycle - t0 < 400);
  resp = s_axi_bresp[ND_PORT*2+:2];
  n_checks++;
  if (s_axi_bvalid[ND_PORT] !== 1'b1) `SK_ERR(("nl_dec: no B for word 0x%0h in 400 cycles", w));
  else if (s_axi_bid[ND_PORT*ID_W+:ID_W] !== ID_W'(ND_ID))
    `SK_ERR(("nl_dec: B for word 0x%0h with id %0h, expected %0h", w,
             s_axi_bid[ND_PORT*ID_W+:ID_W], ND_ID));
endtask

// injection registers: match word w in every fold bit, stored mask bit i, and the control word
task automatic arm(input int kind, input logic [3:0] ports, input bit engine, input bit scrub,
                   input longint w, input int i, input string what);
  logic [31:0] ctrl;
  wr(ND_INJ_MATCH, fold_of(w));
  wr(ND_INJ_MATCH_MASK, ND_FOLD_ALL);
  wr(ND_INJ_NTH, 32'h0);
  wr(ND_INJ_FOLD_FLIP, 32'h0);
  for (int k = 0; k < ND_MASK_N; k++)
    wr(ND_INJ_MASK0 + 12'(4 * k), (i / 32 == k) ? (32'h1 << (i % 32)) : 32'h0);
  ctrl = {1'b1, 9'h0, scrub, engine, ports, 14'h0, 2'(kind)};
  wr(ND_INJ_CTRL, ctrl);
  expect_reg(ND_INJ_CTRL, 32'hffff_ffff, ctrl, {what, ": INJ_CTRL read back"});
  expect_reg(ND_INJ_STATUS, 32'h1f, 32'h7, {what, ": INJ_STATUS armed, unlocked, strap high"});
endtask

// a one-shot firing applied: the unit disarmed, INJ_FIRED one more, INJ_LAST of word w
task automatic fired_on(input longint w, input int kind, input string what);
  fired++;
  expect_reg(ND_INJ_STATUS, 32'h1f, 32'h6, {what, ": INJ_STATUS after the firing"});
  expect_reg(ND_INJ_FIRED, 32'hffff_ffff, 32'(fired), {what, ": INJ_FIRED"});
  expect_reg(ND_INJ_LAST, 32'hffff_ffff, {1'b1, 5'h0, 2'(kind), 24'(fold_of(w))},
             {what, ": INJ_LAST"});
endtask

// decoder-fault count and captures, STATUS.DEC_FAULT and ALARM bit 5
task automatic dec_expect(input logic [31:0] first_addr, input logic [31:0] first_info,
                          input logic [31:0] last_addr, input logic [31:0] last_info,
                          input string what);
  expect_reg(ND_DEC_COUNT, 32'hffff_ffff, 32'(events), {what, ": DEC_COUNT"});
  expect_reg(ND_DEC_FIRST_ADDR, 32'hffff_ffff, first_addr, {what, ": DEC_FIRST_ADDR"});
  expect_reg(ND_DEC_FIRST_INFO, 32'hffff_ffff, first_info, {what, ": DEC_FIRST_INFO"});
  expect_reg(ND_DEC_LAST_ADDR, 32'hffff_ffff, last_addr, {what, ": DEC_LAST_ADDR"});
  expect_reg(ND_DEC_LAST_INFO, 32'hffff_ffff, last_info, {what, ": DEC_LAST_INFO"});
  expect_reg(REG_STATUS, 32'hffff_ffff, ND_DEC_FAULT, {what, ": STATUS"});
  expect_reg(REG_ALARM, 32'hffff_ffff, 32'h20, {what, ": ALARM"});
  n_checks++;
  if (alarm_dec !== 1'b1) `SK_ERR(("%s: alarm_dec %b, expected high", what, alarm_dec));
endtask

// no event of any bank: counters, the bank captures and their alarms
task automatic no_bank_event(input string what);
  for (int b = 0; b < BANKS; b++)
    expect_reg(REG_CE_COUNT0 + 12'(4 * b), 32'hffff_ffff, 32'h0, {what, ": CE_COUNT"});
  expect_reg(REG_UE_COUNT, 32'hffff_ffff, 32'h0, {what, ": UE_COUNT"});
  expect_reg(REG_ADDR_COUNT, 32'hffff_ffff, 32'h0, {what, ": ADDR_COUNT"});
  expect_reg(REG_POISON_COUNT, 32'hffff_ffff, 32'h0, {what, ": POISON_COUNT"});
  expect_reg(REG_FIRST_INFO, 32'hffff_ffff, 32'h0, {what, ": FIRST_INFO"});
  expect_reg(REG_LAST_INFO, 32'hffff_ffff, 32'h0, {what, ": LAST_INFO"});
endtask

// STATUS.DEC_FAULT cleared by a write of 1, then alarm_dec low; the count and captures stay
task automatic clear_status(input string what);
  int n;
  wr(REG_STATUS, ND_DEC_FAULT);
  n = 0;
  while (alarm_dec !== 1'b0 && n < 16) begin
    @(posedge clk);
    n++;
  end
  n_checks++;
  if (alarm_dec !== 1'b0) `SK_ERR(("%s: alarm_dec still high 16 cycles after the clear", what));
  nd_dec_allowed = 1'b0;
  expect_reg(REG_STATUS, 32'hffff_ffff, 32'h0, {what, ": STATUS after the clear"});
  expect_reg(REG_ALARM, 32'hffff_ffff, 32'h0, {what, ": ALARM after the clear"});
  expect_reg(ND_DEC_COUNT, 32'hffff_ffff, 32'(events), {what, ": DEC_COUNT after the clear"});
endtask

task automatic t_nl_dec();
  longint            words[4];
  logic [DATA_W-1:0] data [4];
  longint            w_clean;
  longint            w_corr;
  longint            w_part;
  longint            w_patrol;
  logic [31:0]       first_info;
  logic [31:0]       info;
  logic [1:0]        resp;
  logic [STRB_W-1:0] strb;
  logic [DATA_W-1:0] d;
  logic [31:0]       v;
  longint            t0;
  int                real_bit;

  nd_watch = 1'b1;
  nd_dec_allowed = 1'b0;
  fired = 0;
  events = 0;
  dec_lag_max = 0;
  start_all();
  n_checks++;
  if (PORTS < 2 || DATA_W < 64) `SK_ERR(("nl_dec: needs at least 2 ports and 64 data bits"));

  // four words of different banks, written with the model watching
  for (int k = 0; k < 4; k++) begin
    words[k] = u_model.word_at(k % BANKS, 20 + 3 * k);
    data[k] = rand_data();
    write_word(k % PORTS, k, words[k], data[k]);
  end
  quiesce();
  for (int k = 0; k < 4; k++) read_word((k + 1) % PORTS, k, words[k]);
  quiesce();
  w_clean  = words[0];
  w_corr   = words[1];
  w_part   = words[2];
  w_patrol = words[3];

  pause(1);
  expect_reg(ND_DEC_COUNT, 32'hffff_ffff, 32'h0, "nl_dec: DEC_COUNT after reset");
  expect_reg(ND_DEC_FIRST_INFO, 32'hffff_ffff, 32'h0, "nl_dec: DEC_FIRST_INFO after reset");
  expect_reg(ND_DEC_LAST_INFO, 32'hffff_ffff, 32'h0, "nl_dec: DEC_LAST_INFO after reset");
  expect_reg(REG_STATUS, 32'hffff_ffff, 32'h0, "nl_dec: STATUS after reset");
  expect_reg(REG_ALARM, 32'hffff_ffff, 32'h0, "nl_dec: ALARM after reset");
  @(negedge clk) inj_strap = 1'b1;
  repeat (6) @(posedge clk);
  wr(ND_INJ_KEY, ND_KEY1);
  wr(ND_INJ_KEY, ND_KEY2);
  expect_reg(ND_INJ_KEY, 32'h3, 32'h3, "nl_dec: INJ_KEY after the unlock");

  // a clean word: the checker sees one flipped bit and the primary none, so the read is handed on
  // flagged at the fast point, once, and only the decoder-fault log takes it
  arm(ND_KIND_SELF, 4'(1 << ND_PORT), 0, 0, w_clean, 3, "nl_dec: clean word");
  read_flagged(w_clean, "nl_dec: clean word");
  events++;
  fired_on(w_clean, ND_KIND_SELF, "nl_dec: clean word");
  first_info = dec_info(ND_PORT + ND_INJECTED, ND_READ_PORT, 0);
  dec_expect(fold_of(w_clean), first_info, fold_of(w_clean), first_info, "nl_dec: clean word");
  no_bank_event("nl_dec: clean word");
  read_good(w_clean, data[0], "nl_dec: clean word read again");
  clear_status("nl_dec: clean word");

  // A corrected word: a stored fault adds one real error, then the self-test a second bit in the
  // checker's input only. Both copies decode at the slow exit with different counts.
  real_bit = 10;
  arm(ND_KIND_STORED, 4'(1 << ND_PORT), 0, 0, w_corr, real_bit, "nl_dec: stored fault");
  read_good(w_corr, data[1], "nl_dec: read that triggers the stored fault");
  t0 = cycle;
  do apb_rd(ND_INJ_STATUS, v); while (v[4] !== 1'b0 && cycle - t0 < 4000);
  fired_on(w_corr, ND_KIND_STORED, "nl_dec: stored fault");
  arm(ND_KIND_SELF, 4'(1 << ND_PORT), 0, 0, w_corr, 20, "nl_dec: corrected word");
  read_flagged(w_corr, "nl_dec: corrected word");
  events++;
  fired_on(w_corr, ND_KIND_SELF, "nl_dec: corrected word");
  info = dec_info(ND_PORT + ND_INJECTED, ND_READ_PORT, 1);
  dec_expect(fold_of(w_clean), first_info, fold_of(w_corr), info, "nl_dec: corrected word");
  no_bank_event("nl_dec: corrected word");
  // the same word read unflagged is corrected and is an event of its bank
  read_good(w_corr, data[1], "nl_dec: corrected word read again");
  repeat (8) @(posedge clk);
  expect_reg(REG_CE_COUNT0 + 12'(4 * u_model.bank_of(w_corr)), 32'hffff_ffff, 32'h1,
             "nl_dec: corrected word read again: CE_COUNT");
  expect_reg(REG_FIRST_ADDR, 32'hffff_ffff, fold_of(w_corr),
             "nl_dec: corrected word read again: FIRST_ADDR");
  expect_reg(REG_FIRST_INFO, 32'hffff_ffff, {1'b1, 23'h0, 4'(ND_PORT), 1'b0, 3'd1},
             "nl_dec: corrected word read again: FIRST_INFO");
  expect_reg(ND_DEC_COUNT, 32'hffff_ffff, 32'(events), "nl_dec: corrected word read again: DEC_COUNT");
  wr(REG_CE_COUNT0 + 12'(4 * u_model.bank_of(w_corr)), 32'h0);
  wr(REG_CAPTURE_CLEAR, 32'h3);
  d = rand_data();
  write(w_corr, d, '1, resp);
  n_checks++;
  if (resp !== 2'b00) `SK_ERR(("nl_dec: full write of the corrected word B %b, expected OKAY", resp));
  read_good(w_corr, d, "nl_dec: corrected word rewritten");
  clear_status("nl_dec: corrected word");
  no_bank_event("nl_dec: corrected word after the clears");

  // A partial write whose engine read is flagged reads the word once more, and that read is clean
  // because the unit disarmed when it fired. The write lands with an OKAY B, by which the alarm is
  // up: the flagged read was handed on before the second read was issued.
  arm(ND_KIND_SELF, 4'h0, 1, 0, w_part, 5, "nl_dec: partial write");
  d = rand_data();
  for (int k = 0; k < STRB_W; k++) strb[k] = (k < STRB_W / 2);
  nd_dec_allowed = 1'b1;
  write(w_part, d, strb, resp);
  n_checks++;
  if (resp !== 2'b00) `SK_ERR(("nl_dec: partial write B %b, expected OKAY", resp));
  if (alarm_dec !== 1'b1) `SK_ERR(("nl_dec: partial write: alarm_dec %b at the B", alarm_dec));
  events++;
  fired_on(w_part, ND_KIND_SELF, "nl_dec: partial write");
  info = dec_info(ND_LANE_RMW + ND_INJECTED, ND_READ_ENGINE, 0);
  dec_expect(fold_of(w_clean), first_info, fold_of(w_part), info, "nl_dec: partial write");
  no_bank_event("nl_dec: partial write");
  data[2] = merged(data[2], d, strb);
  read_good(w_part, data[2], "nl_dec: partial write read back");
  clear_status("nl_dec: partial write");

  // a patrol read of a clean word: flagged at the fast point, nothing written, no bank event
  arm(ND_KIND_SELF, 4'h0, 0, 1, w_patrol, 7, "nl_dec: patrol read");
  wr(REG_SCRUB_PERIOD, 32'h2);
  wr(REG_PATROL_CTRL, 32'h1);
  nd_dec_allowed = 1'b1;
  t0 = cycle;
  do begin
    repeat (16) @(posedge clk);
    apb_rd(ND_INJ_STATUS, v);
  end while (v[0] !== 1'b0 && cycle - t0 < 8 * BANKS * ROWS + 4000);
  repeat (16) @(posedge clk);
  n_checks++;
  if (alarm_dec !== 1'b1) `SK_ERR(("nl_dec: patrol read: alarm_dec %b after the firing", alarm_dec));
  wr(REG_PATROL_CTRL, 32'h0);
  repeat (200) @(posedge clk);
  wr(REG_SCRUB_PERIOD, 32'h0);
  events++;
  fired_on(w_patrol, ND_KIND_SELF, "nl_dec: patrol read");
  info = dec_info(ND_LANE_SCRUB + ND_INJECTED, ND_READ_PATROL, 0);
  dec_expect(fold_of(w_clean), first_info, fold_of(w_patrol), info, "nl_dec: patrol read");
  no_bank_event("nl_dec: patrol read");
  read_good(w_patrol, data[3], "nl_dec: patrol word read back");
  clear_status("nl_dec: patrol read");

  // clears of the count and both captures, the unit back at its reset values and locked
  wr(ND_DEC_COUNT, 32'h0);
  wr(REG_CAPTURE_CLEAR, 32'hc);
  events = 0;
  expect_reg(ND_DEC_COUNT, 32'hffff_ffff, 32'h0, "nl_dec: DEC_COUNT after its clear");
  expect_reg(ND_DEC_FIRST_ADDR, 32'hffff_ffff, 32'h0, "nl_dec: DEC_FIRST_ADDR after the clear");
  expect_reg(ND_DEC_FIRST_INFO, 32'hffff_ffff, 32'h0, "nl_dec: DEC_FIRST_INFO after the clear");
  expect_reg(ND_DEC_LAST_ADDR, 32'hffff_ffff, 32'h0, "nl_dec: DEC_LAST_ADDR after the clear");
  expect_reg(ND_DEC_LAST_INFO, 32'hffff_ffff, 32'h0, "nl_dec: DEC_LAST_INFO after the clear");
  wr(ND_INJ_CTRL, 32'h0);
  wr(ND_INJ_MATCH, 32'h0);
  wr(ND_INJ_MATCH_MASK, 32'h0);
  for (int k = 0; k < ND_MASK_N; k++) wr(ND_INJ_MASK0 + 12'(4 * k), 32'h0);
  wr(ND_INJ_KEY, 32'h0);
  expect_reg(ND_INJ_KEY, 32'h1, 32'h0, "nl_dec: INJ_KEY after the lock");
  @(negedge clk) inj_strap = 1'b0;
  repeat (6) @(posedge clk);
  pause(0);

  // the words the model did not see written are written again, then every word is read with the
  // model checking, and the log is read against it
  data[1] = rand_data();
  data[2] = rand_data();
  write_word(0, 1, w_corr, data[1]);
  write_word(0, 2, w_part, data[2]);
  quiesce();
  for (int k = 0; k < 4; k++) read_word(k % PORTS, k, words[k]);
  quiesce();
  check_log();
  n_checks++;
  if (nd_pin_cycles != 0 || nd_dec_cycles != 0)
    `SK_ERR(("nl_dec: %0d cycles of other alarms or irq, %0d of alarm_dec with no flagged access",
             nd_pin_cycles, nd_dec_cycles));
  $display("nl_dec: 4 decoder-fault events and %0d injection firings, alarm_dec up to %0d cycles after RVALID of a flagged beat",
           fired, dec_lag_max);
  nd_watch = 1'b0;
  summary = "self-tests on a port read of a clean and of a corrected word, a partial write's engine read and a patrol read: flagged beats, B, DEC_COUNT, captures, STATUS, ALARM, alarm_dec and INJ_FIRED";
endtask

task automatic t_dispatch_nl_dec(input string name, inout bit found);
  case (name)
    "nl_dec": t_nl_dec();
    default: return;
  endcase
  found = 1;
endtask

endclass
