// common steps of the tests, included in tb

localparam logic [11:0] REG_ID = 12'h000;
localparam logic [11:0] REG_GEOMETRY = 12'h004;
localparam logic [11:0] REG_CTRL = 12'h008;
localparam logic [11:0] REG_WRR0 = 12'h010;
localparam logic [11:0] REG_WRR1 = 12'h014;
localparam logic [11:0] REG_CE_THRESH = 12'h018;
localparam logic [11:0] REG_SCRUB_PERIOD = 12'h01c;
localparam logic [11:0] REG_SCRUB_BACKLOG = 12'h020;
localparam logic [11:0] REG_EXIT_MODE = 12'h024;
localparam logic [11:0] REG_IRQ_SPACING = 12'h028;
localparam logic [11:0] REG_IRQ_ENABLE = 12'h02c;
localparam logic [11:0] REG_STATUS = 12'h040;
localparam logic [11:0] REG_ALARM = 12'h044;
localparam logic [11:0] REG_UE_COUNT = 12'h048;
localparam logic [11:0] REG_ADDR_COUNT = 12'h04c;
localparam logic [11:0] REG_POISON_COUNT = 12'h050;
localparam logic [11:0] REG_FIRST_ADDR = 12'h060;
localparam logic [11:0] REG_FIRST_SYN = 12'h064;
localparam logic [11:0] REG_FIRST_INFO = 12'h068;
localparam logic [11:0] REG_CAPTURE_CLEAR = 12'h06c;
localparam logic [11:0] REG_LAST_ADDR = 12'h070;
localparam logic [11:0] REG_LAST_SYN = 12'h074;
localparam logic [11:0] REG_LAST_INFO = 12'h078;
localparam logic [11:0] REG_CE_COUNT0 = 12'h100;
localparam logic [11:0] REG_BANK_RUN = 12'h300;
localparam logic [1:0] B_FIXED = 2'b00;
localparam logic [1:0] B_INCR = 2'b01;
localparam logic [1:0] B_WRAP = 2'b10;
localparam int MAX_SIZE = $clog2(STRB_W);

// spare-row repair
localparam logic [11:0] REG_HARD_ENTRY0 = 12'h180;
localparam logic [11:0] REG_REPAIR_CTRL = 12'h200;
localparam logic [11:0] REG_REPAIR_CMD = 12'h204;
localparam logic [11:0] REG_REPAIR_STATUS = 12'h208;
localparam logic [11:0] REG_REPAIR_RESULT = 12'h20c;
localparam logic [11:0] REG_REPAIR_ADDR = 12'h210;
localparam logic [11:0] REG_REPAIR_DROPPED = 12'h214;
localparam logic [11:0] REG_SPARES_USED0 = 12'h220;
localparam logic [11:0] REG_REMAP0 = 12'h400;
localparam int RP_COPIED = 1;
localparam int RP_CORRECTED = 2;
localparam int RP_POISONED = 3;
localparam int RP_OUTSIDE = 4;
localparam int RP_INSTALLED = 5;
localparam int RP_QUEUED = 6;
localparam int RP_NO_SPARE = 7;
localparam int RP_FULL = 8;
localparam int RP_AUTO = 0;
localparam int RP_CMD = 1;
// the field of remap_flip that flips an entry's valid bit; fields 0 and up flip row bits
localparam int REMAP_VALID = -1;

// targets of the measured tests
localparam int LAT_CLEAN_MAX = 12;
localparam int LAT_CORR_MAX = 22;
localparam real TPUT_SHARE = 0.85;
typedef logic [DATA_W-1:0] data_q_t[$];
typedef logic [STRB_W-1:0] strb_q_t[$];
localparam int STORED_CHECK0 = DATA_W;
localparam int STORED_PARITY = DATA_W + GF_M * ECC_T;

// beats moved on every r and w channel, cumulative per cycle from the first beat
longint tp_beats;
longint tp_rbeats;
longint tp_first;
longint tp_last;
bit     tp_on;
longint tp_cum   [$];

always @(posedge clk) begin
  if (tp_on) begin
    int n;
    int r;
    n = 0;
    r = 0;
    for (int p = 0; p < PORTS; p++) begin
      r += (s_axi_rvalid[p] && s_axi_rready[p]);
      n += (s_axi_wvalid[p] && s_axi_wready[p]);
    end
    n += r;
    if (n != 0) begin
      if (tp_first < 0) tp_first = cycle;
      tp_last = cycle;
    end
    tp_beats += n;
    tp_rbeats += r;
    if (tp_first >= 0) tp_cum.push_back(tp_beats);
  end
end

// the long steps run in one service process, so their bodies are elaborated once
int svc_req;
int svc_done;
int svc_op;
int svc_arg;

initial begin
  svc_req  = 0;
  svc_done = 0;
  forever begin
    wait (svc_req != svc_done);
    case (svc_op)
      0: quiesce_body(svc_arg);
      default: check_log_body();
    endcase
    svc_done = svc_req;
  end
end

// patrol, retention and error-log helpers
localparam logic [11:0] REG_PATROL_CTRL = 12'h030;
localparam logic [11:0] REG_PATROL_PASSES = 12'h034;
localparam logic [11:0] REG_PATROL_LAST = 12'h038;
localparam logic [11:0] REG_PATROL_POS = 12'h03c;
localparam logic [11:0] REG_HARD_FAULTS = 12'h054;
localparam logic [11:0] REG_RETAINED = 12'h304;
localparam logic [11:0] REG_IN_PASS = 12'h308;
localparam int SRC_RMW = PORTS;
localparam int SRC_SCRUB = PORTS + 1;
localparam real PATROL_SHARE = 1.1;

// longest patrol period of the patrol target; the specification gives no patrol read rate, so
// the tests expect a pass to keep up with its credits only at this period or longer
localparam int PATROL_PERIOD_TGT = 8;

function automatic longint byte_of(input longint w);
  return w << OFF_W;
endfunction

task automatic apb_xfer(input bit write, input logic [11:0] a, input logic [31:0] d,
                        input logic [3:0] strb, input logic [2:0] prot, output logic [31:0] rd);
  apb_q_write = write;
  apb_q_addr  = a;
  apb_q_wdata = d;
  apb_q_strb  = strb;
  apb_q_prot  = prot;
  apb_req_seq++;
  wait (apb_done_seq == apb_req_seq);
  rd = apb_q_rdata;
endtask

task automatic apb_wr(input logic [11:0] a, input logic [31:0] d, input logic [3:0] strb = 4'hf,
                      input logic [2:0] prot = 3'b001);
  logic [31:0] unused;
  apb_xfer(1'b1, a, d, strb, prot, unused);
endtask

task automatic apb_rd(input logic [11:0] a, output logic [31:0] d, input logic [2:0] prot = 3'b001);
  apb_xfer(1'b0, a, 32'h0, 4'h0, prot, d);
endtask

function automatic void axi_read(input int p, input int id, input longint addr, input int len,
                                 input int size, input int burst, input bit lock = 0);
  ax_t a;
  a.id    = id;
  a.addr  = addr;
  a.len   = len;
  a.size  = size;
  a.burst = burst;
  a.lock  = lock;
  q_ar[p].push_back(a);
  c_ar_pushed[p]++;
endfunction

function automatic int pending(input int p);
  return q_aw[p].size() + q_ar[p].size() + (c_aw_pushed[p] - c_b_done[p]) +
      (c_ar_pushed[p] - c_rlast_done[p]);
endfunction

task automatic service(input int op, input int arg);
  svc_op  = op;
  svc_arg = arg;
  svc_req++;
  wait (svc_done == svc_req);
endtask

// wait until every port is idle and the model has nothing in flight
task automatic quiesce(input int limit = 200000);
  service(0, limit);
endtask

task automatic check_log();
  service(1, 0);
endtask

task automatic quiesce_body(input int limit);
  longint t0;
  t0 = cycle;
  while (cycle - t0 < limit) begin
    bit busy;
    busy = 0;
    for (int p = 0; p < PORTS; p++) if (pending(p) != 0) busy = 1;
    if (!busy && u_model.quiet()) break;
    @(posedge clk);
  end
  for (int p = 0; p < PORTS; p++)
    if (pending(p) != 0)
      `SK_ERR(("tb: port %0d still has %0d transfers after %0d cycles", p, pending(p), limit));
  if (!u_model.quiet()) `SK_ERR(("tb: model still expects responses after %0d cycles", limit));
  repeat (8) @(posedge clk);
  u_model.gc_all();
endtask

// read every counter, capture and alarm register, the model checks each read
task automatic check_log_body();
  logic [31:0] ue;
  logic [31:0] ad;
  logic [31:0] v;
  apb_rd(REG_UE_COUNT, ue);
  apb_rd(REG_ADDR_COUNT, ad);
  u_model.check_ue_sum(ue, ad);
  apb_rd(REG_POISON_COUNT, v);
  for (int b = 0; b < BANKS; b++) apb_rd(REG_CE_COUNT0 + 4 * b, v);
  apb_rd(REG_STATUS, v);
  apb_rd(REG_ALARM, v);
  apb_rd(REG_FIRST_ADDR, v);
  apb_rd(REG_FIRST_SYN, v);
  apb_rd(REG_FIRST_INFO, v);
  apb_rd(REG_LAST_ADDR, v);
  apb_rd(REG_LAST_SYN, v);
  apb_rd(REG_LAST_INFO, v);
  u_model.check_alarms();
endtask

task automatic finish_test();
  quiesce();
  u_model.el_report();
  if (u_model.beats_checked == 0 && u_model.apb_checks == 0 && n_checks == 0)
    `SK_ERR(("tb: the test checked nothing"));
  if (n_err == 0)
    $display(
        "PASS %s: %s (%0d r beats, %0d b, %0d apb accesses, %0d alarm deadlines checked, %0d cycles)",
        test_name,
        summary,
        u_model.beats_checked,
        u_model.b_checked,
        u_model.apb_checks,
        u_safety.checked,
        cycle
    );
  else
    $display(
        "FAIL %s: %0d errors; %s (%0d r beats, %0d b checked, %0d cycles)",
        test_name,
        n_err,
        summary,
        u_model.beats_checked,
        u_model.b_checked,
        cycle
    );
  $finish;
endtask

task automatic run_test(input string name);
  bit found;
  found = 0;
  dispatch_files(name, found);
  // a sweep-build run of a test is named after it with the build as suffix
  if (!found && sweep_base(name) != name) dispatch_files(sweep_base(name), found);
  if (!found && name.len() > 7 && name.substr(0, 6) == "random_") dispatch_files("random", found);
  if (!found) `SK_ERR(("tb: unknown test %s", name));
endtask

function automatic string sweep_base(input string name);
  string builds[5] = '{"_t3", "_w128", "_b4", "_b32", "_p1"};
  foreach (builds[k]) begin
    int n;
    n = builds[k].len();
    if (name.len() > n && name.substr(name.len() - n, name.len() - 1) == builds[k])
      return name.substr(0, name.len() - n - 1);
  end
  return name;
endfunction

// steps shared by the test classes, which extend this one
class sk_tb_steps;

function automatic logic [DATA_W-1:0] rand_data();
  logic [DATA_W-1:0] d;
  for (int k = 0; k < DATA_W; k += 32) d[k+:32] = $urandom();
  return d;
endfunction

task automatic set_all_reqn(input bit v);
  qreqn_set = v ? '1 : '0;
endtask

// q-channel controller: request retention, wait for accept or deny
task automatic q_request_stop(input int b, output bit accepted, output bit denied,
                              input int limit = 1000);
  int n;
  @(posedge clk);
  qreqn_set[b] <= 1'b0;
  n = 0;
  accepted = 1'b0;
  denied = 1'b0;
  while (n < limit) begin
    @(posedge clk);
    n++;
    if (q_acceptn[b] === 1'b0) begin
      accepted = 1'b1;
      break;
    end
    if (q_deny[b] === 1'b1) begin
      denied = 1'b1;
      break;
    end
  end
  if (!accepted && !denied) `SK_ERR(("qch bank %0d: no accept or deny in %0d cycles", b, limit));
endtask

// release and wait for qacceptn high and qdeny low
task automatic q_request_run(input int b, input int limit = 1000);
  int n;
  @(posedge clk);
  qreqn_set[b] <= 1'b1;
  n = 0;
  do begin
    @(posedge clk);
    n++;
  end while (n < limit && !(q_acceptn[b] === 1'b1 && q_deny[b] === 1'b0));
  if (!(q_acceptn[b] === 1'b1 && q_deny[b] === 1'b0))
    `SK_ERR(("qch bank %0d: not back in run %0d cycles after qreqn rose", b, limit));
endtask

task automatic reset_dut(input int cycles = 8);
  @(negedge clk);
  rst_n = 1'b0;
  repeat (cycles) @(negedge clk);
  rst_n = 1'b1;
endtask

// banks of mask come up within the fill time
task automatic wait_running(input logic [31:0] mask, input int limit = ROWS + 200);
  logic   [31:0] v;
  longint        t0;
  // the reset synchronizer holds the register port a few cycles after rst_n rises
  repeat (8) @(posedge clk);
  t0 = cycle;
  u_model.bank_run_known = 0;
  do begin
    apb_rd(REG_BANK_RUN, v);
  end while ((v & mask) != mask && cycle - t0 < limit);
  if ((v & mask) != mask)
    `SK_ERR(
        ("tb: BANK_RUN 0x%0h after %0d cycles, expected 0x%0h (fill of %0d rows)", v, cycle - t0,
             mask, ROWS));
  u_model.bank_run_expect = mask;
  u_model.bank_run_known  = 1;
endtask

function automatic logic [31:0] all_banks();
  return (BANKS == 32) ? 32'hffffffff : ((32'h1 << BANKS) - 1);
endfunction

// reset with every bank allowed to run, wait for the fill
task automatic start_all();
  set_all_reqn(1'b1);
  reset_dut();
  wait_running(all_banks());
endtask

task automatic set_backpressure(input int valid_pct, input int rready_pct, input int bready_pct);
  for (int p = 0; p < PORTS; p++) begin
    k_valid_pct[p]  = valid_pct;
    k_rready_pct[p] = rready_pct;
    k_bready_pct[p] = bready_pct;
  end
endtask

task automatic set_rand_knobs(input int max_len, input int partial_pct, input int zero_pct);
  k_max_len = max_len;
  k_partial_pct = partial_pct;
  k_zero_strb_pct = zero_pct;
endtask

// a burst with its w beats, wlast on beat wlast_at (-1: on the last one given)
function automatic void axi_write(
    input int p, input int id, input longint addr, input int len, input int size, input int burst,
    input bit lock, input data_q_t data, input strb_q_t strb, input int wlast_at = -1);
  ax_t    a;
  wbeat_t w;
  a.id    = id;
  a.addr  = addr;
  a.len   = len;
  a.size  = size;
  a.burst = burst;
  a.lock  = lock;
  q_aw[p].push_back(a);
  c_aw_pushed[p]++;
  for (int n = 0; n < data.size(); n++) begin
    w.data = data[n];
    w.strb = strb[n];
    w.last = (wlast_at < 0) ? (n == data.size() - 1) : (n == wlast_at);
    q_w[p].push_back(w);
  end
endfunction

function automatic bit chance(input int pct);
  return ($urandom_range(99) < pct);
endfunction

// random legal burst inside [lo, hi)
function automatic void rand_burst(input longint lo, input longint hi, output longint addr,
                                   output int len, output int size, output int burst);
  longint nbytes;
  longint span;
  longint base;
  burst  = $urandom_range(2);
  size   = $urandom_range(MAX_SIZE);
  nbytes = longint'(1) << size;
  for (int tries = 0; tries < 1000; tries++) begin
    case (burst)
      0: len = $urandom_range((k_max_len < 15) ? k_max_len : 15);
      1: len = $urandom_range(k_max_len);
      default: len = (2 << $urandom_range(3)) - 1;
    endcase
    span = nbytes * (len + 1);
    if (span > hi - lo) continue;
    addr = lo + ($urandom() % ((hi - lo) / nbytes)) * nbytes;
    if (burst == 1 && $urandom_range(3) == 0) addr = addr + $urandom_range(nbytes - 1);
    if (burst == 2) begin
      base = (addr / span) * span;
      if (base < lo || base + span > hi) continue;
    end else if (burst == 1) begin
      base = (addr / nbytes) * nbytes;
      if (base + span > hi) continue;
      if ((addr / 4096) != ((base + span - 1) / 4096)) continue;
    end else begin
      if (addr + nbytes > hi) continue;
    end
    return;
  end
  burst = 1;
  len   = 0;
  size  = 0;
  addr  = lo;
endfunction

function automatic void axi_rand_write(input int p, input int id, input longint lo,
                                       input longint hi);
  longint  addr;
  int      len;
  int      size;
  int      burst;
  data_q_t dq;
  strb_q_t sq;
  rand_burst(lo, hi, addr, len, size, burst);
  for (int n = 0; n <= len; n++) begin
    logic [STRB_W-1:0] s;
    s = axb_lanes(addr, len, size, burst, n);
    if (chance(k_partial_pct))
      for (int k = 0; k < STRB_W; k++) if ($urandom_range(1) == 0) s[k] = 1'b0;
    if (chance(k_zero_strb_pct)) s = '0;
    // strobes outside the active lanes must be ignored
    if (chance(10)) begin
      logic [STRB_W-1:0] lanes;
      lanes = axb_lanes(addr, len, size, burst, n);
      for (int k = 0; k < STRB_W; k++) if (!lanes[k] && $urandom_range(3) == 0) s[k] = 1'b1;
    end
    dq.push_back(rand_data());
    sq.push_back(s);
  end
  axi_write(p, id, addr, len, size, burst, $urandom_range(7) == 0, dq, sq);
endfunction

function automatic void axi_rand_read(input int p, input int id, input longint lo,
                                      input longint hi);
  longint addr;
  int     len;
  int     size;
  int     burst;
  rand_burst(lo, hi, addr, len, size, burst);
  axi_read(p, id, addr, len, size, burst, $urandom_range(7) == 0);
endfunction

// simple word accesses
function automatic void write_word(input int p, input int id, input longint w,
                                   input logic [DATA_W-1:0] d);
  data_q_t dq;
  strb_q_t sq;
  dq.push_back(d);
  sq.push_back('1);
  axi_write(p, id, byte_of(w), 0, MAX_SIZE, B_INCR, 0, dq, sq);
endfunction

function automatic void write_partial(input int p, input int id, input longint w,
                                      input logic [DATA_W-1:0] d, input logic [STRB_W-1:0] s);
  data_q_t dq;
  strb_q_t sq;
  dq.push_back(d);
  sq.push_back(s);
  axi_write(p, id, byte_of(w), 0, MAX_SIZE, B_INCR, 0, dq, sq);
endfunction

function automatic void read_word(input int p, input int id, input longint w);
  axi_read(p, id, byte_of(w), 0, MAX_SIZE, B_INCR);
endfunction

// distinct random logical stored bits
function automatic void pick_bits(input int k, output int bits[$]);
  bits.delete();
  while (bits.size() < k) begin
    int i;
    bit dup;
    i   = $urandom_range(STORED_W - 1);
    dup = 0;
    foreach (bits[j]) if (bits[j] == i) dup = 1;
    if (!dup) bits.push_back(i);
  end
endfunction

task automatic read_one(input int p, input longint w);
  read_word(p, 0, w);
  quiesce();
endtask

task automatic tp_start();
  tp_beats = 0;
  tp_rbeats = 0;
  tp_first = -1;
  tp_last  = -1;
  tp_cum.delete();
  tp_on = 1;
endtask

// share of the channels' peak over the run and over its middle 80% of beats
function automatic void tp_stop(input int channels, output real whole, output real steady);
  longint lo;
  longint hi;
  tp_on  = 0;
  whole  = 0.0;
  steady = 0.0;
  if (tp_first < 0) return;
  whole = real'(tp_beats) / (real'(tp_last - tp_first + 1) * channels);
  lo = -1;
  hi = -1;
  for (int i = 0; i < tp_cum.size(); i++) begin
    if (lo < 0 && tp_cum[i] * 10 >= tp_beats) lo = i;
    if (hi < 0 && tp_cum[i] * 10 >= tp_beats * 9) hi = i;
  end
  if (hi > lo) steady = real'(tp_cum[hi] - tp_cum[lo]) / (real'(hi - lo) * channels);
endfunction

task automatic scrub_start(input int period, input int backlog = -1);
  if (backlog >= 0) apb_wr(REG_SCRUB_BACKLOG, backlog);
  apb_wr(REG_SCRUB_PERIOD, period);
  apb_wr(REG_PATROL_CTRL, 32'h1);
endtask

// reads already issued finish and their write-backs go ahead after the stop
task automatic scrub_stop();
  apb_wr(REG_PATROL_CTRL, 32'h0);
  repeat (200) @(posedge clk);
endtask

// poll SCRUB_PASSES until it reaches n
task automatic scrub_wait_passes(input int n, input longint limit, output logic [31:0] passes);
  longint t0;
  t0 = cycle;
  do begin
    repeat (16) @(posedge clk);
    apb_rd(REG_PATROL_PASSES, passes);
  end while (passes < n && cycle - t0 < limit);
  n_checks++;
  if (passes < n)
    `SK_ERR(("patrol: SCRUB_PASSES %0d after %0d cycles, expected %0d", passes, limit, n));
endtask

// stored codeword of a quiet word against the model
task automatic check_stored(input longint w, input string what);
  logic [STORED_W-1:0] ph;
  logic [STORED_W-1:0] lg;
  logic [STORED_W-1:0] ex;
  bd_peek(u_model.bank_of(w), u_model.row_of(w), ph);
  lg = phys_to_logical(ph);
  ex = u_model.stored_of(w);
  n_checks++;
  if (lg !== ex)
    `SK_ERR(("%s: word 0x%0h stored %h, expected %h (differs in %h)", what, w, lg, ex, lg ^ ex));
endtask

// logical stored bit held in physical column c
function automatic int bit_of_col(input int c);
  for (int i = 0; i < STORED_W; i++) if (u_model.col_of(i) == c) return i;
  return -1;
endfunction

// a fresh word with nbits stored data bits flipped
task automatic plant_data(input longint w, input int nbits, input int first_bit = 0);
  write_word(0, 7, w, rand_data());
  quiesce();
  for (int k = 0; k < nbits; k++) flip_word_bit(w, (first_bit + 37 * k) % DATA_W);
endtask

// a word made poison by a partial write over an uncorrectable word
task automatic make_poison(input longint w);
  logic [STRB_W-1:0] s;
  plant_data(w, ECC_T + 1, 5);
  s = '0;
  s[3] = 1'b1;
  s[STRB_W-1] = 1'b1;
  write_partial(1 % PORTS, 6, w, rand_data(), s);
  quiesce();
endtask

// the bank's q-channel outputs against a state of the table
task automatic q_expect(input int b, input bit acceptn, input bit deny, input string what);
  n_checks++;
  if (q_acceptn[b] !== acceptn || q_deny[b] !== deny)
    `SK_ERR(("qch bank %0d %s: qacceptn %b qdeny %b, expected %b %b", b, what, q_acceptn[b],
             q_deny[b], acceptn, deny));
endtask

// a register read against a value the test knows
task automatic reg_expect(input logic [11:0] a, input logic [31:0] mask, input logic [31:0] exp,
                          input string what);
  logic [31:0] v;
  apb_rd(a, v);
  n_checks++;
  if ((v & mask) !== (exp & mask))
    `SK_ERR(("%s: register 0x%03h read 0x%08h, expected 0x%08h in mask 0x%08h", what, a, v, exp,
             mask));
endtask

// retention of bank b from idle: accepted by the deny rules
task automatic retain_bank(input int b);
  bit acc;
  bit den;
  u_model.bank_run_known = 0;
  q_request_stop(b, acc, den);
  n_checks++;
  if (!acc || den)
    `SK_ERR(("qch: idle bank %0d asked to retain: accepted %0d denied %0d, expected accept", b,
             acc, den));
  repeat (4) @(posedge clk);
  reg_expect(REG_RETAINED, 32'h1 << b, 32'h1 << b, "retained bank");
  reg_expect(REG_BANK_RUN, 32'h1 << b, 32'h0, "retained bank");
endtask

// bring bank b back with the given exit mode and wait until it serves; the model applies the pass
task automatic exit_bank(input int b, input bit fill);
  logic [31:0] m;
  apb_rd(REG_EXIT_MODE, m);
  m[b] = fill;
  apb_wr(REG_EXIT_MODE, m);
  u_model.bank_pass(b, fill, 4 * ROWS + 2000);
  q_request_run(b);
  // an exit scrub pass takes up to 5 cycles a row
  wait_running(all_banks(), fill ? ROWS + 200 : 5 * ROWS + 200);
  reg_expect(REG_RETAINED, 32'h1 << b, 32'h0, "bank after exit");
  reg_expect(REG_IN_PASS, 32'h1 << b, 32'h0, "bank after exit");
endtask

// ---------------------------------------------------------------------------------------------
// spare-row repair

function automatic logic [31:0] fold_of_word(input longint w);
  return 32'(u_model.fold_of(w));
endfunction

task automatic repair_auto(input bit on);
  apb_wr(REG_REPAIR_CTRL, {31'h0, on});
endtask

// one REPAIR_CMD write of a fold address {row, bank}
task automatic repair_cmd(input logic [31:0] fold, input logic [3:0] strb = 4'hf,
                          input logic [2:0] prot = 3'b001);
  apb_wr(REG_REPAIR_CMD, fold, strb, prot);
endtask

task automatic repair_cmd_word(input longint w);
  repair_cmd(fold_of_word(w));
endtask

// poll REPAIR_STATUS until BUSY reads 0; the model checks every read
task automatic repair_wait_idle(input int limit = 4000);
  logic [31:0] v;
  longint      t0;
  t0 = cycle;
  do begin
    apb_rd(REG_REPAIR_STATUS, v);
  end while (v[0] !== 1'b0 && cycle - t0 < limit);
  n_checks++;
  if (v[0] !== 1'b0)
    `SK_ERR(("repair: REPAIR_STATUS 0x%0h still busy after %0d cycles", v, cycle - t0));
endtask

// the last result against what the test expects of it
task automatic repair_expect(input int code, input int trig, input logic [31:0] fold,
                             input string what);
  reg_expect(REG_REPAIR_RESULT, 32'h8000_001f, {1'b1, 26'h0, 1'(trig), 4'(code)}, what);
  reg_expect(REG_REPAIR_ADDR, 32'h00ff_ffff, fold, what);
endtask

function automatic logic [11:0] remap_reg(input int b, input int s);
  return REG_REMAP0 + 12'(4 * (b * SPARE_ROWS + s));
endfunction

task automatic remap_expect(input int b, input int s, input bit valid, input int row,
                            input string what);
  logic [31:0] e;
  e = {valid, valid ^ (^ROW_W'(row)), 30'(row)};
  reg_expect(remap_reg(b, s), 32'hffff_ffff, e, what);
endtask

task automatic spares_expect(input int b, input int n, input string what);
  logic [11:0] a;
  a = REG_SPARES_USED0 + 12'(4 * (b / 8));
  reg_expect(a, 32'hf << (4 * (b % 8)), 32'(n) << (4 * (b % 8)), what);
endtask

// every repair register, for the model to check
task automatic repair_regs();
  logic [31:0] v;
  apb_rd(REG_REPAIR_CTRL, v);
  apb_rd(REG_REPAIR_STATUS, v);
  apb_rd(REG_REPAIR_RESULT, v);
  apb_rd(REG_REPAIR_ADDR, v);
  apb_rd(REG_REPAIR_DROPPED, v);
  for (int k = 0; k < 4; k++) apb_rd(REG_SPARES_USED0 + 4 * k, v);
  for (int i = 0; i < BANKS * SPARE_ROWS; i++) apb_rd(REG_REMAP0 + 12'(4 * i), v);
  apb_rd(REG_STATUS, v);
  for (int k = 0; k < 8; k++) apb_rd(REG_HARD_ENTRY0 + 4 * k, v);
endtask

// Physical column col of word w's macro row is stuck at the opposite of its present value,
// and stays so across every write of the row until unstick_all.
task automatic stick_bit(input longint w, input int col);
  logic [STORED_W-1:0] ph;
  int                  b;
  int                  r;
  b = u_model.bank_of(w);
  r = u_model.row_of(w);
  bd_peek(b, r, ph);
  bd_flip(b, r, col);
  stk_bank.push_back(b);
  stk_row.push_back(r);
  stk_col.push_back(col);
  stk_val.push_back(~ph[col]);
  u_model.stick_stored(w, bit_of_col(col), ~ph[col]);
endtask

// a stuck logical data bit
task automatic stick_data_bit(input longint w, input int i);
  stick_bit(w, u_model.col_of(i));
endtask

// the bits keep their value until the next write of their row
task automatic unstick_all();
  for (int k = 0; k < stk_bank.size(); k++)
    u_model.unstick_stored(u_model.word_at(stk_bank[k], stk_row[k]), -1);
  stk_bank.delete();
  stk_row.delete();
  stk_col.delete();
  stk_val.delete();
endtask

// Remap entry s of bank b changes as an upset would change it: field REMAP_VALID flips its
// valid bit, field k its row bit k. The parity is left as it was.
task automatic remap_flip(input int bank, input int spare, input int field);
  @(negedge clk);
  sp_call(bank, spare, field);
  u_model.map_flip(bank, spare, field);
endtask

endclass
