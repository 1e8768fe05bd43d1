// the patrol placed at its accesses

// intake sources, as the engine's monitor names them
localparam int EN_PORT = 0;
localparam int EN_SCRUB = 1;
localparam int EN_INJ = 2;
localparam int EN_REP = 3;

// a placed read reaches its lane input 3 cycles after its bank accept, and is overdue 8 later
localparam int PP_LANE_IN = 3;
localparam int PP_LANE_LATE = PP_LANE_IN + 8;

// write-back actions of a decode
localparam int PP_NONE = 0;
localparam int PP_CORRECT = 1;
localparam int PP_POISON = 2;
localparam int PP_UNKNOWN = -1;

typedef struct packed {
  longint c;
  int     kind;
  int     port;
} en_alloc_t;

// intake takes of each word, oldest first
en_alloc_t en_alloc[longint][$];

// A patrol read or a write-back's read, from its bank accept to its lane input, where the decoder
// comparison's flag decides whether its event counts. A write-back's read then decides its write.
typedef struct packed {
  longint id;
  longint word;
  longint rd;
  longint taken;
  bit     amb;
  bit     has_ev;
  ev_t    ev;
  int     act;
  int     flags;
  bit     decided;
} pp_rd_t;

// events of placed reads, taken in their decode cycle as the error log takes them
typedef struct packed {
  longint at;
  ev_t    ev;
} pp_ev_t;

bit pp_on;
bit pp_ending;
pp_ev_t pp_evq[$];
longint pp_last_at;
pp_rd_t pp_rd[$];
pp_rd_t pp_wb[longint];
st_t pp_sts[longint][$];
// write-backs that patrol reads called for, and words whose read left it open, by word
int pp_due[longint];
bit pp_maybe[longint];
longint pp_seq;
int pp_reads;
int pp_events;
int pp_wbs;
int pp_met;
int pp_writes;
int pp_flagged;
int pp_lost_n;

// the scrubber's accesses of one cycle, from the crossbar monitor
longint mon_sc_cyc = -1;
int mon_sc_n;
int mon_sc_bank[64];
int mon_sc_row[64];
bit mon_sc_we[64];
bit mon_sc_exit[64];

class sk_model_patrol_core;

  function automatic void pp_reset();
    pp_on = 0;
    pp_ending = 0;
    pp_rd.delete();
    pp_wb.delete();
    pp_evq.delete();
    pp_last_at = -100;
    pp_sts.delete();
    pp_due.delete();
    pp_maybe.delete();
    en_alloc.delete();
  endfunction

  // The patrol is placed where the monitor gives its accesses and automatic repair is on when it
  // starts, since only then can its hard faults make requests.
  function automatic void pp_start();
    if (!inj_mon) return;
    if (!r_repair_auto && !$test$plusargs("PATROL_PLACED")) return;
    if (!pp_on) $display("model: the patrol is placed at its accesses from cycle %0d", cycle);
    pp_on = 1;
    pp_ending = 0;
    scrub_unsettled = 0;
  endfunction

  // the test turned the patrol off; the placed patrol ends once its reads and write-backs are done
  function automatic void pp_settle();
    pp_ending = 1;
    pp_end_check();
  endfunction

  function automatic bit pp_busy();
    if (pp_rd.size() != 0 || pp_wb.size() != 0 || pp_evq.size() != 0) return 1;
    foreach (pp_due[w]) if (pp_due[w] > 0) return 1;
    return 0;
  endfunction

  function automatic void pp_end_check();
    if (!pp_on || !pp_ending) return;
    if (r_scrub_enable && r_scrub_period != 0) begin
      pp_ending = 0;
      return;
    end
    if (pp_busy()) return;
    pp_on = 0;
    pp_ending = 0;
    pp_due.delete();
    pp_maybe.delete();
    scrub_live = 0;
    scrub_unsettled = 0;
  endfunction

  function automatic void pp_lost(input string why);
    pp_lost_n++;
    make_uncertain(why);
    inj_core.el_lost(why);
    if (sr_core.sr_gate_now()) sr_core.sr_give_up(why);
  endfunction

  // intake takes, and the entry that an engine access of a word belongs to
  function automatic void pp_alloc(input longint c, input int kind, input int port, input longint w);
    en_alloc_t a;
    if (!tb.armed) return;
    a.c = c;
    a.kind = kind;
    a.port = port;
    en_alloc[w].push_back(a);
    if (en_alloc[w].size() > 8) void'(en_alloc[w].pop_front());
    if (kind == EN_PORT && !rmw_inflight.exists(w))
      `SK_ERR(("model: the engine took a partial write of word 0x%0h from port %0d, and no partial write of the word is in flight",
               w, port));
    if (kind == EN_SCRUB && pp_on) pp_wb_take(w, c);
  endfunction

  function automatic int pp_kind_at(input longint w, input longint c);
    if (!en_alloc.exists(w)) return -1;
    for (int i = en_alloc[w].size() - 1; i >= 0; i--) if (en_alloc[w][i].c < c) return en_alloc[w][i].kind;
    return -1;
  endfunction

  // decodes
  // the states of w at a read accepted at its bank in cycle c
  function automatic void pp_states_at(input longint w, input longint c, output st_t seen[$]);
    touch(w);
    seen = sts[w];
    sr_core.sr_copy_filter(w, c, seen);
  endfunction

  function automatic int pp_act_of(input logic [4:0] om);
    if (om == 5'b00001 || om == 5'b10000) return PP_NONE;
    if (om == 5'b00010) return PP_CORRECT;
    if ((om & 5'b10011) == 0) return PP_POISON;
    return PP_UNKNOWN;
  endfunction

  // the event and action of a read over the states it may meet; amb where they differ
  function automatic void pp_judge(input longint w, input int source, ref pp_rd_t r);
    bit first;
    first = 1;
    r.amb = 0;
    r.has_ev = 0;
    r.ev = '0;
    r.act = PP_NONE;
    foreach (pp_sts[r.id][i]) begin
      logic [4:0] om;
      bit         has;
      ev_t        e;
      int         act;
      om  = classify(pp_sts[r.id][i], w);
      has = (om != 5'b00001);
      e   = has ? make_event(pp_sts[r.id][i], w, source, om) : '0;
      act = pp_act_of(om);
      if (act == PP_UNKNOWN) r.amb = 1;
      if (first) begin
        r.has_ev = has;
        r.ev = e;
        r.act = act;
        first = 0;
      end else if (has != r.has_ev || e != r.ev || act != r.act) r.amb = 1;
    end
  endfunction

  function automatic pp_rd_t pp_new(input longint w, input longint c);
    pp_rd_t r;
    r = '0;
    r.id = pp_seq++;
    r.word = w;
    r.rd = c;
    r.taken = -1;
    return r;
  endfunction

  // a patrol read accepted at its bank in cycle c
  function automatic void pp_patrol_read(input longint w, input longint c);
    pp_rd_t r;
    st_t    seen[$];
    r = pp_new(w, c);
    pp_states_at(w, c, seen);
    pp_sts[r.id] = seen;
    pp_judge(w, PORTS + 1, r);
    pp_rd.push_back(r);
    pp_reads++;
  endfunction

  // the event of a read accepted at its bank in cycle rd, due in its decode cycle
  function automatic void pp_event(input ev_t e, input longint rd);
    pp_ev_t x;
    int     i;
    x.at = rd + EL_EVENT_LAG;
    x.ev = e;
    i = pp_evq.size();
    while (i > 0 && pp_evq[i-1].at > x.at) i--;
    pp_evq.insert(i, x);
    pp_events++;
  endfunction

  // the patrol read of w at its lane input
  function automatic void pp_patrol_lane(input int k, input bit flag);
    pp_rd_t r;
    r = pp_rd[k];
    pp_rd.delete(k);
    if (flag) begin
      pp_flagged++;
      pp_sts.delete(r.id);
      return;
    end
    if (r.amb) begin
      pp_lost($sformatf("a patrol read of word 0x%0h, which holds several possible states", r.word));
      pp_maybe[r.word] = 1;
    end else begin
      if (r.has_ev) pp_event(r.ev, r.rd);
      if (r.act != PP_NONE) begin
        if (!pp_due.exists(r.word)) pp_due[r.word] = 0;
        pp_due[r.word]++;
      end
    end
    pp_sts.delete(r.id);
  endfunction

  // the intake took a write-back of w in cycle c
  function automatic void pp_wb_take(input longint w, input longint c);
    pp_rd_t r;
    if (pp_wb.exists(w))
      `SK_ERR(("model: a second patrol write-back of word 0x%0h taken in cycle %0d while the one taken in %0d is open",
               w, c, pp_wb[w].taken));
    if (pp_due.exists(w) && pp_due[w] > 0) pp_due[w]--;
    else if (!pp_maybe.exists(w))
      `SK_ERR(("model: the engine took a patrol write-back of word 0x%0h in cycle %0d that no patrol read called for",
               w, c));
    pp_maybe.delete(w);
    r = pp_new(w, -1);
    r.taken = c;
    pp_wb[w] = r;
    pp_wbs++;
    if (rmw_inflight.exists(w)) pp_met++;
  endfunction

  // the write-back's read of w at its lane input: a flagged read is repeated once, and a second
  // flag ends the write-back with no write
  function automatic void pp_wb_lane(input longint w, input bit flag);
    pp_rd_t r;
    r = pp_wb[w];
    if (flag) begin
      pp_flagged++;
      r.flags++;
      r.rd = -1;
      pp_sts.delete(r.id);
      if (r.flags >= 2) pp_wb.delete(w);
      else pp_wb[w] = r;
      return;
    end
    if (r.amb) pp_lost($sformatf("a patrol write-back of word 0x%0h, which holds several possible states", w));
    else if (r.has_ev) pp_event(r.ev, r.rd);
    r.decided = 1;
    if (!r.amb && r.act == PP_NONE) begin
      pp_sts.delete(r.id);
      pp_wb.delete(w);
      return;
    end
    pp_wb[w] = r;
  endfunction

  // an engine access of w in cycle c that belongs to a write-back; 0 for any other entry's
  function automatic bit pp_engine(input longint w, input longint c, input bit we);
    pp_rd_t r;
    st_t    seen[$];
    if (!pp_on || pp_kind_at(w, c) != EN_SCRUB) return 0;
    if (!pp_wb.exists(w)) begin
      `SK_ERR(("model: an engine %s of word 0x%0h in cycle %0d for a patrol write-back that the model does not hold",
               we ? "write" : "read", w, c));
      return 1;
    end
    r = pp_wb[w];
    if (!we) begin
      if (r.rd >= 0 || r.decided)
        `SK_ERR(("model: a further engine read of word 0x%0h in cycle %0d for its patrol write-back", w, c));
      r.rd = c;
      pp_states_at(w, c, seen);
      pp_sts[r.id] = seen;
      pp_judge(w, PORTS, r);
      pp_wb[w] = r;
      return 1;
    end
    if (!r.decided) begin
      `SK_ERR(("model: the engine wrote word 0x%0h in cycle %0d for a patrol write-back whose read it has not decoded",
               w, c));
      return 1;
    end
    pp_wb_write(w, c);
    return 1;
  endfunction

  // The write-back's write: the word as its read decoded it, corrected or poisoned over the raw
  // data. Reads accepted before it keep the states from before it.
  function automatic void pp_wb_write(input longint w, input longint c);
    pp_rd_t r;
    st_t    nxt [$];
    bit     have[string];
    r = pp_wb[w];
    sr_core.sr_partials_after(w);
    sr_core.sr_snap(w, c, sr_spare_of(w) >= 0);
    foreach (pp_sts[r.id][i]) begin
      st_t   ns;
      string k;
      ns = core.scrub_of(pp_sts[r.id][i], w);
      k  = $sformatf("%h", ns);
      if (have.exists(k)) continue;
      have[k] = 1;
      nxt.push_back(ns);
    end
    sts[w] = nxt;
    dirty[w] = 1;
    gc_sweep = 1;
    expand(w);
    el_exact = c;
    el_written(w);
    el_exact = -1;
    df_engine_write(w);
    pp_writes++;
    pp_sts.delete(r.id);
    pp_wb.delete(w);
    gc(w);
  endfunction

  // hooks of the bank cycle, the lanes and the error log
  function automatic void pp_bank_cycle(input longint c);
    if (!pp_on || mon_sc_cyc != c) return;
    for (int i = 0; i < mon_sc_n; i++)
    if (!mon_sc_we[i] && !mon_sc_exit[i]) pp_patrol_read(word_at(mon_sc_bank[i], mon_sc_row[i]), c);
  endfunction

  // a read at the patrol's or the engine's lane input; 1 where it is a placed read
  function automatic bit pp_lane(input longint w, input int lane, input longint c, input bit flag);
    if (!pp_on) return 0;
    if (lane == PORTS + 1) begin
      foreach (pp_rd[k])
      if (pp_rd[k].word == w) begin
        pp_patrol_lane(k, flag);
        return 1;
      end
      return 0;
    end
    if (!pp_wb.exists(w) || pp_wb[w].rd < 0 || pp_wb[w].decided) return 0;
    pp_wb_lane(w, flag);
    return 1;
  endfunction

  // the states the lane's decoders meet
  function automatic bit pp_seen(input longint w, input int lane, ref st_t seen[$]);
    if (!pp_on) return 0;
    if (lane == PORTS + 1) begin
      foreach (pp_rd[k])
      if (pp_rd[k].word == w) begin
        seen = pp_sts[pp_rd[k].id];
        return 1;
      end
      return 0;
    end
    if (lane != PORTS || !pp_wb.exists(w) || pp_wb[w].rd < 0 || pp_wb[w].decided) return 0;
    seen = pp_sts[pp_wb[w].id];
    return 1;
  endfunction

  // reads whose decode is still to come hold the error log's items back
  function automatic longint pp_horizon(input longint h);
    longint k;
    if (pp_evq.size() != 0 && 2 * pp_evq[0].at + 1 < h) h = 2 * pp_evq[0].at + 1;
    foreach (pp_rd[i]) begin
      k = 2 * (pp_rd[i].rd + EL_EVENT_LAG) + 1;
      if (k < h) h = k;
    end
    foreach (pp_wb[w])
    if (pp_wb[w].rd >= 0 && !pp_wb[w].decided) begin
      k = 2 * (pp_wb[w].rd + EL_EVENT_LAG) + 1;
      if (k < h) h = k;
    end
    return h;
  endfunction

  // Events are taken in their decode cycle. A read whose lane input the model missed, in a pause of
  // the testbench, is taken as not flagged.
  function automatic void pp_step();
    longint late;
    while (pp_evq.size() != 0 && pp_evq[0].at <= longint'(cycle)) begin
      pp_ev_t x;
      x = pp_evq.pop_front();
      el_exact = x.at;
      event_in(x.ev, x.at + 4);
      el_exact = -1;
      pp_last_at = x.at;
    end
    if (!pp_on) return;
    // the counters, captures and status show an event from D + 3, so register reads near a
    // placed event are not checked
    scrub_unsettled = (pp_last_at >= longint'(cycle) - 6) ||
                      (pp_evq.size() != 0 && pp_evq[0].at <= longint'(cycle) + 3);
    late = longint'(cycle) - PP_LANE_LATE;
    while (pp_rd.size() != 0 && pp_rd[0].rd < late) begin
      if (!dec_core.df_paused_near(pp_rd[0].rd + PP_LANE_IN))
        `SK_ERR(("model: patrol read of word 0x%0h at the bank in %0d never reached the lane",
                 pp_rd[0].word, pp_rd[0].rd));
      pp_patrol_lane(0, 0);
    end
    begin
      longint ws[$];
      foreach (pp_wb[w]) if (pp_wb[w].rd >= 0 && !pp_wb[w].decided && pp_wb[w].rd < late) ws.push_back(w);
      foreach (ws[i]) begin
        if (!dec_core.df_paused_near(pp_wb[ws[i]].rd + PP_LANE_IN))
          `SK_ERR(("model: write-back read of word 0x%0h at the bank in %0d never reached the lane",
                   ws[i], pp_wb[ws[i]].rd));
        pp_wb_lane(ws[i], 0);
      end
    end
    pp_end_check();
  endfunction

  function automatic void pp_report();
    if (pp_on)
      foreach (pp_due[w])
      if (pp_due[w] > 0)
        `SK_ERR(("model: a patrol read of word 0x%0h found an error and no write-back was taken", w));
    if (pp_reads != 0 || pp_wbs != 0)
      $display("model: placed patrol: %0d patrol reads, %0d write-backs taken (%0d with a partial write of the word in flight), %0d written, %0d events placed, %0d flagged reads, %0d reads of several possible states",
               pp_reads, pp_wbs, pp_met, pp_writes, pp_events, pp_flagged, pp_lost_n);
  endfunction

endclass

sk_model_patrol_core pp_core = new();

function automatic bit pp_placed();
  return pp_on;
endfunction

function automatic void pp_reset();
  pp_core.pp_reset();
endfunction

function automatic void pp_start();
  pp_core.pp_start();
endfunction

function automatic void pp_settle();
  pp_core.pp_settle();
endfunction

function automatic bit pp_engine(input longint w, input longint c, input bit we);
  return pp_core.pp_engine(w, c, we);
endfunction

function automatic void pp_bank_cycle(input longint c);
  pp_core.pp_bank_cycle(c);
endfunction

function automatic bit pp_lane(input longint w, input int lane, input longint c, input bit flag);
  return pp_core.pp_lane(w, lane, c, flag);
endfunction

function automatic bit pp_seen(input longint w, input int lane, ref st_t seen[$]);
  return pp_core.pp_seen(w, lane, seen);
endfunction

function automatic longint pp_horizon(input longint h);
  return pp_core.pp_horizon(h);
endfunction

function automatic void pp_step();
  pp_core.pp_step();
endfunction

function automatic void pp_report();
  pp_core.pp_report();
endfunction

// the monitors' entry points: an intake take, and the scrubber's accesses of a cycle
function automatic void mon_alloc(input longint c, input int kind, input int port, input longint w);
  pp_core.pp_alloc(c, kind, port, w);
endfunction

function automatic void mon_scrub(input longint c, input int b, input int row, input bit we,
                                  input bit exitpass);
  if (c != mon_sc_cyc) begin
    mon_sc_cyc = c;
    mon_sc_n = 0;
  end
  mon_sc_bank[mon_sc_n] = b;
  mon_sc_row[mon_sc_n] = row;
  mon_sc_we[mon_sc_n] = we;
  mon_sc_exit[mon_sc_n] = exitpass;
  mon_sc_n++;
endfunction
