// measured tests: latency and throughput against the stated targets

class sk_tests_perf extends sk_tb_steps;

// cycles from the ar handshake of a lone read to its first rvalid
task automatic measure_read(input int p, input longint w, output int lat);
  longint t0;
  longint t1;
  t0 = -1;
  t1 = -1;
  read_word(p, 0, w);
  while (t1 < 0 && (t0 < 0 || cycle - t0 < 200)) begin
    @(posedge clk);
    if (t0 < 0 && s_axi_arvalid[p] && s_axi_arready[p]) t0 = cycle;
    if (t0 >= 0 && s_axi_rvalid[p]) t1 = cycle;
  end
  lat = (t0 >= 0 && t1 >= 0) ? int'(t1 - t0) : 9999;
  quiesce();
endtask

// corrected: one stored data bit flipped before each read
task automatic t_latency(input bit corrected);
  int lat;
  int worst;
  int bound;
  string kind;
  start_all();
  set_backpressure(100, 100, 100);
  worst = 0;
  kind = corrected ? "corrected" : "clean";
  bound = corrected ? LAT_CORR_MAX : LAT_CLEAN_MAX;
  for (int k = 0; k < 2 * BANKS; k++) begin
    longint w;
    w = u_model.word_at(k % BANKS, k);
    write_word(k % PORTS, 0, w, rand_data());
    quiesce();
    if (corrected) flip_word_bit(w, $urandom_range(DATA_W - 1));
    measure_read(k % PORTS, w, lat);
    if (lat > worst) worst = lat;
  end
  $display("latency: %s read, AR handshake to first RVALID %0d cycles (bound %0d)",
           kind, worst, bound);
  if (worst > bound)
    `SK_ERR(
        ("latency: %s read took %0d cycles, bound %0d", kind,
             worst, bound));
  check_log();
  summary = $sformatf(
      "unloaded AR to first R of a %s word: %0d cycles (bound %0d)",
      kind,
      worst,
      bound
  );
endtask

// every port writes 16-beat range lines and reads 16-beat bursts 4 KiB apart at once, patrol off
task automatic t_throughput();
  int     lines;
  real    steady;
  real    whole;
  longint region;
  if (!$value$plusargs("N=%d", lines)) lines = 96;
  start_all();
  set_backpressure(100, 100, 100);
  region = CUBE_BYTES / PORTS;
  tp_start();
  for (int p = 0; p < PORTS; p++) begin
    for (int k = 0; k < lines; k++) begin
      data_q_t dq;
      strb_q_t sq;
      longint  chirp;
      for (int n = 0; n < 16; n++) begin
        dq.push_back(rand_data());
        sq.push_back('1);
      end
      // range line k of this port's region
      axi_write(p, k % 16, p * region + byte_of((longint'(k) * 16) % (region / STRB_W)), 15,
                MAX_SIZE, B_INCR, 0, dq, sq);
      // line k of the next region at a power-of-two stride
      chirp = (longint'(k) * 128) % (region / STRB_W);
      axi_read(p, k % 16, ((p + 1) % PORTS) * region + byte_of(chirp), 15, MAX_SIZE, B_INCR);
    end
  end
  quiesce();
  tp_stop(2 * PORTS, whole, steady);
  $display(
      "throughput: %0d beats in %0d cycles, %.3f of %0d x %0d bytes a cycle over the whole run (bound %.2f), %.3f over the middle 80%% of beats (not compared); the patrol is off",
      tp_beats, tp_last - tp_first + 1, whole, 2 * PORTS, STRB_W, TPUT_SHARE, steady);
  n_checks++;
  if (whole < TPUT_SHARE)
    `SK_ERR(("throughput: %.3f of port bandwidth over the whole run, bound %.2f", whole,
             TPUT_SHARE));
  check_log();
  summary = $sformatf(
      "%.3f of %0d x %0d bytes a cycle over the whole run (bound %.2f), patrol off",
      whole,
      2 * PORTS,
      STRB_W,
      TPUT_SHARE
  );
endtask

// streaming reads with a stuck bit in one bank: every word of that bank corrected
task automatic t_stuck_bit();
  int  bank;
  int  bitpos;
  int  bursts;
  real clean_share;
  real stuck_share;
  real steady;
  if (!$value$plusargs("N=%d", bursts)) bursts = 64;
  start_all();
  set_backpressure(100, 100, 100);
  bank   = 5 % BANKS;
  bitpos = 77 % DATA_W;
  for (int pass = 0; pass < 2; pass++) begin
    if (pass == 1) begin
      for (int r = 0; r < ROWS; r++) flip_word_bit(u_model.word_at(bank, r), bitpos);
    end
    tp_start();
    for (int p = 0; p < PORTS; p++)
    for (int k = 0; k < bursts; k++)
    axi_read(p, k % 8, byte_of(((p * bursts + k) * 16) % NWORDS), 15, MAX_SIZE, B_INCR);
    quiesce();
    if (pass == 0) tp_stop(PORTS, clean_share, steady);
    else tp_stop(PORTS, stuck_share, steady);
  end
  $display(
      "stuck bit: bank %0d bit %0d, read share %.3f with it and %.3f without over the whole run (bound %.2f of %0d ports)",
      bank, bitpos, stuck_share, clean_share, TPUT_SHARE, PORTS);
  n_checks++;
  if (stuck_share < TPUT_SHARE)
    `SK_ERR(("stuck bit: streaming read share %.3f, bound %.2f", stuck_share, TPUT_SHARE));
  check_log();
  summary = $sformatf(
      "streaming read with a stuck bit in bank %0d: %.3f over the whole run (clean %.3f, bound %.2f)",
      bank,
      stuck_share,
      clean_share,
      TPUT_SHARE
  );
endtask

task automatic t_dispatch_perf(input string name, inout bit found);
  case (name)
    "latency_clean": t_latency(0);
    "latency_corrected": t_latency(1);
    "throughput": t_throughput();
    "stuck_bit_stream": t_stuck_bit();
    default: return;
  endcase
  found = 1;
endtask

endclass
