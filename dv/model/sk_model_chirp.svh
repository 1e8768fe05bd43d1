// chirp window, CHIRP_COUNT and SCRUB_FORCED

// The model samples chirp_ramp from the edge list of the chirp bfm, not from the net, so that an
// edge on a rising clock edge is known as such. That sample may be taken either way, and the
// model then follows both histories until they meet again or a register read tells them apart.
localparam int CH_MAX_CAND = 16;
localparam int CH_SAT = 65535;

typedef struct packed {
  bit          s1;
  bit          s2;
  bit          level;
  bit          prev;
  int unsigned guard;
  int unsigned open;
  bit          spent;
  // the window register; the window is open while it is set and the level is low
  bit          win;
  logic [31:0] count;
  // values in the cycle before, which a register read returns
  bit          win_prev;
  logic [31:0] count_prev;
  // SCRUB_FORCED as a range, now and in the cycle before
  longint      forced_lo;
  longint      forced_hi;
  longint      forced_lo_prev;
  longint      forced_hi_prev;
  // window seen open or closed since the scrubber's last access
  bit          seen_open;
  bit          seen_closed;
  bit          cleared;
} ch_st_t;

ch_st_t      ch_cand         [$];

// SCRUB_CTRL.ALIGN and SCRUB_ALIGN as read, and the configuration outputs of the present cycle
bit          ch_r_align;
logic [15:0] ch_r_guard;
logic [15:0] ch_r_window;
bit          ch_align;
logic [15:0] ch_guard;
logic [15:0] ch_window;
bit          ch_pend_align   [$];
logic [15:0] ch_pend_guard   [$];
logic [15:0] ch_pend_window  [$];
longint      ch_pend_from    [$];

// the block's reset synchronizer: edges seen with rst_n high
int          ch_edges;
bit          ch_edge_live;
realtime     ch_edge_time;

// patrol reads at the banks, a forced-count clear, and whether they can be placed
bit          ch_mon;
longint      ch_acc_cycle    [$];
longint      ch_clear_cycle  [$];
int          ch_bank_reads   [32];

// counts of the checks made
int          ch_checked;
int          ch_forks;
int          ch_pruned;

// pass bound, checked on SCRUB_LAST while the test states that it holds
bit          ch_bound_on;

function automatic ch_st_t ch_zero();
  ch_st_t s;
  s = '0;
  return s;
endfunction

function automatic void ch_reset();
  ch_cand.delete();
  ch_cand.push_back(ch_zero());
  ch_r_align  = 0;
  ch_r_guard  = '0;
  ch_r_window = '0;
  ch_align    = 0;
  ch_guard    = '0;
  ch_window   = '0;
  ch_pend_align.delete();
  ch_pend_guard.delete();
  ch_pend_window.delete();
  ch_pend_from.delete();
  ch_acc_cycle.delete();
  ch_clear_cycle.delete();
  ch_edges = 0;
  ch_edge_live = 0;
endfunction

initial begin
  ch_reset();
  ch_checked  = 0;
  ch_forks    = 0;
  ch_pruned   = 0;
  ch_bound_on = 0;
end

// the lag limit of the aligned patrol
function automatic int ch_lag_limit();
  if (r_scrub_backlog != 0) return int'(r_scrub_backlog);
  return (NWORDS / 32 > 1) ? NWORDS / 32 : 1;
endfunction

// the longest pass with alignment on while its banks serve and its write-back queue has room
function automatic longint ch_pass_bound();
  return longint'(r_scrub_period) * (NWORDS + ch_lag_limit());
endfunction

// ---------------------------------------------------------------------------------------------
// register hooks

function automatic void ch_pend(input longint from);
  ch_pend_align.push_back(ch_r_align);
  ch_pend_guard.push_back(ch_r_guard);
  ch_pend_window.push_back(ch_r_window);
  ch_pend_from.push_back(from);
endfunction

// SCRUB_CTRL written: the outputs follow from the cycle after the access cycle
function automatic void ch_ctrl_write();
  if (pstrb[0]) ch_r_align = pwdata[1];
  ch_pend(longint'(cycle) + 1);
endfunction

function automatic void ch_align_write();
  logic [31:0] v;
  v = strobed({ch_r_window, ch_r_guard}, pwdata, pstrb);
  ch_r_guard  = v[15:0];
  ch_r_window = v[31:16];
  ch_pend(longint'(cycle) + 1);
endfunction

function automatic void ch_forced_write();
  if (pstrb != 0) ch_clear_cycle.push_back(longint'(cycle));
endfunction

function automatic logic [31:0] ch_align_reg();
  return {ch_r_window, ch_r_guard};
endfunction

// keep the histories that agree with a read of the cycle before the access; none is an error
function automatic void ch_read(input int what, input logic [31:0] v);
  ch_st_t keep[$];
  string  seen;
  foreach (ch_cand[i]) begin
    bit ok;
    case (what)
      0: ok = (ch_cand[i].count_prev === v);
      1: ok = (ch_cand[i].win_prev === v[0]);
      default: ok = (v >= ch_cand[i].forced_lo_prev && v <= ch_cand[i].forced_hi_prev);
    endcase
    if (ok) keep.push_back(ch_cand[i]);
  end
  ch_checked++;
  if (keep.size() == 0) begin
    seen = "";
    foreach (ch_cand[i]) begin
      case (what)
        0: seen = {seen, $sformatf(" %0d", ch_cand[i].count_prev)};
        1: seen = {seen, $sformatf(" %0d", ch_cand[i].win_prev)};
        default:
        seen = {seen, $sformatf(" %0d..%0d", ch_cand[i].forced_lo_prev, ch_cand[i].forced_hi_prev)};
      endcase
    end
    `SK_ERR(("model: %s read %0d, expected%s", what == 0 ? "CHIRP_COUNT" :
             what == 1 ? "SCRUB_POS window bit" : "SCRUB_FORCED", v, seen));
    return;
  end
  if (keep.size() < ch_cand.size()) ch_pruned++;
  // a forced count read fixes the count of the cycle it shows
  if (what == 2) begin
    foreach (keep[i]) begin
      if (!keep[i].cleared) begin
        keep[i].forced_lo += longint'(v) - keep[i].forced_lo_prev;
        keep[i].forced_hi += longint'(v) - keep[i].forced_hi_prev;
      end
      keep[i].forced_lo_prev = v;
      keep[i].forced_hi_prev = v;
    end
  end
  ch_cand = keep;
endfunction

function automatic void ch_last_read(input logic [31:0] v);
  if (!ch_bound_on) return;
  ch_checked++;
  if (longint'(v) > ch_pass_bound())
    `SK_ERR(("model: SCRUB_LAST %0d with alignment on, bound %0d (period %0d, lag limit %0d)", v,
             ch_pass_bound(), r_scrub_period, ch_lag_limit()));
endfunction

// the chirp registers; 1 when the access was one of them
function automatic bit ch_apb_read(input logic [11:0] a);
  case (a)
    12'h264: ch_read(2, prdata);
    12'h268: ch_read(0, prdata);
    default: return 0;
  endcase
  return 1;
endfunction

// ---------------------------------------------------------------------------------------------
// one cycle

// the monitor's entry: a patrol read accepted at bank b in cycle c
function automatic void ch_mon_scrub(input longint c, input int b);
  ch_acc_cycle.push_back(c);
  ch_bank_reads[b]++;
endfunction

// level of chirp_ramp at the edge at time t, and whether an edge on it changed the level
function automatic void ch_sample(input realtime t, output bit v, output bit both);
  int k;
  bit now;
  k = tb.u_chirp.edge_time.size() - 1;
  while (k >= 0 && tb.u_chirp.edge_time[k] > t) k--;
  now = (k >= 0) ? tb.u_chirp.edge_level[k] : 1'b0;
  while (k >= 0 && tb.u_chirp.edge_time[k] == t) k--;
  v = (k >= 0) ? tb.u_chirp.edge_level[k] : 1'b0;
  both = (now != v);
endfunction

// cycle c ends: forced count, then the window and count of cycle c + 1
function automatic ch_st_t ch_next(input ch_st_t s, input bit sample, input int accesses,
                                   input bit clear);
  ch_st_t n;
  bit     spent_now;
  bit     open_now;
  n = s;
  open_now = s.win && !s.level;

  // SCRUB_FORCED
  n.forced_lo_prev = s.forced_lo;
  n.forced_hi_prev = s.forced_hi;
  n.cleared = clear;
  if (clear) begin
    n.forced_lo = 0;
    n.forced_hi = 0;
  end
  if (accesses > 0) begin
    if (!ch_mon) begin
      n.forced_hi += accesses;
    end else if (ch_align && !open_now) begin
      if (!s.seen_open) n.forced_lo += accesses;
      if (!s.seen_open || s.seen_closed) n.forced_hi += accesses;
    end
    n.seen_open   = 0;
    n.seen_closed = 0;
  end
  if (!ch_mon && ch_align && !open_now) n.forced_hi++;
  if (n.forced_lo > 32'hffffffff) n.forced_lo = 32'hffffffff;
  if (n.forced_hi > 32'hffffffff) n.forced_hi = 32'hffffffff;
  if (open_now) n.seen_open = 1;
  else n.seen_closed = 1;

  // window and counts
  n.win_prev   = open_now;
  n.count_prev = s.count;
  spent_now = s.spent || (ch_window != 0 && s.open + open_now >= ch_window);
  if (!ch_align || s.level) begin
    n.guard = 0;
    n.open  = 0;
    n.spent = 0;
    n.win   = 0;
  end else begin
    n.guard = (s.guard < CH_SAT) ? s.guard + 1 : CH_SAT;
    n.open  = (s.open + open_now < CH_SAT) ? s.open + open_now : CH_SAT;
    n.spent = spent_now;
    n.win   = (s.guard >= ch_guard) && !spent_now;
  end
  n.count = s.count + (s.level && !s.prev);
  n.prev  = s.level;

  // synchronizer
  n.level = s.s2;
  n.s2    = s.s1;
  n.s1    = sample;
  return n;
endfunction

function automatic void ch_cycle(input longint c);
  int     accesses;
  bit     clear;
  bit     v;
  bit     both;
  ch_st_t next[$];

  // configuration outputs of cycle c
  while (ch_pend_from.size() != 0 && ch_pend_from[0] <= c) begin
    ch_align  = ch_pend_align.pop_front();
    ch_guard  = ch_pend_guard.pop_front();
    ch_window = ch_pend_window.pop_front();
    void'(ch_pend_from.pop_front());
  end
  accesses = 0;
  while (ch_acc_cycle.size() != 0 && ch_acc_cycle[0] <= c) begin
    void'(ch_acc_cycle.pop_front());
    accesses++;
  end
  clear = 0;
  while (ch_clear_cycle.size() != 0 && ch_clear_cycle[0] <= c) begin
    void'(ch_clear_cycle.pop_front());
    clear = 1;
  end

  ch_sample(ch_edge_time, v, both);
  foreach (ch_cand[i]) begin
    next.push_back(ch_next(ch_cand[i], v, accesses, clear));
    if (both) next.push_back(ch_next(ch_cand[i], !v, accesses, clear));
  end
  if (both) ch_forks++;

  // histories that met again are one
  ch_cand.delete();
  foreach (next[i]) begin
    bit dup;
    dup = 0;
    foreach (ch_cand[j]) if (ch_cand[j] == next[i]) dup = 1;
    if (!dup) ch_cand.push_back(next[i]);
  end
  if (ch_cand.size() > CH_MAX_CAND) begin
    `SK_ERR(("model: %0d chirp histories open, the test samples too many edges on the clock",
             ch_cand.size()));
    while (ch_cand.size() > CH_MAX_CAND) void'(ch_cand.pop_back());
  end
endfunction

// the block leaves reset on the third rising edge after rst_n rises, and its flops first sample
// on the edge after that
always @(posedge clk or negedge rst_n) begin
  if (!rst_n) begin
    ch_reset();
  end else begin
    ch_edge_live = (ch_edges == 3);
    ch_edge_time = $realtime;
    if (ch_edges < 3) ch_edges++;
  end
end

// half a cycle later every edge and access of the cycle that ended is known
always @(negedge clk) begin
  if (rst_n === 1'b1 && ch_edge_live) begin
    ch_edge_live = 0;
    ch_cycle(longint'(cycle) - 1);
  end
end

function automatic void ch_report();
  $display("model: chirp window: %0d register reads checked, %0d edges sampled both ways, %0d reads told histories apart",
           ch_checked, ch_forks, ch_pruned);
endfunction
