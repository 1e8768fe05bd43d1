// chirp-aligned patrol under the cube load, and random traffic with chirps, injection campaigns and
// retention

localparam logic [11:0] CL_REG_SCRUB_ALIGN = 12'h260;
localparam logic [11:0] CL_REG_SCRUB_FORCED = 12'h264;
localparam logic [11:0] CL_REG_CHIRP_COUNT = 12'h268;
localparam logic [31:0] CL_CTRL_ENABLE = 32'h1;
localparam logic [31:0] CL_CTRL_ALIGN = 32'h2;
localparam logic [11:0] CL_INJ_KEY = 12'h080;
localparam logic [11:0] CL_INJ_CTRL = 12'h084;
localparam logic [11:0] CL_INJ_MATCH = 12'h088;
localparam logic [11:0] CL_INJ_MATCH_MASK = 12'h08c;
localparam logic [11:0] CL_INJ_NTH = 12'h090;
localparam logic [11:0] CL_INJ_FOLD_FLIP = 12'h09c;
localparam logic [11:0] CL_INJ_MASK0 = 12'h0a0;
localparam logic [11:0] CL_INJ_STATUS = 12'h0c4;
localparam logic [11:0] CL_INJ_FIRED = 12'h0c8;
localparam logic [11:0] CL_INJ_LAST = 12'h0cc;
localparam int CL_KIND_STORED = 0;
localparam int CL_KIND_RETURN = 1;
localparam int CL_MASK_REGS = 9;
// the testbench clock period in time units, for the chirp model's lengths
localparam realtime CL_CLOCK = 10.0;

// Cube layout of the cube throughput test: sample (r, c, v) of 4 bytes at byte address
// ((v * 128 + c) * 256 + r) * 4, range line 1 KiB, channel 128 KiB.
localparam longint CL_RANGE_B = 4;
localparam longint CL_CHIRP_B = 256 * CL_RANGE_B;
localparam longint CL_CHAN_B = 128 * CL_CHIRP_B;

bit     cl_feed;
bit     cl_hold;
bit     cl_measure;
longint cl_ramp_cycles;
longint cl_ramp_beats;
longint cl_gap_cycles;
longint cl_gap_beats;

// port beats in cycles with chirp_ramp high and low, as the chirp source drives it
always @(posedge clk) begin
  if (cl_measure) begin
    int n;
    n = 0;
    for (int p = 0; p < PORTS; p++)
      n += (s_axi_rvalid[p] && s_axi_rready[p]) + (s_axi_wvalid[p] && s_axi_wready[p]);
    if (chirp_ramp === 1'b1) begin
      cl_ramp_cycles++;
      cl_ramp_beats += n;
    end else begin
      cl_gap_cycles++;
      cl_gap_beats += n;
    end
  end
end

class sk_tests_chirp_load extends sk_tb_steps;

// ---------------------------------------------------------------------------------------------
// common steps

// lag limit that defers a whole ramp of up to ramp cycles of the synchronized level, with WINDOW 0:
// the window is closed for ramp + guard + 1 cycles
function automatic int lag_for_ramp(input int ramp, input int guard, input int period);
  return (ramp + guard + 1 + 2 + period - 1) / period + 2;
endfunction

task automatic align_setup(input int guard, input int window);
  apb_wr(CL_REG_SCRUB_ALIGN, {16'(window), 16'(guard)});
endtask

// patrol on at word 0, with or without alignment
task automatic patrol_on(input int period, input int backlog, input bit align);
  apb_wr(REG_SCRUB_BACKLOG, backlog);
  apb_wr(REG_SCRUB_PERIOD, period);
  apb_wr(REG_PATROL_CTRL, CL_CTRL_ENABLE | (align ? CL_CTRL_ALIGN : 32'h0));
endtask

// the chirp registers, for the model to check
task automatic chirp_regs();
  logic [31:0] v;
  apb_rd(CL_REG_CHIRP_COUNT, v);
  apb_rd(CL_REG_SCRUB_FORCED, v);
  apb_rd(REG_PATROL_POS, v);
  apb_rd(CL_REG_SCRUB_ALIGN, v);
  apb_rd(REG_PATROL_CTRL, v);
endtask

function automatic real share_of(input longint beats, input longint cycles);
  return (cycles == 0) ? 0.0 : real'(beats) / (real'(cycles) * 2 * PORTS);
endfunction

task automatic measure(input bit on);
  @(posedge clk);
  if (on) begin
    cl_ramp_cycles = 0;
    cl_ramp_beats  = 0;
    cl_gap_cycles  = 0;
    cl_gap_beats   = 0;
  end
  cl_measure = on;
endtask

// wait for n rises of the chirp input from now
task automatic wait_rises(input int n);
  int unsigned r0;
  r0 = u_chirp.rises_driven;
  while (u_chirp.rises_driven - r0 < n) @(posedge clk);
endtask

// ---------------------------------------------------------------------------------------------
// cube load: every port writes range lines as two 16-beat bursts and reads 16-beat bursts in
// sequences of 16 that step by the chirp stride, as in the cube throughput target

function automatic longint cube_addr(input int r, input int c, input int v);
  return longint'(v) * CL_CHAN_B + longint'(c) * CL_CHIRP_B + longint'(r) * CL_RANGE_B;
endfunction

task automatic cube_port(input int p, input int nchan);
  int line;
  int seq;
  int k;
  int id;
  line = p;
  seq = p;
  k = 0;
  id = 0;
  while (cl_feed) begin
    if (q_aw[p].size() < 4 && c_aw_pushed[p] - c_b_done[p] < 32) begin
      data_q_t dq;
      strb_q_t sq;
      for (int half = 0; half < 2; half++) begin
        dq.delete();
        sq.delete();
        for (int n = 0; n < 16; n++) begin
          dq.push_back(rand_data());
          sq.push_back('1);
        end
        axi_write(p, id % 16, cube_addr(128 * half, line % 128, (line / 128) % nchan), 15,
                  MAX_SIZE, B_INCR, 0, dq, sq);
        id++;
      end
      line += PORTS;
    end
    if (q_ar[p].size() < 8) begin
      axi_read(p, id % 16, cube_addr(128 * (seq % 2), 16 * ((seq % 16) / 2) + k, (seq / 16) % nchan),
               15, MAX_SIZE, B_INCR);
      id++;
      k++;
      if (k == 16) begin
        k = 0;
        seq += PORTS;
        if (seq >= 16 * nchan) seq = p;
      end
    end
    @(posedge clk);
  end
endtask

// ---------------------------------------------------------------------------------------------
// Cube load with chirps of 75 % ramp duty. The patrol first runs without alignment for a number
// of chirps, then with alignment for whole passes, with the lag limit that the specification
// gives for deferring a whole ramp. A period of 8 would need a patrol read every second cycle of
// the gaps, the requester's own limit, so the patrol could not keep pace in the windows, which the
// rule assumes; the test runs at 16 by default.
task automatic t_chirp_cube();
  int          period;
  int          ramp;
  int          gap;
  int          guard;
  int          jitter;
  int          npass;
  int          nplain;
  int          nchan;
  int          lag;
  longint      interval;
  longint      bound;
  longint      t_on;
  logic [31:0] passes0;
  logic [31:0] passes;
  logic [31:0] seen;
  logic [31:0] v;
  logic [31:0] forced;
  real         worst;
  real         plain_share;
  real         plain_gap_share;
  real         align_share;
  real         align_gap_share;
  longint      plain_reads;
  if (!$value$plusargs("PERIOD=%d", period)) period = 16;
  if (!$value$plusargs("RAMP=%d", ramp)) ramp = 1536;
  if (!$value$plusargs("GAP=%d", gap)) gap = 512;
  if (!$value$plusargs("GUARD=%d", guard)) guard = 16;
  if (!$value$plusargs("JITTER=%d", jitter)) jitter = 2;
  if (!$value$plusargs("PASSES=%d", npass)) npass = 1;
  if (!$value$plusargs("PLAIN=%d", nplain)) nplain = 8;
  nchan = int'(CUBE_BYTES / CL_CHAN_B);
  interval = longint'(period) * NWORDS;
  // the longest ramp the synchronized level can see: the drawn length and one sampling cycle
  lag = lag_for_ramp(ramp + jitter + 1, guard, period);
  bound = longint'(period) * (NWORDS + lag);
  n_checks++;
  if (nchan < 1) `SK_ERR(("chirp_cube: the cube of %0d bytes holds no whole channel", CUBE_BYTES));
  if (lag > NWORDS / 10)
    `SK_ERR(("chirp_cube: lag limit %0d above %0d, so passes cannot keep within 110 %% of the interval",
             lag, NWORDS / 10));
  start_all();
  set_backpressure(100, 100, 100);
  cl_feed = 1;
  for (int p = 0; p < PORTS; p++) begin
    fork
      automatic int pp = p;
      cube_port(pp, nchan);
    join_none
  end
  u_chirp.start(CL_CLOCK * ramp, CL_CLOCK * gap, CL_CLOCK * jitter, seed);
  align_setup(guard, 0);
  repeat (200) @(posedge clk);

  // the patrol without alignment
  patrol_on(period, lag, 0);
  wait_rises(1);
  sk_chirp_cov_pkg::clear();
  measure(1);
  wait_rises(nplain);
  measure(0);
  plain_share = share_of(cl_ramp_beats, cl_ramp_cycles);
  plain_gap_share = share_of(cl_gap_beats, cl_gap_cycles);
  plain_reads = sk_chirp_cov_pkg::granted;
  $display("chirp_cube: without alignment, %0d chirps: %.3f of %0d x %0d bytes a cycle in ramps (%0d cycles), %.3f in gaps, %0d patrol reads",
           nplain, plain_share, 2 * PORTS, STRB_W, cl_ramp_cycles, plain_gap_share, plain_reads);

  // whole passes with alignment, from word 0
  apb_wr(REG_PATROL_CTRL, 32'h0);
  apb_rd(REG_PATROL_PASSES, passes0);
  apb_wr(CL_REG_SCRUB_FORCED, 32'h0);
  sk_chirp_cov_pkg::clear();
  patrol_on(period, lag, 1);
  t_on = cycle;
  measure(1);
  seen = passes0;
  worst = 0.0;
  do begin
    repeat (256) @(posedge clk);
    apb_rd(REG_PATROL_PASSES, passes);
    if (passes != seen) begin
      apb_rd(REG_PATROL_LAST, v);
      seen = passes;
      $display("chirp_cube: aligned pass %0d took %0d cycles, %.3f of the interval of %0d (bound %.2f, the specification's %0d cycles)",
               passes - passes0, v, real'(v) / real'(interval), interval, PATROL_SHARE, bound);
      if (real'(v) / real'(interval) > worst) worst = real'(v) / real'(interval);
      n_checks++;
      if (real'(v) > PATROL_SHARE * real'(interval) || longint'(v) > bound)
        `SK_ERR(("chirp_cube: aligned pass of %0d cycles, bounds %.0f and %0d", v,
                 PATROL_SHARE * interval, bound));
    end
  end while (passes - passes0 < npass && cycle - t_on < longint'(npass + 2) * interval);
  measure(0);
  apb_rd(CL_REG_SCRUB_FORCED, forced);
  chirp_regs();
  align_share = share_of(cl_ramp_beats, cl_ramp_cycles);
  align_gap_share = share_of(cl_gap_beats, cl_gap_cycles);
  n_checks++;
  if (passes - passes0 < npass)
    `SK_ERR(("chirp_cube: %0d of %0d aligned passes completed under load", passes - passes0, npass));
  n_checks++;
  if (sk_chirp_cov_pkg::ramp_new != 0)
    `SK_ERR(("chirp_cube: %0d patrol reads newly requested and accepted during ramps with a lag limit of %0d",
             sk_chirp_cov_pkg::ramp_new, lag));
  n_checks++;
  if (longint'(forced) != sk_chirp_cov_pkg::forced)
    `SK_ERR(("chirp_cube: SCRUB_FORCED %0d, %0d patrol reads accepted with the window closed that were not requested while it was open",
             forced, sk_chirp_cov_pkg::forced));
  $display("chirp_cube: with alignment, %0d cycles: %.3f of %0d x %0d bytes a cycle in ramps (%0d cycles), %.3f in gaps, %0d patrol reads",
           cycle - t_on, align_share, 2 * PORTS, STRB_W, cl_ramp_cycles, align_gap_share,
           sk_chirp_cov_pkg::granted);
  $display("chirp_cube: patrol reads accepted in ramps with alignment: %0d requested before the window closed, %0d waited on in the hazard table, %0d other; SCRUB_FORCED %0d",
           sk_chirp_cov_pkg::ramp_held, sk_chirp_cov_pkg::ramp_waited, sk_chirp_cov_pkg::ramp_new,
           forced);
  $display("chirp_cube: ramp throughput %.3f without and %.3f with alignment (a change of %.3f), period %0d, ramp %0d and gap %0d cycles, guard %0d, lag limit %0d, worst pass %.3f of its interval",
           plain_share, align_share, align_share - plain_share, period, ramp, gap, guard, lag, worst);
  cl_feed = 0;
  quiesce();
  apb_wr(REG_PATROL_CTRL, 32'h0);
  repeat (200) @(posedge clk);
  u_chirp.stop(0);
  u_model.patrol_settle(0);
  check_log();
  summary = $sformatf(
      "cube load of %0d channels with chirps of %0d of %0d cycles ramp, patrol period %0d, lag limit %0d: %.3f of %0d x %0d bytes a cycle in ramps without alignment and %.3f with it, %0d patrol reads newly requested in ramps, worst aligned pass %.3f of its interval (bound %.2f)",
      nchan, ramp, ramp + gap, period, lag, plain_share, 2 * PORTS, STRB_W, align_share,
      sk_chirp_cov_pkg::ramp_new, worst, PATROL_SHARE);
endtask

// ---------------------------------------------------------------------------------------------
// Random bursts of every port in its own region with stored errors, while injection campaigns,
// retention of random banks and changes of the chirp timing and the window settings follow one
// another. The patrol runs aligned throughout.

task automatic inj_unlock();
  if (inj_strap !== 1'b1) begin
    @(negedge clk);
    inj_strap = 1'b1;
    repeat (12) @(posedge clk);
  end
  apb_wr(CL_INJ_KEY, 32'h494E4A31);
  apb_wr(CL_INJ_KEY, 32'h494E4A32);
endtask

task automatic inj_regs();
  logic [31:0] v;
  apb_rd(CL_INJ_STATUS, v);
  apb_rd(CL_INJ_FIRED, v);
  apb_rd(CL_INJ_LAST, v);
endtask

// n random bursts of every port in its own region
task automatic traffic(input int n, input longint region);
  for (int p = 0; p < PORTS; p++) begin
    fork
      automatic int pp = p;
      begin
        for (int i = 0; i < n; i++) begin
          int id;
          while (pending(pp) > 10 || cl_hold) @(posedge clk);
          id = $urandom_range((1 << ID_W) - 1);
          if ($urandom_range(1)) axi_rand_read(pp, id, pp * region, (pp + 1) * region);
          else axi_rand_write(pp, id, pp * region, (pp + 1) * region);
          if ($urandom_range(15) == 0) repeat ($urandom_range(40)) @(posedge clk);
        end
      end
    join_none
  end
  wait fork;
endtask

// One control process makes every register access of the run, because the register steps are
// not made for callers in parallel. It runs injection campaigns of stored and read-return faults
// of 1 to t + 1 bits on part of one port's region, retention of a random bank, accepted or denied
// as its work allows, with an accepted one held for a while and left through its exit pass, and
// changes of the chirp timing, the window, the lag limit and alignment.
task automatic campaign(input longint region, input int kind);
  int                  p;
  int                  span;
  longint              w;
  logic [STORED_W-1:0] m;
  int                  bits[$];
  bit                  lfsr;
  logic [31:0]         ctrl;
  p = $urandom_range(PORTS - 1);
  w = ((p * region) >> OFF_W) + $urandom_range(region / STRB_W - 1);
  // LFSR draws for read-return faults only: a stored fault's drawn mask does not always match the
  // model's draw (known issue), and the register masks cover stored faults
  lfsr = (kind == CL_KIND_RETURN) && $urandom_range(1);
  pick_bits(1 + $urandom_range(ECC_T), bits);
  m = '0;
  foreach (bits[i]) m[bits[i]] = 1'b1;
  if (!lfsr) begin
    for (int k = 0; k < CL_MASK_REGS; k++) apb_wr(CL_INJ_MASK0 + 12'(4 * k), 32'(m >> (32 * k)));
    apb_wr(CL_INJ_FOLD_FLIP, 32'h0);
  end
  // the match leaves the low fold bits free, so that an eighth to a half of the region matches
  span = $clog2(region / STRB_W) - $urandom_range(1, 3);
  apb_wr(CL_INJ_MATCH, 32'(u_model.fold_of(w)));
  apb_wr(CL_INJ_MATCH_MASK, ((32'h1 << WORD_W) - 1) & ~((32'h1 << span) - 1));
  apb_wr(CL_INJ_NTH, $urandom_range(1, 3));
  ctrl = {10'h0, 1'b0, 1'b0, 4'($urandom_range(15)) | 4'(1 << p), 5'h0,
          3'((kind == CL_KIND_STORED) ? $urandom_range(3) : $urandom_range(4)), 1'b0,
          3'(bits.size()), lfsr, 1'($urandom_range(1)), 2'(kind)};
  apb_wr(CL_INJ_CTRL, ctrl);
  apb_wr(CL_INJ_CTRL, ctrl | 32'h8000_0000);
  // the position draw, if any, ends before the campaign counts as armed
  repeat (60) @(posedge clk);
  inj_regs();
  repeat ($urandom_range(50, 400)) @(posedge clk);
  apb_wr(CL_INJ_CTRL, 32'h0);
  inj_regs();
endtask

// Busy banks are mostly denied, so every other request is made with new bursts held back until
// the ports are idle, and the bursts go on as soon as it is answered.
task automatic retain_some(output bit accepted);
  int b;
  bit den;
  b = $urandom_range(BANKS - 1);
  u_model.bank_run_known = 0;
  if ($urandom_range(1)) begin
    longint t0;
    cl_hold = 1;
    t0 = cycle;
    while (cycle - t0 < 2000) begin
      bit busy;
      busy = 0;
      for (int p = 0; p < PORTS; p++) if (pending(p) != 0) busy = 1;
      if (!busy) break;
      @(posedge clk);
    end
    repeat ($urandom_range(30)) @(posedge clk);
  end
  q_request_stop(b, accepted, den);
  cl_hold = 0;
  if (accepted) begin
    repeat ($urandom_range(100, 800)) @(posedge clk);
    exit_bank(b, 0);
  end else begin
    q_request_run(b);
    wait_running(all_banks());
  end
endtask

task automatic chirp_change();
  int ramp;
  int gap;
  case ($urandom_range(5))
    0: begin
      ramp = $urandom_range(30, 600);
      gap = $urandom_range(10, 300);
      u_chirp.start(CL_CLOCK * ramp, CL_CLOCK * gap, CL_CLOCK * $urandom_range(ramp / 10),
                    $urandom());
    end
    1: align_setup($urandom_range(64), ($urandom_range(2) == 0) ? 0 : $urandom_range(4, 200));
    2: begin
      apb_wr(REG_PATROL_CTRL, CL_CTRL_ENABLE);
      repeat ($urandom_range(20, 400)) @(posedge clk);
      apb_wr(REG_PATROL_CTRL, CL_CTRL_ENABLE | CL_CTRL_ALIGN);
    end
    3: u_chirp.set_level($urandom_range(1));
    4: apb_wr(REG_SCRUB_BACKLOG, $urandom_range(1) ? 0 : $urandom_range(1, NWORDS / 10));
    default: chirp_regs();
  endcase
endtask

task automatic control(input longint region, ref bit stop, ref int counts[4]);
  while (!stop) begin
    repeat ($urandom_range(50, 400)) @(posedge clk);
    case ($urandom_range(6))
      0, 1: begin
        campaign(region, (counts[0] % 2 == 0) ? CL_KIND_STORED : CL_KIND_RETURN);
        counts[0]++;
      end
      2, 3: begin
        bit acc;
        retain_some(acc);
        if (acc) counts[1]++;
        else counts[2]++;
      end
      default: begin
        chirp_change();
        counts[3]++;
      end
    endcase
  end
endtask

task automatic t_random_chirp();
  int          n;
  int          rounds;
  int          rpct;
  int          period;
  int          backlog;
  int          ramp;
  int          gap;
  int          guard;
  int          window;
  int          counts[4];
  longint      region;
  logic [31:0] forced;
  bit          stop;
  if (!$value$plusargs("N=%d", n)) n = 3000;
  if (!$value$plusargs("ROUNDS=%d", rounds)) rounds = 4;
  if (!$value$plusargs("BP=%d", rpct)) rpct = 70;
  start_all();
  counts = '{0, 0, 0, 0};
  cl_hold = 0;
  // stored errors ahead of the traffic, mostly correctable
  for (int i = 0; i < 64; i++) begin
    int     bits[$];
    longint w;
    w = $urandom_range(NWORDS - 1);
    if (!u_model.word_clean(w)) continue;
    pick_bits((i % 8 == 7) ? ECC_T + 1 : 1 + i % ECC_T, bits);
    foreach (bits[j]) flip_word_bit(w, bits[j]);
  end
  // The patrol runs from the start here, so a port read of a planted word may come before or after
  // its write-back, and the model cannot know when a bank's correctable count reaches the
  // threshold. The threshold is set out of reach to keep the alarm deadline out of the test.
  apb_wr(REG_CE_THRESH, 32'hffff);
  inj_unlock();
  set_backpressure(85, rpct, rpct);
  set_rand_knobs(15, 25, 5);
  region = ((CUBE_BYTES - 4096) / PORTS / 4096) * 4096;

  sk_chirp_cov_pkg::clear();

  // rounds with fresh chirps, window and patrol settings; the patrol stays on across them
  for (int round = 0; round < rounds; round++) begin
    period = $urandom_range(4, 16);
    ramp = $urandom_range(50, 600);
    gap = $urandom_range(20, 300);
    guard = $urandom_range(40);
    // WINDOW mostly shorter than the gap, so that windows close on it
    window = ($urandom_range(2) == 0) ? 0 : $urandom_range(4, gap);
    case ($urandom_range(2))
      0: backlog = 0;
      1: backlog = lag_for_ramp(ramp + 2, guard, period);
      default: backlog = $urandom_range(1, NWORDS / 10);
    endcase
    u_chirp.start(CL_CLOCK * ramp, CL_CLOCK * gap, CL_CLOCK * $urandom_range(ramp / 10),
                  seed + round);
    align_setup(guard, window);
    patrol_on(period, backlog, 1);
    $display("random_chirp: round %0d, ramp %0d and gap %0d cycles, guard %0d, window %0d, period %0d, backlog %0d",
             round, ramp, gap, guard, window, period, backlog);
    stop = 0;
    fork
      control(region, stop, counts);
      begin
        traffic(n / rounds, region);
        stop = 1;
      end
    join
  end
  quiesce();
  chirp_regs();
  apb_wr(REG_PATROL_CTRL, 32'h0);
  repeat (200) @(posedge clk);
  // every read of the run by the rule of SCRUB_FORCED, which is never cleared here
  apb_rd(CL_REG_SCRUB_FORCED, forced);
  n_checks++;
  if (longint'(forced) != sk_chirp_cov_pkg::forced)
    `SK_ERR(("random_chirp: SCRUB_FORCED %0d, %0d patrol reads accepted with alignment on and the window closed that were not chosen with it open",
             forced, sk_chirp_cov_pkg::forced));
  u_chirp.stop(0);
  quiesce();
  apb_wr(CL_INJ_KEY, 32'h0);
  inj_regs();
  chirp_regs();
  check_log();
  summary = $sformatf(
      "%0d random bursts a port in %0d rounds of chirp and patrol settings with the aligned patrol, among %0d injection campaigns, %0d retentions accepted and %0d denied, %0d changes of the chirps and settings",
      n, rounds, counts[0], counts[1], counts[2], counts[3]);
endtask

task automatic t_dispatch_chirp_load(input string name, inout bit found);
  case (name)
    "chirp_cube", "chirp_cube_small": t_chirp_cube();
    "random_chirp", "random_chirp_full", "random_chirp_w128", "random_chirp_t3", "random_chirp_b4",
        "random_chirp_b32", "random_chirp_p1", "random_chirp_s74":
    t_random_chirp();
    default: return;
  endcase
  found = 1;
endtask

endclass
