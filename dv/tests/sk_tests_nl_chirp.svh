// chirp-aligned patrol seen at the ports and registers alone, for the synthesized netlist as well
// as the rtl

localparam logic [11:0] NC_REG_SCRUB_ALIGN = 12'h260;
localparam logic [11:0] NC_REG_SCRUB_FORCED = 12'h264;
localparam logic [11:0] NC_REG_CHIRP_COUNT = 12'h268;
localparam logic [31:0] NC_CTRL_ENABLE = 32'h1;
localparam logic [31:0] NC_CTRL_ALIGN = 32'h2;
localparam logic [31:0] NC_POS_WINDOW = 32'h4000_0000;
localparam realtime NC_CLOCK = 10.0;

class sk_tests_nl_chirp extends sk_tb_steps;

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

// Ramps of 300 and gaps of 200 cycles: without alignment CHIRP_COUNT counts them, with alignment
// the window shows in SCRUB_POS in the middle of each gap and never in a ramp, one whole pass
// keeps within its bounds with a lag limit that defers a whole ramp, and no patrol read is forced.
// Port reads and writes run in the gaps and ramps, with the model checking every beat.
task automatic t_nl_chirp();
  int          period;
  int          ramp;
  int          gap;
  int          guard;
  int          lag;
  longint      interval;
  longint      bound;
  longint      t0;
  logic [31:0] passes0;
  logic [31:0] passes;
  logic [31:0] v;
  int          nopen;
  int          nshut;
  period = 8;
  ramp = 300;
  gap = 200;
  guard = 12;
  // the window is closed for the ramp as the synchronized level may see it, the guard and a cycle
  lag = (ramp + 1 + guard + 1 + 2 + period - 1) / period + 2;
  interval = longint'(period) * NWORDS;
  bound = longint'(period) * (NWORDS + lag);
  start_all();
  n_checks++;
  if (lag > NWORDS / 10)
    `SK_ERR(("nl_chirp: lag limit %0d above %0d, passes cannot keep within 110 %% of the interval",
             lag, NWORDS / 10));
  expect_reg(NC_REG_CHIRP_COUNT, '1, 0, "nl_chirp: CHIRP_COUNT after reset");

  // rises counted with alignment off
  u_chirp.start(NC_CLOCK * ramp, NC_CLOCK * gap, 0.0, seed);
  for (int k = 0; k < 3; k++) begin
    @(posedge chirp_ramp);
    @(negedge chirp_ramp);
  end
  repeat (20) @(posedge clk);
  expect_reg(NC_REG_CHIRP_COUNT, '1, u_chirp.rises_driven, "nl_chirp: CHIRP_COUNT, alignment off");
  expect_reg(REG_PATROL_POS, NC_POS_WINDOW, 0, "nl_chirp: window with alignment off");

  // aligned patrol for one pass, with port accesses in ramps and gaps
  apb_wr(NC_REG_SCRUB_ALIGN, {16'h0, 16'(guard)});
  apb_wr(REG_SCRUB_BACKLOG, lag);
  apb_wr(REG_SCRUB_PERIOD, period);
  apb_rd(REG_PATROL_PASSES, passes0);
  @(negedge chirp_ramp);
  apb_wr(REG_PATROL_CTRL, NC_CTRL_ENABLE | NC_CTRL_ALIGN);
  t0 = cycle;
  nopen = 0;
  nshut = 0;
  do begin
    longint w;
    @(posedge chirp_ramp);
    repeat (ramp / 2) @(posedge clk);
    expect_reg(REG_PATROL_POS, NC_POS_WINDOW | 32'h8000_0000, 32'h8000_0000,
               "nl_chirp: SCRUB_POS in a ramp");
    nshut++;
    w = $urandom_range(NWORDS - 1);
    write_word($urandom_range(PORTS - 1), 1, w, rand_data());
    quiesce();
    read_word($urandom_range(PORTS - 1), 2, w);
    @(negedge chirp_ramp);
    repeat (gap / 2) @(posedge clk);
    expect_reg(REG_PATROL_POS, NC_POS_WINDOW | 32'h8000_0000, NC_POS_WINDOW | 32'h8000_0000,
               "nl_chirp: SCRUB_POS in a gap");
    nopen++;
    read_word($urandom_range(PORTS - 1), 3, $urandom_range(NWORDS - 1));
    apb_rd(REG_PATROL_PASSES, passes);
  end while (passes == passes0 && cycle - t0 < 2 * bound);
  quiesce();
  n_checks++;
  if (passes == passes0) `SK_ERR(("nl_chirp: no aligned pass in %0d cycles", cycle - t0));
  apb_rd(REG_PATROL_LAST, v);
  n_checks++;
  if (real'(v) > PATROL_SHARE * real'(interval) || longint'(v) > bound)
    `SK_ERR(("nl_chirp: aligned pass of %0d cycles, bounds %.0f and %0d", v,
             PATROL_SHARE * interval, bound));
  $display("nl_chirp: aligned pass of %0d cycles, %.3f of the interval of %0d (the specification's bound %0d)",
           v, real'(v) / real'(interval), interval, bound);
  // the write locks its word only while the patrol may not want it, so nothing is forced
  expect_reg(NC_REG_SCRUB_FORCED, '1, 0, "nl_chirp: SCRUB_FORCED");
  apb_wr(REG_PATROL_CTRL, 32'h0);
  // stopped in a gap, so that the last ramp is a whole one
  if (chirp_ramp === 1'b1) @(negedge chirp_ramp);
  u_chirp.stop(0);
  repeat (20) @(posedge clk);
  expect_reg(NC_REG_CHIRP_COUNT, '1, u_chirp.rises_driven, "nl_chirp: CHIRP_COUNT at the end");
  check_log();
  summary = $sformatf(
      "ramps of %0d and gaps of %0d cycles: CHIRP_COUNT, the window in SCRUB_POS in %0d ramps and %0d gaps, an aligned pass of %0d cycles (lag limit %0d) and SCRUB_FORCED",
      ramp, gap, nshut, nopen, v, lag);
endtask

task automatic t_dispatch_nl_chirp(input string name, inout bit found);
  case (name)
    "nl_chirp": t_nl_chirp();
    default: return;
  endcase
  found = 1;
endtask

endclass
