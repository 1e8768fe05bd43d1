// duplicated decoder: flagged accesses, decoder-fault events and their registers, force knobs

localparam int DF_LANES = PORTS + 2;
localparam int DF_FAST_LAT = 2;
localparam int DF_SLOW_LAT = 9;
// the error log registers an event in the cycle after the lane hands it on and adds it to
// DEC_COUNT, the captures and STATUS at the end of that cycle; alarm_dec follows a cycle later
localparam int DF_LOG_LAG = 1;
localparam int DF_ALARM_LAG = 4;
// a port or engine read accepted at its bank in A enters its lane in A + 3, one cycle after the
// bank output that the injection unit sees
localparam int DF_LANE_IN = 3;
localparam int DF_OUT_TO_LANE = 1;
localparam int DF_READ_PORT = 0;
localparam int DF_READ_ENGINE = 1;
localparam int DF_READ_REPAIR = 2;
localparam int DF_READ_PATROL = 3;
localparam int DF_READ_EXIT = 4;
// cycles from the engine's retirement signal of a repair to the retirement the checks see
localparam int DF_REP_DONE_LAG = 0;

typedef struct packed {
  longint              cyc;
  int                  lane;
  int                  src;
  int                  reading;
  bit                  slow;
  bit                  pt_known;
  logic [M_FOLD_W-1:0] fold;
} df_ev_t;

// an access between the bank output and the lane input, with the faults put on it there
typedef struct {
  longint                id;
  int                    lane;
  longint                word;
  longint                serial;
  int                    kind;  // 0 none, 1 read-return fault, 3 self-test
  logic [M_STORED_W-1:0] mask;
  logic [M_FOLD_W-1:0]   fmask;
  bit                    forced;
  int                    fpoint;
  // a lane rule: flag words that decode clean, flag the others, and those at the fast point
  bit                    ruled;
  bit                    rule_clean;
  bit                    rule_other;
  bit                    rule_fast;
  longint                out_c;
} df_acc_t;

typedef struct {
  longint c;
  int     lane;
  longint fold;
  int     tag;
} df_lane_t;

df_acc_t  df_q[DF_LANES][$];
df_lane_t df_in[$];
longint   df_acc_seq;
// the last cycle in which the testbench had the model paused
longint   df_unarmed = -100;
int       df_in_lag;
bit       df_lane_mon;

df_ev_t   df_log[$];
int       df_events;
int       df_flagged_beats;
int       df_checked;
int       df_skipped;
bit       df_lost;
string    df_why;

// force knobs, kept over a reset as the forces in the design are
int       df_force_n[DF_LANES];
int       df_force_pt[DF_LANES];
bit       df_rule_clean[DF_LANES];
bit       df_rule_other[DF_LANES];
bit       df_rule_fast[DF_LANES];

// port beats by serial: flagged, and self-test put on them
bit       df_beat[4][longint];
bit       df_beat_st[4][longint];

// register clears, by access cycle
longint   df_clr_count;
longint   df_clr_first;
longint   df_clr_last;
longint   df_clr_status;

// engine reads of each word: 1 after a flagged read, 2 after a second one, 0 otherwise
int       df_eng_last[longint];
// patrol reads and patrol write-backs that did nothing, for the settled patrol
int       df_patrol_skip[longint];
int       df_wb_skip[longint];
// repairs whose copy read was flagged twice, waiting for the engine to retire them
longint   df_rep_fault[$];
int       df_rep9;
// the earliest cycle from which an event since the last STATUS clear shows, and the last lane
// output of an event whose point is not known
longint   df_stat_lo;
longint   df_unk_last;

always @(posedge clk) if (!tb.armed) df_unarmed = cycle;

initial begin
  for (int l = 0; l < DF_LANES; l++) begin
    df_force_n[l]  = 0;
    df_force_pt[l] = -1;
    df_rule_clean[l] = 0;
    df_rule_other[l] = 0;
    df_rule_fast[l] = 0;
  end
  df_lane_mon = 0;
  df_in_lag = -1;
end

class sk_model_dec_core;

  function automatic void df_reset();
    for (int l = 0; l < DF_LANES; l++) df_q[l].delete();
    df_in.delete();
    df_acc_seq = 0;
    df_st_id = -1;
    df_log.delete();
    df_events = 0;
    df_lost = 0;
    for (int p = 0; p < 4; p++) begin
      df_beat[p].delete();
      df_beat_st[p].delete();
      inj_rx_serial[p] = -1;
    end
    df_clr_count = 0;
    df_clr_first = 0;
    df_clr_last = 0;
    df_clr_status = 0;
    df_eng_last.delete();
    df_patrol_skip.delete();
    df_wb_skip.delete();
    df_rep_fault.delete();
    df_stat_lo = 64'h7fff_ffff_ffff_ffff;
    df_unk_last = -100;
  endfunction

  function automatic void df_give_up(input string why);
    if (!df_lost) $display("model: decoder faults no longer predicted from cycle %0d: %s", cycle, why);
    if (!df_lost) df_why = why;
    df_lost = 1;
  endfunction

  function automatic int df_lane_of(input int src);
    if (src < PORTS) return src;
    if (src == 2 * PORTS) return PORTS;
    if (src == 2 * PORTS + 1) return PORTS + 1;
    return -1;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // force knobs
  function automatic void dec_force(input int lane, input int count = 1, input int point = -1);
    if (lane < 0 || lane >= DF_LANES) begin
      `SK_ERR(("model: dec_force on lane %0d of %0d", lane, DF_LANES));
      return;
    end
    df_force_n[lane]  = count;
    df_force_pt[lane] = point;
  endfunction

  function automatic void dec_force_off(input int lane);
    df_force_n[lane] = 0;
  endfunction

  // a lasting fault of one copy of a lane: its accesses whose word the primary decodes clean are
  // flagged at the fast point when flag_clean, the others when flag_other, at the fast point
  // when other_at_fast and at the slow exit otherwise
  function automatic void dec_lane_rule(input int lane, input bit flag_clean, input bit flag_other,
                                        input bit other_at_fast);
    if (lane < 0 || lane >= DF_LANES) begin
      `SK_ERR(("model: dec_lane_rule on lane %0d of %0d", lane, DF_LANES));
      return;
    end
    df_rule_clean[lane] = flag_clean;
    df_rule_other[lane] = flag_other;
    df_rule_fast[lane] = other_at_fast;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // accesses leaving the banks for a lane, in the injection unit's cycle; kind and masks of the
  // fault that fired on it, if any
  function automatic longint df_push(input int src, input longint w, input longint serial,
                                     input int kind, input logic [M_STORED_W-1:0] mask,
                                     input logic [M_FOLD_W-1:0] fmask);
    df_acc_t a;
    int      l;
    l = df_lane_of(src);
    if (l < 0) return -1;
    a.id = df_acc_seq++;
    a.lane = l;
    a.word = w;
    a.serial = serial;
    a.kind = kind;
    a.mask = mask;
    a.fmask = fmask;
    a.forced = 0;
    a.fpoint = -1;
    a.ruled = df_rule_clean[l] || df_rule_other[l];
    a.rule_clean = df_rule_clean[l];
    a.rule_other = df_rule_other[l];
    a.rule_fast = df_rule_fast[l];
    a.out_c = cycle;
    if (df_force_n[l] != 0) begin
      a.forced = 1;
      a.fpoint = df_force_pt[l];
      if (df_force_n[l] > 0) df_force_n[l]--;
    end
    df_q[l].push_back(a);
    if ($test$plusargs("TRACE_LANE")) $display("lane trace %0d: lane %0d bank output word 0x%0h", cycle, l, w);
    return a.id;
  endfunction

  // a self-test dropped because the unit locked in its firing cycle
  function automatic bit df_st_drop();
    for (int l = 0; l < DF_LANES; l++)
    for (int i = 0; i < df_q[l].size(); i++)
    if (df_q[l][i].id == df_st_id && df_q[l][i].kind == 3) begin
      df_q[l][i].kind = 0;
      return 1;
    end
    return 0;
  endfunction

  // the lane input register, sampled by the monitor
  function automatic void df_lane_in(input longint c, input int lane, input longint fold, input int tag);
    df_lane_t s;
    s.c = c;
    s.lane = lane;
    s.fold = fold;
    s.tag = tag;
    df_in.push_back(s);
    if ($test$plusargs("TRACE_LANE")) $display("lane trace %0d: lane %0d input fold 0x%0h tag %0d", c, lane, fold, tag);
  endfunction

  // an access that may have crossed a pause of the model, which sees neither end of it
  function automatic bit df_paused_near(input longint c);
    return df_unarmed >= c - 4;
  endfunction

  // every edge: lane inputs met with the bank outputs that fed them
  function automatic void df_step();
    df_ep_overdue();
    while (df_in.size() != 0) begin
      df_lane_t s;
      df_acc_t  a;
      int       l;
      s = df_in[0];
      l = s.lane;
      while (df_q[l].size() != 0 && df_q[l][0].out_c < s.c - DF_OUT_TO_LANE) begin
        if (!df_paused_near(df_q[l][0].out_c))
          `SK_ERR(("model: lane %0d bank output in cycle %0d never reached the lane", l,
                   df_q[l][0].out_c));
        void'(df_q[l].pop_front());
      end
      if (df_q[l].size() == 0 || df_q[l][0].out_c > s.c - DF_OUT_TO_LANE) begin
        if (df_q[l].size() == 0 && cycle - s.c <= DF_OUT_TO_LANE + 1) return;
        if (!df_paused_near(s.c))
          `SK_ERR(("model: lane %0d input in cycle %0d with no bank output for it", l, s.c));
        void'(df_in.pop_front());
        continue;
      end
      void'(df_in.pop_front());
      a = df_q[l].pop_front();
      df_in_lag = int'(s.c - a.out_c);
      if (s.fold != longint'(fold_of(a.word)) && s.fold != longint'(fold_of(a.word) ^ a.fmask))
        `SK_ERR(("model: lane %0d input of fold 0x%0h, expected word 0x%0h (fold 0x%0h)", s.lane,
                 s.fold, a.word, fold_of(a.word)));
      df_access(s, a);
    end
  endfunction

  // The point at which the comparison hands the access on and whether it flags it, over every
  // state the word may hold. A kind 1 fault reaches both copies, a self-test the checker alone.
  function automatic void df_decide(input df_acc_t a, output bit flag, output bit slow,
                                    output bit flag_known, output bit pt_known);
    longint w;
    bit     have;
    st_t    seen[$];
    w = a.word;
    touch(w);
    have = 0;
    // a scrubber's read sees the word before its own write-back: an exit pass's states from
    // before the pass, a patrol read the states that are no write-back image, and a placed
    // patrol read or write-back read the states of its bank accept
    if (a.lane == PORTS + 1 && ep_pend.exists(w)) seen.push_back(ep_pend[w].base);
    else if (!pp_seen(w, a.lane, seen)) begin
      if (a.lane == PORTS + 1 && scrub_live) core.base_states(w, seen);
      else if (a.lane == PORTS) df_entry_states(w, seen);
      else seen = sts[w];
    end
    flag = 0;
    slow = 0;
    flag_known = 1;
    pt_known = 1;
    for (int i = 0; i < seen.size(); i++) begin
      logic [M_STORED_W-1:0] ep;
      logic [  M_FOLD_W-1:0] fp;
      logic [M_STORED_W-1:0] ec;
      logic [  M_FOLD_W-1:0] fc;
      logic [M_STORED_W-1:0] xp;
      logic [M_STORED_W-1:0] xc;
      bit                    pc;
      bit                    cc;
      bit                    f;
      bit                    s;
      ep = err_of(seen[i]);
      fp = seen[i].fsrc ^ fold_of(w);
      if (a.kind == 1) begin
        ep = ep ^ a.mask;
        fp = fp ^ a.fmask;
      end
      ec = ep;
      fc = fp;
      if (a.kind == 3) begin
        ec = ec ^ a.mask;
        fc = fc ^ a.fmask;
      end
      pc = gf_syndrome(ep, fp) == '0;
      cc = gf_syndrome(ec, fc) == '0;
      if (pc || cc) begin
        s = 0;
        f = (pc != cc) || (ep[DATA_W-1:0] != ec[DATA_W-1:0]);
      end else begin
        int oc_p;
        int oc_c;
        s = 1;
        oc_p = dec_exact(ep, fp, xp);
        oc_c = dec_exact(ec, fc, xc);
        f = gf_syndrome(ep, fp) != gf_syndrome(ec, fc) || oc_p != oc_c ||
            ((ep ^ xp) != (ec ^ xc) && oc_p <= OC_CORR);
      end
      if (a.ruled && !f) begin
        f = pc ? a.rule_clean : a.rule_other;
        s = !pc && !a.rule_fast;
      end
      if (a.forced) begin
        f = 1;
        if (a.fpoint >= 0) s = a.fpoint[0];
        else s = !pc;
      end
      if (!have) begin
        flag = f;
        slow = s;
        have = 1;
      end else begin
        if (f != flag) flag_known = 0;
        if (s != slow) pt_known = 0;
        flag = flag | f;
      end
    end
  endfunction

  // An engine read of a partial write sees the word without that write: the entry's write is the
  // first in AW order of those whose write the engine has not made, found as in df_partial_flag.
  // The read of a patrol write-back sees the word before it.
  function automatic void df_entry_states(input longint w, ref st_t seen[$]);
    int     nw;
    int     id;
    longint key;
    longint ai;
    seen = sts[w];
    // a patrol write-back's read sees the word before the write-back
    if (scrub_live && !rmw_inflight.exists(w)) begin
      core.base_states(w, seen);
      return;
    end
    if (!rmw_inflight.exists(w) || rmw_bad.exists(w) || !rmw_obs.exists(w) || !rmw_ids.exists(w))
      return;
    nw = 0;
    for (int j = 0; j < rmw_obs[w].size(); j++) if (rmw_obs[w][j].we) nw++;
    if (nw >= rmw_ids[w].size()) return;
    id = rmw_ids[w][nw];
    if (!wrs.exists(id)) return;
    key = key_of(w, wrs[id].port);
    ai = -1;
    for (int i = 0; i < pw[key].size(); i++) if (pw[key][i] == id) ai = pbase[key] + i;
    if (ai < 0) return;
    seen.delete();
    for (int i = 0; i < sts[w].size(); i++) if (sts[w][i].pre[wrs[id].port] == ai) seen.push_back(sts[w][i]);
    if (seen.size() == 0) seen = sts[w];
  endfunction

  // tag: bit 0 the scrubber's exit-pass mark, bit 1 the repair mark
  function automatic int df_reading_of(input int lane, input int tag);
    if (lane < PORTS) return DF_READ_PORT;
    if (lane == PORTS) return tag[1] ? DF_READ_REPAIR : DF_READ_ENGINE;
    return tag[0] ? DF_READ_EXIT : DF_READ_PATROL;
  endfunction

  // one access at its lane input in cycle s.c
  function automatic void df_access(input df_lane_t s, input df_acc_t a);
    bit     flag;
    bit     slow;
    bit     fk;
    bit     pk;
    int     reading;
    longint w;
    w = a.word;
    reading = df_reading_of(s.lane, s.tag);
    df_decide(a, flag, slow, fk, pk);
    // an event of unknown point is booked at its fast point, and its window reaches the slow exit
    if (!pk) slow = 0;
    if (!fk) begin
      make_uncertain("an access that the decoder comparison may or may not flag");
      df_give_up("an access that the comparison may or may not flag");
    end
    if (s.lane < PORTS) begin
      if (a.serial >= 0) begin
        df_beat[s.lane][a.serial] = flag;
        df_beat_st[s.lane][a.serial] = (a.kind == 3);
      end
    end
    // the engine's and the scrubber's bookkeeping of their reads
    if (s.lane == PORTS && reading == DF_READ_ENGINE) df_engine_read(w, s.c, flag);
    if (s.lane == PORTS && reading == DF_READ_REPAIR) df_repair_read(w, s.c, flag);
    if (s.lane == PORTS + 1) df_scrub_read(w, s.c, flag, reading == DF_READ_EXIT);
    if (!flag) return;
    begin
      df_ev_t e;
      e.cyc = s.c + (slow ? DF_SLOW_LAT : DF_FAST_LAT);
      e.lane = s.lane;
      e.src = s.lane + ((a.kind == 1 || a.kind == 3) ? 8 : 0);
      e.reading = reading;
      e.slow = slow;
      e.pt_known = pk;
      e.fold = fold_of(w) ^ ((a.kind == 1) ? a.fmask : '0);
      df_add(e);
    end
  endfunction

  // the cycle from which an event shows in STATUS, the latest where its point is not known
  function automatic longint df_shows(input df_ev_t e);
    return e.cyc + DF_LOG_LAG + (e.pt_known ? 0 : DF_SLOW_LAT - DF_FAST_LAT);
  endfunction

  function automatic void df_add(input df_ev_t e);
    longint due;
    if ($test$plusargs("TRACE_DEC"))
      $display("decoder trace %0d: event of lane %0d source %0d reading %0d at fold 0x%0h, %s in %0d%s",
               cycle, e.lane, e.src, e.reading, e.fold, e.slow ? "slow exit" : "fast point", e.cyc,
               e.pt_known ? "" : " (point not known)");
    df_events++;
    df_log.push_back(e);
    if (df_log.size() > 100000) df_give_up("more than 100000 decoder-fault events");
    if (df_shows(e) >= df_clr_status && df_shows(e) < df_stat_lo) df_stat_lo = df_shows(e);
    if (!e.pt_known && e.cyc > df_unk_last) df_unk_last = e.cyc;
    due = e.pt_known ? e.cyc + DF_ALARM_LAG : e.cyc + DF_SLOW_LAT - DF_FAST_LAT + DF_ALARM_LAG;
    tb.u_safety.expect_by(5, due, "decoder fault");
  endfunction

  // ---------------------------------------------------------------------------------------------
  // flagged reads of the engine and the scrubber
  // An engine read of a word with a taken stored fault is the fault's read, which ignores the
  // flag. Otherwise it is a partial write's or a patrol write-back's, whose entry reads once more
  // after a first flagged read.
  function automatic void df_engine_read(input longint w, input longint c, input bit flag);
    int last;
    bit sf;
    if (pp_lane(w, PORTS, c, flag)) return;  // patrol hook: a placed write-back's read
    last = df_eng_last.exists(w) ? df_eng_last[w] : 0;
    sf = 0;
    foreach (inj_sf_el[k]) if (inj_sf_el[k].word == w) begin
      sf = 1;
      if (flag) inj_sf_el[k].has_ev = 0;
    end
    foreach (inj_sfs[k]) if (inj_sfs[k].word == w && inj_sfs[k].taken) begin
      sf = 1;
      if (flag) inj_sfs[k].dec_flag = 1;
    end
    if (sf) return;
    if (!flag) begin
      df_eng_last[w] = 0;
      return;
    end
    df_eng_last[w] = (last == 1) ? 2 : 1;
    if (rmw_inflight.exists(w) && rmw_inflight[w] > 0) df_partial_flag(w, c, last == 1);
    else if (scrub_live) begin
      if (last == 1) begin
        if (!df_wb_skip.exists(w)) df_wb_skip[w] = 0;
        df_wb_skip[w]++;
      end
    end else begin
      make_uncertain("a flagged engine read that the model cannot place");
      df_give_up("a flagged engine read that the model cannot place");
    end
  endfunction

  // the engine wrote word w
  function automatic void df_engine_write(input longint w);
    df_eng_last[w] = 0;
  endfunction

  // A partial write's flagged read has no event and its entry reads again, so the read is taken
  // out of the engine's accesses of the word. After a second flagged read the entry writes poison
  // over the raw data and answers SLVERR.
  function automatic void df_partial_flag(input longint w, input longint c, input bit second);
    int     k;
    int     nw;
    int     id;
    longint rc;
    if (rmw_bad.exists(w) || (scrub_live && !pp_placed()) || !rmw_obs.exists(w) || !rmw_ids.exists(w)) begin
      make_uncertain("a flagged partial-write read that the model cannot place");
      df_give_up("a flagged partial-write read that the model cannot place");
      return;
    end
    k = -1;
    nw = 0;
    for (int j = 0; j < rmw_obs[w].size(); j++) begin
      if (rmw_obs[w][j].we) nw++;
      else k = j;
    end
    // the engine holds the word's lock, so its last read of the word is this one
    if (k < 0 || rmw_obs[w][k].c >= c || rmw_obs[w][k].c < c - DF_LANE_IN - 3) begin
      `SK_ERR(("model: flagged engine read of word 0x%0h at lane input %0d with no read of it at the bank in %0d",
               w, c, c - DF_LANE_IN));
      for (int j = 0; j < rmw_obs[w].size(); j++) $display("model:   engine access of the word in %0d, write %0d", rmw_obs[w][j].c, rmw_obs[w][j].we);
      return;
    end
    rc = rmw_obs[w][k].c;
    for (int j = rmw_early.size() - 1; j >= 0; j--)
    if (rmw_early[j].at == rc + EL_EVENT_LAG) begin
      rmw_placed.delete(rmw_early[j].id);
      rmw_early.delete(j);
    end
    if (nw >= rmw_ids[w].size()) begin
      `SK_ERR(("model: flagged engine read of word 0x%0h with no partial write left for it", w));
      return;
    end
    id = rmw_ids[w][nw];
    if (!second) begin
      // the read is repeated, so it is no read of the write's pair
      rmw_obs[w].delete(k);
      return;
    end
    df_poison_write(id);
  endfunction

  // partial write id writes poison over the raw data whatever the states it meets
  function automatic void df_poison_write(input int id);
    wr_t    x;
    longint w;
    longint key;
    longint ai;
    st_t    keep[$];
    x = wrs[id];
    w = x.word;
    key = key_of(w, x.port);
    ai = -1;
    for (int i = 0; i < pw[key].size(); i++) if (pw[key][i] == id) ai = pbase[key] + i;
    if (ai < 0) begin
      `SK_ERR(("model: partial write %0d of word 0x%0h flagged twice after its states were pruned", id, w));
      return;
    end
    x.dec_poison = 1'b1;
    x.saw_ok = 1'b0;
    x.saw_bad = 1'b0;
    x.ev_set = 1'b0;
    x.ev_multi = 1'b0;
    wrs[id] = x;
    for (int i = 0; i < sts[w].size(); i++) if (sts[w][i].pre[x.port] <= ai) keep.push_back(sts[w][i]);
    sts[w] = keep;
    dirty[w] = 1;
    gc_sweep = 1;
    expand(w);
  endfunction

  // A repair's copy read that is flagged is read again under the lock, so the install takes the
  // second read. After a second flagged read the repair retires with code 9 and no write.
  function automatic void df_repair_read(input longint w, input longint c, input bit flag);
    int last;
    last = df_eng_last.exists(w) ? df_eng_last[w] : 0;
    if (!flag) begin
      df_eng_last[w] = 0;
      return;
    end
    df_eng_last[w] = (last == 1) ? 2 : 1;
    so_rd.delete(w);
    if (last == 1) df_rep_fault.push_back(w);
  endfunction

  // the engine retired a repair in cycle c
  function automatic void df_repair_done(input longint c);
    longint w;
    if ($test$plusargs("TRACE_REPAIR")) $display("repair trace %0d: the engine signals a retirement", c);
    if (df_rep_fault.size() == 0) return;
    w = df_rep_fault.pop_front();
    df_rep9++;
    sr_retire_fault(w, c + DF_REP_DONE_LAG);
  endfunction

  // a patrol read does nothing when flagged; an exit-pass read writes nothing and has no event
  function automatic void df_scrub_read(input longint w, input longint c, input bit flag, input bit exitpass);
    if (ep_pend.exists(w) && !ep_pend[w].read && ep_pend[w].rd >= 0) begin
      if (!exitpass) `SK_ERR(("model: exit-pass read of word 0x%0h without the exit-pass mark at its lane", w));
      ep_lane(w, c, flag);
      return;
    end
    if (exitpass) return;
    if (pp_lane(w, PORTS + 1, c, flag)) return;  // patrol hook: a placed patrol read
    if (!flag) return;
    if (!df_patrol_skip.exists(w)) df_patrol_skip[w] = 0;
    df_patrol_skip[w]++;
  endfunction

  // An exit-pass read whose lane input the model missed, in a pause of the testbench, is taken
  // as not flagged.
  function automatic void df_ep_overdue();
    longint ws[$];
    foreach (ep_pend[w])
    if (!ep_pend[w].read && ep_pend[w].rd >= 0 && longint'(cycle) > ep_pend[w].rd + DF_LANE_IN + 4)
      ws.push_back(w);
    foreach (ws[i]) begin
      if (!df_paused_near(ep_pend[ws[i]].rd + DF_LANE_IN))
        `SK_ERR(("model: exit-pass read of word 0x%0h at the bank in %0d never reached the lane",
                 ws[i], ep_pend[ws[i]].rd));
      ep_lane(ws[i], ep_pend[ws[i]].rd + DF_LANE_IN, 0);
    end
  endfunction

  // ---------------------------------------------------------------------------------------------
  // port beats
  // 1 when the beat now returned on port p was flagged; a self-test that flags nothing still
  // marks the source
  function automatic bit df_rbeat(input int p);
    longint s;
    bit     f;
    s = inj_rx_serial[p];
    if (s < 0 || !df_beat[p].exists(s)) return 0;
    f = df_beat[p][s];
    if (df_beat_st[p][s]) inj_rx_src[p] = 8 + p;
    df_beat[p].delete(s);
    df_beat_st[p].delete(s);
    return f;
  endfunction

  function automatic void df_check_beat(input int p, input int id, input int n, input longint w,
                                        input logic [1:0] resp, input bit poison);
    df_checked++;
    if (resp != R_SLVERR || !poison)
      `SK_ERR(("model: port %0d read id %0h beat %0d word 0x%0h flagged by the decoder comparison: resp %0d poison %0d, expected SLVERR with poison",
               p, id, n, w, resp, poison));
    else df_flagged_beats++;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // registers
  function automatic longint df_key(input df_ev_t e);
    return e.cyc * 64 + e.lane * 2 + (e.slow ? 0 : 1);
  endfunction

  // an event whose point is not known is kept at its fast point
  function automatic longint df_key_lo(input df_ev_t e);
    return df_key(e);
  endfunction

  function automatic longint df_key_hi(input df_ev_t e);
    df_ev_t x;
    if (e.pt_known) return df_key(e);
    x = e;
    x.cyc = e.cyc + DF_SLOW_LAT - DF_FAST_LAT;
    x.slow = 1;
    return df_key(x);
  endfunction

  // events that a register shows in setup cycle t after a clear in access cycle x; 0 when the
  // model cannot tell for some event
  function automatic bit df_window(input longint t, input longint x, ref df_ev_t evs[$]);
    evs.delete();
    if (df_lost) return 0;
    foreach (df_log[i]) begin
      longint lo;
      longint hi;
      lo = df_log[i].cyc + DF_LOG_LAG;
      hi = df_log[i].pt_known ? lo : lo + DF_SLOW_LAT - DF_FAST_LAT;
      if (hi + 1 >= t && lo - 1 <= t) return 0;
      if (hi + 1 >= x && lo - 1 <= x) return 0;
      if (lo >= x && lo < t) evs.push_back(df_log[i]);
    end
    // an access still ahead of its lane output may add an event the read shows
    for (int l = 0; l < DF_LANES; l++) if (df_q[l].size() != 0) return 0;
    if (df_in.size() != 0) return 0;
    return 1;
  endfunction

  function automatic bit df_status_at(input longint t, output bit v);
    df_ev_t evs[$];
    v = 0;
    if (!df_window(t, df_clr_status, evs)) return 0;
    v = evs.size() != 0;
    return 1;
  endfunction

  // STATUS.DEC_FAULT for the interrupt and alarm levels, from the events of earlier cycles
  function automatic bit df_status_now();
    return df_stat_lo < longint'(cycle);
  endfunction

  // an event of unknown point may set the status several cycles apart from the model's guess
  function automatic bit df_irq_unsure();
    return (df_lost && r_irq_enable[8]) || df_unk_last + 16 > longint'(cycle);
  endfunction

  function automatic logic [31:0] df_info(input df_ev_t e);
    return {1'b1, 18'h0, e.slow, 1'b0, 3'(e.reading), 4'(e.src), 4'h0};
  endfunction

  function automatic void df_note_write(input logic [11:0] a);
    if (a == 12'h040 && pstrb[0] && pwdata[8]) begin
      df_clr_status = cycle;
      df_stat_lo = 64'h7fff_ffff_ffff_ffff;
      foreach (df_log[i])
      if (df_shows(df_log[i]) >= df_clr_status && df_shows(df_log[i]) < df_stat_lo)
        df_stat_lo = df_shows(df_log[i]);
    end
    if (a == 12'h06c && pstrb[0] && pwdata[2]) df_clr_first = cycle;
    if (a == 12'h06c && pstrb[0] && pwdata[3]) df_clr_last = cycle;
  endfunction

  // the decoder-fault registers; 1 when a is one of them
  function automatic bit df_apb_xfer(input logic [11:0] a);
    bit          exp_err;
    logic [31:0] exp;
    bit          chk;
    longint      t;
    df_ev_t      evs[$];
    if (!(a >= 12'h240 && a <= 12'h250)) return 0;
    exp_err = pwrite && a == 12'h240 && !pprot[0];
    if (pslverr !== exp_err)
      `SK_ERR(("model: apb %s 0x%03h prot %b pslverr %0d, expected %0d", pwrite ? "write" : "read",
               a, pprot, pslverr, exp_err));
    if (exp_err) return 1;
    if (pwrite) begin
      if (a == 12'h240 && pstrb != 0) df_clr_count = cycle;
      return 1;
    end
    t = longint'(cycle) - 1;
    exp = '0;
    case (a)
      12'h240: chk = df_window(t, df_clr_count, evs);
      12'h244, 12'h248: chk = df_window(t, df_clr_first, evs);
      default: chk = df_window(t, df_clr_last, evs);
    endcase
    if (!chk) begin
      df_skipped++;
      return 1;
    end
    if (a == 12'h240) exp = (evs.size() > 16'hffff) ? 32'hffff : 32'(evs.size());
    else if (evs.size() != 0) begin
      int k;
      bit amb;
      // the first capture takes the least key, the last the greatest; an event of unknown point
      // lies anywhere from its fast-point key to its slow-exit key
      k = 0;
      foreach (evs[i]) begin
        if (a <= 12'h248 && df_key_hi(evs[i]) < df_key_hi(evs[k])) k = i;
        if (a > 12'h248 && df_key_lo(evs[i]) > df_key_lo(evs[k])) k = i;
      end
      amb = !evs[k].pt_known;
      foreach (evs[i]) begin
        if (i == k) continue;
        if (a <= 12'h248 && df_key_lo(evs[i]) < df_key_hi(evs[k])) amb = 1;
        if (a > 12'h248 && df_key_hi(evs[i]) > df_key_lo(evs[k])) amb = 1;
      end
      if (amb) begin
        df_skipped++;
        return 1;
      end
      exp = (a == 12'h244 || a == 12'h24c) ? 32'(evs[k].fold) : df_info(evs[k]);
    end
    df_checked++;
    if (prdata !== exp)
      `SK_ERR(("model: apb read 0x%03h returned 0x%08h, expected 0x%08h (%0d decoder-fault events in view)",
               a, prdata, exp, evs.size()));
    return 1;
  endfunction

  function automatic int dec_count_now();
    df_ev_t evs[$];
    if (!df_window(longint'(cycle), df_clr_count, evs)) return -1;
    return (evs.size() > 16'hffff) ? 16'hffff : evs.size();
  endfunction

  function automatic void df_report();
    $display("model: decoder faults: %0d events predicted, %0d flagged beats checked, %0d register reads checked, %0d not checked, %0d repairs retired with code 9, lane input %0d cycles after the bank output%s",
             df_events, df_flagged_beats, df_checked, df_skipped, df_rep9, df_in_lag,
             df_lost ? {", given up after: ", df_why} : "");
    for (int l = 0; l < DF_LANES; l++)
    if (df_force_n[l] > 0)
      $display("model: lane %0d still had %0d forced accesses to come", l, df_force_n[l]);
  endfunction

endclass

sk_model_dec_core dec_core = new();

function automatic void df_reset();
  dec_core.df_reset();
endfunction

function automatic void dec_force(input int lane, input int count = 1, input int point = -1);
  dec_core.dec_force(lane, count, point);
endfunction

function automatic void dec_force_off(input int lane);
  dec_core.dec_force_off(lane);
endfunction

function automatic int dec_force_left(input int lane);
  return df_force_n[lane];
endfunction

function automatic longint df_push(input int src, input longint w, input longint serial,
                                   input int kind, input logic [M_STORED_W-1:0] mask,
                                   input logic [M_FOLD_W-1:0] fmask);
  return dec_core.df_push(src, w, serial, kind, mask, fmask);
endfunction

function automatic bit df_st_drop();
  return dec_core.df_st_drop();
endfunction

function automatic void df_step();
  dec_core.df_step();
endfunction

function automatic void df_engine_write(input longint w);
  dec_core.df_engine_write(w);
endfunction

function automatic bit df_rbeat(input int p);
  return dec_core.df_rbeat(p);
endfunction

function automatic void df_check_beat(input int p, input int id, input int n, input longint w,
                                      input logic [1:0] resp, input bit poison);
  dec_core.df_check_beat(p, id, n, w, resp, poison);
endfunction

function automatic bit df_status_at(input longint t, output bit v);
  return dec_core.df_status_at(t, v);
endfunction

function automatic bit df_status_now();
  return dec_core.df_status_now();
endfunction

function automatic bit df_irq_unsure();
  return dec_core.df_irq_unsure();
endfunction

function automatic void df_note_write(input logic [11:0] a);
  dec_core.df_note_write(a);
endfunction

function automatic bit df_apb_xfer(input logic [11:0] a);
  return dec_core.df_apb_xfer(a);
endfunction

function automatic int dec_count_now();
  return dec_core.dec_count_now();
endfunction

function automatic void df_report();
  dec_core.df_report();
endfunction

// the monitors' entry points
function automatic void mon_lane(input longint c, input int lane, input longint fold, input int tag);
  df_lane_mon = 1;
  dec_core.df_lane_in(c, lane, fold, tag);
endfunction

function automatic void mon_repair_done(input longint c);
  dec_core.df_repair_done(c);
endfunction

function automatic void dec_lane_rule(input int lane, input bit flag_clean, input bit flag_other,
                                     input bit other_at_fast);
  dec_core.dec_lane_rule(lane, flag_clean, flag_other, other_at_fast);
endfunction

function automatic void dec_lane_rule_off();
  for (int l = 0; l < DF_LANES; l++) dec_core.dec_lane_rule(l, 0, 0, 0);
endfunction

function automatic void dec_lane_once(input int lane);
  dec_core.dec_force(lane, 1, -1);
endfunction
