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

  // The model orders a write and an event by their B and R responses, not by their cycles at the
  // bank and decoder, so from here the hard-fault registers are checked by the error log's bound
  // reference, which takes each cycle's writes before its events.
  u_model.el_unsure = 1;
  $display("tb: hard-fault registers checked by the bound reference of the error log from here");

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
    apb_rd(REG_HARD_COUNT, v);
    apb_rd(REG_HARD_INFO, v);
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
      apb_rd(REG_HARD_COUNT, v);
      $display("tb: round %0d, HARD_COUNT %0d at cycle %0d", r, v, cycle);
    end
  end
  quiesce();
  apb_rd(REG_HARD_COUNT, count);
  n_checks++;
  if (count !== 32'(u_model.hard_count))
    `SK_ERR(("hard_count_saturate: HARD_COUNT 0x%0h, model 0x%0h", count, u_model.hard_count));
  apb_rd(REG_HARD_INFO, v);
  for (int j = 0; j < EL_HARD_N; j++) apb_rd(REG_HARD_ADDR0 + 12'(4 * j), v);
  check_log();
  summary = $sformatf("%0d rounds of eight hard faults, HARD_COUNT 0x%0h (model 0x%0h)", rounds,
                      count, u_model.hard_count);
endtask

task automatic t_dispatch_cov(input string name, inout bit found);
  bit mine;
  mine = 1;
  case (name)
    "inj_back_to_back": t_inj_back_to_back();
    "inj_back_to_back_wait": t_inj_back_to_back_wait();
    "write_event_same_cycle": t_write_event_same_cycle();
    "hard_count_saturate", "hard_count_saturate_short": t_hard_count_saturate();
    default: mine = 0;
  endcase
  if (mine) found = 1;
endtask
