// spare-row repair: remap entries and spare contents, stuck macro bits, the record of spares,
// the request holders, the checks of repair requests, the pending set, the repair in flight and
// their registers

localparam int SR_SPARES = 8;
localparam int SR_PEND_N = 8;
localparam int SR_LANES = PORTS + 2;

// result codes
localparam int RC_COPIED = 1;
localparam int RC_CORRECTED = 2;
localparam int RC_POISONED = 3;
localparam int RC_OUTSIDE = 4;
localparam int RC_INSTALLED = 5;
localparam int RC_QUEUED = 6;
localparam int RC_NO_SPARE = 7;
localparam int RC_FULL = 8;
localparam int RC_DEC_FAULT = 9;

// steps of the repair unit, taken in cycle order once no earlier one can still come
localparam int OP_CLEAR = 0;
localparam int OP_RETIRE = 1;
localparam int OP_REQ = 2;
localparam int OP_HANDOFF = 3;
localparam int OP_MAP = 4;
localparam int OP_OPEN = 5;
localparam int OP_CLOSE = 6;
localparam int OP_DROP = 7;
localparam int OP_HARD = 8;
localparam int OP_CMD = 9;

// order of the steps of one cycle: register clears, the retirement, the check, the hand-off, the
// register copy of the entries, the hard faults and command that meet the holders, the pick, and
// the reads
localparam int RK_CLEAR = 0;
localparam int RK_RETIRE = 1;
localparam int RK_REQ = 2;
localparam int RK_HANDOFF = 20;
localparam int RK_MAP = 21;
localparam int RK_ARRIVE = 24;
localparam int RK_HOLD = 25;
localparam int RK_OPEN = 30;
localparam int RK_CLOSE = 31;

// remap entries as they stand in the banks, and their copy as the registers show it
bit mp_valid[32][SR_SPARES];
int mp_row[32][SR_SPARES];
bit mp_par[32][SR_SPARES];
int mp_n[32];
bit rv_valid[32][SR_SPARES];
int rv_row[32][SR_SPARES];
bit rv_par[32][SR_SPARES];
bit rv_bad;

// content of each spare that serves no row, and the word each spare serves (-1 for none)
st_t sp_img[32][SR_SPARES];
longint sp_word[32][SR_SPARES];

// stuck macro bits of each word (logical bit, stuck value); they outlive a reset
typedef struct packed {
  int pos;
  bit v;
} sr_stuck_t;

sr_stuck_t stk[longint][$];

// words whose macro copy the model no longer knows, after an address fault on a remapped row
bit mstale[longint];

// Word states before each change that the B counts do not order (an install, an upset of the
// remap entry, a patrol write-back), for reads accepted at the bank before it, with whether a
// spare served them. Each word keeps its changes oldest first, by snapshot number.
longint sb_ids[longint][$];
longint sb_cyc[longint];
st_t sb_sts[longint][$];
bit sb_spare[longint];
longint sb_seq;

// cycle in which each port write reached its bank (a partial write's by its B at the latest)
longint wr_bank[int];

// the record of spares
bit rc_used[32][SR_SPARES];
bit rc_inst[32][SR_SPARES];
int rc_row[32][SR_SPARES];

typedef struct {
  int     bank;
  int     row;
  int     spare;
  bit     trig;
  longint acc;
  longint cmd;
  longint wid;
} sr_pend_t;

sr_pend_t sr_pend[$];
bit sr_fl_v;
sr_pend_t sr_fl;

// results: every {REPAIR_RESULT, REPAIR_ADDR} pair the registers may hold
logic [63:0] rs_pairs[$];
int rs_dropped;
bit st6;

// commands whose result is not yet recorded
typedef struct {
  longint id;
  longint tc;
} sr_cmd_t;

sr_cmd_t sr_cmds[$];
longint sr_cmd_seq;

// holders of the lanes and of the command, as they stand in the cycle being stepped
bit hl_v[SR_LANES];
logic [31:0] hl_fold[SR_LANES];
bit hl_mark[SR_LANES];
longint hl_wid[SR_LANES];
bit ch_v;
logic [31:0] ch_val;
longint ch_id;
longint ch_wid;
int rr_last;

// hard faults and the command that meet the holders in the cycle being stepped
bit ar_v[SR_LANES];
logic [31:0] ar_fold[SR_LANES];
bit ar_mark[SR_LANES];
bit ac_v;
logic [31:0] ac_val;
longint ac_id;

// requests picked and not yet checked, and the retirement that a check of its cycle does not see
int sr_pipe;
longint rt_cyc;
int rt_bank;
int rt_row;

// words served by a spare from a cycle on; an upset's change is known only to a cycle or two
typedef struct {
  longint c;
  bit     v;
  bit     exact;
} sr_serve_t;

sr_serve_t sv_hist[longint][$];

// repair work of each bank: a request from the cycle it is held through its check or retirement
typedef struct {
  int     bank;
  longint from;
  longint upto;
  bit     open;
} sr_work_t;

sr_work_t sr_work[longint];
longint sr_work_seq;

// AUTO and the injection lock over time, from the cycle each value holds
longint au_cyc[$];
bit au_val[$];
longint lk_cyc[$];
bit lk_val[$];

typedef struct {
  longint      cyc;
  int          rank;
  longint      seq;
  int          kind;
  int          src;
  logic [31:0] value;
  int          bank;
  int          row;
  int          spare;
  logic [3:0]  codes;
  bit          exact;
  bit          mark;
  bit          mark_amb;
  longint      id;
  longint      wid;
} sr_op_t;

sr_op_t sr_ops[$];
longint sr_seq;
longint sr_done;

// register reads checked once every step of their window is taken
typedef struct {
  logic [11:0] addr;
  logic [31:0] got;
  longint      t;
} sr_rd_t;

sr_rd_t sr_rds[longint];
logic [31:0] sr_allow[longint][$];
longint sr_open[$];
longint sr_rd_seq;

longint sr_flip_cyc;
bit sr_lost;
string sr_why;
int sr_given_up;
int sr_reqs;
int sr_accepted;
int sr_refused;
int sr_merged;
int sr_drops;
int sr_picks;
int sr_hold_merged;
// hard faults merged into a request in the cycle of its pick
int sr_pick_merged;
int sr_hold_drops;
// hard faults of each lane that met a full holder, merged or dropped
int sr_hold_full[8];
int sr_installs;
int sr_reads_checked;
int sr_reads_skipped;
int sr_marks_skipped;
bit sr_nomon_told;
// set by a test that checks its repairs itself where the bank-access monitor is missing
bit sr_blind;

// bank accesses of the words a test watches, command access cycles and hard faults, which tests
// take to place requests in given cycles
typedef struct {
  longint c;
  int     src;
  bit     we;
  bit     rep;
} sr_seen_t;

typedef struct {
  longint      t;
  int          lane;
  logic [31:0] fold;
  bit          mark;
} sr_hf_t;

bit sr_watched[longint];
sr_seen_t sr_seen[longint][$];
longint sr_cmd_log[$];
sr_hf_t sr_hf_log[$];
// every pick: its cycle, its lane (LANES for the command) and its fold address
sr_hf_t sr_pick_log[$];

class sk_model_repair_core;

  function automatic void sr_reset();
    for (int b = 0; b < 32; b++) begin
      mp_n[b] = 0;
      for (int s = 0; s < SR_SPARES; s++) begin
        mp_valid[b][s] = 0;
        mp_row[b][s] = 0;
        mp_par[b][s] = 0;
        rv_valid[b][s] = 0;
        rv_row[b][s] = 0;
        rv_par[b][s] = 0;
        rc_used[b][s] = 0;
        rc_inst[b][s] = 0;
        rc_row[b][s] = 0;
        sp_word[b][s] = -1;
        // the first fill writes poison of fold {0, bank} into every spare
        sp_img[b][s] = '0;
        sp_img[b][s].poison = 1'b1;
        sp_img[b][s].fsrc = M_FOLD_W'(b);
      end
    end
    rv_bad = 0;
    mstale.delete();
    wr_bank.delete();
    sb_ids.delete();
    sb_cyc.delete();
    sb_sts.delete();
    sb_spare.delete();
    so_rd.delete();
    sr_pend.delete();
    sr_fl_v = 0;
    rs_pairs.delete();
    rs_pairs.push_back('0);
    rs_dropped = 0;
    st6 = 0;
    sr_cmds.delete();
    for (int l = 0; l < SR_LANES; l++) begin
      hl_v[l] = 0;
      ar_v[l] = 0;
    end
    ch_v = 0;
    ac_v = 0;
    // the last lane counts as picked last after reset
    rr_last = SR_LANES - 1;
    sr_pipe = 0;
    rt_cyc = -1;
    sv_hist.delete();
    sr_work.delete();
    au_cyc.delete();
    au_val.delete();
    lk_cyc.delete();
    lk_val.delete();
    au_cyc.push_back(cycle);
    au_val.push_back(0);
    lk_cyc.push_back(cycle);
    lk_val.push_back(0);
    sr_ops.delete();
    sr_done = longint'(cycle) - 8;
    sr_rds.delete();
    sr_allow.delete();
    sr_open.delete();
    sr_flip_cyc = -1000;
    sr_lost = sr_blind;
    pp_reset();  // patrol hook
  endfunction

  // ---------------------------------------------------------------------------------------------
  // lookup and the two copies of a remapped row
  function automatic int sr_spare_of(input longint w);
    int b;
    int r;
    b = bank_of(w);
    if (mp_n[b] == 0) return -1;
    r = row_of(w);
    for (int s = 0; s < SPARE_ROWS; s++) if (mp_valid[b][s] && mp_row[b][s] == r) return s;
    return -1;
  endfunction

  // word w is served by a spare, or no longer, for reads accepted at its bank from cycle c
  function automatic void sr_serve_note(input longint w, input longint c, input bit v, input bit exact);
    sr_serve_t e;
    e.c = c;
    e.v = v;
    e.exact = exact;
    sv_hist[w].push_back(e);
    if (sv_hist[w].size() > 16) void'(sv_hist[w].pop_front());
  endfunction

  // the served-by-spare mark of a read of w accepted at its bank in cycle a; amb when an upset
  // changed the entry within two cycles of it
  function automatic bit sr_served(input longint w, input longint a, output bit amb);
    bit v;
    amb = 0;
    v = 0;
    if (!sv_hist.exists(w)) return 0;
    foreach (sv_hist[w][i]) begin
      if (sv_hist[w][i].c <= a) v = sv_hist[w][i].v;
      if (!sv_hist[w][i].exact && sv_hist[w][i].c >= a - 2 && sv_hist[w][i].c <= a + 2) amb = 1;
    end
    return v;
  endfunction

  function automatic bit sr_par(input bit v, input int row);
    return v ^ (^ROW_W'(row));
  endfunction

  function automatic void sr_count(input int b);
    mp_n[b] = 0;
    for (int s = 0; s < SPARE_ROWS; s++) mp_n[b] += mp_valid[b][s];
  endfunction

  function automatic bit sr_map_bad();
    for (int b = 0; b < BANKS; b++)
    for (int s = 0; s < SPARE_ROWS; s++) if (mp_par[b][s] != sr_par(mp_valid[b][s], mp_row[b][s])) return 1;
    return 0;
  endfunction

  // stuck bits hold their value in the macro row after every write
  function automatic st_t sr_stick(input st_t s, input longint w);
    logic [M_STORED_W-1:0] word;
    if (!stk.exists(w)) return s;
    if (sr_spare_of(w) >= 0) begin
      word = gf_encode(s.mval, s.mfsrc) ^ (s.mpoison ? poison_pat() : '0) ^ s.mflips;
      for (int k = 0; k < stk[w].size(); k++)
      if (word[stk[w][k].pos] != stk[w][k].v) s.mflips[stk[w][k].pos] ^= 1'b1;
    end else begin
      word = gf_encode(s.val, s.fsrc) ^ (s.poison ? poison_pat() : '0) ^ s.flips;
      for (int k = 0; k < stk[w].size(); k++)
      if (word[stk[w][k].pos] != stk[w][k].v) s.flips[stk[w][k].pos] ^= 1'b1;
    end
    return s;
  endfunction

  // a state after a write of its word: a remapped row's macro copy takes the same word
  function automatic st_t sr_sync(input st_t s, input longint w, input bit keep_x = 0);
    if (!keep_x) s.xdec = 1'b0;
    if (sr_spare_of(w) >= 0) begin
      s.mval    = s.val;
      s.mpoison = s.poison;
      s.mflips  = s.flips;
      s.mfsrc   = s.fsrc;
    end else begin
      s.mval    = '0;
      s.mpoison = 1'b0;
      s.mflips  = '0;
      s.mfsrc   = '0;
    end
    return sr_stick(s, w);
  endfunction

  // the macro row of a state as the fields reads see
  function automatic st_t sr_macro_view(input st_t s, input longint w);
    st_t v;
    if (sr_spare_of(w) < 0) return s;
    if (mstale.exists(w)) make_uncertain("the macro row of a remapped word after an address fault");
    v = s;
    v.val = s.mval;
    v.poison = s.mpoison;
    v.flips = s.mflips;
    v.fsrc = s.mfsrc;
    v.xdec = 1'b0;
    return v;
  endfunction

  // the spare image of a state in the fields of a spare's content
  function automatic st_t sr_image(input st_t s);
    st_t v;
    v = '0;
    v.val = s.val;
    v.poison = s.poison;
    v.flips = s.flips;
    v.fsrc = s.fsrc;
    return v;
  endfunction

  // the first change of w after a read accepted at the bank in cycle acc, -1 for none
  function automatic longint sr_snap_of(input longint w, input longint acc);
    if (!sb_ids.exists(w) || acc < 0) return -1;
    foreach (sb_ids[w][i]) if (acc < sb_cyc[sb_ids[w][i]]) return sb_ids[w][i];
    return -1;
  endfunction

  // states a port read accepted at the bank in cycle acc saw
  function automatic void sr_read_states(input longint w, input longint acc, output st_t seen[$]);
    longint id;
    seen.delete();
    id = sr_snap_of(w, acc);
    if (id >= 0) begin
      for (int i = 0; i < sb_sts[id].size(); i++) seen.push_back(sb_sts[id][i]);
    end else begin
      for (int i = 0; i < sts[w].size(); i++) seen.push_back(sts[w][i]);
    end
  endfunction

  // the read of w accepted in cycle acc went to its spare
  function automatic bit sr_read_spare(input longint w, input longint acc);
    longint id;
    id = sr_snap_of(w, acc);
    if (id >= 0) return sb_spare[id];
    return sr_spare_of(w) >= 0;
  endfunction

  // the states before a change are kept while a read accepted before it is out
  function automatic void sr_read_done(input longint w);
    if (!sb_ids.exists(w)) return;
    while (sb_ids[w].size() != 0) begin
      longint id;
      bit     out;
      id  = sb_ids[w][0];
      out = 0;
      for (int p = 0; p < PORTS; p++)
      for (int j = 0; j < inj_ra[p].size(); j++)
      if (inj_ra[p][j].word == w && inj_ra[p][j].acc >= 0 && inj_ra[p][j].acc < sb_cyc[id]) out = 1;
      if (out) return;
      void'(sb_ids[w].pop_front());
      sb_cyc.delete(id);
      sb_sts.delete(id);
      sb_spare.delete(id);
    end
    sb_ids.delete(w);
    // pruning passed the word over while it was held
    gc_sweep = 1;
  endfunction

  function automatic bit sr_gc_held(input longint w);
    sr_read_done(w);
    return sb_ids.exists(w);
  endfunction

  // w changes in cycle c; reads accepted before it keep the states it had
  function automatic void sr_snap(input longint w, input longint c, input bit spare);
    longint id;
    touch(w);
    id = sb_seq++;
    sb_cyc[id] = c;
    sb_sts[id] = sts[w];
    sb_spare[id] = spare;
    sb_ids[w].push_back(id);
    sr_read_done(w);
  endfunction

  // an address fault on a write of a remapped row: its macro copy went to the victim
  function automatic void sr_macro_lost(input longint w, input longint ai, input int p);
    mstale[w] = 1;
  endfunction

  // a word written into a macro row by an address fault
  function automatic void sr_macro_store(input longint v, input logic [DATA_W-1:0] d,
                                         input logic [M_FOLD_W-1:0] f);
    st_t s;
    s = sts[v][0];
    if (sr_spare_of(v) >= 0) begin
      s.mval = d;
      s.mflips = '0;
      s.mpoison = 1'b0;
      s.mfsrc = f;
    end else begin
      s.val = d;
      s.flips = '0;
      s.poison = 1'b0;
      s.fsrc = f;
      s.xdec = 1'b0;
    end
    sts[v][0] = sr_stick(s, v);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // testbench hooks: stuck bits, spare backdoor, remap entry upsets
  function automatic void sr_stick_bit(input longint w, input int pos, input bit v);
    sr_stuck_t e;
    touch(w);
    if (!word_quiet(w)) `SK_ERR(("model: stuck bit planted in word 0x%0h with writes in flight", w));
    if (stk.exists(w))
      for (int k = stk[w].size() - 1; k >= 0; k--) if (stk[w][k].pos == pos) stk[w].delete(k);
    e.pos = pos;
    e.v = v;
    stk[w].push_back(e);
    for (int i = 0; i < sts[w].size(); i++) sts[w][i] = sr_stick(sts[w][i], w);
    if (scrub_live) expand(w);
  endfunction

  // the bit keeps the value it was stuck at until the next write
  function automatic void sr_unstick(input longint w, input int pos);
    if (!stk.exists(w)) return;
    for (int k = stk[w].size() - 1; k >= 0; k--) if (pos < 0 || stk[w][k].pos == pos) stk[w].delete(k);
    if (stk[w].size() == 0) stk.delete(w);
  endfunction

  // reads of w accepted before cycle c and still out are checked against the states before it
  function automatic void sr_hold_before(input longint w, input longint c, input bit spare);
    sr_snap(w, c, spare);
  endfunction

  // word w stops reading spare s: the spare keeps what it holds, reads go to the macro row
  function automatic void sr_unserve(input longint w, input int s);
    int b;
    b = bank_of(w);
    touch(w);
    if (sts[w].size() != 1) make_uncertain("a remap entry changed under a word of several possible states");
    sp_img[b][s] = sr_image(sts[w][0]);
    sp_word[b][s] = -1;
  endfunction

  // a remap entry changed by a testbench upset; words whose serving spare changed take the new one
  function automatic void sr_map_flip(input int b, input int s, input int field);
    longint ws[$];
    int     old_s[$];
    int     new_s[$];
    if (mp_valid[b][s]) ws.push_back(word_at(b, mp_row[b][s]));
    if (field < 0) mp_valid[b][s] = !mp_valid[b][s];
    else mp_row[b][s] = mp_row[b][s] ^ (1 << field);
    if (mp_valid[b][s]) begin
      longint w;
      bit dup;
      w = word_at(b, mp_row[b][s]);
      dup = 0;
      foreach (ws[i]) if (ws[i] == w) dup = 1;
      if (!dup) ws.push_back(w);
    end
    // serving spares before the change, from the word's own record
    foreach (ws[i]) begin
      int o;
      o = -1;
      for (int k = 0; k < SPARE_ROWS; k++) if (sp_word[b][k] == ws[i]) o = k;
      old_s.push_back(o);
    end
    sr_count(b);
    foreach (ws[i]) new_s.push_back(sr_spare_of(ws[i]));
    foreach (ws[i]) if ((new_s[i] >= 0) != (old_s[i] >= 0)) sr_serve_note(ws[i], cycle, new_s[i] >= 0, 0);
    // the spares that lose their row keep its word, and reads already accepted keep what they saw
    foreach (ws[i]) if (old_s[i] >= 0 && new_s[i] != old_s[i]) sr_unserve(ws[i], old_s[i]);
    foreach (ws[i]) if (new_s[i] != old_s[i]) sr_hold_before(ws[i], cycle, old_s[i] >= 0);
    foreach (ws[i]) begin
      longint w;
      w = ws[i];
      if (new_s[i] == old_s[i]) continue;
      touch(w);
      for (int k = 0; k < sts[w].size(); k++) begin
        st_t st;
        st_t m;
        st = sts[w][k];
        m  = st;
        if (old_s[i] >= 0) begin
          if (mstale.exists(w)) make_uncertain("a remap entry lost on a row whose macro copy went astray");
          m.val = st.mval;
          m.poison = st.mpoison;
          m.flips = st.mflips;
          m.fsrc = st.mfsrc;
        end
        if (new_s[i] >= 0) begin
          st_t c;
          c = sp_img[b][new_s[i]];
          st.val = c.val;
          st.poison = c.poison;
          st.flips = c.flips;
          st.fsrc = c.fsrc;
          st.xdec = 1'b1;
          st.mval = m.val;
          st.mpoison = m.poison;
          st.mflips = m.flips;
          st.mfsrc = m.fsrc;
        end else begin
          st.val = m.val;
          st.poison = m.poison;
          st.flips = m.flips;
          st.fsrc = m.fsrc;
          st.xdec = 1'b0;
          st.mval = '0;
          st.mpoison = 1'b0;
          st.mflips = '0;
          st.mfsrc = '0;
        end
        sts[w][k] = st;
      end
      if (new_s[i] >= 0) sp_word[b][new_s[i]] = w;
      dirty[w] = 1;
      gc_sweep = 1;
      expand(w);
      gc(w);
    end
    // REMAP_PARITY and alarm_cfg follow within 3 cycles
    if (sr_map_bad()) begin
      if (!status[3] && !status[7]) tb.u_safety.expect_by(3, cycle + 3, "a remap entry's parity");
      status[7] = 1'b1;
    end
    sr_flip_cyc = cycle;
    sr_push_map(cycle, b, s);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // the repair's accesses at the bank, from the crossbar monitor
  function automatic void sr_access(input longint w, input longint c, input bit we, input int s);
    if (!we) begin
      if (so_rd.exists(w)) `SK_ERR(("model: a second repair copy read of word 0x%0h before its install", w));
      so_rd[w] = c;
      return;
    end
    sr_install(w, c, s);
  endfunction

  // the install write: the spare and the macro row take the word as the copy read decoded it
  function automatic void sr_install(input longint w, input longint c, input int s);
    int          b;
    int          r;
    longint      rd;
    st_t         pre    [$];
    st_t         nxt    [$];
    bit          have   [string];
    logic [ 3:0] codes;
    bit          first;
    bit          ev_on;
    bit          ev_diff;
    ev_t         ev;
    longint      ousted;
    b = bank_of(w);
    r = row_of(w);
    touch(w);
    rd = -1;
    if (so_rd.exists(w)) begin
      rd = so_rd[w];
      so_rd.delete(w);
    end else `SK_ERR(("model: repair install at bank %0d row %0d with no copy read seen", b, r));
    if (s >= SPARE_ROWS) begin
      `SK_ERR(("model: repair install at bank %0d row %0d into spare %0d of %0d", b, r, s, SPARE_ROWS));
      return;
    end
    sr_partials_after(w);
    sr_snap(w, c, sr_spare_of(w) >= 0);
    pre = sts[w];
    if (rd >= 0) sr_copy_filter(w, rd, pre);
    ousted = -1;
    if (sp_word[b][s] >= 0 && sp_word[b][s] != w) begin
      ousted = sp_word[b][s];
      sr_unserve(ousted, s);
    end
    mp_valid[b][s] = 1;
    mp_row[b][s] = r;
    mp_par[b][s] = sr_par(1, r);
    sr_count(b);
    if (sr_spare_of(w) != s) make_uncertain("a repair installed in a spare that a lower entry shadows");
    sp_word[b][s] = w;
    // the lock keeps reads of the word out around the install, so the mark is exact
    sr_serve_note(w, c + 1, 1, 1);
    if (ousted >= 0) sr_serve_note(ousted, c + 1, sr_spare_of(ousted) >= 0, 0);
    codes = 0;
    first = 1;
    ev_on = 0;
    ev_diff = 0;
    ev = '0;
    foreach (pre[i]) begin
      st_t        v;
      st_t        ns;
      st_t        alt;
      logic [4:0] om;
      bit         has;
      ev_t        e;
      v  = pre[i];
      om = classify(v, w);
      has = (om != 5'b00001);
      e = has ? make_event(v, w, PORTS, om) : '0;
      if (first) begin
        ev_on = has;
        ev = e;
        first = 0;
      end else if (has != ev_on || e != ev) ev_diff = 1;
      ns = v;
      ns.xdec = 1'b0;
      alt = v;
      if (om == 5'b00001) codes[1] = 1'b1;
      else if (om == 5'b00010) begin
        ns.flips = '0;
        ns.fsrc = fold_of(w);
        codes[2] = 1'b1;
      end else begin
        if (om == OM_ANY) begin
          make_uncertain("a repair copy of a word of unpredictable outcome");
          codes[1] = 1'b1;
          codes[2] = 1'b1;
          alt.xdec = 1'b0;
          alt = sr_sync(alt, w);
          if (!have.exists($sformatf("%h", alt))) begin
            have[$sformatf("%h", alt)] = 1;
            nxt.push_back(alt);
          end
        end
        ns.val = v.val ^ v.flips[DATA_W-1:0];
        ns.poison = 1'b1;
        ns.flips = '0;
        ns.fsrc = fold_of(w);
        codes[3] = 1'b1;
      end
      ns = sr_sync(ns, w);
      if (!have.exists($sformatf("%h", ns))) begin
        have[$sformatf("%h", ns)] = 1;
        nxt.push_back(ns);
      end
    end
    sts[w] = nxt;
    dirty[w] = 1;
    gc_sweep = 1;
    expand(w);
    // the patrol's events are applied when it is settled, to the word as it then stands, which
    // misses a visit of the macro row before the repair; a placed patrol took them at its reads
    if (scrub_live && !pp_placed())
      foreach (pre[i])
      if (classify(pre[i], w) != 5'b00001)
        make_uncertain("a repair of a word with an error while the patrol runs");
    // the copy read is counted and captured with the engine as source, and the install write
    // sets the rewritten flag
    if (ev_diff) begin
      if ($test$plusargs("TRACE_REPAIR"))
        foreach (pre[i]) $display("repair trace %0d: copy of word 0x%0h state %0d pre %0d,%0d,%0d,%0d poison %0d flips %h", cycle, w, i, pre[i].pre[0], pre[i].pre[1], pre[i].pre[2], pre[i].pre[3], pre[i].poison, pre[i].flips);
      make_uncertain("a repair copy read of a word of several possible states");
      el_mark(fold_of(w), "a repair copy read of a word of several possible states");
    end else if (ev_on) begin
      el_exact = (rd >= 0) ? rd + EL_EVENT_LAG : -1;
      el_norep = 1;
      event_in(ev, ((rd >= 0) ? rd + EL_EVENT_LAG : c) + 4);
      el_norep = 0;
      el_exact = -1;
    end
    el_exact = c;
    el_written(w);
    el_exact = -1;
    begin
      sr_op_t o;
      o = '{default: 0};
      o.kind = OP_RETIRE;
      o.cyc = c + 1;
      o.rank = RK_RETIRE;
      o.bank = b;
      o.row = r;
      o.spare = s;
      o.codes = codes;
      sr_push(o);
    end
    sr_push_map(c + 1, b, s);
    sr_installs++;
    gc(w);
    if ($test$plusargs("TRACE_REPAIR")) $display("repair trace %0d: install word 0x%0h spare %0d copy read %0d codes %b, %0d states", cycle, w, s, rd, codes, nxt.size());
  endfunction

  // Partial writes of w in flight whose read-modify-write has not yet read the word meet the
  // repaired word, so their read's event is found again from the states after the install. The
  // engine's reads of the word seen so far belong to the oldest of them, in AW order.
  function automatic void sr_partials_after(input longint w);
    int n;
    int reads;
    int ids[$];
    if (!rmw_inflight.exists(w) || rmw_inflight[w] <= 0) return;
    if (rmw_bad.exists(w)) begin
      make_uncertain("a repair among partial writes whose reads the model cannot place");
      el_mark(fold_of(w), "a repair among partial writes whose reads the model cannot place");
      return;
    end
    reads = 0;
    if (rmw_obs.exists(w)) for (int j = 0; j < rmw_obs[w].size(); j++) if (!rmw_obs[w][j].we) reads++;
    for (int q = 0; q < PORTS; q++) begin
      longint key;
      key = key_of(w, q);
      if (!pw.exists(key)) continue;
      for (int i = 0; i < pw[key].size(); i++) if (wrs[pw[key][i]].partial) ids.push_back(pw[key][i]);
    end
    n = rmw_inflight[w];
    for (int i = ids.size() - n + reads; i < ids.size(); i++) begin
      wr_t x;
      if (i < 0) continue;
      x = wrs[ids[i]];
      x.ev_set = 1'b0;
      x.ev_multi = 1'b0;
      wrs[ids[i]] = x;
    end
  endfunction

  function automatic void sr_write_banked(input int id, input longint c);
    if (!wr_bank.exists(id)) wr_bank[id] = c;
  endfunction

  // The copy read in cycle rd saw every write of the word accepted at its bank before it and no
  // later one, since the lock keeps the others out until the install. A port's writes reach the
  // bank in AW order, so the states it leaves have a known count of each port's writes applied.
  // Partial writes whose engine accesses the model cannot place leave the states as they are.
  function automatic void sr_copy_filter(input longint w, input longint rd, ref st_t pre[$]);
    longint want[4];
    bit     some;
    bit     placed;
    st_t    keep[$];
    int     wrote;
    int     seen;
    // the engine's accesses of partial writes are placed without the patrol's, or with a patrol
    // whose write-backs the model tells apart
    placed = (!scrub_live || pp_placed()) && !rmw_bad.exists(w);
    wrote = 0;
    if (placed && rmw_obs.exists(w))
      for (int j = 0; j < rmw_obs[w].size(); j++) if (rmw_obs[w][j].we && rmw_obs[w][j].c < rd) wrote++;
    some = 0;
    for (int q = 0; q < PORTS; q++) begin
      longint key;
      key = key_of(w, q);
      want[q] = -1;
      if (!pw.exists(key) || pw[key].size() == 0) continue;
      want[q] = pbase[key];
      seen = 0;
      for (int i = 0; i < pw[key].size(); i++) begin
        int id;
        bit in;
        id = pw[key][i];
        if (wrs[id].partial) begin
          // a partial write whose B came wrote before the lock
          in = wr_bank.exists(id);
          if (!in && !placed) begin
            want[q] = -1;
            break;
          end
          if (!in && seen < wrote) begin
            in = 1;
            seen++;
          end
        end else in = wr_bank.exists(id) && wr_bank[id] < rd;
        if ($test$plusargs("TRACE_REPAIR")) $display("repair trace %0d: copy of word 0x%0h at %0d, port %0d write %0d partial %0d banked %0d in %0d", cycle, w, rd, q, id, wrs[id].partial, wr_bank.exists(id) ? wr_bank[id] : -1, in);
        if (!in) break;
        want[q]++;
      end
      if (want[q] >= 0) some = 1;
    end
    if (!some) return;
    foreach (pre[i]) begin
      bit ok;
      ok = 1;
      for (int q = 0; q < PORTS; q++) if (want[q] >= 0 && pre[i].pre[q] != want[q]) ok = 0;
      if (ok) keep.push_back(pre[i]);
    end
    if (keep.size() != 0) pre = keep;
  endfunction

  // the hand-off to the engine, from the engine's monitor
  function automatic void sr_handoff(input longint c, input longint word, input int b, input int s);
    sr_op_t o;
    o = '{default: 0};
    o.kind = OP_HANDOFF;
    o.cyc = c;
    o.rank = RK_HANDOFF;
    o.bank = b;
    o.row = int'(word >> BANK_W);
    o.spare = s;
    // the banks that serve requests, where the test knows them
    o.exact = bank_run_known;
    o.value = bank_run_expect;
    sr_push(o);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // steps of the repair unit in cycle order
  function automatic void sr_push(input sr_op_t o);
    int i;
    if (o.cyc <= sr_done) begin
      `SK_ERR(("model: repair step of kind %0d for cycle %0d booked after cycle %0d was taken",
               o.kind, o.cyc, sr_done));
      o.cyc = sr_done + 1;
    end
    o.seq = sr_seq++;
    i = sr_ops.size();
    while (i > 0 && (sr_ops[i-1].cyc > o.cyc || (sr_ops[i-1].cyc == o.cyc && sr_ops[i-1].rank > o.rank))) i--;
    sr_ops.insert(i, o);
  endfunction

  function automatic void sr_push_map(input longint c, input int b, input int s);
    sr_op_t o;
    o = '{default: 0};
    o.kind = OP_MAP;
    o.cyc = c;
    o.rank = RK_MAP;
    o.bank = b;
    o.spare = s;
    o.value = {mp_valid[b][s], mp_par[b][s], 30'(mp_row[b][s])};
    sr_push(o);
  endfunction

  // A hard fault counted in D + 3 meets its holder in that cycle, so no hard fault of a cycle up
  // to D + 2 can still come once every event up to D - 1 is taken. A command meets its holder in
  // its access cycle. The last cycles stay open for the windows of register reads.
  function automatic void sr_step();
    longint h;
    longint safe;
    h = el_horizon();
    safe = (h - 1) / 2 + 2;
    if (safe > longint'(cycle) - 8) safe = longint'(cycle) - 8;
    sr_take(safe);
  endfunction

  // steps cycle by cycle, the holders' step after the arrivals of the cycle
  function automatic void sr_take(input longint safe);
    for (longint c = sr_done + 1; c <= safe; c++) begin
      bit stepped;
      stepped = 0;
      sr_done = c - 1;
      while (sr_ops.size() != 0 && sr_ops[0].cyc <= c) begin
        sr_op_t o;
        if (!stepped && sr_ops[0].rank > RK_HOLD) begin
          sr_hold_step(c);
          stepped = 1;
        end
        o = sr_ops.pop_front();
        sr_do(o);
      end
      if (!stepped) sr_hold_step(c);
      sr_done = c;
    end
  endfunction

  function automatic bit sr_holding();
    if (ch_v || ac_v || sr_pipe != 0) return 1;
    for (int l = 0; l < SR_LANES; l++) if (hl_v[l] || ar_v[l]) return 1;
    return 0;
  endfunction

  function automatic void sr_flush();
    longint last;
    last = sr_done;
    foreach (sr_ops[i]) if (sr_ops[i].cyc > last) last = sr_ops[i].cyc;
    sr_take(last);
    for (int n = 0; n < 4 * SR_LANES + 8 && (sr_holding() || sr_ops.size() != 0); n++) begin
      last = sr_done + 1;
      foreach (sr_ops[i]) if (sr_ops[i].cyc > last) last = sr_ops[i].cyc;
      sr_take(last);
    end
  endfunction

  function automatic void sr_do(input sr_op_t o);
    case (o.kind)
      OP_CLEAR: begin
        if (o.value[0]) begin
          st6 = 0;
          status[6] = 1'b0;
        end
        if (o.value[1]) rs_dropped = 0;
        if (o.value[2]) rv_bad = sr_rv_bad();
      end
      OP_RETIRE: sr_retire(o);
      OP_DROP: if (rs_dropped < 16'hffff) rs_dropped++;
      OP_REQ: sr_check(o);
      OP_HANDOFF: sr_take_handoff(o);
      OP_HARD: sr_arrive(o);
      OP_CMD: begin
        if (ac_v) `SK_ERR(("model: two repair commands in access cycle %0d", o.cyc));
        ac_v = 1;
        ac_val = o.value;
        ac_id = o.id;
      end
      OP_MAP: begin
        rv_valid[o.bank][o.spare] = o.value[31];
        rv_par[o.bank][o.spare] = o.value[30];
        rv_row[o.bank][o.spare] = int'(o.value[29:0]);
        if (sr_rv_bad()) rv_bad = 1;
      end
      OP_OPEN: begin
        sr_open.push_back(o.id);
        sr_add_values(o.id);
        return;
      end
      OP_CLOSE: begin
        sr_close(o.id);
        return;
      end
      default: ;
    endcase
    foreach (sr_open[i]) sr_add_values(sr_open[i]);
  endfunction

  function automatic bit sr_rv_bad();
    for (int b = 0; b < BANKS; b++)
    for (int s = 0; s < SPARE_ROWS; s++) if (rv_par[b][s] != sr_par(rv_valid[b][s], rv_row[b][s])) return 1;
    return 0;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // requests
  function automatic void sr_give_up(input string why);
    if (!sr_lost) $display("model: repair state no longer predicted from cycle %0d: %s", cycle, why);
    if (!sr_lost) sr_why = why;
    sr_lost = 1;
    sr_given_up++;
  endfunction

  function automatic bit sr_gate_at(input longint y);
    bit a;
    bit u;
    a = 0;
    u = 0;
    foreach (au_cyc[i]) if (au_cyc[i] <= y) a = au_val[i];
    foreach (lk_cyc[i]) if (lk_cyc[i] <= y) u = lk_val[i];
    return a && !u;
  endfunction

  // AUTO or the lock changed near cycle y, so a request of y may have been taken either way
  function automatic bit sr_gate_amb(input longint y);
    return sr_gate_at(y - 2) != sr_gate_at(y + 2) || sr_gate_at(y - 2) != sr_gate_at(y);
  endfunction

  function automatic bit sr_gate_now();
    return r_repair_auto && !inj_unlocked;
  endfunction

  function automatic void sr_gate_note();
    if (scrub_live && !pp_placed() && sr_gate_now()) sr_give_up("the patrol runs with automatic repair on");
  endfunction

  function automatic void sr_auto_written();
    au_cyc.push_back(cycle + 1);
    au_val.push_back(r_repair_auto);
    if (au_cyc.size() > 16) begin
      void'(au_cyc.pop_front());
      void'(au_val.pop_front());
    end
    sr_gate_note();
  endfunction

  function automatic void sr_lock_note();
    if (lk_val.size() != 0 && lk_val[lk_val.size()-1] == inj_unlocked) return;
    lk_cyc.push_back(cycle + 1);
    lk_val.push_back(inj_unlocked);
    if (lk_cyc.size() > 16) begin
      void'(lk_cyc.pop_front());
      void'(lk_val.pop_front());
    end
    sr_gate_note();
  endfunction

  // A hard fault of the repeat list, counted in D + 3, meets its lane's holder in that cycle. Its
  // read was accepted at the bank EL_EVENT_LAG cycles before D, which gives its mark.
  function automatic void sr_hard(input el_item_t it);
    sr_op_t o;
    longint a;
    longint w;
    if (it.noreq) return;
    o = '{default: 0};
    o.kind = OP_HARD;
    o.cyc = (it.key - 1) / 2 + 3;
    o.rank = RK_ARRIVE;
    o.src = it.e.source & 7;
    o.value = 32'(it.e.fold);
    o.exact = (it.lo == it.key);
    a = (it.key - 1) / 2 - EL_EVENT_LAG;
    w = word_at(int'(it.e.fold) & (BANKS - 1), int'(it.e.fold >> BANK_W));
    o.mark = sr_served(w, a, o.mark_amb);
    sr_push(o);
    if ($test$plusargs("TRACE_REPAIR")) $display("repair trace %0d: hard fault fold 0x%0h source %0d key %0d lo %0d mark %0d", cycle, it.e.fold, it.e.source, it.key, it.lo, o.mark);
  endfunction

  // an event whose hard-fault check the model gave up may have made a request
  function automatic void sr_event_given_up(input el_item_t it);
    longint y;
    if (it.noreq) return;
    y = (it.key - 1) / 2 + 3;
    if (sr_gate_at(y) || sr_gate_amb(y) || sr_gate_now())
      sr_give_up("an event whose hard-fault check was given up while automatic repair was on");
  endfunction

  // a hard fault in its cycle, with AUTO and the injection lock of that cycle
  function automatic void sr_arrive(input sr_op_t o);
    int l;
    if (sr_gate_amb(o.cyc)) begin
      sr_give_up("AUTO or the injection lock changed as a hard fault came");
      return;
    end
    if (!sr_gate_at(o.cyc)) return;
    if (!o.exact) begin
      sr_give_up("an automatic request from an event of unknown cycle");
      return;
    end
    if (o.mark_amb) begin
      sr_give_up("a hard fault of a read near an upset of its remap entry");
      return;
    end
    l = o.src;
    if (l >= SR_LANES || ar_v[l]) begin
      sr_give_up($sformatf("two hard faults of lane %0d in cycle %0d", l, o.cyc));
      return;
    end
    ar_v[l] = 1;
    ar_fold[l] = o.value;
    ar_mark[l] = o.mark;
    begin
      sr_hf_t h;
      h.t = o.cyc;
      h.lane = l;
      h.fold = o.value;
      h.mark = o.mark;
      sr_hf_log.push_back(h);
      if (sr_hf_log.size() > 256) void'(sr_hf_log.pop_front());
    end
  endfunction

  function automatic longint sr_work_open(input logic [31:0] fold, input longint from);
    sr_work_t e;
    longint   old[$];
    if (sr_work_seq % 256 == 0) begin
      foreach (sr_work[i]) if (!sr_work[i].open && sr_work[i].upto < from - 100000) old.push_back(i);
      foreach (old[i]) sr_work.delete(old[i]);
    end
    e.bank = int'(fold) & (BANKS - 1);
    e.from = from;
    e.upto = -1;
    e.open = 1;
    sr_work[sr_work_seq] = e;
    return sr_work_seq++;
  endfunction

  function automatic void sr_work_close(input longint id, input longint upto);
    if (!sr_work.exists(id)) return;
    sr_work[id].upto = upto;
    sr_work[id].open = 0;
  endfunction

  // repair work of bank b in cycle t, through the cycle of a request's check or retirement
  function automatic void sr_work_at(input int b, input longint t, output bit known, output bit busy);
    known = !sr_lost && sr_done >= t;
    busy = 0;
    foreach (sr_work[i])
    if (sr_work[i].bank == b && t >= sr_work[i].from && (sr_work[i].open || t <= sr_work[i].upto))
      busy = 1;
  endfunction

  // One request is picked from the holders as they stand in cycle c and checked in c + 2. The
  // hard faults of c then meet their holders, and the command written in c is held from c + 1.
  function automatic void sr_hold_step(input longint c);
    int     pick;
    sr_op_t o;
    bit     nv    [SR_LANES];
    pick = -1;
    if (ch_v) pick = SR_LANES;
    else
      for (int i = 1; i <= SR_LANES && pick < 0; i++) begin
        int l;
        l = (rr_last + i) % SR_LANES;
        if (hl_v[l]) pick = l;
      end
    if (pick >= 0) begin
      o = '{default: 0};
      o.kind = OP_REQ;
      o.cyc = c + 2;
      o.rank = RK_REQ;
      o.src = pick;
      o.exact = 1;
      if (pick == SR_LANES) begin
        o.value = ch_val;
        o.id = ch_id;
        o.wid = ch_wid;
        ch_v = 0;
      end else begin
        o.value = hl_fold[pick];
        o.mark = hl_mark[pick];
        o.wid = hl_wid[pick];
        rr_last = pick;
      end
      sr_pipe++;
      sr_picks++;
      if ($test$plusargs("TRACE_REPAIR")) $display("repair trace %0d: cycle %0d picks lane %0d fold 0x%0h mark %0d", cycle, c, pick, o.value, o.mark);
    end
    for (int l = 0; l < SR_LANES; l++) begin
      nv[l] = hl_v[l] && pick != l;
      if (!ar_v[l]) continue;
      ar_v[l] = 0;
      if (hl_v[l] && hl_fold[l] == ar_fold[l]) begin
        // a request picked in this cycle takes the mark with it
        if (pick == l) begin
          o.mark |= ar_mark[l];
          sr_pick_merged++;
        end
        hl_mark[l] |= ar_mark[l];
        sr_hold_merged++;
        sr_hold_full[l]++;
      end else if (!hl_v[l] || pick == l) begin
        nv[l] = 1;
        hl_fold[l] = ar_fold[l];
        hl_mark[l] = ar_mark[l];
        hl_wid[l] = sr_work_open(ar_fold[l], c + 1);
      end else begin
        sr_op_t d;
        d = '{default: 0};
        d.kind = OP_DROP;
        d.cyc = c + 1;
        d.rank = RK_RETIRE;
        sr_push(d);
        sr_drops++;
        sr_hold_drops++;
        sr_hold_full[l]++;
        if ($test$plusargs("TRACE_REPAIR")) $display("repair trace %0d: cycle %0d drops lane %0d fold 0x%0h at its holder", cycle, c, l, ar_fold[l]);
      end
    end
    for (int l = 0; l < SR_LANES; l++) hl_v[l] = nv[l];
    if (pick >= 0) begin
      sr_hf_t k;
      k.t = c;
      k.lane = pick;
      k.fold = o.value;
      k.mark = o.mark;
      sr_pick_log.push_back(k);
      if (sr_pick_log.size() > 256) void'(sr_pick_log.pop_front());
      sr_push(o);
    end
    if (ac_v) begin
      if (ch_v) `SK_ERR(("model: a repair command met a full command holder in cycle %0d", c));
      ch_v = 1;
      ch_val = ac_val;
      ch_id = ac_id;
      // a command outside the build is work for no bank
      ch_wid = ((ac_val >> M_FOLD_W) == 0) ? sr_work_open(ac_val, c + 1) : -1;
      ac_v = 0;
    end
    foreach (sr_open[i]) sr_add_values(sr_open[i]);
  endfunction

  function automatic void sr_command(input logic [31:0] v);
    sr_op_t  o;
    sr_cmd_t c;
    c.id = sr_cmd_seq++;
    c.tc = cycle;
    sr_cmds.push_back(c);
    sr_cmd_log.push_back(cycle);
    if (sr_cmd_log.size() > 256) void'(sr_cmd_log.pop_front());
    o = '{default: 0};
    o.kind = OP_CMD;
    o.cyc = cycle;
    o.rank = RK_ARRIVE;
    o.src = SR_LANES;
    o.value = v & 32'h00ff_ffff;
    o.exact = 1;
    o.id = c.id;
    sr_push(o);
  endfunction

  function automatic void sr_cmd_done(input longint id);
    foreach (sr_cmds[i]) begin
      if (sr_cmds[i].id != id) continue;
      sr_cmds.delete(i);
      return;
    end
  endfunction

  // REPAIR_ADDR holds the bits below FOLD_W, of a command's value too
  function automatic logic [63:0] sr_pair(input int code, input bit trig, input logic [31:0] fold);
    return {32'(fold[M_FOLD_W-1:0]), 1'b1, 26'h0, trig, 4'(code)};
  endfunction

  // record a result; an optional one may or may not have happened
  function automatic void sr_result(input logic [63:0] pr, input bit optional);
    if (!optional) rs_pairs.delete();
    foreach (rs_pairs[i]) if (rs_pairs[i] == pr) return;
    rs_pairs.push_back(pr);
  endfunction

  // marks of the hard-fault list; an entry made after the result is not marked
  function automatic void sr_mark(input logic [31:0] fold, input bit repaired, input longint at,
                                  input bit optional);
    for (int k = 0; k < hd_n; k++) begin
      if (32'(hd_fold[k]) != fold) continue;
      if (hd_made[k] > at + 1) continue;
      if (hd_made[k] >= at - 1 || optional) hd_amb[k] = 1;
      if (repaired) begin
        hd_rep[k] = 1;
        hd_ref[k] = 0;
      end else hd_ref[k] = 1;
    end
  endfunction

  function automatic void sr_refuse(input sr_op_t o, input int code);
    bit trig;
    trig = (o.src == SR_LANES);
    sr_result(sr_pair(code, trig, o.value), 0);
    st6 = 1;
    status[6] = 1'b1;
    if (code == RC_INSTALLED) sr_mark(o.value, 1, o.cyc, 0);
    if (code == RC_NO_SPARE) sr_mark(o.value, 0, o.cyc, 0);
    if (trig) sr_cmd_done(o.id);
    sr_refused++;
    if ($test$plusargs("TRACE_REPAIR")) $display("repair trace %0d: refusal code %0d trig %0d value 0x%0h at cycle %0d", cycle, code, trig, o.value, o.cyc);
  endfunction

  // The check of cycle k sees the accepts, hand-offs and retirements of earlier cycles. A repair
  // that retires in k is still in flight for it, and one handed off in k still pending.
  function automatic void sr_check(input sr_op_t o);
    bit cmd;
    bit fresh;
    int b;
    int r;
    int hit;
    int s;
    cmd = (o.src == SR_LANES);
    sr_pipe--;
    if (sr_lost) begin
      if (cmd) sr_cmd_done(o.id);
      sr_work_close(o.wid, o.cyc);
      return;
    end
    sr_reqs++;
    if (cmd && (o.value >> M_FOLD_W) != 0) begin
      sr_refuse(o, RC_OUTSIDE);
      sr_work_close(o.wid, o.cyc);
      return;
    end
    b = int'(o.value) & (BANKS - 1);
    r = int'(o.value >> BANK_W);
    fresh = (rt_cyc == o.cyc && rt_bank == b && rt_row == r);
    if (!fresh)
      for (int k = 0; k < SPARE_ROWS; k++)
      if (rc_inst[b][k] && rc_row[b][k] == r) begin
        // a read that the macro row served reports after the install, and marks the list alone
        if (cmd || o.mark) sr_refuse(o, RC_INSTALLED);
        else begin
          sr_mark(o.value, 1, o.cyc, 0);
          sr_merged++;
        end
        sr_work_close(o.wid, o.cyc);
        return;
      end
    hit = -1;
    foreach (sr_pend[i]) if (sr_pend[i].bank == b && sr_pend[i].row == r) hit = i;
    if (hit >= 0 || fresh || (sr_fl_v && sr_fl.bank == b && sr_fl.row == r)) begin
      if (cmd) sr_refuse(o, RC_QUEUED);
      else sr_merged++;
      sr_work_close(o.wid, o.cyc);
      return;
    end
    s = -1;
    for (int k = SPARE_ROWS - 1; k >= 0; k--) if (!rc_used[b][k]) s = k;
    if (s < 0) begin
      sr_refuse(o, RC_NO_SPARE);
      sr_work_close(o.wid, o.cyc);
      return;
    end
    if (sr_pend.size() >= SR_PEND_N) begin
      if (cmd) sr_refuse(o, RC_FULL);
      else begin
        // counted in the cycle after the check, where a clear keeps it
        sr_op_t d;
        d = '{default: 0};
        d.kind = OP_DROP;
        d.cyc = o.cyc + 1;
        d.rank = RK_RETIRE;
        sr_push(d);
        sr_drops++;
      end
      sr_work_close(o.wid, o.cyc);
      return;
    end
    rc_used[b][s] = 1;
    rc_inst[b][s] = 0;
    rc_row[b][s] = r;
    begin
      sr_pend_t e;
      e.bank = b;
      e.row = r;
      e.spare = s;
      e.trig = cmd;
      e.acc = o.cyc;
      e.cmd = cmd ? o.id : -1;
      e.wid = o.wid;
      sr_pend.push_back(e);
    end
    sr_accepted++;
    if (!inj_mon && !sr_nomon_told) begin
      `SK_ERR(("model: a repair accepted in a build without the bank-access monitor, not predicted"));
      sr_nomon_told = 1;
    end
  endfunction

  function automatic void sr_take_handoff(input sr_op_t o);
    int k;
    if (sr_lost) return;
    k = -1;
    foreach (sr_pend[i]) if (k < 0 && sr_pend[i].bank == o.bank && sr_pend[i].row == o.row) k = i;
    if (k < 0) begin
      `SK_ERR(("model: repair of bank %0d row %0d handed to the engine in cycle %0d, none pending",
               o.bank, o.row, o.cyc));
      return;
    end
    if (sr_pend[k].spare != o.spare)
      `SK_ERR(("model: repair of bank %0d row %0d handed off with spare %0d, reserved spare %0d",
               o.bank, o.row, o.spare, sr_pend[k].spare));
    for (int j = 0; j < k; j++)
    if (sr_pend[j].bank == o.bank)
      `SK_ERR(("model: repair of bank %0d row %0d handed off ahead of the older pending row %0d",
               o.bank, o.row, sr_pend[j].row));
    else if (o.exact && o.value[sr_pend[j].bank])
      `SK_ERR(("model: repair of bank %0d row %0d handed off ahead of the older pending repair of running bank %0d row %0d",
               o.bank, o.row, sr_pend[j].bank, sr_pend[j].row));
    if (sr_fl_v)
      `SK_ERR(("model: repair of bank %0d row %0d handed off while row %0d of bank %0d is in flight",
               o.bank, o.row, sr_fl.row, sr_fl.bank));
    sr_fl = sr_pend[k];
    sr_fl_v = 1;
    sr_pend.delete(k);
  endfunction

  // the engine retired the repair of w without a write, its copy read flagged twice
  function automatic void sr_retire_fault(input longint w, input longint c);
    sr_op_t o;
    o = '{default: 0};
    o.kind = OP_RETIRE;
    o.cyc = c;
    o.rank = RK_RETIRE;
    o.bank = bank_of(w);
    o.row = row_of(w);
    o.value = RC_DEC_FAULT;
    sr_push(o);
  endfunction

  function automatic void sr_retire(input sr_op_t o);
    logic [31:0] fold;
    bit first;
    fold = (32'(o.row) << BANK_W) | 32'(o.bank);
    rt_cyc = o.cyc;
    rt_bank = o.bank;
    rt_row = o.row;
    // decoder hook: a repair whose copy read was flagged twice frees its spare
    if (o.value == RC_DEC_FAULT) begin
      if (sr_fl_v && sr_fl.bank == o.bank && sr_fl.row == o.row) begin
        rc_used[o.bank][sr_fl.spare] = 0;
        if (!sr_lost) sr_result(sr_pair(RC_DEC_FAULT, sr_fl.trig, fold), 0);
        if (sr_fl.cmd >= 0 && !sr_lost) sr_cmd_done(sr_fl.cmd);
        sr_work_close(sr_fl.wid, o.cyc);
        sr_fl_v = 0;
      end else if (!sr_lost)
        `SK_ERR(("model: repair of bank %0d row %0d retired with code 9 in cycle %0d with no such repair in flight",
                 o.bank, o.row, o.cyc));
      return;
    end
    if (sr_lost) begin
      rc_inst[o.bank][o.spare] = 1;
      if (sr_fl_v) sr_work_close(sr_fl.wid, o.cyc);
      sr_fl_v = 0;
      return;
    end
    if (!sr_fl_v || sr_fl.bank != o.bank || sr_fl.row != o.row) begin
      `SK_ERR(("model: repair of bank %0d row %0d retired in cycle %0d with no such repair in flight",
               o.bank, o.row, o.cyc));
      return;
    end
    if (sr_fl.spare != o.spare)
      `SK_ERR(("model: repair of bank %0d row %0d installed in spare %0d, reserved spare %0d", o.bank,
               o.row, o.spare, sr_fl.spare));
    rc_inst[o.bank][sr_fl.spare] = 1;
    first = 1;
    for (int code = 1; code <= 3; code++) begin
      if (!o.codes[code]) continue;
      sr_result(sr_pair(code, sr_fl.trig, fold), !first);
      first = 0;
    end
    sr_mark(fold, 1, o.cyc, 0);
    if (sr_fl.cmd >= 0) sr_cmd_done(sr_fl.cmd);
    sr_work_close(sr_fl.wid, o.cyc);
    sr_fl_v = 0;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // registers
  function automatic void sr_status_clear(input logic [1:0] bits);
    sr_op_t o;
    if (bits == 0) return;
    if (bits[1]) status[7] = sr_map_bad();
    o = '{default: 0};
    o.kind = OP_CLEAR;
    o.cyc = cycle;
    o.rank = RK_CLEAR;
    o.value = {29'h0, bits[1], 1'b0, bits[0]};
    sr_push(o);
  endfunction

  function automatic void sr_dropped_clear();
    sr_op_t o;
    o = '{default: 0};
    o.kind = OP_CLEAR;
    o.cyc = cycle;
    o.rank = RK_CLEAR;
    o.value = 32'h2;
    sr_push(o);
  endfunction

  // a read of a repair register, checked against every value of its window
  function automatic void sr_read(input logic [11:0] a, input logic [31:0] v);
    longint id;
    sr_op_t o;
    sr_rd_t r;
    int     lead;
    int     lag;
    if (sr_lost && !sr_kept(a)) begin
      sr_reads_skipped++;
      return;
    end
    id = sr_rd_seq++;
    r.addr = a;
    r.got = v;
    // the read shows its setup cycle, and the entry copy is up to 3 cycles behind
    r.t = longint'(cycle) - 1;
    sr_rds[id] = r;
    begin
      logic [31:0] none[$];
      sr_allow[id] = none;
    end
    lead = (a >= 12'h400 || a == 12'h040) ? 6 : 3;
    lag = (a == 12'h208) ? 3 : 1;
    o = '{default: 0};
    o.kind = OP_OPEN;
    o.cyc = r.t - lead;
    o.rank = RK_OPEN;
    o.id = id;
    sr_push(o);
    o.kind = OP_CLOSE;
    o.cyc = r.t + lag;
    o.rank = RK_CLOSE;
    sr_push(o);
  endfunction

  function automatic bit sr_cmd_must(input longint t);
    foreach (sr_cmds[i]) if (sr_cmds[i].tc < t) return 1;
    return 0;
  endfunction

  // registers the model predicts without the requests
  function automatic bit sr_kept(input logic [11:0] a);
    return a == 12'h040 || a >= 12'h400;
  endfunction

  function automatic void sr_values(input logic [11:0] a, input longint t, ref logic [31:0] vals[$]);
    logic [31:0] v;
    case (a)
      12'h040: begin
        v = {24'h0, rv_bad, st6, 6'h0};
        vals.push_back(v);
      end
      12'h208: begin
        bit must;
        v = (32'(sr_fl_v) << 8) | (32'(sr_pend.size()) << 4);
        // held, picked and being checked, pending or in flight
        must = sr_holding() || sr_pend.size() != 0 || sr_fl_v || sr_cmd_must(t);
        vals.push_back(must ? v | 32'h1 : v);
      end
      12'h20c: foreach (rs_pairs[i]) vals.push_back(rs_pairs[i][31:0]);
      12'h210: foreach (rs_pairs[i]) vals.push_back(rs_pairs[i][63:32]);
      12'h214: vals.push_back({16'h0, 16'(rs_dropped)});
      12'h220, 12'h224, 12'h228, 12'h22c: begin
        int k;
        k = (a - 12'h220) >> 2;
        v = '0;
        for (int i = 0; i < 8; i++) begin
          int b;
          int n;
          b = 8 * k + i;
          n = 0;
          if (b < BANKS) for (int s = 0; s < SPARE_ROWS; s++) n += rc_used[b][s];
          v[4*i+:4] = 4'(n);
        end
        vals.push_back(v);
      end
      default: begin
        int idx;
        int b;
        int s;
        idx = (a - 12'h400) >> 2;
        b = idx / SPARE_ROWS;
        s = idx % SPARE_ROWS;
        vals.push_back({rv_valid[b][s], rv_par[b][s], 30'(rv_row[b][s])});
      end
    endcase
  endfunction

  function automatic void sr_add_values(input longint id);
    logic [31:0] vals[$];
    sr_values(sr_rds[id].addr, sr_rds[id].t, vals);
    foreach (vals[i]) begin
      bit dup;
      dup = 0;
      for (int j = 0; j < sr_allow[id].size(); j++) if (sr_allow[id][j] == vals[i]) dup = 1;
      if (!dup) sr_allow[id].push_back(vals[i]);
    end
  endfunction

  function automatic void sr_close(input longint id);
    logic [31:0] mask;
    bit          ok;
    string       exp;
    sr_add_values(id);
    foreach (sr_open[i])
    if (sr_open[i] == id) begin
      sr_open.delete(i);
      break;
    end
    mask = (sr_rds[id].addr == 12'h040) ? 32'hc0 : 32'hffffffff;
    // the entries and REMAP_PARITY stay predicted when the requests are not
    if (sr_lost) begin
      if (sr_rds[id].addr == 12'h040) mask = 32'h80;
      else if (!sr_kept(sr_rds[id].addr) || sr_blind) mask = 0;
    end
    if (mask == 0) sr_reads_skipped++;
    else begin
      ok = 0;
      exp = "";
      for (int i = 0; i < sr_allow[id].size(); i++) begin
        if ((sr_allow[id][i] & mask) == (sr_rds[id].got & mask)) ok = 1;
        exp = {exp, $sformatf(" 0x%08h", sr_allow[id][i] & mask)};
      end
      sr_reads_checked++;
      if (!ok)
        `SK_ERR(("model: apb read 0x%03h in cycle %0d returned 0x%08h, expected one of%s", sr_rds[id].addr,
                 sr_rds[id].t + 1, sr_rds[id].got & mask, exp));
    end
    sr_rds.delete(id);
    sr_allow.delete(id);
  endfunction

  // marks of hard-fault entry k are settled and known
  function automatic bit sr_marks_known(input int k);
    if (sr_lost || hd_amb[k] || so_rd.size() != 0 || sr_holding()) return 0;
    foreach (sr_ops[i])
    if (sr_ops[i].kind == OP_REQ || sr_ops[i].kind == OP_RETIRE || sr_ops[i].kind == OP_HARD || sr_ops[i].kind == OP_CMD)
      return 0;
    return 1;
  endfunction

  function automatic void sr_note_unchecked(input logic [11:0] a);
    sr_marks_skipped++;
  endfunction

  // REMAP_PARITY and alarm_cfg may still be on their way after an upset
  function automatic bit sr_cfg_unsure();
    return longint'(cycle) - sr_flip_cyc < 6;
  endfunction

  // REPAIR_REFUSED is booked behind the decodes that make requests
  function automatic bit sr_irq_unsure();
    if (sr_lost || so_rd.size() != 0 || sr_cfg_unsure() || sr_holding()) return 1;
    foreach (sr_ops[i])
    if (sr_ops[i].kind == OP_REQ || sr_ops[i].kind == OP_RETIRE || sr_ops[i].kind == OP_CLEAR ||
        sr_ops[i].kind == OP_HARD || sr_ops[i].kind == OP_CMD)
      return 1;
    return 0;
  endfunction

  function automatic void sr_report();
    pp_report();  // patrol hook
    sr_flush();
    $display(
        "model: repair prediction: %0d requests picked and %0d checked (%0d accepted, %0d refused, %0d merged, %0d dropped), %0d hard faults merged (%0d in the pick cycle) and %0d dropped at their holders, %0d repairs installed, %0d repair register reads checked, %0d not checked, %0d list marks not checked, %0d times given up%s",
        sr_picks, sr_reqs, sr_accepted, sr_refused, sr_merged, sr_drops - sr_hold_drops,
        sr_hold_merged, sr_pick_merged, sr_hold_drops, sr_installs, sr_reads_checked,
        sr_reads_skipped, sr_marks_skipped, sr_given_up, sr_lost ? {" after: ", sr_why} : "");
    if (sr_blind)
      $display("model: the repair state was left to the test, which checks it from the ports");
    else if (sr_given_up != 0)
      $display("model: the repair state was given up %0d times; the repair unit's bound checker covered it",
               sr_given_up);
  endfunction

endclass

sk_model_repair_core sr_core = new();

function automatic void sr_reset();
  sr_core.sr_reset();
endfunction

function automatic int sr_spare_of(input longint w);
  return sr_core.sr_spare_of(w);
endfunction

function automatic st_t sr_sync(input st_t s, input longint w, input bit keep_x = 0);
  return sr_core.sr_sync(s, w, keep_x);
endfunction

function automatic st_t sr_macro_view(input st_t s, input longint w);
  return sr_core.sr_macro_view(s, w);
endfunction

function automatic void sr_read_states(input longint w, input longint acc, output st_t seen[$]);
  sr_core.sr_read_states(w, acc, seen);
endfunction

function automatic bit sr_read_spare(input longint w, input longint acc);
  return sr_core.sr_read_spare(w, acc);
endfunction

function automatic void sr_read_done(input longint w);
  sr_core.sr_read_done(w);
endfunction

function automatic bit sr_gc_held(input longint w);
  return sr_core.sr_gc_held(w);
endfunction

function automatic void sr_macro_lost(input longint w, input longint ai, input int p);
  sr_core.sr_macro_lost(w, ai, p);
endfunction

function automatic void sr_macro_store(input longint v, input logic [DATA_W-1:0] d,
                                       input logic [M_FOLD_W-1:0] f);
  sr_core.sr_macro_store(v, d, f);
endfunction

function automatic void sr_access(input longint w, input longint c, input bit we, input int s);
  sr_core.sr_access(w, c, we, s);
endfunction

function automatic void sr_write_banked(input int id, input longint c);
  sr_core.sr_write_banked(id, c);
endfunction

function automatic void sr_step();
  sr_core.sr_step();
endfunction

function automatic void sr_hard(input el_item_t it);
  sr_core.sr_hard(it);
endfunction

function automatic void sr_event_given_up(input el_item_t it);
  sr_core.sr_event_given_up(it);
endfunction

function automatic void sr_command(input logic [31:0] v);
  sr_core.sr_command(v);
endfunction

function automatic void sr_auto_written();
  sr_core.sr_auto_written();
endfunction

function automatic void sr_lock_note();
  sr_core.sr_lock_note();
endfunction

function automatic void sr_gate_note();
  sr_core.sr_gate_note();
endfunction

function automatic void sr_status_clear(input logic [1:0] bits);
  sr_core.sr_status_clear(bits);
endfunction

function automatic void sr_dropped_clear();
  sr_core.sr_dropped_clear();
endfunction

function automatic void sr_read(input logic [11:0] a, input logic [31:0] v);
  sr_core.sr_read(a, v);
endfunction

function automatic bit sr_marks_known(input int k);
  return sr_core.sr_marks_known(k);
endfunction

function automatic void sr_note_unchecked(input logic [11:0] a);
  sr_core.sr_note_unchecked(a);
endfunction

function automatic bit sr_cfg_unsure();
  return sr_core.sr_cfg_unsure();
endfunction

function automatic bit sr_irq_unsure();
  return sr_core.sr_irq_unsure();
endfunction

function automatic void sr_report();
  sr_core.sr_report();
endfunction

function automatic void sr_flush();
  sr_core.sr_flush();
endfunction

// testbench entry points
function automatic void stick_stored(input longint w, input int pos, input bit v);
  sr_core.sr_stick_bit(w, pos, v);
endfunction

function automatic void unstick_stored(input longint w, input int pos);
  sr_core.sr_unstick(w, pos);
endfunction

function automatic void map_flip(input int b, input int s, input int field);
  sr_core.sr_map_flip(b, s, field);
endfunction

// Without the bank-access monitor no hand-off or install can be placed. A test that predicts its
// repairs from the specification stops the repair prediction here, the remap entries with it, for
// the rest of the run and across resets.
function automatic void repair_unpredicted(input string why);
  sr_core.sr_give_up(why);
  sr_blind = 1;
endfunction

function automatic bit map_valid(input int b, input int s);
  return mp_valid[b][s];
endfunction

function automatic int map_row(input int b, input int s);
  return mp_row[b][s];
endfunction

// a watched word's bank accesses: port reads and writes, the engine's (with direction and repair
// mark) and the scrubber's
function automatic void watch_word(input longint w);
  sr_watched[w] = 1;
  sr_seen.delete(w);
endfunction

function automatic void sr_note_access(input int b, input int row, input int src, input longint c,
                                       input bit we, input bit rep);
  longint   w;
  sr_seen_t e;
  w = word_at(b, row);
  if (!sr_watched.exists(w)) return;
  e.c = c;
  e.src = src;
  e.we = (src >= PORTS && src < 2 * PORTS) ? 1'b1 : we;
  e.rep = rep;
  sr_seen[w].push_back(e);
endfunction

// the model has stepped the repair unit through cycle t
function automatic bit repair_stepped(input longint t);
  return sr_done >= t;
endfunction

// repair work of bank b in cycle t, once the model has stepped past it
function automatic void repair_work(input int b, input longint t, output bit known, output bit busy);
  sr_core.sr_work_at(b, t, known, busy);
endfunction

// the repair unit's monitor: a repair handed to the engine
function automatic void mon_handoff(input longint c, input longint word, input int b, input int s);
  sr_core.sr_handoff(c, word, b, s);
endfunction

function automatic void sr_retire_fault(input longint w, input longint c);
  sr_core.sr_retire_fault(w, c);
endfunction
