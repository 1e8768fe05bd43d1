// spare-row repair: the request holders, the pick order and the check two cycles after the pick

localparam logic [11:0] PK_HARD_CLEAR = 12'h05c;
localparam logic [11:0] PK_INJ_KEY = 12'h080;
localparam logic [11:0] PK_INJ_CTRL = 12'h084;
localparam logic [11:0] PK_INJ_MATCH = 12'h088;
localparam logic [11:0] PK_INJ_MATCH_MASK = 12'h08c;
localparam logic [11:0] PK_INJ_NTH = 12'h090;
localparam logic [11:0] PK_INJ_FOLD_FLIP = 12'h09c;
localparam logic [11:0] PK_INJ_MASK0 = 12'h0a0;
localparam logic [11:0] PK_INJ_STATUS = 12'h0c4;
localparam int PK_LANES = PORTS + 2;
localparam int PK_HARD_N = 8;
localparam int PK_STATUS_REFUSED = 6;
// the error log takes a read's decode 13 cycles after its bank accept and counts its hard fault 3
// cycles later, and a command is checked 3 cycles after its access cycle
localparam int PK_DECODE = 13;
localparam int PK_HARD_LAG = PK_DECODE + 3;
localparam int PK_CMD_CHECK = 3;
// long enough that the patrol reads one word in a run
localparam int PK_PATROL_PERIOD = 2000;

// one access placed in a given cycle: a read, a full or partial write, or a repair command
localparam int PK_READ = 0;
localparam int PK_WRITE = 1;
localparam int PK_PARTIAL = 2;
localparam int PK_CMD = 3;

typedef struct {
  int          kind;
  int          port;
  longint      word;
  longint      at;
  logic [31:0] value;
} pk_act_t;

class sk_tests_repair_pick extends sk_tb_steps;

// cycles from the push of an access in a cycle's second half to its bank accept, and from the call
// of a register write to its access cycle, measured on an idle block
int     pk_ar_lat [4];
int     pk_fw_lat [4];
int     pk_pw_lat;
int     pk_cmd_lat;
int     pk_q_lat;
// stimulus that missed its cycle, which leaves the run without its case
int     pk_missed;
string  pk_what;

task automatic t_dispatch_repair_pick(input string name, inout bit found);
  found = 1;
  case (name)
    "repair_pick_lanes": t_pick_lanes();
    "repair_pick_holder": t_pick_holder();
    "repair_pick_full": t_pick_full();
    "repair_pick_spare": t_pick_spare();
    "repair_pick_served": t_pick_served();
    "repair_pick_retire": t_pick_retire();
    "repair_pick_retention": t_pick_retention();
    "repair_pick_drain": t_pick_drain();
    "repair_pick_spare_merge": t_pick_spare_merge();
    "repair_pick_bound": t_pick_bound();
    default: found = 0;
  endcase
endtask

// ---------------------------------------------------------------------------------------------
// steps

function automatic longint pk_now();
  return longint'(cycle);
endfunction

// the second half of cycle t
task automatic pk_at(input longint t);
  if (pk_now() > t) begin
    `SK_ERR(("%s: a step for cycle %0d came in cycle %0d", pk_what, t, pk_now()));
    return;
  end
  while (pk_now() < t) @(negedge clk);
  if (pk_now() == t && clk !== 1'b0) @(negedge clk);
endtask

// the first access of watched word w by requester src from cycle t0 on (we < 0: either direction)
function automatic longint pk_seen(input longint w, input int src, input int we, input longint t0,
                                   input int rep = -1);
  if (!u_model.sr_seen.exists(w)) return -1;
  foreach (u_model.sr_seen[w][i])
  if (u_model.sr_seen[w][i].src == src && u_model.sr_seen[w][i].c >= t0 &&
      (we < 0 || u_model.sr_seen[w][i].we == we) && (rep < 0 || u_model.sr_seen[w][i].rep == rep))
    return u_model.sr_seen[w][i].c;
  return -1;
endfunction

function automatic longint pk_last_cmd();
  if (u_model.sr_cmd_log.size() == 0) return -1;
  return u_model.sr_cmd_log[u_model.sr_cmd_log.size()-1];
endfunction

// the cycle of the hard fault of lane l at fold f from cycle t0 on, -1 if none
function automatic longint pk_hard_at(input int l, input longint w, input longint t0);
  foreach (u_model.sr_hf_log[i])
  if (u_model.sr_hf_log[i].lane == l && u_model.sr_hf_log[i].fold == fold_of_word(w) &&
      u_model.sr_hf_log[i].t >= t0)
    return u_model.sr_hf_log[i].t;
  return -1;
endfunction

// the repair's copy read and install write of w from cycle t0 on
function automatic void pk_repair_at(input longint w, input longint t0, output longint rd,
                                     output longint wr);
  rd = pk_seen(w, 2 * PORTS, 0, t0, 1);
  wr = pk_seen(w, 2 * PORTS, 1, t0, 1);
endfunction

task automatic pk_wait_stepped(input longint t);
  longint t0;
  t0 = pk_now();
  while (!u_model.repair_stepped(t) && pk_now() - t0 < 4000) @(posedge clk);
  if (!u_model.repair_stepped(t))
    `SK_ERR(("%s: the model has not stepped the repair unit to cycle %0d", pk_what, t));
endtask

// Word w is entered in the repeat list, rewritten, and its error put back, so its next read is a
// hard fault.
task automatic pk_prime(input longint w, input int i, input int p);
  u_model.watch_word(w);
  write_word(p, 1, w, rand_data());
  quiesce();
  flip_word_bit(w, i);
  read_one(p, w);
  write_word(p, 1, w, rand_data());
  quiesce();
  flip_word_bit(w, i);
endtask

// spares of bank b taken by commands for its top rows until n are left
task automatic pk_use_spares(input int b, input int left);
  for (int s = 0; s < SPARE_ROWS - left; s++) repair_cmd_word(u_model.word_at(b, ROWS - 1 - s));
  pk_idle();
endtask

task automatic pk_idle(input int limit = 4000);
  repeat (24) @(posedge clk);
  repair_wait_idle(limit);
endtask

// the round-robin pointer of the lanes made to point at lane l: a hard fault on port l alone
task automatic pk_point(input int l, input int b, input int row);
  longint w;
  w = u_model.word_at(b, row);
  pk_prime(w, 17 + row % 64, l);
  read_one(l, w);
  pk_idle();
endtask

task automatic pk_calibrate();
  longint t0;
  longint w;
  logic [STRB_W-1:0] s;
  pk_what = "calibration";
  for (int p = 0; p < PORTS; p++) begin
    w = u_model.word_at((p + 1) % BANKS, ROWS - SPARE_ROWS - 1);
    u_model.watch_word(w);
    pk_at(pk_now() + 4);
    t0 = pk_now();
    write_word(p, 1, w, rand_data());
    quiesce();
    pk_fw_lat[p] = int'(pk_seen(w, PORTS + p, 1, t0) - t0);
    pk_at(pk_now() + 4);
    t0 = pk_now();
    read_word(p, 1, w);
    quiesce();
    pk_ar_lat[p] = int'(pk_seen(w, p, 0, t0) - t0);
  end
  w = u_model.word_at(0, ROWS - SPARE_ROWS - 1);
  u_model.watch_word(w);
  write_word(0, 1, w, rand_data());
  quiesce();
  s = '0;
  s[1] = 1'b1;
  pk_at(pk_now() + 4);
  t0 = pk_now();
  write_partial(0, 3, w, rand_data(), s);
  quiesce();
  pk_pw_lat = int'(pk_seen(w, 2 * PORTS, 0, t0) - t0);
  // a command outside the build is refused with code 4 and touches no spare
  pk_at(pk_now() + 4);
  t0 = pk_now();
  repair_cmd(32'h1 << WORD_W);
  pk_cmd_lat = int'(pk_last_cmd() - t0);
  pk_idle();
  apb_wr(REG_STATUS, 32'h1 << PK_STATUS_REFUSED);
  $display("repair_pick: latencies to the bank: reads %0d %0d %0d %0d, full writes %0d %0d %0d %0d, partial write's read %0d; command access %0d",
           pk_ar_lat[0], pk_ar_lat[1 % PORTS], pk_ar_lat[2 % PORTS], pk_ar_lat[3 % PORTS],
           pk_fw_lat[0], pk_fw_lat[1 % PORTS], pk_fw_lat[2 % PORTS], pk_fw_lat[3 % PORTS],
           pk_pw_lat, pk_cmd_lat);
  n_checks++;
  if (pk_pw_lat <= 0 || pk_cmd_lat <= 0 || pk_ar_lat[0] <= 0 || pk_fw_lat[0] <= 0)
    `SK_ERR(("repair_pick: calibration found no access at the bank"));
endtask

// cycles from the retention request's call to its response, on an idle bank that then exits
task automatic pk_calibrate_q(input int b);
  longint t0;
  bit     acc;
  bit     den;
  u_model.bank_run_known = 0;
  pk_at(pk_now() + 4);
  t0 = pk_now();
  q_request_stop(b, acc, den);
  pk_q_lat = int'(pk_now() - t0);
  n_checks++;
  if (!acc) `SK_ERR(("repair_pick: idle bank %0d denied retention", b));
  else exit_bank(b, 0);
  $display("repair_pick: retention response %0d cycles after the request's call", pk_q_lat);
endtask

function automatic pk_act_t pk_act(input int kind, input int p, input longint w, input longint at,
                                   input logic [31:0] value = 0);
  pk_act_t a;
  a.kind = kind;
  a.port = p;
  a.word = w;
  a.at = at;
  a.value = value;
  return a;
endfunction

// an access that reaches its bank (or, for a command, its access cycle) in cycle c
function automatic pk_act_t pk_place(input int kind, input int p, input longint w, input longint c,
                                     input logic [31:0] value = 0);
  case (kind)
    PK_READ: return pk_act(kind, p, w, c - pk_ar_lat[p]);
    PK_WRITE: return pk_act(kind, p, w, c - pk_fw_lat[p]);
    PK_PARTIAL: return pk_act(kind, p, w, c - pk_pw_lat);
    default: return pk_act(kind, p, w, c - pk_cmd_lat, value);
  endcase
endfunction

// the accesses pushed in their cycles; a command is a register write of its own
task automatic pk_fire(input pk_act_t acts[$]);
  pk_act_t q[$];
  q = acts;
  q.sort() with (item.at);
  foreach (q[i]) begin
    logic [STRB_W-1:0] s;
    pk_at(q[i].at);
    case (q[i].kind)
      PK_READ: read_word(q[i].port, 8 + i % 4, q[i].word);
      PK_WRITE: write_word(q[i].port, 12, q[i].word, rand_data());
      PK_PARTIAL: begin
        s = '0;
        s[(7 * i) % STRB_W] = 1'b1;
        write_partial(q[i].port, 13, q[i].word, rand_data(), s);
      end
      default: begin
        fork
          automatic logic [31:0] v = q[i].value;
          repair_cmd(v);
        join_none
        #0;
      end
    endcase
  end
  wait fork;
endtask

// commands written back to back, the first in access cycle c and each next two cycles later
task automatic pk_cmd_run(input longint c, input logic [31:0] folds[$]);
  logic [11:0] addr[$];
  foreach (folds[i]) addr.push_back(REG_REPAIR_CMD);
  pk_at(c - pk_cmd_lat);
  u_apb.write_run(addr, folds);
endtask

// the cycle in which an access placed by pk_place reached its bank or register, -1 if never
function automatic longint pk_got(input pk_act_t a);
  case (a.kind)
    PK_READ: return pk_seen(a.word, a.port, 0, a.at);
    PK_WRITE: return pk_seen(a.word, PORTS + a.port, 1, a.at);
    PK_PARTIAL: return pk_seen(a.word, 2 * PORTS, 0, a.at, 0);
    default: begin
      foreach (u_model.sr_cmd_log[i]) if (u_model.sr_cmd_log[i] >= a.at) return u_model.sr_cmd_log[i];
      return -1;
    end
  endcase
endfunction

// the placed access reached its cycle c; otherwise the case is missed and counted
function automatic bit pk_hit(input pk_act_t a, input longint c, input string what);
  longint g;
  g = pk_got(a);
  if (g == c) return 1;
  $display("repair_pick: %s: %s kind %0d of port %0d at word 0x%0h came in cycle %0d, wanted %0d",
           pk_what, what, a.kind, a.port, a.word, g, c);
  pk_missed++;
  return 0;
endfunction

// REPAIR_ADDR read back to back until the unit is idle; the addresses in the order they changed
task automatic pk_poll_addr(output logic [31:0] seq[$], input int limit = 3000);
  logic [31:0] v;
  longint      t0;
  int          n;
  seq.delete();
  t0 = pk_now();
  n = 0;
  forever begin
    apb_rd(REG_REPAIR_ADDR, v);
    if (seq.size() == 0 || seq[seq.size()-1] != v) seq.push_back(v);
    n++;
    if (n % 8 == 0) begin
      apb_rd(REG_REPAIR_STATUS, v);
      if (v[0] === 1'b0 || pk_now() - t0 > limit) break;
    end
  end
  n_checks++;
  if (v[0] !== 1'b0) `SK_ERR(("%s: the repair unit still busy after %0d cycles", pk_what, limit));
endtask

// the order of the repaired addresses in a polled sequence against the expected one
function automatic void pk_order_expect(input logic [31:0] seq[$], input logic [31:0] want[$]);
  logic [31:0] got[$];
  string       g;
  string       e;
  foreach (seq[i]) foreach (want[j]) if (seq[i] == want[j]) begin
    bit dup;
    dup = 0;
    foreach (got[k]) if (got[k] == seq[i]) dup = 1;
    if (!dup) got.push_back(seq[i]);
  end
  g = "";
  e = "";
  foreach (got[i]) g = {g, $sformatf(" 0x%0h", got[i])};
  foreach (want[i]) e = {e, $sformatf(" 0x%0h", want[i])};
  n_checks++;
  if (got != want) `SK_ERR(("%s: repairs retired in the order%s, expected%s", pk_what, g, e));
endfunction

task automatic pk_list_entry(input longint w, output bit found, output bit repaired,
                             output bit refused);
  logic [31:0] v;
  found = 0;
  repaired = 0;
  refused = 0;
  for (int k = 0; k < PK_HARD_N; k++) begin
    apb_rd(REG_HARD_ENTRY0 + 12'(4 * k), v);
    if (v[31] === 1'b1 && v[WORD_W-1:0] == fold_of_word(w)) begin
      found = 1;
      repaired = v[30];
      refused = v[29];
    end
  end
endtask

// every repair register and the list, for the model to check
task automatic pk_regs();
  logic [31:0] v;
  repair_regs();
  apb_rd(REG_HARD_FAULTS, v);
endtask

task automatic pk_report_missed(input int runs);
  n_checks++;
  if (pk_missed != 0)
    `SK_ERR(("%s: %0d accesses of %0d runs missed the cycles of their case", pk_what, pk_missed, runs));
endtask

// ---------------------------------------------------------------------------------------------
// Every port reads a primed word and a partial write of port 0 reads another through the engine,
// all at their banks in one cycle a, so that their hard faults meet their holders together in
// t = a + 15, and a command is written in t. All are held from t + 1. The command is picked first
// and the lanes round robin, each request checked two cycles after its pick, and the repairs retire
// one at a time in the order they were accepted, which REPAIR_ADDR read back to back shows. After
// reset the lanes start at port 0. In the second round a lone request on port 2 has moved the
// pointer, and the command names port 3's word, whose request then merges with the command's
// pending repair. In a third round after a reset, a retained bank's exit pass reads a primed word
// through the scrubber's lane in the cycle of the ports' reads, so every lane and a command meet
// their holders in one cycle. The pass's read cycle is taken from an earlier exit of the same bank.
// That repair is handed off once the pass has ended, which is before its turn comes.
task automatic t_pick_lanes();
  int used[32];
  int runs;
  used = '{default: 0};
  runs = 0;
  start_all();
  pk_missed = 0;
  pk_calibrate();
  repair_auto(1'b1);
  for (int r = 0; r < 2; r++) begin
    longint      ws   [$];
    longint      wc;
    longint      a;
    int          last;
    pk_act_t     acts [$];
    logic [31:0] seq  [$];
    logic [31:0] want [$];
    pk_what = $sformatf("repair_pick_lanes round %0d", r);
    last = PK_LANES - 1;
    if (r == 1) begin
      last = 2 % PORTS;
      pk_point(last, 14 % BANKS, 60);
      used[14%BANKS]++;
    end
    for (int l = 0; l <= PORTS; l++) begin
      longint w;
      w = u_model.word_at((1 + l + 6 * r) % BANKS, 20 + r);
      pk_prime(w, (37 * l + 11 * r + 3) % DATA_W, (l < PORTS) ? l : 0);
      ws.push_back(w);
    end
    wc = (r == 0) ? u_model.word_at((6 + 6 * r) % BANKS, 40 + r) : ws[PORTS-1];
    u_model.watch_word(wc);
    a = pk_now() + 40;
    for (int p = 0; p < PORTS; p++) acts.push_back(pk_place(PK_READ, p, ws[p], a));
    acts.push_back(pk_place(PK_PARTIAL, 0, ws[PORTS], a));
    acts.push_back(pk_place(PK_CMD, 0, wc, a + PK_HARD_LAG, fold_of_word(wc)));
    pk_fire(acts);
    pk_poll_addr(seq);
    quiesce();
    foreach (acts[i]) void'(pk_hit(acts[i], (acts[i].kind == PK_CMD) ? a + PK_HARD_LAG : a, "access"));
    for (int l = 0; l <= PORTS; l++)
    if (pk_hard_at(l, ws[l], a) != a + PK_HARD_LAG) begin
      $display("repair_pick: %s: lane %0d made no hard fault in cycle %0d", pk_what, l, a + PK_HARD_LAG);
      pk_missed++;
    end
    // the command's word, then the lanes from the one after the pointer
    want.push_back(fold_of_word(wc));
    for (int i = 1; i <= PK_LANES; i++) begin
      int l;
      l = (last + i) % PK_LANES;
      if (l <= PORTS && ws[l] != wc) want.push_back(fold_of_word(ws[l]));
    end
    pk_order_expect(seq, want);
    foreach (ws[l]) begin
      int b;
      b = u_model.bank_of(ws[l]);
      used[b]++;
      spares_expect(b, used[b], pk_what);
      remap_expect(b, used[b] - 1, 1, u_model.row_of(ws[l]), pk_what);
    end
    if (r == 0) begin
      used[u_model.bank_of(wc)]++;
      spares_expect(u_model.bank_of(wc), used[u_model.bank_of(wc)], pk_what);
    end
    reg_expect(REG_REPAIR_DROPPED, '1, 0, pk_what);
    pk_regs();
    check_log();
    runs++;
  end

  // every lane, the scrubber's by an exit pass
  begin
    int          be;
    int          lat;
    longint      xe;
    longint      ws   [$];
    longint      wc;
    longint      t0;
    longint      a;
    pk_act_t     acts [$];
    logic [31:0] seq  [$];
    logic [31:0] want [$];
    pk_what = "repair_pick_lanes, every lane";
    start_all();
    used = '{default: 0};
    repair_auto(1'b1);
    be = 11 % BANKS;
    xe = u_model.word_at(be, ROWS - 3);
    u_model.watch_word(xe);
    retain_bank(be);
    t0 = pk_now() + 20;
    pk_exit(be, t0);
    lat = int'(pk_seen(xe, 2 * PORTS + 1, -1, t0) - t0);
    $display("repair_pick: %s: the exit pass reads row %0d of bank %0d %0d cycles after the run request's call",
             pk_what, ROWS - 3, be, lat);
    for (int l = 0; l <= PORTS; l++) begin
      longint w;
      w = u_model.word_at((1 + l) % BANKS, 24);
      pk_prime(w, (41 * l + 7) % DATA_W, (l < PORTS) ? l : 0);
      ws.push_back(w);
    end
    pk_prime(xe, 97, 0);
    ws.push_back(xe);
    wc = u_model.word_at(6 % BANKS, 44);
    u_model.watch_word(wc);
    retain_bank(be);
    t0 = pk_now() + 40;
    a = t0 + lat;
    for (int p = 0; p < PORTS; p++) acts.push_back(pk_place(PK_READ, p, ws[p], a));
    acts.push_back(pk_place(PK_PARTIAL, 0, ws[PORTS], a));
    acts.push_back(pk_place(PK_CMD, 0, wc, a + PK_HARD_LAG, fold_of_word(wc)));
    fork
      pk_fire(acts);
      pk_exit(be, t0, 0);
    join
    pk_poll_addr(seq, 5 * ROWS + 3000);
    wait_running(all_banks(), 5 * ROWS + 200);
    quiesce();
    foreach (acts[i]) void'(pk_hit(acts[i], (acts[i].kind == PK_CMD) ? a + PK_HARD_LAG : a, "access"));
    if (pk_seen(xe, 2 * PORTS + 1, -1, t0) != a) begin
      $display("repair_pick: %s: exit pass read of row %0d in cycle %0d, wanted %0d", pk_what, ROWS - 3,
               pk_seen(xe, 2 * PORTS + 1, -1, t0), a);
      pk_missed++;
    end
    for (int l = 0; l < PK_LANES; l++)
    if (pk_hard_at(l, ws[l], a) != a + PK_HARD_LAG) begin
      $display("repair_pick: %s: lane %0d made no hard fault in cycle %0d", pk_what, l, a + PK_HARD_LAG);
      pk_missed++;
    end
    want.push_back(fold_of_word(wc));
    foreach (ws[l]) want.push_back(fold_of_word(ws[l]));
    pk_order_expect(seq, want);
    foreach (ws[l]) begin
      int b;
      b = u_model.bank_of(ws[l]);
      used[b]++;
      spares_expect(b, used[b], pk_what);
      remap_expect(b, used[b] - 1, 1, u_model.row_of(ws[l]), pk_what);
    end
    used[u_model.bank_of(wc)]++;
    spares_expect(u_model.bank_of(wc), used[u_model.bank_of(wc)], pk_what);
    reg_expect(REG_REPAIR_DROPPED, '1, 0, pk_what);
    pk_regs();
    check_log();
    runs++;
  end
  pk_what = "repair_pick_lanes";
  pk_report_missed(runs);
  summary = $sformatf(
      "hard faults on %0d lanes and a command in one cycle, twice: repairs retired in pick order, the command first and the lanes round robin from port 0 after reset and from port 3 after a lone request on port 2; then all %0d lanes, the scrubber's by an exit pass read, and a command in one cycle, retired in pick order",
      PORTS + 1, PK_LANES);
endtask

// An exit scrub pass of retained bank b, its run request called in cycle t0. The model's pass
// places the events and write-backs at the scrubber's accesses. Without wait_end the caller waits
// for the pass to end, so that no register poll of the wait meets the caller's register writes.
task automatic pk_exit(input int b, input longint t0, input bit wait_end = 1);
  logic [31:0] m;
  apb_rd(REG_EXIT_MODE, m);
  m[b] = 1'b0;
  apb_wr(REG_EXIT_MODE, m);
  u_model.bank_pass(b, 0, 5 * ROWS + 2000);
  pk_at(t0);
  q_request_run(b);
  if (wait_end) wait_running(all_banks(), 5 * ROWS + 200);
endtask

// ---------------------------------------------------------------------------------------------
// The pointer rests on port 0, and ports 0 to 3 make hard faults in one cycle t, so port 0's
// request is picked last, in t + 4. A second hard fault of port 0 for another word in t + k meets
// the full holder: it is dropped and counted for k = 1 to 3, held after the pick for k = 4 and
// held in the empty holder for k = 5. Then a word with a stuck bit is read by port 0 twice, two
// cycles apart, with a full write of it accepted between the two decodes, so the second read is
// a hard fault of the same address while the first is held: it merges, and nothing is counted.
task automatic t_pick_holder();
  int used[32];
  int runs;
  int n_drop;
  used = '{default: 0};
  runs = 0;
  n_drop = 0;
  start_all();
  pk_missed = 0;
  pk_calibrate();
  repair_auto(1'b1);
  pk_what = "repair_pick_holder";
  pk_point(0, 15 % BANKS, 70);
  used[15%BANKS]++;
  for (int k = 1; k <= 5; k++) begin
    longint  xs   [$];
    longint  y;
    longint  a;
    pk_act_t acts [$];
    bit      dropped;
    bit      f;
    bit      rp;
    bit      rf;
    int      by;
    pk_what = $sformatf("repair_pick_holder, second hard fault %0d cycles later", k);
    apb_wr(PK_HARD_CLEAR, 32'h1);
    apb_wr(REG_REPAIR_DROPPED, 32'h0);
    for (int p = 0; p < PORTS; p++) begin
      xs.push_back(u_model.word_at((4 * k + p) % BANKS, 80 + k));
      pk_prime(xs[p], (19 * p + 5 * k) % DATA_W, p);
    end
    by = (4 * k + 4 + PORTS) % BANKS;
    y = u_model.word_at(by, 90 + k);
    pk_prime(y, (7 * k + 2) % DATA_W, 0);
    a = pk_now() + 40;
    for (int p = 0; p < PORTS; p++) acts.push_back(pk_place(PK_READ, p, xs[p], a));
    acts.push_back(pk_place(PK_READ, 0, y, a + k));
    pk_fire(acts);
    pk_idle();
    quiesce();
    foreach (acts[i]) void'(pk_hit(acts[i], (i < PORTS) ? a : a + k, "read"));
    dropped = (k <= PORTS - 1);
    if (dropped) n_drop++;
    reg_expect(REG_REPAIR_DROPPED, '1, dropped ? 1 : 0, pk_what);
    foreach (xs[p]) begin
      int b;
      b = u_model.bank_of(xs[p]);
      used[b]++;
      spares_expect(b, used[b], pk_what);
    end
    if (!dropped) used[by]++;
    spares_expect(by, used[by], pk_what);
    pk_list_entry(y, f, rp, rf);
    n_checks++;
    if (!f || rp == dropped || rf)
      `SK_ERR(("%s: list entry of the second word found %0d repaired %0d refused %0d", pk_what, f, rp,
               rf));
    pk_regs();
    runs++;
  end
  check_log();

  // the same address twice on one lane
  begin
    longint            xs   [$];
    longint            a;
    pk_act_t           acts [$];
    int                merged0;
    int                pos;
    logic [DATA_W-1:0] d;
    pk_what = "repair_pick_holder, the same address again";
    apb_wr(PK_HARD_CLEAR, 32'h1);
    apb_wr(REG_REPAIR_DROPPED, 32'h0);
    for (int p = 1; p < PORTS; p++) begin
      xs.push_back(u_model.word_at((1 + p) % BANKS, 110));
      pk_prime(xs[p-1], (23 * p + 1) % DATA_W, p);
    end
    xs.push_front(u_model.word_at(1 % BANKS, 110));
    u_model.watch_word(xs[0]);
    pos = 41;
    d = rand_data();
    write_word(0, 1, xs[0], d);
    quiesce();
    stick_data_bit(xs[0], pos);
    read_one(0, xs[0]);
    write_word(0, 1, xs[0], d);
    quiesce();
    a = pk_now() + 40;
    for (int p = 0; p < PORTS; p++) acts.push_back(pk_place(PK_READ, p, xs[p], a));
    acts.push_back(pk_place(PK_READ, 0, xs[0], a + 2));
    acts.push_back(pk_place(PK_WRITE, 1 % PORTS, xs[0], a + PK_DECODE + 1));
    merged0 = u_model.sr_hold_merged;
    pk_fire(acts);
    pk_idle();
    quiesce();
    for (int i = 0; i < PORTS; i++) void'(pk_hit(acts[i], a, "read"));
    void'(pk_hit(acts[PORTS+1], a + PK_DECODE + 1, "write"));
    // the second read of the word is the first from cycle a + 1
    if (pk_seen(xs[0], 0, 0, a + 1) != a + 2) begin
      $display("repair_pick: %s: second read in cycle %0d, wanted %0d", pk_what, pk_seen(xs[0], 0, 0, a + 1), a + 2);
      pk_missed++;
    end
    if (pk_hard_at(0, xs[0], a + PK_HARD_LAG + 1) != a + 2 + PK_HARD_LAG) begin
      $display("repair_pick: %s: no second hard fault of the word in cycle %0d", pk_what, a + 2 + PK_HARD_LAG);
      pk_missed++;
    end
    reg_expect(REG_REPAIR_DROPPED, '1, 0, pk_what);
    foreach (xs[p]) begin
      int b;
      b = u_model.bank_of(xs[p]);
      used[b]++;
      spares_expect(b, used[b], pk_what);
    end
    n_checks++;
    if (u_model.sr_hold_merged != merged0 + 1)
      `SK_ERR(("%s: the model merged %0d hard faults at a holder, one expected", pk_what,
               u_model.sr_hold_merged - merged0));
    unstick_all();
    pk_regs();
    runs++;
  end
  check_log();
  pk_what = "repair_pick_holder";
  pk_report_missed(runs);
  summary = $sformatf(
      "a second hard fault on a full holder 1 to 5 cycles after the first: %0d dropped and counted, the others held; the same address again merged",
      n_drop);
endtask

// ---------------------------------------------------------------------------------------------
// Flood of hard faults. Each flood word has a stuck bit and one writer port. Ports 0 to 3 rewrite
// and read their own words, and each also writes part of one more in turn with its own, so that
// every read and every engine read finds its word rewritten since its last error. The eight words
// fill the repeat list.
bit     pk_flood_on;
longint pk_flood_w[$];
int     pk_flood_pos[$];
bit     pk_flood_keep[$];
int     pk_flood_writer[$];
int     pk_flood_reader[$];

task automatic pk_flood_setup(input int banks[$], input int row);
  pk_flood_w.delete();
  pk_flood_pos.delete();
  pk_flood_keep.delete();
  pk_flood_writer = '{0, 1 % PORTS, 2 % PORTS, 3 % PORTS, 0, 1 % PORTS, 2 % PORTS, 3 % PORTS};
  pk_flood_reader = '{0, 1 % PORTS, 2 % PORTS, 3 % PORTS, -1, -1, -1, -1};
  foreach (banks[i]) begin
    longint            w;
    logic [DATA_W-1:0] d;
    w = u_model.word_at(banks[i], row);
    d = rand_data();
    pk_flood_w.push_back(w);
    pk_flood_pos.push_back(3 + i);
    pk_flood_keep.push_back(d[3+i]);
    write_word(pk_flood_writer[i], 1, w, d);
  end
  quiesce();
  foreach (pk_flood_w[i]) stick_data_bit(pk_flood_w[i], pk_flood_pos[i]);
  foreach (pk_flood_w[i]) read_one(pk_flood_writer[i], pk_flood_w[i]);

  // the engine's words rewritten once, so the flood's first engine read of each is a hard fault
  foreach (pk_flood_w[i])
  if (pk_flood_reader[i] < 0) begin
    logic [STRB_W-1:0] s;
    s = '0;
    s[2] = 1'b1;
    write_partial(pk_flood_writer[i], 4, pk_flood_w[i], rand_data(), s);
  end
  quiesce();
endtask

function automatic logic [DATA_W-1:0] pk_flood_data(input int i);
  logic [DATA_W-1:0] d;
  d = rand_data();
  d[pk_flood_pos[i]] = pk_flood_keep[i];
  return d;
endfunction

task automatic pk_flood();
  logic [STRB_W-1:0] s;
  int                turn[4];
  bit                part[4];
  s = '0;
  s[2] = 1'b1;
  turn = '{default: 0};
  part = '{default: 0};
  while (pk_flood_on) begin
    // each port writes its own word and its partial words in turn, one a cycle at most
    for (int p = 0; p < PORTS; p++)
    if (q_aw[p].size() < 2)
      for (int k = 0; k < pk_flood_w.size(); k++) begin
        int i;
        i = (turn[p] + k) % pk_flood_w.size();
        if (pk_flood_writer[i] != p || (pk_flood_reader[i] < 0) != part[p]) continue;
        if (pk_flood_reader[i] >= 0) write_word(p, 2, pk_flood_w[i], pk_flood_data(i));
        else write_partial(p, 4, pk_flood_w[i], rand_data(), s);
        turn[p] = i + 1;
        break;
      end
    for (int p = 0; p < PORTS; p++) part[p] = !part[p];
    foreach (pk_flood_w[i])
    if (pk_flood_reader[i] >= 0 && q_ar[pk_flood_reader[i]].size() < 2)
      read_word(pk_flood_reader[i], 3, pk_flood_w[i]);
    @(posedge clk);
  end
endtask

// Commands every two cycles while every holder of a port or the engine keeps refilling: the flood
// words' banks have no spare left, so their requests are refused with code 7 and come back, and
// the commands name rows of two retained banks, whose repairs wait pending. The flood starts in
// cycle f, and its first port reads, accepted in f + pk_ar_lat after the full writes pushed with
// them, are hard faults in t = f + pk_ar_lat + PK_HARD_LAG. The commands are placed in t - 2, t and
// on, so a command takes the pick in t + 1 and every lane's first request waits behind commands
// while the flood's next hard faults come. The ninth command finds the pending set full. After the
// flood a tenth is refused with code 8 where the result can be read, and the retained banks'
// repairs complete after their exits. Then after a reset commands re-install repairs back to back
// until the set is full.
task automatic t_pick_full();
  int          fb  [$];
  int          rb  [2];
  logic [31:0] cmds[$];
  logic [31:0] v;
  longint      f0;
  longint      c0;
  int          merged0;
  int          full0[8];
  bit          seen8;
  start_all();
  pk_missed = 0;
  pk_calibrate();
  pk_what = "repair_pick_full";
  fb = '{0, 1 % BANKS, 2 % BANKS, 3 % BANKS, 4 % BANKS, 5 % BANKS, 6 % BANKS, 7 % BANKS};
  rb = '{12 % BANKS, 13 % BANKS};
  foreach (fb[i]) pk_use_spares(fb[i], 0);
  foreach (rb[i]) retain_bank(rb[i]);
  pk_flood_setup(fb, 30);
  repair_auto(1'b1);
  for (int k = 0; k < 2 * SPARE_ROWS; k++) cmds.push_back(fold_of_word(u_model.word_at(rb[k%2], 50 + k / 2)));
  cmds.push_back(fold_of_word(u_model.word_at(9 % BANKS, 50)));
  merged0 = u_model.sr_hold_merged;
  for (int l = 0; l <= PORTS; l++) full0[l] = u_model.sr_hold_full[l];
  f0 = pk_now() + 10;
  c0 = f0 + pk_ar_lat[0] + PK_HARD_LAG - 2;
  pk_flood_on = 1;
  fork
    begin
      pk_at(f0);
      pk_flood();
    end
  join_none
  pk_cmd_run(c0, cmds);
  pk_flood_on = 0;
  wait fork;
  quiesce();
  repeat (60) @(posedge clk);
  foreach (cmds[i]) begin
    longint g;
    g = (i < u_model.sr_cmd_log.size()) ? u_model.sr_cmd_log[u_model.sr_cmd_log.size()-cmds.size()+i] : -1;
    if (g != c0 + 2 * i) begin
      $display("repair_pick: %s: command %0d in cycle %0d, wanted %0d", pk_what, i, g, c0 + 2 * i);
      pk_missed++;
    end
  end
  // every flood lane made hard faults during the command run
  for (int l = 0; l <= PORTS; l++) begin
    int n;
    n = 0;
    foreach (u_model.sr_hf_log[i])
    if (u_model.sr_hf_log[i].lane == l && u_model.sr_hf_log[i].t >= c0 - 2 * PK_LANES &&
        u_model.sr_hf_log[i].t <= c0 + 2 * cmds.size())
      n++;
    $display("repair_pick: %s: lane %0d made %0d hard faults during the commands, %0d met a full holder in the run",
             pk_what, l, n, u_model.sr_hold_full[l] - full0[l]);
    if (n == 0) begin
      $display("repair_pick: %s: lane %0d made no hard fault during the commands", pk_what, l);
      pk_missed++;
    end
  end
  for (int l = 0; l <= PORTS; l++)
  if (u_model.sr_hold_full[l] == full0[l]) begin
    $display("repair_pick: %s: no hard fault of lane %0d met its holder full", pk_what, l);
    pk_missed++;
  end
  reg_expect(REG_REPAIR_STATUS, 32'h1ff, 32'h001 | (32'(2 * SPARE_ROWS) << 4), "repair_pick_full: pending set full");
  repair_cmd_word(u_model.word_at(10 % BANKS, 50));
  repeat (8) @(posedge clk);
  repair_expect(RP_FULL, RP_CMD, fold_of_word(u_model.word_at(10 % BANKS, 50)), "repair_pick_full: command after the flood");
  pk_regs();
  unstick_all();
  foreach (rb[i]) u_model.bank_pass(rb[i], 0, 8 * ROWS + 2000);
  foreach (rb[i]) q_request_run(rb[i]);
  wait_running(all_banks(), 10 * ROWS + 400);
  pk_idle();
  foreach (rb[i]) spares_expect(rb[i], SPARE_ROWS, "repair_pick_full: after the exits");
  pk_regs();
  check_log();

  // after a reset, commands back to back re-install repairs until the set is full
  pk_what = "repair_pick_full, re-installs after reset";
  start_all();
  cmds.delete();
  for (int k = 0; k < 12; k++) cmds.push_back(fold_of_word(u_model.word_at(k % BANKS, 70 + k / BANKS)));
  c0 = pk_now() + 10;
  pk_cmd_run(c0, cmds);
  seen8 = 0;
  for (int k = 0; k < 4; k++) begin
    apb_rd(REG_REPAIR_RESULT, v);
    if (v[3:0] == RP_FULL && v[4] == RP_CMD) seen8 = 1;
  end
  n_checks++;
  if (!seen8) `SK_ERR(("%s: no command was refused with code 8", pk_what));
  pk_idle();
  pk_regs();
  check_log();
  pk_what = "repair_pick_full";
  pk_report_missed(2);
  summary = $sformatf(
      "commands every two cycles while %0d lanes keep their holders full (%0d hard faults merged at a holder), until the pending set is full: code 8 for the command that finds it full; 12 re-installing commands after reset refused with code 8 once the set is full",
      PORTS + 1, u_model.sr_hold_merged - merged0);
endtask

// ---------------------------------------------------------------------------------------------
// The last spare of a bank is contested by ports 1 and 2, whose hard faults come one cycle apart
// while a command holds the first pick. Both wait in their holders, and the lane after the pointer
// is picked first: port 1 with the pointer on port 0, port 2 with it on port 1, although port 1's
// hard fault came first. The first in pick order takes the spare, the second is refused with
// code 7 and its list entry is marked refused.
task automatic t_pick_spare();
  int runs;
  runs = 0;
  start_all();
  pk_missed = 0;
  pk_calibrate();
  for (int v = 0; v < 2; v++) begin
    int          b;
    longint      u;
    longint      w;
    longint      c;
    longint      a;
    longint      win;
    longint      lose;
    pk_act_t     acts [$];
    bit          f;
    bit          rp;
    bit          rf;
    logic [31:0] st;
    pk_what = $sformatf("repair_pick_spare, pointer on port %0d", v);
    if (v > 0) start_all();
    repair_auto(1'b1);
    b = 9 % BANKS;
    pk_use_spares(b, 1);
    pk_point(v, 14 % BANKS, 90 + v);
    u = u_model.word_at(b, 20);
    w = u_model.word_at(b, 21);
    c = u_model.word_at(10 % BANKS, 30);
    pk_prime(u, 33, 1 % PORTS);
    pk_prime(w, 71, 2 % PORTS);
    u_model.watch_word(c);
    a = pk_now() + 40;
    acts.push_back(pk_place(PK_READ, 1 % PORTS, u, a));
    acts.push_back(pk_place(PK_READ, 2 % PORTS, w, a + 1));
    acts.push_back(pk_place(PK_CMD, 0, c, a + PK_HARD_LAG, fold_of_word(c)));
    pk_fire(acts);
    pk_idle();
    quiesce();
    void'(pk_hit(acts[0], a, "read"));
    void'(pk_hit(acts[1], a + 1, "read"));
    void'(pk_hit(acts[2], a + PK_HARD_LAG, "command"));
    win = (v == 0) ? u : w;
    lose = (v == 0) ? w : u;
    spares_expect(b, SPARE_ROWS, pk_what);
    remap_expect(b, SPARE_ROWS - 1, 1, u_model.row_of(win), pk_what);
    pk_list_entry(win, f, rp, rf);
    n_checks++;
    if (!f || !rp || rf) `SK_ERR(("%s: winner's list entry found %0d repaired %0d refused %0d", pk_what, f, rp, rf));
    pk_list_entry(lose, f, rp, rf);
    n_checks++;
    if (!f || rp || !rf) `SK_ERR(("%s: loser's list entry found %0d repaired %0d refused %0d", pk_what, f, rp, rf));
    apb_rd(REG_STATUS, st);
    n_checks++;
    if (st[PK_STATUS_REFUSED] !== 1'b1) `SK_ERR(("%s: STATUS 0x%0h without REPAIR_REFUSED", pk_what, st));
    pk_regs();
    check_log();
    runs++;
  end
  pk_what = "repair_pick_spare";
  pk_report_missed(runs);
  summary = "the last spare contested by two lanes' held requests: the first in pick order takes it, with the pointer before and between them, and the other is refused with code 7";
endtask

// ---------------------------------------------------------------------------------------------
// Design-review case 27. A word with a stuck bit is primed so that its next read is a hard fault,
// a command repairs it, and port 0 reads it in one cycle of a sweep from 12 cycles before the
// command's access cycle to 24 after it, which passes the repair's lock. A read that the macro row
// served makes a request that merges with the repair in flight or, checked after the retirement,
// merges silently with the installed address. A read that the spare served is clean. No refusal
// is recorded, STATUS.REPAIR_REFUSED stays clear and irq stays low. Uncontended, the last read
// before the lock is checked just before the retirement, so a second sweep after a reset holds
// its request two picks longer behind ports 1 and 2, whose hard faults for words with commanded
// repairs pending come in the same cycle and merge. First a stored fault is put into the spare of
// a repaired word and the unit locked again: the spare's read is a hard fault with the
// served-by-spare mark, refused with code 5, which raises irq.
int pk_macro_flight;
int pk_macro_silent;
int pk_spare_read;
int pk_used[32];

task automatic pk_served_round(input int d, input bit contended, input int row);
  int                b;
  longint            x;
  longint            ys   [$];
  longint            p0;
  longint            rd;
  longint            wr;
  longint            a;
  int                pos;
  int                lag;
  logic [DATA_W-1:0] v;
  logic [31:0]       st;
  logic [31:0]       folds[$];
  pk_act_t           acts [$];
  bit                f;
  bit                rp;
  bit                rf;
  pk_what = $sformatf("repair_pick_served, read %0d cycles from the command%s", d,
                      contended ? " behind two lanes" : "");
  b = (d + 12) % BANKS;
  x = u_model.word_at(b, row);
  u_model.watch_word(x);
  pos = (13 * (d + 12) + 5) % DATA_W;
  v = rand_data();
  write_word(0, 1, x, v);
  quiesce();
  stick_data_bit(x, pos);
  read_one(0, x);
  write_word(0, 1, x, v);
  quiesce();
  folds.push_back(fold_of_word(x));
  if (contended)
    for (int p = 1; p <= 2; p++) begin
      ys.push_back(u_model.word_at((b + p) % BANKS, row));
      pk_prime(ys[p-1], (7 * p + d + 40) % DATA_W, p);
      folds.push_back(fold_of_word(ys[p-1]));
    end
  apb_wr(PK_HARD_CLEAR, 32'h1);
  p0 = pk_now() + 40;
  acts.push_back(pk_place(PK_READ, 0, x, p0 + d));
  foreach (ys[i]) acts.push_back(pk_place(PK_READ, i + 1, ys[i], p0 + d));
  fork
    pk_fire(acts);
    pk_cmd_run(p0, folds);
  join
  pk_idle();
  quiesce();
  if (u_model.sr_cmd_log[u_model.sr_cmd_log.size()-folds.size()] != p0) begin
    $display("repair_pick: %s: command in cycle %0d, wanted %0d", pk_what,
             u_model.sr_cmd_log[u_model.sr_cmd_log.size()-folds.size()], p0);
    pk_missed++;
  end
  a = pk_got(acts[0]);
  for (int i = 1; i < acts.size(); i++) void'(pk_hit(acts[i], p0 + d, "read of a merging lane"));
  pk_repair_at(x, p0, rd, wr);
  // picked in a + 16 uncontended, two picks later behind the other lanes, and checked two cycles on
  lag = PK_HARD_LAG + 3 + (contended ? 2 : 0);
  if (a < rd) begin
    if (a + lag <= wr + 1) pk_macro_flight++;
    else pk_macro_silent++;
  end else pk_spare_read++;
  for (int i = 0; i < folds.size(); i++) begin
    pk_used[(b+i)%BANKS]++;
    spares_expect((b + i) % BANKS, pk_used[(b+i)%BANKS], pk_what);
  end
  remap_expect(b, pk_used[b] - 1, 1, u_model.row_of(x), pk_what);
  repair_expect(RP_CORRECTED, RP_CMD, folds[folds.size()-1], pk_what);
  apb_rd(REG_STATUS, st);
  n_checks++;
  if (st[PK_STATUS_REFUSED] !== 1'b0 || irq !== 1'b0)
    `SK_ERR(("%s: STATUS 0x%0h irq %b, no refusal expected", pk_what, st, irq));
  pk_list_entry(x, f, rp, rf);
  n_checks++;
  if (f && (!rp || rf))
    `SK_ERR(("%s: list entry repaired %0d refused %0d, expected repaired", pk_what, rp, rf));
  unstick_all();
endtask

// Word x is repaired into spare 0 of its bank and word y, whose row differs from x's in bit 0, into
// spare 1, and the pointer rests on port 0. An upset clears the valid bit of entry 0, so port 0's
// read of x in cycle a is served by the macro row with its stuck bit, and makes a hard fault in
// t = a + 15 without the served-by-spare mark. Ports 1 to 3 make hard faults in t as well and
// commands are written in t, t + 2 and t + 4, so x's request is picked in t + 7. A second upset
// turns entry 1's row into x's in a + 3, so port 0's next read of x is served by spare 1, which holds
// y's word, and decodes as an address error. A full write of x accepted in a + 13 comes between the
// two decodes, so the second read is a hard fault for x too, placed delta cycles from the pick. In
// the pick cycle it merges and its mark goes with the picked request, which is refused with code 5.
// One cycle earlier it merges into the held request, and one cycle later it is held on its own and
// refused while the first request merges silently, so every run records a code 5 refusal.
int pk_pick_merges;

task automatic pk_mark_round(input int delta);
  int          b;
  longint      x;
  longint      y;
  longint      ys   [$];
  logic [31:0] cmds [$];
  longint      a;
  longint      a2;
  longint      t;
  longint      k;
  int          merged0;
  bit          saw5;
  bit          f;
  bit          rp;
  bit          rf;
  logic [31:0] st;
  logic [31:0] res [$];
  logic [DATA_W-1:0] v;
  pk_act_t     acts [$];
  pk_what = $sformatf("repair_pick_served, a spare-served hard fault %0d cycles from the pick", delta);
  start_all();
  apb_wr(REG_IRQ_ENABLE, 32'h1 << PK_STATUS_REFUSED);
  repair_auto(1'b1);
  b = 5 % BANKS;
  x = u_model.word_at(b, 200);
  y = u_model.word_at(b, 201);
  u_model.watch_word(x);

  // x primed with a stuck macro bit and repaired, then y repaired
  v = rand_data();
  write_word(0, 1, x, v);
  quiesce();
  stick_data_bit(x, 57);
  read_one(0, x);
  write_word(0, 1, x, v);
  quiesce();
  repair_cmd_word(x);
  pk_idle();
  write_word(1 % PORTS, 1, y, rand_data());
  quiesce();
  repair_cmd_word(y);
  pk_idle();
  remap_expect(b, 0, 1, u_model.row_of(x), pk_what);
  remap_expect(b, 1, 1, u_model.row_of(y), pk_what);
  pk_point(0, 15 % BANKS, 120);
  for (int p = 1; p < PORTS; p++) begin
    ys.push_back(u_model.word_at((5 + p) % BANKS, 130));
    pk_prime(ys[p-1], (17 * p + 3) % DATA_W, p);
  end
  for (int i = 0; i < 3; i++) cmds.push_back(fold_of_word(u_model.word_at((10 + i) % BANKS, 140)));

  // the reads, the write between their decodes, the commands and the two upsets
  a = pk_now() + 60;
  t = a + PK_HARD_LAG;
  k = t + 7;
  a2 = k + delta - PK_HARD_LAG;
  acts.push_back(pk_place(PK_READ, 0, x, a));
  foreach (ys[i]) acts.push_back(pk_place(PK_READ, i + 1, ys[i], a));
  acts.push_back(pk_place(PK_READ, 0, x, a2));
  acts.push_back(pk_place(PK_WRITE, 1 % PORTS, x, a + PK_DECODE + 1));
  merged0 = u_model.sr_pick_merged;
  saw5 = 0;
  fork
    pk_fire(acts);
    pk_cmd_run(t, cmds);
    begin
      pk_at(a - 5);
      remap_flip(b, 0, REMAP_VALID);
      pk_at(a + 2);
      remap_flip(b, 1, 0);
    end
    begin
      logic [31:0] r;
      pk_at(k + 1);
      for (int i = 0; i < 8; i++) begin
        apb_rd(REG_REPAIR_RESULT, r);
        res.push_back(r);
      end
    end
  join
  pk_idle();
  quiesce();

  // placement of the case
  void'(pk_hit(acts[0], a, "first read of x"));
  for (int i = 1; i < PORTS; i++) void'(pk_hit(acts[i], a, "read of a contending lane"));
  void'(pk_hit(acts[PORTS], a2, "second read of x"));
  void'(pk_hit(acts[PORTS+1], a + PK_DECODE + 1, "write of x"));
  if (pk_hard_at(0, x, a) != t || pk_hard_at(0, x, t + 1) != a2 + PK_HARD_LAG) begin
    $display("repair_pick: %s: hard faults of x in cycles %0d and %0d, wanted %0d and %0d", pk_what,
             pk_hard_at(0, x, a), pk_hard_at(0, x, t + 1), t, a2 + PK_HARD_LAG);
    pk_missed++;
  end
  if ((u_model.sr_pick_merged - merged0) != ((delta == 0) ? 1 : 0)) begin
    $display("repair_pick: %s: %0d hard faults merged in their request's pick cycle", pk_what,
             u_model.sr_pick_merged - merged0);
    pk_missed++;
  end
  pk_pick_merges += u_model.sr_pick_merged - merged0;

  // the refusal, its interrupt status and the list entry
  foreach (res[i]) if ((res[i] & 32'h8000_001f) == {1'b1, 26'h0, 1'(RP_AUTO), 4'(RP_INSTALLED)}) saw5 = 1;
  n_checks++;
  if (!saw5) `SK_ERR(("%s: no code 5 refusal read after the pick", pk_what));
  apb_rd(REG_STATUS, st);
  n_checks++;
  if (st[PK_STATUS_REFUSED] !== 1'b1) `SK_ERR(("%s: STATUS 0x%0h without REPAIR_REFUSED", pk_what, st));
  pk_list_entry(x, f, rp, rf);
  n_checks++;
  if (!f || !rp || rf) `SK_ERR(("%s: list entry of x found %0d repaired %0d refused %0d", pk_what, f, rp, rf));
  spares_expect(b, 2, pk_what);
  unstick_all();
  pk_regs();
  check_log();
endtask

task automatic t_pick_served();
  int          runs;
  logic [31:0] st;
  pk_macro_flight = 0;
  pk_macro_silent = 0;
  pk_spare_read = 0;
  runs = 0;
  start_all();
  pk_missed = 0;
  pk_calibrate();
  apb_wr(REG_IRQ_ENABLE, 32'h1 << PK_STATUS_REFUSED);
  repair_auto(1'b1);

  // a fault of the spare itself
  begin
    longint      x;
    int          b;
    int          n;
    logic [31:0] r;
    bit          f;
    bit          rp;
    bit          rf;
    pk_what = "repair_pick_served, a fault in the spare";
    b = 3 % BANKS;
    x = u_model.word_at(b, 150);
    pk_prime(x, 77, 0);
    read_one(1 % PORTS, x);
    pk_idle();
    remap_expect(b, 0, 1, u_model.row_of(x), pk_what);
    @(negedge clk);
    inj_strap = 1'b1;
    repeat (12) @(posedge clk);
    apb_wr(PK_INJ_KEY, 32'h494E4A31);
    apb_wr(PK_INJ_KEY, 32'h494E4A32);
    for (int k = 0; k < 9; k++) apb_wr(PK_INJ_MASK0 + 12'(4 * k), (k == 1) ? 32'h0000_0100 : 32'h0);
    apb_wr(PK_INJ_FOLD_FLIP, 32'h0);
    apb_wr(PK_INJ_MATCH, fold_of_word(x));
    apb_wr(PK_INJ_MATCH_MASK, (32'h1 << WORD_W) - 1);
    apb_wr(PK_INJ_NTH, 32'h1);
    apb_wr(PK_INJ_CTRL, 32'h000f_0000);
    apb_wr(PK_INJ_CTRL, 32'h800f_0000);
    read_one(0, x);
    n = 0;
    do begin
      apb_rd(PK_INJ_STATUS, r);
      n++;
    end while (r[4] === 1'b1 && n < 100);
    n_checks++;
    if (r[4] !== 1'b0) `SK_ERR(("%s: stored fault still waiting", pk_what));
    quiesce();
    apb_wr(PK_INJ_CTRL, 32'h0);
    apb_wr(PK_INJ_KEY, 32'h0);
    read_one(2 % PORTS, x);
    pk_idle();
    repair_expect(RP_INSTALLED, RP_AUTO, fold_of_word(x), pk_what);
    apb_rd(REG_STATUS, st);
    n_checks++;
    if (st[PK_STATUS_REFUSED] !== 1'b1 || irq !== 1'b1)
      `SK_ERR(("%s: STATUS 0x%0h irq %b, the refusal expected", pk_what, st, irq));
    pk_list_entry(x, f, rp, rf);
    n_checks++;
    if (!f || !rp || rf)
      `SK_ERR(("%s: list entry found %0d repaired %0d refused %0d", pk_what, f, rp, rf));
    spares_expect(b, 1, pk_what);
    pk_regs();
    check_log();
    runs++;
  end

  // reads around the lock, uncontended and behind two lanes
  for (int c = 0; c < 2; c++) begin
    start_all();
    pk_used = '{default: 0};
    apb_wr(REG_IRQ_ENABLE, 32'h1 << PK_STATUS_REFUSED);
    repair_auto(1'b1);
    if (c == 1) begin
      pk_point(0, 15 % BANKS, 120);
      pk_used[15%BANKS]++;
    end
    for (int d = c ? 0 : -12; d <= (c ? 12 : 24); d++) begin
      // a round behind two lanes repairs three words of three banks, each on a row of its own
      pk_served_round(d, c, c ? 100 + d + 12 : 100 + (d + 12) / BANKS);
      if ((d + 12) % 8 == 7) begin
        pk_regs();
        check_log();
      end
      runs++;
    end
    check_log();
  end

  // a spare-served hard fault merged in its request's pick cycle, and one cycle either side
  pk_pick_merges = 0;
  for (int delta = -1; delta <= 1; delta++) begin
    pk_mark_round(delta);
    runs++;
  end
  n_checks++;
  if (pk_macro_flight == 0 || pk_macro_silent == 0 || pk_spare_read == 0)
    `SK_ERR(("repair_pick_served: reads served by the macro with the repair in flight %0d, after its retirement %0d, by the spare %0d; each is expected",
             pk_macro_flight, pk_macro_silent, pk_spare_read));
  pk_what = "repair_pick_served";
  pk_report_missed(runs);
  summary = $sformatf(
      "a fault in the spare refused with code 5 and irq raised; reads of a word in 50 cycles around its repair: served by the macro with the repair in flight %0d times, checked after the retirement and merged silently %0d times, served by the spare %0d times, with no refusal and irq low; a spare-served hard fault from a cycle before to a cycle after its held request's pick, %0d merged in the pick cycle, refused with code 5 each time",
      pk_macro_flight, pk_macro_silent, pk_spare_read, pk_pick_merges);
endtask

// ---------------------------------------------------------------------------------------------
// Design-review case 28. A command repairs word x, and a second command for x is written so that
// its check falls in each cycle from 4 before the repair's retirement to 4 after it, followed two
// cycles later by a command for another row of the bank. A check in the retirement's cycle does not
// see it: up to that cycle the second command is refused with code 6, after it with code 5. The
// other row is accepted in every case. The retirement's cycle comes from the install write seen at
// the bank, whose cycle the ports do not show.
task automatic t_pick_retire();
  int     runs;
  int     n6;
  int     n5;
  int     lat;
  longint rd;
  longint wr;
  runs = 0;
  n6 = 0;
  n5 = 0;
  start_all();
  pk_missed = 0;
  pk_calibrate();
  // command to retirement on an idle block
  begin
    longint  x;
    longint  p0;
    pk_act_t acts [$];
    x = u_model.word_at(15 % BANKS, 170);
    u_model.watch_word(x);
    p0 = pk_now() + 20;
    acts.push_back(pk_place(PK_CMD, 0, x, p0, fold_of_word(x)));
    pk_fire(acts);
    pk_idle();
    pk_repair_at(x, p0, rd, wr);
    lat = int'(wr + 1 - pk_got(acts[0]));
    $display("repair_pick_retire: a command retires %0d cycles after its access cycle", lat);
  end
  for (int d = -4; d <= 4; d++) begin
    int          b;
    longint      x;
    longint      y;
    longint      p0;
    longint      p1;
    longint      ret;
    longint      k;
    int          code;
    logic [31:0] v;
    logic [31:0] seen[$];
    pk_act_t     acts [$];
    pk_what = $sformatf("repair_pick_retire, check %0d cycles from the retirement", d);
    b = (d + 4) % BANKS;
    x = u_model.word_at(b, 180);
    y = u_model.word_at(b, 181);
    u_model.watch_word(x);
    write_word(0, 1, x, rand_data());
    write_word(1 % PORTS, 1, y, rand_data());
    quiesce();
    p0 = pk_now() + 20;
    p1 = p0 + lat + d - PK_CMD_CHECK;
    acts.push_back(pk_place(PK_CMD, 0, x, p0, fold_of_word(x)));
    pk_fire(acts);
    pk_cmd_run(p1, '{fold_of_word(x), fold_of_word(y)});
    for (int i = 0; i < 3; i++) begin
      apb_rd(REG_REPAIR_RESULT, v);
      seen.push_back(v);
    end
    pk_idle();
    quiesce();
    void'(pk_hit(acts[0], p0, "first command"));
    pk_repair_at(x, p0, rd, wr);
    ret = wr + 1;
    k = u_model.sr_cmd_log[u_model.sr_cmd_log.size()-2] + PK_CMD_CHECK;
    if (k != ret + d) begin
      $display("repair_pick: %s: second command checked %0d cycles from the retirement", pk_what, k - ret);
      pk_missed++;
    end
    code = (k <= ret) ? RP_QUEUED : RP_INSTALLED;
    if (code == RP_QUEUED) n6++;
    else n5++;
    // the refusal stays until the other row's repair retires, so one of the reads shows it
    begin
      bit hit;
      bit bad;
      hit = 0;
      bad = 0;
      foreach (seen[i]) begin
        if (seen[i] === {1'b1, 26'h0, 1'b1, 4'(code)}) hit = 1;
        else if (seen[i][3:0] == RP_QUEUED || seen[i][3:0] == RP_INSTALLED) bad = 1;
      end
      n_checks++;
      if (!hit || bad)
        `SK_ERR(("%s: REPAIR_RESULT read 0x%08h 0x%08h 0x%08h after the second command, expected code %0d",
                 pk_what, seen[0], seen[1], seen[2], code));
    end
    reg_expect(REG_REPAIR_RESULT, 32'h8000_001f, {1'b1, 26'h0, 1'b1, 4'(RP_COPIED)}, pk_what);
    reg_expect(REG_REPAIR_ADDR, '1, fold_of_word(y), pk_what);
    spares_expect(b, 2, pk_what);
    remap_expect(b, 0, 1, u_model.row_of(x), pk_what);
    remap_expect(b, 1, 1, u_model.row_of(y), pk_what);
    pk_regs();
    apb_wr(REG_STATUS, 32'h1 << PK_STATUS_REFUSED);
    runs++;
  end
  check_log();
  pk_what = "repair_pick_retire";
  pk_report_missed(runs);
  summary = $sformatf(
      "a second command for a repaired word checked in each cycle from 4 before its retirement to 4 after: code 6 %0d times, code 5 %0d times; a command for another row of the bank accepted each time",
      n6, n5);
endtask

// The deny test of the drain's last cycle d denies for repair work in d and, through QACTIVE, in
// d - 1.
task automatic pk_deny_expect(input int b, input longint d, output bit deny);
  deny = 0;
  for (longint c = d - 1; c <= d; c++) begin
    bit known;
    bit busy;
    u_model.repair_work(b, c, known, busy);
    if (!known) `SK_ERR(("%s: repair work of bank %0d in cycle %0d not known to the model", pk_what, b, c));
    if (busy) deny = 1;
  end
endtask

// ARREADY of every port is held low in the last three cycles of a drain, so the last drain cycle
// is the last of the only three such cycles in a row from t0 to t1, or -1
task automatic pk_sample_drain(input longint t0, input longint t1, output longint d);
  int run;
  int runs;
  d = -1;
  run = 0;
  runs = 0;
  pk_at(t0);
  for (longint c = t0; c <= t1 + 1; c++) begin
    if (c <= t1 && s_axi_arready === '0) run++;
    else begin
      if (run != 0) begin
        runs++;
        if (run == 3) d = c - 1;
      end
      run = 0;
    end
    @(negedge clk);
  end
  if (runs != 1) d = -1;
endtask

// QACTIVE of bank b sampled in the second half of each cycle from t0 to t1
task automatic pk_sample_qactive(input int b, input longint t0, input longint t1, ref bit seen[$]);
  seen.delete();
  pk_at(t0);
  for (longint c = t0; c <= t1; c++) begin
    seen.push_back(q_active[b]);
    @(negedge clk);
  end
endtask

// ---------------------------------------------------------------------------------------------
// Port 0's request for a word of bank 9, whose spares are all taken, waits in its holder behind
// ports 1 to 3, the engine and four commands written every two cycles, so it is held from t + 1
// and checked with code 7 in t + 11 for its hard fault in t. A retention request of the bank is
// made so that its deny test falls in each cycle from t + 5, the first after a drain that began
// once the read was accepted, to t + 16. The request is work for the bank through its check, so
// QACTIVE is high from t + 2 through t + 12 and the bank denies exactly when its last drain cycle
// falls in that span. The last drain cycle is taken from the ports' ARREADY, held low in the last
// three drain cycles.
task automatic t_pick_retention();
  int runs;
  int n_den;
  int n_acc;
  int n_next;
  int b;
  runs = 0;
  n_den = 0;
  n_acc = 0;
  n_next = 0;
  b = 9 % BANKS;
  start_all();
  pk_missed = 0;
  pk_calibrate();
  pk_calibrate_q(b);
  for (int j = 5; j <= 16; j++) begin
    longint      ws   [$];
    longint      a;
    longint      t;
    longint      q0;
    longint      r;
    longint      d;
    logic [31:0] cmds [$];
    pk_act_t     acts [$];
    bit          acc;
    bit          den;
    bit          deny;
    bit          qa   [$];
    pk_what = $sformatf("repair_pick_retention, deny test %0d cycles after the hard fault", j);
    start_all();
    repair_auto(1'b1);
    pk_use_spares(b, 0);
    pk_point(0, 14 % BANKS, 100);
    ws.push_back(u_model.word_at(b, 20));
    for (int p = 1; p <= PORTS; p++) ws.push_back(u_model.word_at(p, 20));
    foreach (ws[l]) pk_prime(ws[l], (29 * l + j) % DATA_W, (l < PORTS) ? l : 0);
    for (int k = 0; k < 4; k++) cmds.push_back(fold_of_word(u_model.word_at(5 + k, 40)));
    a = pk_now() + 60;
    t = a + PK_HARD_LAG;
    for (int p = 0; p < PORTS; p++) acts.push_back(pk_place(PK_READ, p, ws[p], a));
    acts.push_back(pk_place(PK_PARTIAL, 0, ws[PORTS], a));
    q0 = t + j + 1 - pk_q_lat;
    u_model.bank_run_known = 0;
    fork
      pk_fire(acts);
      pk_cmd_run(t, cmds);
      begin
        pk_at(q0);
        q_request_stop(b, acc, den);
        r = pk_now();
      end
      pk_sample_qactive(b, t + 1, t + 24, qa);
      pk_sample_drain(q0, q0 + pk_q_lat + 4, d);
    join
    pk_wait_stepped(t + 30);
    foreach (acts[i]) void'(pk_hit(acts[i], a, "access"));
    if (pk_hard_at(0, ws[0], a) != t) begin
      $display("repair_pick: %s: no hard fault of port 0 in cycle %0d", pk_what, t);
      pk_missed++;
    end
    if (d != t + j) begin
      $display("repair_pick: %s: last drain cycle %0d, wanted %0d (response in %0d)", pk_what, d, t + j, r);
      pk_missed++;
    end
    if (d >= 0 && r == d + 1) n_next++;
    if (d >= 0) begin
      pk_deny_expect(b, d, deny);
      n_checks++;
      if (den !== deny || acc === deny)
        `SK_ERR(("%s: retention accepted %0d denied %0d with the last drain cycle in %0d, repair work there or in the cycle before %0d",
                 pk_what, acc, den, d, deny));
    end
    foreach (qa[i]) begin
      bit known;
      bit busy;
      u_model.repair_work(b, t + i, known, busy);
      n_checks++;
      if (!known || qa[i] !== busy)
        `SK_ERR(("%s: QACTIVE %b in cycle %0d, repair work in the cycle before %0d (known %0d)", pk_what,
                 qa[i], t + 1 + i, busy, known));
    end
    if (acc) begin
      n_acc++;
      exit_bank(b, 0);
    end else begin
      n_den++;
      q_request_run(b);
    end
    pk_idle();
    quiesce();
    pk_regs();
    check_log();
    runs++;
  end
  pk_what = "repair_pick_retention";
  pk_report_missed(runs);
  n_checks++;
  if (n_den == 0 || n_acc == 0)
    `SK_ERR(("%s: %0d denied and %0d accepted; both are expected", pk_what, n_den, n_acc));
  summary = $sformatf(
      "a request held 10 cycles behind other lanes and commands, with the last drain cycle of its bank in each of 12 cycles around it: %0d denied while the request was held, checked or seen through QACTIVE, %0d accepted after; QACTIVE followed the request's work cycle by cycle; response in the cycle after the last drain cycle in %0d runs",
      n_den, n_acc, n_next);
endtask

// ---------------------------------------------------------------------------------------------
// A partial write of a primed word is placed so that the engine's read of it comes in each cycle
// from 4 before the drain of its bank to 12 into it, one run each. The deny test sees the engine's
// entry or the hard fault of its read in its holder, and the request is accepted, so a read
// accepted in the drain must be denied. No run may retain the bank with a repair request held for
// it at or after the deny test. The runs report which drain cycles the engine's read reached.
// the specification's DRAIN_CYCLES = LANE_LAT + 10
function automatic int pk_drain();
  return u_dut.g_bank[0].u_pwr.LANE_LAT + 10;
endfunction

task automatic t_pick_drain();
  int runs;
  int n_den;
  int n_acc;
  int n_in;
  int n_next;
  string at;
  runs = 0;
  n_next = 0;
  n_den = 0;
  n_acc = 0;
  n_in = 0;
  at = "";
  start_all();
  pk_missed = 0;
  pk_calibrate();
  pk_calibrate_q(8 % BANKS);
  repair_auto(1'b1);
  for (int j = -4; j <= 12; j++) begin
    int          b;
    longint      w;
    longint      q0;
    longint      r;
    longint      e;
    longint      a;
    pk_act_t     acts [$];
    bit          acc;
    bit          den;
    longint      d;
    bit          deny;
    bit          late;
    pk_what = $sformatf("repair_pick_drain, engine read %0d cycles into the drain", j);
    b = (8 + j + 4) % BANKS;
    w = u_model.word_at(b, 60 + (j + 4) / BANKS);
    pk_prime(w, (11 * (j + 4) + 9) % DATA_W, 0);
    q0 = pk_now() + 40;
    // the response comes pk_q_lat cycles after the call, one after the last drain cycle
    e = q0 + pk_q_lat - pk_drain();
    acts.push_back(pk_place(PK_PARTIAL, 0, w, e + j));
    u_model.bank_run_known = 0;
    fork
      pk_fire(acts);
      begin
        pk_at(q0);
        q_request_stop(b, acc, den);
        r = pk_now();
      end
      pk_sample_drain(q0, q0 + pk_q_lat + 4, d);
    join
    quiesce();
    a = pk_got(acts[0]);
    pk_wait_stepped(r + 40);
    if (d < 0) begin
      $display("repair_pick: %s: no last drain cycle seen at the ports (response in %0d)", pk_what, r);
      pk_missed++;
      d = r - 1;
    end else if (r == d + 1) n_next++;
    pk_deny_expect(b, d, deny);
    // a request of the bank held after the deny test while the bank is retained
    late = 0;
    if (acc)
      for (longint c = d + 1; c <= d + 40; c++) begin
        bit known;
        bit busy;
        u_model.repair_work(b, c, known, busy);
        if (busy) late = 1;
      end
    n_checks++;
    if (acc && (deny || late))
      `SK_ERR(("%s: bank %0d retained with a repair request %s the deny test", pk_what, b,
               deny ? "held at" : "held after"));
    // named by the cycles from the read to the response of the deny test, which comes a cycle or
    // two after the last drain cycle
    if (a >= r - pk_drain() && a < r) begin
      n_in++;
      at = {at, $sformatf(" %0d", r - a)};
    end
    n_checks++;
    if (acc && a > r - pk_drain() && a < r - 2)
      `SK_ERR(("%s: bank %0d retained with the engine's read accepted %0d cycles before the response",
               pk_what, b, r - a));
    if (acc) begin
      n_acc++;
      exit_bank(b, 0);
    end else begin
      n_den++;
      q_request_run(b);
    end
    pk_idle();
    quiesce();
    pk_regs();
    if ((j + 4) % 4 == 3) check_log();
    runs++;
  end
  check_log();
  pk_what = "repair_pick_drain";
  pk_report_missed(runs);
  n_checks++;
  if (n_in == 0) `SK_ERR(("repair_pick_drain: no engine read reached a drain cycle"));
  summary = $sformatf(
      "an engine read of a primed word placed from 4 cycles before the drain to 12 into it: %0d denied, %0d retained, no repair request held after a deny test; reads in the drain, in cycles before the response:%s; response in the cycle after the last drain cycle in %0d runs",
      n_den, n_acc, at, n_next);
endtask
// ---------------------------------------------------------------------------------------------
// A hard fault of a read that a spare served merges into the held request of its address. Every
// spare of bank b is installed, spare 0 for its top row x. Upsets of spare 0's entry flip its
// highest row bit, which moves it onto the row of word y and back: y is read from the spare as an
// address error and then written, which enters it in the repeat list and sets its rewritten flag,
// x is written into the spare again while the entry is back on x's row, and the entry is then
// moved onto y's row once more. With the pointer on port 0, port 0 reads y in cycles a and a + 2
// while ports 1 to 3 read primed words in a, so port 0's request is held from a + 16 and picked
// last, in a + 19. Both reads return x's word from the spare as an address error, and a full write
// of y in a + 13 sets the rewritten flag between their decodes, so the second read is a hard fault
// with the served-by-spare mark in a + 17, and it merges. Bank b has no spare left, so the request
// is refused with code 7.
task automatic t_pick_spare_merge();
  int      b;
  longint  x;
  longint  y;
  longint  ws   [$];
  longint  a;
  pk_act_t acts [$];
  int      merged0;
  int      marks[2];
  bit      f;
  bit      rp;
  bit      rf;
  start_all();
  pk_missed = 0;
  pk_calibrate();
  repair_auto(1'b1);
  pk_what = "repair_pick_spare_merge";
  b = 9 % BANKS;
  x = u_model.word_at(b, ROWS - 1);
  y = u_model.word_at(b, (ROWS - 1) ^ (1 << (ROW_W - 1)));
  pk_use_spares(b, 0);
  pk_point(0, 15 % BANKS, 70);

  // spare 0 holds x's word with its entry on y's row, and y rewritten since its last error
  u_model.watch_word(y);
  remap_flip(b, 0, ROW_W - 1);
  repeat (4) @(posedge clk);
  read_one(0, y);
  write_word(0, 1, y, rand_data());
  quiesce();
  remap_flip(b, 0, ROW_W - 1);
  repeat (4) @(posedge clk);
  write_word(0, 1, x, rand_data());
  quiesce();
  remap_flip(b, 0, ROW_W - 1);
  repeat (4) @(posedge clk);
  for (int p = 1; p < PORTS; p++) begin
    ws.push_back(u_model.word_at((1 + p) % BANKS, 110));
    pk_prime(ws[p-1], (23 * p + 1) % DATA_W, p);
  end

  // two reads of y on port 0 and the write between their decodes
  a = pk_now() + 40;
  acts.push_back(pk_place(PK_READ, 0, y, a));
  for (int p = 1; p < PORTS; p++) acts.push_back(pk_place(PK_READ, p, ws[p-1], a));
  acts.push_back(pk_place(PK_READ, 0, y, a + 2));
  acts.push_back(pk_place(PK_WRITE, 1 % PORTS, y, a + PK_DECODE + 1));
  merged0 = u_model.sr_hold_merged;
  pk_fire(acts);
  pk_idle();
  quiesce();

  // every access in its cycle, and both hard faults of y marked
  for (int i = 0; i < PORTS; i++) void'(pk_hit(acts[i], a, "first read"));
  if (pk_seen(y, 0, 0, a + 1) != a + 2) begin
    $display("repair_pick: %s: second read in cycle %0d, wanted %0d", pk_what, pk_seen(y, 0, 0, a + 1),
             a + 2);
    pk_missed++;
  end
  void'(pk_hit(acts[PORTS+1], a + PK_DECODE + 1, "write"));
  for (int p = 1; p < PORTS; p++)
  if (pk_hard_at(p, ws[p-1], a) != a + PK_HARD_LAG) begin
    $display("repair_pick: %s: lane %0d made no hard fault in cycle %0d", pk_what, p, a + PK_HARD_LAG);
    pk_missed++;
  end
  marks = '{-1, -1};
  foreach (u_model.sr_hf_log[i])
  if (u_model.sr_hf_log[i].lane == 0 && u_model.sr_hf_log[i].fold == fold_of_word(y))
    for (int k = 0; k < 2; k++)
    if (u_model.sr_hf_log[i].t == a + 2 * k + PK_HARD_LAG) marks[k] = u_model.sr_hf_log[i].mark;
  foreach (marks[k])
  if (marks[k] != 1) begin
    $display("repair_pick: %s: hard fault %0d of y in cycle %0d %s", pk_what, k + 1,
             a + 2 * k + PK_HARD_LAG, (marks[k] < 0) ? "missing" : "without the served-by-spare mark");
    pk_missed++;
  end

  // merged at the holder, refused for want of a spare
  n_checks++;
  if (u_model.sr_hold_merged != merged0 + 1)
    `SK_ERR(("%s: the model merged %0d hard faults at a holder, one expected", pk_what,
             u_model.sr_hold_merged - merged0));
  reg_expect(REG_REPAIR_DROPPED, '1, 0, pk_what);
  spares_expect(b, SPARE_ROWS, pk_what);
  foreach (ws[i]) spares_expect(u_model.bank_of(ws[i]), 1, pk_what);
  pk_list_entry(y, f, rp, rf);
  n_checks++;
  if (!f || rp || !rf)
    `SK_ERR(("%s: list entry of y found %0d repaired %0d refused %0d, expected refused", pk_what, f,
             rp, rf));
  pk_regs();
  check_log();
  pk_report_missed(1);
  summary = "two reads of one word that a spare served, after an upset moved the entry onto its row: the second hard fault, with the served-by-spare mark, merged with the held request of the first, whose check then found no spare";
endtask

// The model's picks from cycle c: a command and then a lane in turn, the lanes from port 1 up
// and port 0 last, with the folds of the commands and of the lanes' words. The model must have
// kept the repair state throughout.
function automatic void pk_picks_expect(input longint c, input logic [31:0] cmds[$],
                                        input logic [31:0] folds[$]);
  string got;
  string exp;
  bit    ok;
  int    n;
  n_checks++;
  if (u_model.sr_given_up != 0) begin
    `SK_ERR(("%s: the model gave up the repair state: %s", pk_what, u_model.sr_why));
    return;
  end
  ok = 1;
  n = 0;
  got = "";
  exp = "";
  foreach (cmds[i]) begin
    exp = {exp, $sformatf(" %0d:command:0x%0h", c + 2 * i, cmds[i])};
    exp = {exp, $sformatf(" %0d:lane %0d:0x%0h", c + 2 * i + 1, (i + 1) % PK_LANES, folds[i])};
  end
  foreach (u_model.sr_pick_log[k]) begin
    longint      t;
    int          l;
    logic [31:0] f;
    int          i;
    t = u_model.sr_pick_log[k].t;
    if (t < c || t >= c + 2 * cmds.size()) continue;
    l = u_model.sr_pick_log[k].lane;
    f = u_model.sr_pick_log[k].fold;
    got = {got, (l == PK_LANES) ? $sformatf(" %0d:command:0x%0h", t, f) : $sformatf(" %0d:lane %0d:0x%0h", t, l, f)};
    i = int'(t - c) / 2;
    if ((t - c) % 2 == 0) begin
      if (l != PK_LANES || f != cmds[i]) ok = 0;
    end else if (l != (i + 1) % PK_LANES || f != folds[i]) ok = 0;
    n++;
  end
  if (!ok || n != 2 * cmds.size())
    `SK_ERR(("%s: the model picked%s, expected%s", pk_what, got, exp));
endfunction

// the last n commands in access cycles c, c + 2 and on
task automatic pk_cmd_expect(input longint c, input int n);
  for (int i = 0; i < n; i++) begin
    longint g;
    g = (n <= u_model.sr_cmd_log.size()) ? u_model.sr_cmd_log[u_model.sr_cmd_log.size()-n+i] : -1;
    if (g != c + 2 * i) begin
      $display("repair_pick: %s: command %0d in cycle %0d, wanted %0d", pk_what, i, g, c + 2 * i);
      pk_missed++;
    end
  end
endtask

// ---------------------------------------------------------------------------------------------
// The longest wait of a held request, 2 x LANES cycles. The pointer rests on port 0. Ports 0 to 3
// read primed words and a partial write of port 0 reads another through the engine, all at their
// banks in cycle a, and the patrol, turned on so that its first read comes in a + 4, reads primed
// word 0, so every lane makes a hard fault. Commands outside the build every two cycles from
// a + 15 take every second pick, so the lanes are picked from port 1 to the scrubber in a + 17 to
// a + 25 and port 0 in a + 27, its request held since a + 16. The repairs retire in pick order,
// and every word's hard-fault list entry is marked repaired. The patrol runs with automatic
// repair on, so the model places its read and predicts every pick, check and result. The model's
// picks are compared with the order above, and REPAIR_ADDR read back to back shows the
// retirements.
task automatic t_pick_bound();
  longint      w0;
  int          b0;
  longint      ws   [$];
  longint      a;
  longint      t0;
  longint      g;
  int          lat;
  logic [31:0] pos;
  logic [31:0] fill [$];
  logic [31:0] seq  [$];
  logic [31:0] want [$];
  pk_act_t     acts [$];
  bit          f;
  bit          rp;
  bit          rf;
  start_all();
  pk_missed = 0;
  pk_calibrate();
  pk_what = "repair_pick_bound";

  // cycles from the patrol's turn-on to its first read, measured with automatic repair off
  w0 = 0;
  b0 = u_model.bank_of(w0);
  apb_wr(REG_SCRUB_PERIOD, PK_PATROL_PERIOD);
  u_model.watch_word(w0);
  pk_at(pk_now() + 4);
  t0 = pk_now();
  apb_wr(REG_PATROL_CTRL, 32'h1);
  repeat (60) @(posedge clk);
  g = pk_seen(w0, 2 * PORTS + 1, 0, t0);
  lat = int'(g - t0);
  apb_rd(REG_PATROL_POS, pos);
  scrub_stop();
  quiesce();
  u_model.patrol_settle(1, 0, longint'(pos[WORD_W-1:0]));
  $display("repair_pick: %s: patrol read of word 0 %0d cycles after the call of its turn-on", pk_what,
           lat);
  n_checks++;
  if (g < 0) `SK_ERR(("%s: the patrol did not read word 0 after its turn-on", pk_what));

  // words primed on every lane
  repair_auto(1'b1);
  pk_point(0, (b0 + 8) % BANKS, 70);
  for (int l = 0; l <= PORTS; l++) begin
    ws.push_back(u_model.word_at((b0 + 1 + l) % BANKS, 20));
    pk_prime(ws[l], (31 * l + 9) % DATA_W, l % PORTS);
  end
  pk_prime(w0, 45, 1 % PORTS);
  for (int k = 0; k < PK_LANES; k++) fill.push_back((32'h1 << WORD_W) | 32'(k + 1));

  a = pk_now() + 60;
  for (int p = 0; p < PORTS; p++) acts.push_back(pk_place(PK_READ, p, ws[p], a));
  acts.push_back(pk_place(PK_PARTIAL, 0, ws[PORTS], a));
  fork
    pk_fire(acts);
    pk_cmd_run(a + PK_HARD_LAG, fill);
    begin
      pk_at(a + 4 - lat);
      apb_wr(REG_PATROL_CTRL, 32'h1);
      pk_at(a + 2 * PK_HARD_LAG);
      apb_rd(REG_PATROL_POS, pos);
      apb_wr(REG_PATROL_CTRL, 32'h0);
    end
  join
  pk_poll_addr(seq);
  quiesce();
  u_model.patrol_settle(1, 0, longint'(pos[WORD_W-1:0]));

  // every access in its cycle, the patrol's read early enough that the scrubber holds its request
  // before its pick in a + 25 and late enough that it is not picked before the others
  foreach (acts[i]) void'(pk_hit(acts[i], a, "access"));
  pk_cmd_expect(a + PK_HARD_LAG, fill.size());
  g = pk_seen(w0, 2 * PORTS + 1, 0, a - PK_HARD_LAG);
  if (g < a || g > a + 2 * PK_LANES - 3) begin
    $display("repair_pick: %s: patrol read of word 0 in cycle %0d, wanted %0d to %0d", pk_what, g, a,
             a + 2 * PK_LANES - 3);
    pk_missed++;
  end

  // port 1 to the scrubber, then port 0
  for (int l = 1; l <= PORTS; l++) want.push_back(fold_of_word(ws[l]));
  want.push_back(fold_of_word(w0));
  want.push_back(fold_of_word(ws[0]));
  pk_order_expect(seq, want);
  pk_picks_expect(a + PK_HARD_LAG + 1, fill, want);
  reg_expect(REG_REPAIR_DROPPED, '1, 0, pk_what);
  foreach (ws[i]) spares_expect(u_model.bank_of(ws[i]), 1, pk_what);
  spares_expect(b0, 1, pk_what);
  ws.push_back(w0);
  foreach (ws[i]) begin
    pk_list_entry(ws[i], f, rp, rf);
    n_checks++;
    if (!f || !rp || rf)
      `SK_ERR(("%s: list entry of word 0x%0h found %0d repaired %0d refused %0d, expected repaired",
               pk_what, ws[i], f, rp, rf));
  end
  pk_regs();
  check_log();
  pk_report_missed(1);
  summary = $sformatf(
      "hard faults on all %0d lanes in one window and commands every two cycles: the lane after them all picked %0d cycles after it was held, and the repairs retired in pick order",
      PK_LANES, 2 * PK_LANES);
endtask
endclass
