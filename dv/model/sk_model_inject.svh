// injection unit, repeat-address detection, hard-fault list and interrupt spacing

localparam logic [31:0] INJ_KEY1 = 32'h494E4A31;
localparam logic [31:0] INJ_KEY2 = 32'h494E4A32;
localparam int INJ_MASK_REGS = 9;
localparam int INJ_HARD_N = 8;
localparam int INJ_REPEAT_N = 8;
localparam int INJ_MAX_BEATS = 64;

// strap as the block sees it
logic [2:0] inj_strap_q;

longint inj_strap_stable;
longint inj_rst_cycle;

// lock and registers
bit inj_unlocked;

bit inj_seq;
logic [31:0] inj_ctrl;
bit inj_armed;
logic [M_FOLD_W-1:0] inj_match;
logic [M_FOLD_W-1:0] inj_mmask;
logic [15:0] inj_nth;
logic [15:0] inj_seed;
logic [15:0] inj_lfsr;
logic [ROW_W-1:0] inj_row_flip;
logic [M_FOLD_W-1:0] inj_fold_flip;
logic [M_STORED_W-1:0] inj_mask;
longint inj_fired;
logic [31:0] inj_last;
int inj_count;
int inj_draws;

// the position draw, one candidate a cycle; edges up to inj_draw_last are applied
bit inj_drawing;

int inj_draw_want;
int inj_draw_got;
int inj_draw_region;
int inj_draw_size;
int inj_draw_base;
int inj_draw_kbits;
longint inj_draw_last;
bit inj_draw_fired;
longint inj_draw_end;
bit inj_masks_unknown;

// Stored faults fired and not yet resolved in the word states, oldest first. The last one waits
// for the engine while inj_wait is set. A taken fault stays open to reads accepted at the bank
// before the engine's lock covered the word, and is resolved once those have returned.
typedef struct {
  longint                sid;
  longint                word;
  logic [M_STORED_W-1:0] mask;
  int                    port;
  bit                    read;
  longint                serial;
  longint                min_pre;
  bit                    open;
  bit                    taken;
  longint                take;
  longint                items;
  int                    own;
  longint                rd;
  longint                wr;
  bit                    rmw_bad;
  bit                    dec_flag;  // its engine read was flagged by the decoder comparison
} inj_sf_t;

// the engine's read event and write of a stored fault resolved in the word states, waiting for
// the monitor to show the engine's accesses
typedef struct {
  longint word;
  bit     has_ev;
  ev_t    ev;
  longint rd;
  longint wr;
} inj_sf_el_t;

inj_sf_el_t inj_sf_el[$];

inj_sf_t inj_sfs[$];
bit inj_wait;
longint inj_sid;
longint inj_trigger_sid;

// port accesses waiting for their bank, matched to the monitor's accesses: read beats by serial,
// full writes by write id
typedef struct {
  longint serial;
  longint word;
  longint acc;
  bit     out;
} inj_ra_t;

typedef struct {
  int     id;
  longint word;
} inj_wa_t;

inj_ra_t inj_ra[4][$];
inj_wa_t inj_wa[4][$];
longint inj_rx_acc[4];

// the bank-access monitor and its sample of one cycle
bit inj_mon = 1'b0;

bit inj_nomon_told;
longint mon_cyc = -1;
int mon_in_n;
int mon_in_bank[32];
int mon_in_src[32];
int mon_in_row[32];
int mon_out_n;
int mon_out_bank[32];
int mon_out_src[32];
int mon_out_row[32];
bit mon_take_v;
longint mon_take_word;
logic [M_STORED_W-1:0] mon_take_mask;

// register fields that a firing or a take changed lately, checked once settled
longint inj_stat_chg;
longint inj_fired_chg;

// the last read-return firing, dropped when the unit locks in its cycle
longint inj_rr_cycle;
int inj_rr_port;
longint inj_rr_serial;
longint inj_rr_fired;
logic [31:0] inj_rr_last;

// faulted read beats by port and serial: kind, masks, victim word
typedef struct {
  int                    kind;
  logic [M_STORED_W-1:0] mask;
  logic [M_FOLD_W-1:0]   fmask;
  longint                victim;
} inj_beat_t;

inj_beat_t inj_beats[4][longint];
// masks of the last self-test firing, the lane access it fired on, and the serial of each port's
// beat now returned
logic [M_STORED_W-1:0] inj_st_mask;
logic [M_FOLD_W-1:0] inj_st_fmask;
longint df_st_id;
longint inj_rx_serial[4];
longint inj_rd_serial[4];
longint inj_rd_taken[4];

// last received beat of each port, for exact checks in tests
logic [DATA_W-1:0] inj_rx_data[4];

logic [1:0] inj_rx_resp[4];
bit inj_rx_poison[4];
int inj_rx_src[4];
logic [M_FOLD_W-1:0] inj_rx_fmask[4];
bit inj_rx_flip[4];

// repeat-address list and hard-fault list
logic [M_FOLD_W-1:0] rp_fold[INJ_REPEAT_N];

bit rp_valid[INJ_REPEAT_N];
bit rp_flag[INJ_REPEAT_N];
int rp_ptr;
longint rp_made[INJ_REPEAT_N];
logic [M_FOLD_W-1:0] hd_fold[INJ_HARD_N];
// repair hook: cycle each entry was made, its REPAIRED and REFUSED marks, marks of either value
longint hd_made[INJ_HARD_N];
bit hd_rep[INJ_HARD_N];
bit hd_ref[INJ_HARD_N];
bit hd_amb[INJ_HARD_N];
int hd_n;
bit hd_ovf;
// cycle in which the overflow was last set, and the counting cycle (D + 3) of recent hard faults
longint hd_ovf_cyc;
longint hf_d3[$];
bit hf_exact[$];
int hard_count;
bit el_unsure;
int hard_seen;
int el_checked;
int el_given_up;
string el_why;

// Events and writes reach the list in the order of their cycles at the decoder and the bank, a
// write first in a tie. Each is keyed 2 x cycle for a write and 2 x cycle + 1 for an event. A port
// read's event and a port's full write (bank accept) have exact keys from the monitor. The others get the key of the cycle the model learns of them, and are known only to
// lie after their port handshake. Items wait in key order until no item with a lower key can
// still come, and are then taken. An item whose earliest key is not above the latest key of an
// item already taken at its address may have met the list in the other order. The address is
// then marked, and an event at a marked address ends the prediction.
// An event's cycle is the one in which the lane's full output holds the decode, EL_EVENT_LAG
// cycles after the read's bank accept (lane input loaded 3 cycles after the accept, decision
// register DEC_LAT = 8 cycles later, comparison register one more). A write accepted in that
// cycle is taken first.
localparam int EL_EVENT_LAG = 13;

typedef struct {
  longint key;
  longint lo;
  bit     is_event;
  bit     norep;  // a repair's copy read, no part in repeat-address detection
  bit     noreq;  // an event whose read had its row flipped, no repair request
  ev_t    e;
  longint due;
  longint word;
  longint trigger;
} el_item_t;

el_item_t el_buf[$];
longint rp_last[longint];
string rp_marked[longint];
bit rp_order_lost;
longint el_exact;
bit el_norep;
bit el_noreq;
longint el_enter_key;

// The engine's accesses of a word whose partial writes in flight all come from one port, with
// nothing else that the engine may take for the word, are those writes' reads and writes in AW
// order, so their events and rewrites get exact keys.
typedef struct {
  longint c;
  bit     we;
} rmw_obs_t;

int rmw_inflight[longint];
int rmw_port[longint];
rmw_obs_t rmw_obs[longint][$];
bit rmw_bad[longint];
longint mon_rmw_cyc = -1;
int mon_rmw_n;
int mon_rmw_bank[32];
int mon_rmw_row[32];
bit mon_rmw_we[32];
bit mon_rmw_rep[32];
int mon_rmw_spare[32];

// Partial writes of each word from their W beats to their B, in AW order. Where the monitor
// places the engine's read of one of them, its event is due in the read's decode cycle.
typedef struct {
  int     id;
  longint at;
} rmw_early_t;

int rmw_ids[longint][$];
bit rmw_open[int];
bit rmw_placed[int];
rmw_early_t rmw_early[$];
int rmw_early_n;
int rmw_late_n;

// repair hook: copy reads of repairs seen at the banks whose install is still to come
longint so_rd[longint];

// Decodes and write-backs of an exit scrub pass, from the model's pass over the retained bank,
// wait for the scrubber's accesses of their rows: the first is the read, whose event is taken in
// its decode cycle, and the second the write-back, whose rewritten flag is set in its own cycle.
typedef struct {
  ev_t ev;
  bit  wb;
  bit  read;
  // decoder hook: the scrubber's read at the bank, whose event waits for its lane input, and the
  // word's states before the pass, kept where the read is flagged
  longint rd;
  st_t base;
} ep_item_t;

ep_item_t ep_pend[longint];
int ep_placed;

// events and writes at each address, and those of the access that fired a stored fault, whose
// order against the fault is known
longint rp_items[longint];

// interrupt spacing monitor
bit irq_q;

longint irq_fall;
int irq_fall_spacing;
longint irq_cond_chg;
bit irq_cond_q;
longint irq_rises;
int irq_spacing_checked;
// cycles in which the pin was checked, and those with the pin high
longint irq_checked;
longint irq_checked_high;

always @(posedge clk) begin
  if (!rst_n) begin
    inj_strap_q <= '0;
    inj_strap_stable = cycle;
    inj_rst_cycle = cycle;
  end else begin
    inj_strap_q <= {inj_strap_q[1:0], inj_strap};
    if (inj_strap_q[2] != inj_strap_q[1] || inj_strap_q[1] != inj_strap_q[0] ||
        inj_strap_q[0] != inj_strap)
      inj_strap_stable = cycle;
    // the strap falling locks the unit
    if (inj_strap_q[2] && !inj_strap_q[1]) begin
      inj_lock();
      inj_seq = 0;
    end
    inj_draw_to(cycle - 2);
    if (tb.armed) inj_sf_step();
  end
end

always @(posedge clk) begin
  if (!rst_n || !tb.armed || uncertain || (el_unsure && r_irq_enable[2]) ||
      ((r_irq_enable & 9'h017) != 0 && el_irq_late()) ||
      (r_irq_enable[7:6] != 0 && sr_irq_unsure()) || rmw_irq_unsure() ||
      (r_irq_enable[8] && df_irq_unsure())) begin
    irq_q <= irq;
    irq_cond_chg = cycle;
    irq_cond_q = 0;
  end else begin
    bit cond;
    cond = el_irq_cond();
    irq_checked++;
    if (irq === 1'b1) irq_checked_high++;
    if (cond != irq_cond_q) irq_cond_chg = cycle;
    irq_cond_q = cond;
    // the counter loads the spacing of the cycle after the fall
    if (irq_q && !irq) begin
      irq_fall = cycle;
      irq_fall_spacing = r_irq_spacing;
    end
    if (!irq_q && irq) begin
      irq_rises++;
      if (irq_fall >= 0 && irq_fall_spacing != 0) begin
        irq_spacing_checked++;
        if (cycle - irq_fall < longint'(irq_fall_spacing))
          `SK_ERR(("model: irq rose %0d cycles after it fell, IRQ_SPACING %0d at the fall",
                   cycle - irq_fall, irq_fall_spacing));
      end
      if (!cond && cycle - irq_cond_chg > 6)
        `SK_ERR(("model: irq rose with no enabled STATUS bit set"));
    end
    if (irq && !cond && cycle - irq_cond_chg > 6)
      `SK_ERR(("model: irq high with no enabled STATUS bit set for %0d cycles", cycle - irq_cond_chg));
    if (!irq && cond && cycle - irq_cond_chg > 8 &&
        (irq_fall < 0 || cycle - irq_fall > longint'(irq_fall_spacing) + 8))
      `SK_ERR(("model: irq low with an enabled STATUS bit set, %0d cycles after it fell (spacing %0d)",
               irq_fall < 0 ? -1 : cycle - irq_fall, irq_fall_spacing));
    irq_q <= irq;
  end
end

class sk_model_inject_core;

  function automatic void inj_reset();
    inj_unlocked = 0;
    inj_seq = 0;
    inj_ctrl = '0;
    inj_armed = 0;
    inj_match = '0;
    inj_mmask = '0;
    inj_nth = '0;
    inj_seed = 16'h0001;
    inj_lfsr = 16'h0001;
    inj_row_flip = '0;
    inj_fold_flip = '0;
    inj_mask = '0;
    inj_fired = 0;
    inj_last = '0;
    inj_count = 0;
    inj_drawing = 0;
    inj_draw_last = cycle;
    inj_draw_fired = 0;
    inj_draw_end = -1000;
    inj_masks_unknown = 0;
    inj_wait = 0;
    inj_sfs.delete();
    inj_sf_el.delete();
    inj_trigger_sid = -1;
    inj_stat_chg = cycle;
    inj_fired_chg = cycle;
    inj_rr_cycle = -1;
    for (int p = 0; p < 4; p++) begin
      inj_beats[p].delete();
      inj_rd_serial[p] = 0;
      inj_rd_taken[p] = 0;
      inj_ra[p].delete();
      inj_wa[p].delete();
      inj_rx_acc[p] = -1;
    end
    for (int k = 0; k < INJ_REPEAT_N; k++) begin
      rp_valid[k] = 0;
      rp_flag[k]  = 0;
      rp_fold[k]  = '0;
    end
    rp_ptr = 0;
    for (int k = 0; k < INJ_REPEAT_N; k++) rp_made[k] = 0;
    rp_last.delete();
    rp_marked.delete();
    rp_order_lost = 0;
    rp_items.delete();
    el_exact = -1;
    el_norep = 0;
    el_noreq = 0;
    el_buf.delete();
    el_enter_key = -1;
    rmw_inflight.delete();
    rmw_obs.delete();
    rmw_bad.delete();
    ep_pend.delete();
    rmw_ids.delete();
    rmw_open.delete();
    rmw_placed.delete();
    rmw_early.delete();
    rmw_early_n = 0;
    rmw_late_n = 0;
    for (int k = 0; k < INJ_HARD_N; k++) begin
      hd_fold[k] = '0;
      hd_rep[k]  = 0;
      hd_ref[k]  = 0;
      hd_amb[k]  = 0;
      hd_made[k] = 0;
    end
    hd_n = 0;
    hd_ovf = 0;
    hd_ovf_cyc = 0;
    hf_d3.delete();
    hf_exact.delete();
    hard_count = 0;
    el_unsure = 0;
    irq_fall = -1;
    irq_fall_spacing = 0;
    irq_cond_chg = cycle;
    inj_rst_cycle = cycle;
    sr_reset();  // repair hook
    df_reset();  // decoder hook
  endfunction

  // ---------------------------------------------------------------------------------------------
  // exact decode, as the outcome table of the specification reads it
  function automatic int gf_inv(input int a);
    return gf_exp[(GF_N-gf_log[a])%GF_N];
  endfunction

  function automatic int gf_pw(input int a, input int e);
    int v;
    v = 1;
    for (int k = 0; k < e; k++) v = gf_mul(v, a);
    return v;
  endfunction

  // outcome code of a received word; fix is the stored-bit pattern the decoder flips
  function automatic int dec_exact(input logic [M_STORED_W-1:0] err, input logic [M_FOLD_W-1:0] ferr,
                                   output logic [M_STORED_W-1:0] fix);
    logic [M_SYN_W-1:0] syn;
    int s1;
    int s3;
    int s5;
    int par;
    int deg;
    int sig[4];
    int d;
    int roots;
    int rpos[4];
    bit ok;
    fix = '0;
    syn = gf_syndrome(err, ferr);
    if (syn == '0) return OC_CLEAN;
    if (syn == gf_syndrome(poison_pat(), '0)) return OC_POISON;
    s1 = syn[GF_M-1:0];
    s3 = syn[GF_M+:GF_M];
    s5 = (ECC_T == 3) ? int'(syn[2*GF_M+:GF_M]) : 0;
    par = syn[M_SYN_W-1];
    for (int k = 0; k < 4; k++) sig[k] = 0;
    sig[0] = 1;
    deg = 0;
    ok = 1;
    if (ECC_T == 2) begin
      if (s1 == 0) ok = (s3 == 0);
      else begin
        d = s3 ^ gf_pw(s1, 3);
        sig[1] = s1;
        if (d == 0) deg = 1;
        else begin
          deg = 2;
          sig[2] = gf_mul(d, gf_inv(s1));
        end
      end
    end else begin
      d = gf_pw(s1, 3) ^ s3;
      if (d != 0) begin
        sig[1] = s1;
        sig[2] = gf_mul(gf_mul(gf_mul(s1, s1), s3) ^ s5, gf_inv(d));
        sig[3] = d ^ gf_mul(s1, sig[2]);
        deg = (sig[3] != 0) ? 3 : 2;
      end else if (s1 != 0) begin
        ok = (s5 == gf_pw(s1, 5));
        sig[1] = s1;
        deg = 1;
      end else ok = (s3 == 0 && s5 == 0);
    end
    if (!ok) return OC_UE;
    roots = 0;
    for (int j = 0; j < M_NPOS; j++) begin
      int v;
      v = sig[0];
      for (int k = 1; k <= deg; k++) v = v ^ gf_mul(sig[k], gf_exp[(GF_N-((j*k)%GF_N))%GF_N]);
      if (v == 0) begin
        if (roots < 4) rpos[roots] = j;
        roots++;
      end
    end
    if (roots != deg) return OC_UE;
    // the parity bit counts in the bound for both outcomes
    if (deg + ((par != (deg & 1)) ? 1 : 0) > ECC_T) return OC_UE;
    for (int k = 0; k < deg; k++) if (rpos[k] >= M_CHECK + DATA_W) return OC_ADDR;
    for (int k = 0; k < deg; k++)
    fix[(rpos[k] < M_CHECK) ? DATA_W + rpos[k] : rpos[k] - M_CHECK] = 1'b1;
    if (par != (deg & 1)) fix[DATA_W+M_CHECK] = 1'b1;
    return OC_CORR;
  endfunction

  // exact outcome and returned data of a quiet word read with extra stored and fold errors
  function automatic void dec_expect(input longint w, input logic [M_STORED_W-1:0] extra,
                                     input logic [M_FOLD_W-1:0] fextra, output int oc,
                                     output logic [DATA_W-1:0] data);
    st_t s;
    logic [M_STORED_W-1:0] e;
    logic [M_STORED_W-1:0] fix;
    touch(w);
    s = sts[w][0];
    e = err_of(s) ^ extra;
    oc = dec_exact(e, s.fsrc ^ fold_of(w) ^ fextra, fix);
    data = s.val ^ e[DATA_W-1:0] ^ fix[DATA_W-1:0];
  endfunction

  // ---------------------------------------------------------------------------------------------
  // strap, lock and position draw
  function automatic bit inj_strap_now();
    return inj_strap_q[2];
  endfunction

  // the synchronized strap is settled: stable long enough and out of reset long enough
  function automatic bit inj_strap_settled();
    return cycle - inj_strap_stable > 6 && cycle - inj_rst_cycle > 8;
  endfunction

  // a waiting stored fault is dropped, and so is a read-return fault that fired in this cycle
  function automatic void inj_lock();
    if (inj_unlocked && inj_wait) begin
      inj_resolve(inj_sfs.size() - 1, 0);
      inj_wait = 0;
    end
    if (inj_unlocked && inj_rr_cycle == cycle && inj_beats[inj_rr_port].exists(inj_rr_serial)) begin
      inj_beats[inj_rr_port].delete(inj_rr_serial);
      inj_fired = inj_rr_fired;
      inj_last = inj_rr_last;
    end
    // decoder hook: a self-test fired in this cycle is dropped too
    if (inj_unlocked && inj_rr_cycle == cycle && df_st_drop()) begin
      inj_fired = inj_rr_fired;
      inj_last = inj_rr_last;
    end
    if (inj_unlocked) inj_stat_chg = cycle;
    inj_unlocked = 0;
    inj_armed = 0;
    inj_ctrl[31] = 1'b0;
    sr_lock_note();  // repair hook: automatic requests only while locked
  endfunction

  // a draw starts at edge e and takes its first candidate at edge e + 1
  function automatic void inj_draw_start(input longint e, input bit fired);
    int region;
    int size;
    int base;
    int cnt;
    int kbits;
    region = inj_ctrl[10:8];
    case (region)
      1: begin
        size = DATA_W;
        base = 0;
      end
      2: begin
        size = M_CHECK;
        base = DATA_W;
      end
      3: begin
        size = 1;
        base = DATA_W + M_CHECK;
      end
      4: begin
        size = M_FOLD_W;
        base = 0;
      end
      default: begin
        size = M_STORED_W;
        base = 0;
      end
    endcase
    cnt = inj_ctrl[6:4];
    if (cnt == 0) cnt = 1;
    if (cnt > ECC_T + 1) cnt = ECC_T + 1;
    if (cnt > size) cnt = size;
    kbits = 0;
    while ((1 << kbits) < size) kbits++;
    if (region > 4) region = 0;
    inj_drawing = 1;
    inj_draw_want = cnt;
    inj_draw_got = 0;
    inj_draw_region = region;
    inj_draw_size = size;
    inj_draw_base = base;
    inj_draw_kbits = kbits;
    inj_draw_last = e;
    inj_draw_fired = fired;
    inj_masks_unknown = 0;
    inj_mask = '0;
    inj_fold_flip = '0;
    inj_draws++;
  endfunction

  // one cycle of a draw
  function automatic void inj_draw_step(input longint e);
    int c;
    if (!inj_drawing) return;
    inj_lfsr = {inj_lfsr[14:0], inj_lfsr[15] ^ inj_lfsr[13] ^ inj_lfsr[12] ^ inj_lfsr[10]};
    c = (inj_draw_kbits == 0) ? 0 : int'(inj_lfsr & ((16'h1 << inj_draw_kbits) - 1));
    if (c >= inj_draw_size) return;
    if (inj_draw_region == 4) begin
      if (inj_fold_flip[c]) return;
      inj_fold_flip[c] = 1'b1;
    end else begin
      if (inj_mask[inj_draw_base+c]) return;
      inj_mask[inj_draw_base+c] = 1'b1;
    end
    inj_draw_got++;
    if (inj_draw_got == inj_draw_want) begin
      inj_drawing = 0;
      inj_draw_end = e;
    end
  endfunction

  // apply the draw's edges up to e; edges outside a draw change nothing and are skipped at once
  function automatic void inj_draw_to(input longint e);
    while (inj_drawing && inj_draw_last < e) begin
      inj_draw_last++;
      inj_draw_step(inj_draw_last);
    end
    if (inj_draw_last < e) inj_draw_last = e;
  endfunction

  // masks drawn after a firing are compared once the draw has long ended
  function automatic bit inj_draw_settled();
    if (inj_masks_unknown) return 0;
    if (!inj_draw_fired) return 1;
    return !inj_drawing && cycle - inj_draw_end > 64;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // matching accesses, taken per bank access from the monitor
  function automatic bit inj_matches(input int p, input longint w);
    return inj_ctrl[16+p] && ((fold_of(w) ^ inj_match) & inj_mmask) == '0;
  endfunction

  // the counted access of a cycle; 1 when it fires
  function automatic bit inj_count_one();
    inj_count++;
    if (inj_count < ((inj_nth == 0) ? 1 : inj_nth)) return 0;
    inj_count = 0;
    if (!inj_ctrl[2]) begin
      inj_armed = 0;
      inj_ctrl[31] = 1'b0;
    end
    inj_stat_chg = cycle;
    return 1;
  endfunction

  function automatic void inj_after_fire(input longint c);
    if (inj_ctrl[3]) inj_draw_start(c, 1);
  endfunction

  function automatic void inj_note_fired(input longint w, input int kind);
    if (inj_fired < 64'hffffffff) inj_fired++;
    inj_last = {1'b1, 5'h0, 2'(kind), 24'(fold_of(w))};
    inj_fired_chg = cycle;
  endfunction

  // without the monitor no firing can be placed, so an armed unit that a port access may match
  // fails the test
  function automatic void inj_nomon(input int p);
    if (inj_mon || !inj_armed || !inj_unlocked || !inj_ctrl[16+p]) return;
    if (!inj_nomon_told)
      `SK_ERR(("model: injection armed in a build without the bank-access monitor, firings not predicted"));
    inj_nomon_told = 1;
  endfunction

  // every beat of an accepted read burst waits for its bank access, in the port's beat order
  function automatic void inj_port_read(input int p, input rd_t x);
    for (int n = 0; n <= x.len; n++) begin
      longint  s;
      inj_ra_t a;
      s = inj_rd_serial[p]++;
      if (x.decerr || x.illegal) continue;
      inj_nomon(p);
      if (!inj_mon) continue;
      a.serial = s;
      a.word = axb_addr(x.addr, x.len, x.size, x.burst, n) >> OFF_W;
      a.acc = -1;
      a.out = 0;
      inj_ra[p].push_back(a);
    end
  endfunction

  // a full write word waits for its bank access
  function automatic void inj_port_write(input int p, input longint w, input int id);
    inj_wa_t a;
    inj_nomon(p);
    if (!inj_mon) return;
    a.id = id;
    a.word = w;
    inj_wa[p].push_back(a);
  endfunction

  // an address fault on a full write: the intended word keeps its states, the victim row takes
  // the word with the intended fold address
  function automatic void inj_redirect(input int p, input longint w, input int id);
    longint key;
    longint ai;
    longint victim;
    st_t    keep[$];
    wr_t    x;
    key = key_of(w, p);
    ai = -1;
    for (int i = 0; i < pw[key].size(); i++) if (pw[key][i] == id) ai = pbase[key] + i;
    x = wrs[id];
    // repair hook: a remapped row's spare still takes the write, only the macro copy goes astray
    if (sr_spare_of(w) >= 0) begin
      x.mvoided = 1'b1;
      wrs[id] = x;
      sr_macro_lost(w, ai, p);
      el_mark(fold_of(w), "an address fault on a write of a remapped row");
    end else begin
      x.voided = 1'b1;
      wrs[id] = x;
    end
    if (ai >= 0 && !x.mvoided) begin
      for (int i = 0; i < sts[w].size(); i++) if (sts[w][i].pre[p] <= ai) keep.push_back(sts[w][i]);
      if (keep.size() == 0)
        `SK_ERR(("model: address fault on a write to 0x%0h, no state of the word without it", w));
      else sts[w] = keep;
      dirty[w] = 1;
      gc_sweep = 1;
      expand(w);
    end
    victim = word_at(bank_of(w), row_of(w) ^ int'(inj_row_flip));
    touch(victim);
    if (!word_quiet(victim))
      `SK_ERR(("model: address fault on a write to 0x%0h, victim 0x%0h has writes in flight", w,
               victim));
    sr_macro_store(victim, x.data, fold_of(w));  // repair hook: the victim's macro row
  endfunction

  // a stored fault fires at port p's access of word w
  function automatic void inj_sf_fire(input int p, input longint w, input bit read,
                                      input longint serial, input longint min_pre);
    inj_sf_t f;
    for (int k = inj_sfs.size() - 1; k >= 0; k--) begin
      if (inj_sfs[k].word != w) continue;
      if (inj_sf_ready(k)) inj_resolve(k, 1);
      else begin
        make_uncertain("a stored fault on a word whose last stored fault may still be unseen by a read");
        el_mark(fold_of(w), "a stored fault on a word whose last one may be unseen");
      end
    end
    f.sid = inj_sid++;
    f.word = w;
    f.mask = inj_mask;
    f.port = p;
    f.read = read;
    f.serial = serial;
    f.min_pre = min_pre;
    f.open = !read;
    f.taken = 0;
    f.take = -1;
    f.items = rp_items.exists(longint'(fold_of(w))) ? rp_items[longint'(fold_of(w))] : 0;
    f.own = 0;
    f.rd = -1;
    f.wr = -1;
    f.rmw_bad = 0;
    f.dec_flag = 0;
    inj_sfs.push_back(f);
    inj_wait = 1;
  endfunction

  // The accesses of this cycle at the banks: beats and full writes found, the trigger evaluated
  // while the unit is open, the full writes recorded for the repeat list, then the engine's take
  // of the waiting stored fault. The cycle's accesses see the unit before this cycle's register
  // write, which the model takes later in the same edge.
  function automatic void inj_bank_cycle();
    longint c;
    int     in_p     [32];
    longint in_w     [32];
    longint in_s     [32];
    bit     in_void  [32];
    int     out_p    [32];
    longint out_w    [32];
    longint out_s    [32];
    int     best;
    int     kind;
    int     out_l    [32];
    int     out_kind [32];
    rmw_early_step();
    pp_step();  // patrol hook: placed events of this cycle, and reads whose lane input was missed
    el_release();
    sr_step();  // repair hook: the repair unit's steps that no event can still precede
    if (!inj_mon || mon_cyc != cycle) return;
    c = cycle;
    for (int i = 0; i < mon_in_n; i++) begin
      int     r;
      int     k;
      longint w;
      r = mon_in_src[i];
      w = word_at(mon_in_bank[i], mon_in_row[i]);
      in_w[i] = w;
      in_p[i] = -1;
      in_void[i] = 0;
      if (r == 2 * PORTS + 1) ep_access(w, c);
      if (r >= 2 * PORTS) continue;
      k = -1;
      if (r < PORTS) begin
        for (int j = 0; j < inj_ra[r].size() && k < 0; j++)
        if (inj_ra[r][j].acc < 0 && inj_ra[r][j].word == w) k = j;
        if (k < 0) begin
          `SK_ERR(("model: bank %0d accepted a read of port %0d at word 0x%0h that no beat of the port waits for",
                   mon_in_bank[i], r, w));
          continue;
        end
        inj_ra[r][k].acc = c;
        in_s[i] = inj_ra[r][k].serial;
      end else begin
        for (int j = 0; j < inj_wa[r-PORTS].size() && k < 0; j++) if (inj_wa[r-PORTS][j].word == w) k = j;
        if (k < 0) begin
          `SK_ERR(("model: bank %0d accepted a write of port %0d at word 0x%0h that no full write of the port waits for",
                   mon_in_bank[i], r - PORTS, w));
          continue;
        end
        in_s[i] = inj_wa[r-PORTS][k].id;
        sr_write_banked(int'(in_s[i]), c);  // repair hook
        inj_wa[r-PORTS].delete(k);
      end
      in_p[i] = r;
    end
    for (int i = 0; i < mon_out_n; i++) begin
      int r;
      int k;
      r = mon_out_src[i];
      out_p[i] = -1;
      out_s[i] = -1;
      out_w[i] = word_at(mon_out_bank[i], mon_out_row[i]);
      out_kind[i] = 0;
      // decoder hook: the lane of every read, the engine's and the scrubber's too
      out_l[i] = (r < PORTS) ? r : (r == 2 * PORTS) ? PORTS : (r == 2 * PORTS + 1) ? PORTS + 1 : -1;
      if (r >= PORTS) continue;
      // the window accepts out of beat order, and every bank has the same latency
      k = -1;
      for (int j = 0; j < inj_ra[r].size(); j++)
      if (inj_ra[r][j].acc >= 0 && !inj_ra[r][j].out && (k < 0 || inj_ra[r][j].acc < inj_ra[r][k].acc))
        k = j;
      if (k < 0 || bank_of(inj_ra[r][k].word) != mon_out_bank[i]) begin
        `SK_ERR(("model: bank %0d output of a read of port %0d that the model has not seen accepted there",
                 mon_out_bank[i], r));
        for (int j = 0; j < inj_ra[r].size(); j++)
        $display("model:   beat %0d word 0x%0h bank %0d accepted %0d out %0d", inj_ra[r][j].serial,
                 inj_ra[r][j].word, bank_of(inj_ra[r][j].word), inj_ra[r][j].acc, inj_ra[r][j].out);
        continue;
      end
      inj_ra[r][k].out = 1;
      out_p[i] = r;
      out_w[i] = inj_ra[r][k].word;
      out_s[i] = inj_ra[r][k].serial;
    end

    // trigger: one counted access a cycle, the lowest bank, or the lowest lane for read returns
    // the draw is brought up to this cycle only where an access may count, since a register read
    // at this edge shows the cycle before
    kind = inj_ctrl[1:0];
    if (inj_armed && inj_unlocked && !inj_wait && (mon_in_n != 0 || mon_out_n != 0))
      inj_draw_to(c - 1);
    if (inj_armed && inj_unlocked && !inj_wait && !inj_drawing) begin
      best = -1;
      if (kind == 3) begin
        // self-test: port reads of the selected ports, the engine's and the scrubber's reads
        for (int i = 0; i < mon_out_n; i++) begin
          bit sel;
          if (out_l[i] < 0) continue;
          if (out_l[i] < PORTS) sel = out_p[i] >= 0 && inj_ctrl[16+out_l[i]];
          else sel = inj_ctrl[(out_l[i] == PORTS) ? 20 : 21];
          if (sel && ((fold_of(out_w[i]) ^ inj_match) & inj_mmask) == '0 &&
              (best < 0 || out_l[i] < out_l[best]))
            best = i;
        end
        if (best >= 0 && inj_count_one()) begin
          inj_rr_cycle = c;
          inj_rr_port = 0;
          inj_rr_serial = -1;
          inj_rr_fired = inj_fired;
          inj_rr_last = inj_last;
          out_kind[best] = 3;
          inj_st_mask = inj_mask;
          inj_st_fmask = inj_fold_flip;
          inj_note_fired(out_w[best], 3);
          inj_after_fire(c);
        end
      end else if (kind == 1) begin
        for (int i = 0; i < mon_out_n; i++)
        if (out_p[i] >= 0 && inj_matches(out_p[i], out_w[i]) && (best < 0 || out_p[i] < out_p[best]))
          best = i;
        if (best >= 0 && inj_count_one()) begin
          inj_beat_t f;
          inj_rr_cycle = c;
          inj_rr_port = out_p[best];
          inj_rr_serial = out_s[best];
          inj_rr_fired = inj_fired;
          inj_rr_last = inj_last;
          f.kind = 1;
          f.mask = inj_mask;
          f.fmask = inj_fold_flip;
          f.victim = out_w[best];
          inj_beats[out_p[best]][out_s[best]] = f;
          out_kind[best] = 1;
          inj_note_fired(out_w[best], 1);
          inj_after_fire(c);
        end
      end else begin
        for (int i = 0; i < mon_in_n; i++)
        if (in_p[i] >= 0 && inj_matches(in_p[i] % PORTS, in_w[i]) &&
            (best < 0 || mon_in_bank[i] < mon_in_bank[best]))
          best = i;
        if (best >= 0 && inj_count_one()) begin
          int     p;
          longint w;
          p = in_p[best] % PORTS;
          w = in_w[best];
          if (kind == 0 && in_p[best] < PORTS) inj_sf_fire(p, w, 1, in_s[best], 0);
          else if (kind == 0) begin
            longint key;
            longint ai;
            key = key_of(w, p);
            ai = 0;
            for (int j = 0; j < pw[key].size(); j++) if (pw[key][j] == int'(in_s[best])) ai = pbase[key] + j;
            inj_sf_fire(p, w, 0, -1, ai + 1);
          end else if (in_p[best] < PORTS) begin
            inj_beat_t f;
            f.kind = 2;
            f.mask = '0;
            f.fmask = '0;
            f.victim = word_at(bank_of(w), row_of(w) ^ int'(inj_row_flip));
            inj_beats[p][in_s[best]] = f;
            inj_note_fired(w, 2);
          end else begin
            inj_redirect(p, w, int'(in_s[best]));
            in_void[best] = 1;
            inj_note_fired(w, 2);
          end
          inj_after_fire(c);
        end
      end
    end

    // decoder hook: every read on its way to its lane, with the fault put on it; the masks of a
    // firing are those before the draw that it starts
    for (int i = 0; i < mon_out_n; i++) begin
      longint id;
      if (out_l[i] < 0) continue;
      id = df_push(mon_out_src[i], out_w[i], out_s[i], out_kind[i],
                   (out_kind[i] == 3) ? inj_st_mask : (out_kind[i] == 1) ? inj_beats[out_p[i]][out_s[i]].mask : '0,
                   (out_kind[i] == 3) ? inj_st_fmask : (out_kind[i] == 1) ? inj_beats[out_p[i]][out_s[i]].fmask : '0);
      if (out_kind[i] == 3) df_st_id = id;
    end

    // A write sent to another row by an address fault sets no rewritten flag, at either row.
    for (int i = 0; i < mon_in_n; i++)
    if (in_p[i] >= PORTS && !in_void[i]) begin
      el_exact = c;
      el_written(in_w[i]);
      el_exact = -1;
    end

    // repair hook: a repair's copy read and install write are the repair unit's own; patrol
    // hook: so are a placed patrol's write-back accesses
    if (mon_rmw_cyc == c)
      for (int i = 0; i < mon_rmw_n; i++)
      if (mon_rmw_rep[i]) sr_access(word_at(mon_rmw_bank[i], mon_rmw_row[i]), c, mon_rmw_we[i], mon_rmw_spare[i]);
      else if (!pp_engine(word_at(mon_rmw_bank[i], mon_rmw_row[i]), c, mon_rmw_we[i]))
        inj_rmw_seen(word_at(mon_rmw_bank[i], mon_rmw_row[i]), c, mon_rmw_we[i]);
    pp_bank_cycle(c);

    if (mon_take_v) inj_take(c);
  endfunction

  function automatic bit inj_sf_at(input longint w);
    foreach (inj_sfs[k]) if (inj_sfs[k].word == w) return 1;
    foreach (inj_sf_el[k]) if (inj_sf_el[k].word == w) return 1;
    return 0;
  endfunction

  // The engine's accesses of a word with a taken stored fault and no partial write in flight are
  // the fault's read and write, in that order.
  function automatic void inj_rmw_seen(input longint w, input longint c, input bit we);
    rmw_obs_t o;
    if (we) df_engine_write(w);  // decoder hook
    for (int k = 0; k < inj_sf_el.size(); k++) begin
      if (inj_sf_el[k].word != w) continue;
      if (rmw_inflight.exists(w) || (scrub_live && !pp_placed())) inj_sf_el_lose(k);
      else if (!we && inj_sf_el[k].rd < 0) inj_sf_el[k].rd = c;
      else if (we && inj_sf_el[k].rd >= 0 && inj_sf_el[k].wr < 0) begin
        inj_sf_el[k].wr = c;
        inj_sf_el_push(k);
      end else inj_sf_el_lose(k);
      return;
    end
    for (int k = 0; k < inj_sfs.size(); k++) begin
      if (inj_sfs[k].word != w || !inj_sfs[k].taken) continue;
      if (rmw_inflight.exists(w) || (scrub_live && !pp_placed())) inj_sfs[k].rmw_bad = 1;
      else if (!we && inj_sfs[k].rd < 0) inj_sfs[k].rd = c;
      else if (we && inj_sfs[k].rd >= 0 && inj_sfs[k].wr < 0) inj_sfs[k].wr = c;
      else inj_sfs[k].rmw_bad = 1;
    end
    if (!rmw_inflight.exists(w)) return;
    if ((scrub_live && !pp_placed()) || inj_sf_at(w) || rmw_bad.exists(w)) begin
      rmw_bad[w] = 1;
      rmw_obs.delete(w);
      return;
    end
    o.c = c;
    o.we = we;
    rmw_obs[w].push_back(o);
    // the n-th read seen belongs to the n-th partial write in flight
    if (!we) begin
      int n;
      n = 0;
      for (int j = 0; j < rmw_obs[w].size(); j++) if (!rmw_obs[w][j].we) n++;
      if (rmw_ids.exists(w) && n <= rmw_ids[w].size()) begin
        rmw_early.push_back('{id: rmw_ids[w][n-1], at: c + EL_EVENT_LAG});
        rmw_placed[rmw_ids[w][n-1]] = 1;
      end
    end
  endfunction

  // events of placed engine reads whose decode cycle has come
  function automatic void rmw_early_step();
    while (rmw_early.size() != 0 && rmw_early[0].at <= longint'(cycle)) begin
      rmw_early_t x;
      x = rmw_early.pop_front();
      if (rmw_open.exists(x.id)) begin
        rmw_event_early(x.id, x.at);
        rmw_early_n++;
      end
    end
  endfunction

  // A partial write whose engine read is not placed may raise the interrupt before its B, where
  // the model learns its event.
  function automatic bit rmw_irq_unsure();
    foreach (rmw_open[id])
    if (!rmw_placed.exists(id) && wrs.exists(id) && (wrs[id].ev_dirty || wrs[id].ev_multi)) return 1;
    return 0;
  endfunction

  function automatic void inj_rmw_partial(input longint w, input int p, input int d, input int id);
    if (d > 0) begin
      rmw_ids[w].push_back(id);
      rmw_open[id] = 1;
    end else begin
      if (rmw_open.exists(id) && !rmw_placed.exists(id) && wrs.exists(id) && wrs[id].ev_dirty)
        rmw_late_n++;
      rmw_open.delete(id);
      rmw_placed.delete(id);
      if (rmw_ids.exists(w)) begin
        int k;
        k = -1;
        for (int j = 0; j < rmw_ids[w].size() && k < 0; j++) if (rmw_ids[w][j] == id) k = j;
        if (k >= 0) rmw_ids[w].delete(k);
        if (rmw_ids[w].size() == 0) rmw_ids.delete(w);
      end
    end
    if (!rmw_inflight.exists(w)) begin
      rmw_inflight[w] = 0;
      rmw_port[w] = p;
    end
    rmw_inflight[w] += d;
    if (rmw_port[w] != p) begin
      rmw_bad[w] = 1;
      rmw_obs.delete(w);
    end
    if (rmw_inflight[w] <= 0) begin
      rmw_inflight.delete(w);
      rmw_port.delete(w);
      rmw_obs.delete(w);
      rmw_bad.delete(w);
    end
  endfunction

  // the read and write cycles of the partial write at w whose B has come, 0 where unknown
  function automatic bit inj_rmw_pair(input longint w, output longint rc, output longint wc);
    rc = -1;
    wc = -1;
    if (!inj_mon || rmw_bad.exists(w) || !rmw_obs.exists(w) || rmw_obs[w].size() < 2 ||
        rmw_obs[w][0].we || !rmw_obs[w][1].we) begin
      if (rmw_inflight.exists(w)) rmw_bad[w] = 1;
      rmw_obs.delete(w);
      return 0;
    end
    rc = rmw_obs[w][0].c;
    wc = rmw_obs[w][1].c;
    void'(rmw_obs[w].pop_front());
    void'(rmw_obs[w].pop_front());
    return 1;
  endfunction

  // the engine takes the waiting stored fault
  function automatic void inj_take(input longint c);
    int k;
    k = inj_sfs.size() - 1;
    if (!inj_wait || k < 0) begin
      `SK_ERR(("model: the engine took a stored fault at word 0x%0h that the model has not fired",
               mon_take_word));
      return;
    end
    if (mon_take_word != inj_sfs[k].word || mon_take_mask != inj_sfs[k].mask)
      `SK_ERR(("model: stored fault taken at word 0x%0h mask %h, expected word 0x%0h mask %h",
               mon_take_word, mon_take_mask, inj_sfs[k].word, inj_sfs[k].mask));
    inj_sfs[k].taken = 1;
    inj_sfs[k].take = c;
    inj_wait = 0;
    inj_stat_chg = c;
    inj_note_fired(inj_sfs[k].word, 0);
  endfunction

  // r beat hook: the fault record of this beat, -1 for none
  function automatic int inj_rbeat(input int p, input logic [DATA_W-1:0] d, input logic [1:0] resp,
                                   input bit poison);
    longint s;
    s = inj_rd_taken[p]++;
    inj_rx_serial[p] = s;
    inj_trigger_sid = -1;
    foreach (inj_sfs[k])
    if (inj_sfs[k].read && inj_sfs[k].port == p && inj_sfs[k].serial == s) inj_trigger_sid = inj_sfs[k].sid;
    inj_rx_acc[p] = -1;
    if (inj_ra[p].size() != 0 && inj_ra[p][0].serial == s) begin
      if (inj_ra[p][0].acc < 0) `SK_ERR(("model: port %0d returned a beat before its bank access", p));
      inj_rx_acc[p] = inj_ra[p][0].acc;
      void'(inj_ra[p].pop_front());
    end
    inj_rx_data[p] = d;
    inj_rx_resp[p] = resp;
    inj_rx_poison[p] = poison;
    inj_rx_src[p] = p;
    inj_rx_fmask[p] = '0;
    inj_rx_flip[p] = 0;
    if (!inj_beats[p].exists(s)) return -1;
    inj_rx_flip[p] = (inj_beats[p][s].kind == 2);
    if (inj_beats[p][s].kind == 1) inj_rx_src[p] = 8 + p;
    return int'(s);
  endfunction

  // candidate states of a faulted beat
  function automatic void inj_cand(input int p, input int s, input longint w, ref st_t cand[$]);
    inj_beat_t f;
    f = inj_beats[p][s];
    inj_beats[p].delete(s);
    if (f.kind == 1) begin
      inj_rx_fmask[p] = f.fmask;
      foreach (cand[i]) begin
        cand[i].flips = cand[i].flips ^ f.mask;
        cand[i].fsrc  = cand[i].fsrc ^ f.fmask;
      end
    end else if (!sr_read_spare(w, inj_rx_acc[p])) begin
      // repair hook: a remapped row is read from its spare whatever the flip, otherwise the
      // victim's macro row
      touch(f.victim);
      cand.delete();
      for (int i = 0; i < sts[f.victim].size(); i++) cand.push_back(sr_macro_view(sts[f.victim][i], f.victim));
    end
  endfunction

  // event source of a beat
  function automatic int inj_src(input int p, input int s);
    return inj_rx_src[p];
  endfunction

  // the lane decodes against the fold address with the fold mask applied
  function automatic ev_t inj_ev(input int p, input ev_t e);
    e.fold = e.fold ^ inj_rx_fmask[p];
    return e;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // stored faults: states with the fault applied, resolved once no read can see the word without it
  // A port access accepted at the bank up to two cycles after the take still precedes the engine's
  // read, and every later one waits for its write.
  function automatic bit inj_sf_ready(input int k);
    longint w;
    if (!inj_sfs[k].taken || !inj_sfs[k].open || cycle < inj_sfs[k].take + 3) return 0;
    w = inj_sfs[k].word;
    for (int p = 0; p < PORTS; p++)
    for (int j = 0; j < inj_ra[p].size(); j++)
    if (inj_ra[p][j].word == w && inj_ra[p][j].acc >= 0 && inj_ra[p][j].acc <= inj_sfs[k].take + 2)
      return 0;
    return 1;
  endfunction

  // every edge: a read-triggered fault opens once its beat has returned, open faults add their
  // states, and all but the last resolve as soon as they can
  function automatic void inj_sf_step();
    for (int k = 0; k < inj_sfs.size(); k++) begin
      if (!inj_sfs[k].open && inj_sfs[k].read && inj_rd_taken[inj_sfs[k].port] > inj_sfs[k].serial)
        inj_sfs[k].open = 1;
      if (inj_sfs[k].open) inj_open_variants(k);
    end
    for (int k = inj_sfs.size() - 2; k >= 0; k--) if (inj_sf_ready(k)) inj_resolve(k, 1);
  endfunction

  // before a register read of the unit, every fault that can is resolved
  function automatic void inj_settle();
    for (int k = inj_sfs.size() - 1; k >= 0; k--) if (inj_sf_ready(k)) inj_resolve(k, 1);
  endfunction

  function automatic void inj_open_variants(input int k);
    longint w;
    int     n;
    st_t    ns;
    bit     have[string];
    w = inj_sfs[k].word;
    touch(w);
    for (int i = 0; i < sts[w].size(); i++) have[$sformatf("%h", sts[w][i])] = 1;
    n = sts[w].size();
    for (int i = 0; i < n; i++) begin
      if (sts[w][i].inj) continue;
      if (!inj_sfs[k].read && sts[w][i].pre[inj_sfs[k].port] < inj_sfs[k].min_pre) continue;
      ns = sts[w][i];
      ns.flips = ns.flips ^ inj_sfs[k].mask;
      ns.inj = 1'b1;
      ns = sr_sync(ns, w, 1);  // repair hook: the spare's word with the mask is written to both
      if (!have.exists($sformatf("%h", ns))) begin
        sts[w].push_back(ns);
        have[$sformatf("%h", ns)] = 1;
      end
    end
    dirty[w] = 1;
    gc_sweep = 1;
    expand(w);
  endfunction

  // keep only the states with (taken) or without (dropped) fault k, and forget it
  function automatic void inj_resolve(input int k, input bit taken);
    longint  w;
    st_t     keep[$];
    st_t     pre [$];
    inj_sf_t f;
    f = inj_sfs[k];
    w = f.word;
    if (taken) inj_open_variants(k);
    for (int i = 0; i < sts[w].size(); i++) begin
      if (sts[w][i].inj == taken) keep.push_back(sts[w][i]);
      else pre.push_back(sts[w][i]);
    end
    inj_sfs.delete(k);
    if (keep.size() == 0) begin
      `SK_ERR(("model: stored fault on word 0x%0h %s, but no state of the word allows it", w,
               taken ? "taken" : "dropped"));
      return;
    end
    if (taken) begin
      // the engine's read of the word before the fault is an event
      if (pre.size() == 1 && !dirty_writes(w) && inj_mon && !f.rmw_bad) begin
        logic [M_STORED_W-1:0] fix;
        inj_sf_el_t x;
        int oc;
        oc = dec_exact(err_of(pre[0]), pre[0].fsrc ^ fold_of(w), fix);
        x.word = w;
        x.has_ev = (oc != OC_CLEAN) && !f.dec_flag;
        x.ev = make_event(pre[0], w, PORTS, 5'(1 << oc));
        x.rd = f.rd;
        x.wr = f.wr;
        inj_sf_el.push_back(x);
        if (x.wr >= 0) inj_sf_el_push(inj_sf_el.size() - 1);
      end else if (pre.size() == 1 && !dirty_writes(w)) begin
        logic [M_STORED_W-1:0] fix;
        int oc;
        oc = dec_exact(err_of(pre[0]), pre[0].fsrc ^ fold_of(w), fix);
        // the engine took the fault at some cycle since the firing, after the access that fired it
        if (rp_items.exists(longint'(fold_of(w))) && rp_items[longint'(fold_of(w))] > f.items + f.own)
          el_mark(fold_of(w), "a stored fault taken among other events and writes");
        if (oc != OC_CLEAN && !f.dec_flag) event_in(make_event(pre[0], w, PORTS, 5'(1 << oc)), cycle + 40);
        el_written(w);
      end else begin
        make_uncertain("a stored fault taken while the word had several possible states");
        el_mark(fold_of(w), "a stored fault taken on a word of several states");
        el_written(w);
      end
    end
    for (int i = 0; i < keep.size(); i++) keep[i].inj = 1'b0;
    sts[w] = keep;
    gc_sweep = 1;
    gc(w);
  endfunction

  // the engine's read event and write of a resolved stored fault at their cycles
  function automatic void inj_sf_el_push(input int k);
    inj_sf_el_t x;
    x = inj_sf_el[k];
    inj_sf_el.delete(k);
    if (x.has_ev) begin
      el_exact = x.rd + EL_EVENT_LAG;
      event_in(x.ev, cycle + 4);
    end
    el_exact = x.wr;
    el_written(x.word);
    el_exact = -1;
  endfunction

  // accesses that cannot be told apart: the items are taken now and the address marked
  function automatic void inj_sf_el_lose(input int k);
    inj_sf_el_t x;
    x = inj_sf_el[k];
    inj_sf_el.delete(k);
    el_mark(fold_of(x.word), "a stored fault's write among other accesses of the engine");
    if (x.has_ev) event_in(x.ev, cycle + 4);
    el_written(x.word);
  endfunction

  function automatic bit dirty_writes(input longint w);
    for (int q = 0; q < PORTS; q++) if (pw.exists(key_of(w, q)) && pw[key_of(w, q)].size() != 0) return 1;
    return 0;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // repeat-address detection and the hard-fault list
  function automatic void el_lost(input string why);
    if (!el_unsure) $display("model: hard-fault list no longer predicted from cycle %0d: %s", cycle, why);
    if (!el_unsure) el_why = why;
    el_unsure = 1;
  endfunction

  function automatic void el_mark(input logic [M_FOLD_W-1:0] f, input string why = "");
    if (!rp_marked.exists(longint'(f))) rp_marked[longint'(f)] = (why == "") ? "unknown order" : why;
  endfunction

  // an event or write at f whose key is at least lo
  function automatic void el_window(input logic [M_FOLD_W-1:0] f, input longint lo);
    if (lo >= 0 && rp_last.exists(longint'(f)) && lo <= rp_last[longint'(f)])
      el_mark(f, "an event and a write in overlapping windows");
  endfunction

  function automatic void el_stamp(input logic [M_FOLD_W-1:0] f, input longint hi);
    if (!rp_last.exists(longint'(f)) || rp_last[longint'(f)] < hi) rp_last[longint'(f)] = hi;
    if (!rp_items.exists(longint'(f))) rp_items[longint'(f)] = 0;
    rp_items[longint'(f)]++;
  endfunction

  // queue an item in key order, events of one cycle by lane, the read-return fault bit aside
  function automatic void el_push(input el_item_t it);
    int i;
    i = el_buf.size();
    while (i > 0 && (el_buf[i-1].key > it.key ||
                     (el_buf[i-1].key == it.key && it.is_event && el_buf[i-1].is_event &&
                      (el_buf[i-1].e.source & 7) > (it.e.source & 7))))
      i--;
    el_buf.insert(i, it);
    el_release();
  endfunction

  // No read accepted from now on has its event before cycle + 1 + EL_EVENT_LAG, and no write is
  // accepted before cycle + 1, so only accesses already seen at the banks hold the items back.
  function automatic longint el_horizon();
    longint h;
    h = 2 * (longint'(cycle) + 1);
    for (int p = 0; p < PORTS; p++)
    for (int j = 0; j < inj_ra[p].size(); j++)
    if (inj_ra[p][j].acc >= 0 && 2 * (inj_ra[p][j].acc + EL_EVENT_LAG) + 1 < h) h = 2 * (inj_ra[p][j].acc + EL_EVENT_LAG) + 1;
    foreach (rmw_obs[w])
    foreach (rmw_obs[w][j]) begin
      longint k;
      k = rmw_obs[w][j].we ? 2 * rmw_obs[w][j].c : 2 * (rmw_obs[w][j].c + EL_EVENT_LAG) + 1;
      if (k < h) h = k;
    end
    foreach (inj_sfs[k]) if (inj_sfs[k].rd >= 0 && 2 * (inj_sfs[k].rd + EL_EVENT_LAG) + 1 < h) h = 2 * (inj_sfs[k].rd + EL_EVENT_LAG) + 1;
    foreach (inj_sf_el[k]) if (inj_sf_el[k].rd >= 0 && 2 * (inj_sf_el[k].rd + EL_EVENT_LAG) + 1 < h) h = 2 * (inj_sf_el[k].rd + EL_EVENT_LAG) + 1;
    // repair hook: copy reads whose install is still to come
    foreach (so_rd[w]) if (2 * (so_rd[w] + EL_EVENT_LAG) + 1 < h) h = 2 * (so_rd[w] + EL_EVENT_LAG) + 1;
    // decoder hook: exit-pass reads waiting for their lane input
    foreach (ep_pend[w])
    if (!ep_pend[w].read && ep_pend[w].rd >= 0 && 2 * (ep_pend[w].rd + EL_EVENT_LAG) + 1 < h)
      h = 2 * (ep_pend[w].rd + EL_EVENT_LAG) + 1;
    // patrol hook: placed reads waiting for their lane input, and their events for their decode
    return pp_horizon(h);
  endfunction

  function automatic void el_release();
    longint h;
    if (el_buf.size() == 0) return;
    h = el_horizon();
    while (el_buf.size() != 0 && el_buf[0].key < h) begin
      el_item_t it;
      it = el_buf.pop_front();
      if (it.is_event) el_event_take(it);
      else el_written_take(it);
    end
  endfunction

  // An event decoded three or more cycles ago that the model has not taken yet, such as a port
  // read's whose beat is held back, may already have set CE_THRESH, UE, HARD_FAULT or OVERFLOW.
  function automatic bit el_irq_late();
    return el_horizon() <= 2 * (longint'(cycle) - 3) + 1;
  endfunction

  // a register write that acts on the captures or the list: earlier items held back
  function automatic bit el_held();
    inj_settle();
    el_release();
    return el_behind();
  endfunction

  // items of earlier cycles still held back, by a stored fault not yet resolved
  function automatic bit el_behind();
    foreach (el_buf[i]) if (el_buf[i].key < 2 * longint'(cycle)) return 1;
    return 0;
  endfunction

  // a register write that changes the list or its results acts after every earlier item
  // hard faults counted (D + 3) or entered (D + 4) from cycle t on
  function automatic int el_hard_since(input longint t, input int lag);
    int n;
    n = 0;
    foreach (hf_d3[i]) if (hf_d3[i] + lag - 3 >= t) n++;
    return n;
  endfunction

  // a register write that meets a hard fault of unknown cycle in its cycle
  function automatic void el_near_hard(input string what, input int lag);
    foreach (hf_d3[i])
    if (!hf_exact[i] && hf_d3[i] + lag - 3 >= longint'(cycle) - 8) begin
      el_lost({what, " near a hard fault of unknown cycle"});
      return;
    end
  endfunction

  // A hard fault is counted in D + 3 and entered in the list in D + 4, so only events decoded
  // lag cycles or more before the write must have been taken by it.
  function automatic void el_before_write(input string what, input int lag = 0);
    el_release();
    foreach (el_buf[i])
    if (el_buf[i].key < 2 * (longint'(cycle) - lag)) begin
      el_lost({what, " while earlier events were still in flight"});
      return;
    end
  endfunction

  // lo: cycle of the access at the port, or -1 where the caller knows the order; el_exact, when
  // set, is the cycle of the decode
  function automatic void el_event(input ev_t e, input longint due, input longint lo = -1);
    el_item_t it;
    it.is_event = 1;
    it.norep = el_norep;
    it.noreq = el_noreq || e.source >= 8;
    it.e = e;
    it.due = due;
    it.word = -1;
    it.trigger = (lo >= 0) ? inj_trigger_sid : -1;
    if (el_exact >= 0) begin
      it.key = 2 * el_exact + 1;
      it.lo = it.key;
    end else begin
      it.key = 2 * longint'(cycle) + 1;
      it.lo = (lo >= 0) ? 2 * lo + 1 : -1;
    end
    el_push(it);
  endfunction

  // a write accepted at the word's bank and row; lo: cycle of its port handshake, or -1 where the
  // caller knows the order; el_exact, when set, is the cycle of the bank accept
  function automatic void el_written(input longint w, input longint lo = -1, input int port = -1);
    el_item_t it;
    it.is_event = 0;
    it.norep = 0;
    it.noreq = 0;
    it.e = '0;
    it.due = 0;
    it.word = w;
    it.trigger = -1;
    if (el_exact >= 0) begin
      it.key = 2 * el_exact;
      it.lo = it.key;
    end else begin
      it.key = 2 * longint'(cycle);
      it.lo = (lo >= 0) ? 2 * lo : -1;
    end
    el_push(it);
  endfunction

  function automatic void el_event_take(input el_item_t it);
    int  hit;
    ev_t e;
    bit  exact;
    e = it.e;
    exact = (it.lo == it.key);
    if (first_valid) status[4] = 1'b1;
    else begin
      first_valid = 1;
      first_ev = e;
    end
    last_valid = 1;
    last_ev = e;
    if (e.om == 5'b10000 || it.norep) return;
    if (el_unsure) begin
      el_given_up++;
      sr_event_given_up(it);  // repair hook
      return;
    end
    if ((e.om & 5'b10001) != 0) begin
      el_lost("an event of unknown outcome");
      el_given_up++;
      sr_event_given_up(it);
      return;
    end
    el_window(e.fold, it.lo);
    if (rp_marked.exists(longint'(e.fold))) begin
      el_lost($sformatf("an event at 0x%0h after %s there", e.fold, rp_marked[longint'(e.fold)]));
      el_given_up++;
      sr_event_given_up(it);
      return;
    end
    el_checked++;
    el_stamp(e.fold, it.key);
    if (it.trigger >= 0)
      foreach (inj_sfs[k])
      if (inj_sfs[k].sid == it.trigger && (e.source & 7) == inj_sfs[k].port) inj_sfs[k].own++;
    hit = -1;
    for (int k = 0; k < INJ_REPEAT_N; k++) if (rp_valid[k] && rp_fold[k] == e.fold) hit = k;
    if (hit < 0) begin
      // only the lowest lane's new address of a cycle is entered
      if (exact && it.key == el_enter_key) return;
      // entries made inside this event's window may be older or younger
      if (!exact && it.lo >= 0)
        for (int k = 0; k < INJ_REPEAT_N; k++)
        if (rp_valid[k] && rp_made[k] >= it.lo) begin
          el_mark(rp_fold[k], "repeat-list entries in unknown order");
          el_mark(e.fold, "repeat-list entries in unknown order");
          rp_order_lost = 1;
        end
      if (rp_order_lost)
        for (int k = 0; k < INJ_REPEAT_N; k++) if (rp_valid[k]) el_mark(rp_fold[k], "repeat-list entries in unknown order");
      rp_fold[rp_ptr] = e.fold;
      rp_valid[rp_ptr] = 1;
      rp_flag[rp_ptr] = 0;
      rp_made[rp_ptr] = it.key;
      rp_ptr = (rp_ptr + 1) % INJ_REPEAT_N;
      el_enter_key = it.key;
      return;
    end
    if (!rp_flag[hit]) return;
    rp_flag[hit] = 0;
    hard_seen++;
    if (hard_count < 16'hffff) hard_count++;
    // counted in D + 3, entered in the list in D + 4
    hf_d3.push_back((it.key - 1) / 2 + 3);
    hf_exact.push_back(exact);
    if (hf_d3.size() > 64) begin
      void'(hf_d3.pop_front());
      void'(hf_exact.pop_front());
    end
    if (!status[2]) tb.u_safety.expect_by(2, (it.due > cycle) ? it.due : cycle + 1, "hard fault");
    status[2] = 1'b1;
    hit = -1;
    for (int k = 0; k < hd_n; k++) if (hd_fold[k] == e.fold) hit = k;
    if (hit < 0) begin
      if (hd_n < INJ_HARD_N) begin
        // entered in the cycle after the count, D + 4 from the event's entry cycle D
        hd_made[hd_n] = (it.key - 1) / 2 + 4;
        hd_rep[hd_n] = 0;
        hd_ref[hd_n] = 0;
        hd_amb[hd_n] = !exact;
        hd_fold[hd_n++] = e.fold;
      end else begin
        hd_ovf = 1;
        hd_ovf_cyc = (it.key - 1) / 2 + 4;
      end
    end
    sr_hard(it);  // repair hook: an automatic request
  endfunction

  function automatic void el_written_take(input el_item_t it);
    el_window(fold_of(it.word), it.lo);
    el_stamp(fold_of(it.word), it.key);
    for (int k = 0; k < INJ_REPEAT_N; k++) if (rp_valid[k] && rp_fold[k] == fold_of(it.word)) rp_flag[k] = 1;
  endfunction

  // counts of the hard-fault prediction, printed at the end of a test
  // An exit pass's outcome for word w, placed at the scrubber's accesses of its row where the
  // monitor gives them. A pass of a bank ends before the bank serves again, so an item of an
  // earlier pass that is still waiting was never read.
  function automatic bit ep_defer(input longint w, input ev_t e, input bit wb, input st_t base);
    if (!inj_mon) return 0;
    if (ep_pend.exists(w))
      `SK_ERR(("model: exit pass of bank %0d did not read row %0d", bank_of(w), row_of(w)));
    ep_pend[w].ev = e;
    ep_pend[w].wb = wb;
    ep_pend[w].read = 0;
    ep_pend[w].rd = -1;
    ep_pend[w].base = base;
    return 1;
  endfunction

  // decoder hook: the pass's read of w at its lane input; a flagged read has no event and the
  // pass writes nothing, so the word keeps its states from before the pass
  function automatic void ep_lane(input longint w, input longint c, input bit flag);
    if (!ep_pend.exists(w) || ep_pend[w].read || ep_pend[w].rd < 0) return;
    if (flag) begin
      sts[w].delete();
      sts[w].push_back(ep_pend[w].base);
      dirty[w] = 1;
      gc_sweep = 1;
      expand(w);
      ep_pend.delete(w);
      return;
    end
    el_exact = ep_pend[w].rd + EL_EVENT_LAG;
    event_in(ep_pend[w].ev, ep_pend[w].rd + EL_EVENT_LAG + 4);
    el_exact = -1;
    ep_placed++;
    ep_pend[w].read = 1;
    if (!ep_pend[w].wb) ep_pend.delete(w);
  endfunction

  function automatic void ep_access(input longint w, input longint c);
    if (!ep_pend.exists(w)) return;
    if (!ep_pend[w].read) begin
      // the event waits for the lane input, where the comparison's flag is known
      if (ep_pend[w].rd < 0) ep_pend[w].rd = c;
      return;
    end
    el_exact = c;
    el_written(w);
    el_exact = -1;
    ep_pend.delete(w);
  endfunction

  function automatic void el_report();
    inj_settle();
    el_release();
    foreach (ep_pend[w])
      `SK_ERR(("model: exit pass of bank %0d did not %s row %0d", bank_of(w),
               ep_pend[w].read ? "write back" : "read", row_of(w)));
    sr_report();  // repair hook
    df_report();  // decoder hook
    $display("model: hard-fault prediction: %0d events checked against the repeat list (%0d hard faults), %0d given up, %0d exit-pass decodes placed at the scrubber's reads%s",
             el_checked, hard_seen, el_given_up, ep_placed, el_unsure ? {" after: ", el_why} : "");
    $display("model: partial-write reads placed at the engine: %0d, taken at the B with an error possible: %0d",
             rmw_early_n, rmw_late_n);
    if (el_given_up != 0 && el_checked == 0)
      $display("model: no hard-fault prediction was checked in this test; the error log's bound checker alone covered them");
  endfunction

  // alarm pins {irq, cfg, hard, ue, ce} that the model predicts
  function automatic logic [4:0] el_alarms_known();
    logic [4:0] m;
    m = '1;
    inj_settle();
    el_release();
    if (el_unsure || el_behind()) m[2] = 1'b0;
    if ((el_unsure || el_behind()) && r_irq_enable[2]) m[4] = 1'b0;
    // repair hook: REPAIR_REFUSED is booked in the repair unit's order, REMAP_PARITY after a flip
    if (sr_cfg_unsure()) m[3] = 1'b0;
    if ((r_irq_enable[6] && sr_irq_unsure()) || (r_irq_enable[7] && sr_cfg_unsure())) m[4] = 1'b0;
    return m;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // interrupt spacing: the pin is checked here, the level only where it is settled
  function automatic bit el_irq_cond();
    return |(status & r_irq_enable[7:0]) || (r_irq_enable[8] && df_status_now());
  endfunction

  function automatic bit el_irq_level(input bit cond);
    if (cycle - irq_cond_chg < 8) return irq;
    if (irq_fall >= 0 && cycle - irq_fall < longint'(irq_fall_spacing) + 8)
      return irq;
    return cond;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // registers
  // every apb write, refused or not, before it is decoded
  function automatic void inj_apb_write_seen(input logic [11:0] a);
    if (a != 12'h080) inj_seq = 0;
  endfunction

  function automatic logic [31:0] inj_ctrl_mask();
    return 32'h803f077f;
  endfunction

  function automatic logic [31:0] inj_reg_value(input logic [11:0] a, output bit chk);
    logic [31:0] v;
    chk = 1;
    v = '0;
    case (a)
      12'h080: begin
        v = {30'h0, inj_strap_now(), inj_unlocked};
        chk = inj_strap_settled();
      end
      12'h084: begin
        v = inj_ctrl & inj_ctrl_mask();
        v[31] = inj_armed;
        chk = cycle - inj_stat_chg > 3;
      end
      12'h088: v = 32'(inj_match);
      12'h08c: v = 32'(inj_mmask);
      12'h090: v = {16'h0, inj_nth};
      12'h094: v = {16'h0, inj_seed};
      12'h098: v = 32'(inj_row_flip);
      12'h09c: begin
        v = 32'(inj_fold_flip);
        chk = inj_draw_settled();
      end
      12'h0c4: begin
        v = {27'h0, inj_wait, inj_drawing, inj_strap_now(), inj_unlocked, inj_armed};
        // a firing or a take is booked a cycle after the model places it, and the read shows
        // its setup cycle
        chk = inj_strap_settled() && inj_draw_settled() && cycle - inj_stat_chg > 3;
      end
      12'h0c8: begin
        v = 32'(inj_fired);
        chk = cycle - inj_fired_chg > 3;
      end
      12'h0cc: begin
        v = inj_last;
        chk = cycle - inj_fired_chg > 3;
      end
      default: begin
        int k;
        k = (a - 12'h0a0) >> 2;
        for (int b = 0; b < 32; b++) if (32 * k + b < M_STORED_W) v[b] = inj_mask[32*k+b];
        chk = inj_draw_settled();
      end
    endcase
    return v;
  endfunction

  function automatic void inj_apb_xfer(input logic [11:0] a);
    bit          mapped;
    bit          ro;
    bit          exp_err;
    logic [31:0] exp;
    logic [31:0] nv;
    bit          chk;
    // a write acts at this edge, a read shows the setup cycle's value
    inj_draw_to(pwrite ? cycle - 1 : cycle - 2);
    mapped = (a <= 12'h0cc);
    ro = (a >= 12'h0c4 && a <= 12'h0cc);
    exp_err = !mapped;
    if (pwrite && mapped && !ro && !pprot[0]) exp_err = 1;
    if (pwrite && a >= 12'h084 && a <= 12'h0c0 && !inj_unlocked) exp_err = 1;
    if (pslverr !== exp_err)
      `SK_ERR(("model: apb %s 0x%03h prot %b (unit %s) pslverr %0d, expected %0d",
               pwrite ? "write" : "read", a, pprot, inj_unlocked ? "unlocked" : "locked", pslverr,
               exp_err));
    if (pwrite) begin
      if (a == 12'h080 && exp_err) inj_seq = 0;
      if (exp_err || ro) return;
      if (a == 12'h080) begin
        bit strap;
        bit k1;
        bit k2;
        bit was_seq;
        if (!inj_strap_settled()) $display("model: INJ_KEY written while the strap settles");
        strap = inj_strap_now();
        k1 = (pstrb == 4'hf) && (pwdata == INJ_KEY1) && strap;
        k2 = (pstrb == 4'hf) && (pwdata == INJ_KEY2) && strap;
        was_seq = inj_seq;
        if (inj_unlocked) inj_lock();
        inj_seq = k1;
        if (k2 && was_seq) inj_unlocked = 1;
        sr_lock_note();
        return;
      end
      nv = strobed(inj_reg_value(a, chk), pwdata, pstrb);
      case (a)
        12'h084: begin
          inj_ctrl = nv & inj_ctrl_mask();
          if (pstrb[3]) begin
            inj_armed = nv[31];
            if (inj_armed) begin
              inj_count = 0;
              if (inj_ctrl[3]) inj_draw_start(cycle, 0);
            end
          end
          inj_ctrl[31] = inj_armed;
        end
        12'h088: inj_match = M_FOLD_W'(nv);
        12'h08c: inj_mmask = M_FOLD_W'(nv);
        12'h090: inj_nth = nv[15:0];
        12'h094: begin
          inj_seed = nv[15:0];
          inj_lfsr = (nv[15:0] == 0) ? 16'h1 : nv[15:0];
          // no candidate at this edge
          if (inj_drawing) inj_draw_last = cycle;
          if (inj_draw_fired && !inj_draw_settled() && !inj_masks_unknown) begin
            $display("model: INJ_SEED written near a draw after a firing, masks no longer predicted");
            inj_masks_unknown = 1;
          end
        end
        12'h098: inj_row_flip = ROW_W'(nv);
        12'h09c: inj_fold_flip = M_FOLD_W'(nv);
        default: begin
          int k;
          k = (a - 12'h0a0) >> 2;
          for (int b = 0; b < 32; b++) if (32 * k + b < M_STORED_W) inj_mask[32*k+b] = nv[b];
        end
      endcase
      return;
    end
    if (exp_err) return;
    if (a >= 12'h0c4) inj_settle();
    exp = inj_reg_value(a, chk);
    if (chk && prdata !== exp)
      `SK_ERR(("model: apb read 0x%03h returned 0x%08h, expected 0x%08h", a, prdata, exp));
  endfunction

  // error-log registers of this file; 1 when a is one of them
  function automatic bit el_apb_xfer(input logic [11:0] a);
    bit          exp_err;
    logic [31:0] exp;
    bit          chk;
    if (!(a == 12'h054 || a == 12'h058 || a == 12'h05c || (a >= 12'h180 && a < 12'h1a0))) return 0;
    exp_err = pwrite && (a == 12'h054 || a == 12'h05c) && !pprot[0];
    if (pslverr !== exp_err)
      `SK_ERR(("model: apb %s 0x%03h prot %b pslverr %0d, expected %0d", pwrite ? "write" : "read",
               a, pprot, pslverr, exp_err));
    if (exp_err) return 1;
    inj_settle();
    el_release();
    if (pwrite) begin
      if ((a == 12'h054 && pstrb != 0) || (a == 12'h05c && pstrb[0] && pwdata[0]))
        el_before_write("a hard-fault register write", 3);
      // a hard fault counted or entered from the clear's cycle on stays
      if (a == 12'h054 && pstrb != 0) begin
        el_near_hard("a HARD_COUNT clear", 3);
        hard_count = el_hard_since(cycle, 3);
      end
      if (a == 12'h05c && pstrb[0] && pwdata[0]) begin
        int n;
        el_near_hard("a HARD_CLEAR", 4);
        n = 0;
        for (int k = 0; k < hd_n; k++) begin
          if (hd_made[k] <= longint'(cycle)) continue;
          hd_fold[n] = hd_fold[k];
          hd_made[n] = hd_made[k];
          hd_rep[n]  = hd_rep[k];
          hd_ref[n]  = hd_ref[k];
          hd_amb[n]  = hd_amb[k];
          n++;
        end
        for (int k = n; k < INJ_HARD_N; k++) begin
          hd_fold[k] = '0;
          hd_rep[k]  = 0;
          hd_ref[k]  = 0;
          hd_amb[k]  = 0;
        end
        hd_n = n;
        if (hd_ovf_cyc <= longint'(cycle)) hd_ovf = 0;
      end
      return 1;
    end
    chk = quiet() && !uncertain && !el_unsure && !el_behind();
    case (a)
      12'h054: exp = {16'h0, 16'(hard_count)};
      12'h058: exp = {23'h0, hd_ovf, 4'h0, 4'(hd_n)};
      12'h05c: chk = 0;
      default: begin
        int k;
        k = (a - 12'h180) >> 2;
        exp = (k < hd_n) ? {1'b1, 31'(hd_fold[k])} : 32'h0;
        // repair hook: the marks, where the repair unit's results are all booked
        if (k < hd_n) begin
          if (sr_marks_known(k)) begin
            exp[30] = hd_rep[k];
            exp[29] = hd_ref[k];
          end else if (chk) begin
            sr_note_unchecked(a);
            exp[30:29] = prdata[30:29];
          end
        end
      end
    endcase
    if (chk && prdata !== exp)
      `SK_ERR(("model: apb read 0x%03h returned 0x%08h, expected 0x%08h", a, prdata, exp));
    return 1;
  endfunction

endclass

sk_model_inject_core inj_core = new();

function automatic void inj_reset();
  inj_core.inj_reset();
endfunction

function automatic int dec_exact(input logic [M_STORED_W-1:0] err, input logic [M_FOLD_W-1:0] ferr,
                                 output logic [M_STORED_W-1:0] fix);
  return inj_core.dec_exact(err, ferr, fix);
endfunction

function automatic void dec_expect(input longint w, input logic [M_STORED_W-1:0] extra,
                                   input logic [M_FOLD_W-1:0] fextra, output int oc,
                                   output logic [DATA_W-1:0] data);
  inj_core.dec_expect(w, extra, fextra, oc, data);
endfunction

function automatic void inj_lock();
  inj_core.inj_lock();
endfunction

function automatic void inj_draw_to(input longint e);
  inj_core.inj_draw_to(e);
endfunction

function automatic void inj_port_read(input int p, input rd_t x);
  inj_core.inj_port_read(p, x);
endfunction

function automatic void inj_port_write(input int p, input longint w, input int id);
  inj_core.inj_port_write(p, w, id);
endfunction

function automatic void inj_bank_cycle();
  inj_core.inj_bank_cycle();
endfunction

function automatic void inj_rmw_partial(input longint w, input int p, input int d, input int id);
  inj_core.inj_rmw_partial(w, p, d, id);
endfunction

function automatic bit rmw_irq_unsure();
  return inj_core.rmw_irq_unsure();
endfunction

function automatic bit inj_rmw_pair(input longint w, output longint rc, output longint wc);
  return inj_core.inj_rmw_pair(w, rc, wc);
endfunction

// the engine's accesses, from the crossbar monitor, stamped since they come from another process
function automatic void mon_rmw(input longint c, input int b, input int row, input bit we,
                                input bit rep = 0, input int spare = 0);
  if (c != mon_rmw_cyc) begin
    mon_rmw_cyc = c;
    mon_rmw_n = 0;
  end
  mon_rmw_bank[mon_rmw_n] = b;
  mon_rmw_row[mon_rmw_n] = row;
  mon_rmw_we[mon_rmw_n] = we;
  mon_rmw_rep[mon_rmw_n] = rep;
  mon_rmw_spare[mon_rmw_n] = spare;
  mon_rmw_n++;
  sr_note_access(b, row, 2 * PORTS, c, we, rep);  // repair hook: watched words
endfunction

function automatic void inj_sf_step();
  inj_core.inj_sf_step();
endfunction

function automatic void el_report();
  inj_core.el_report();
endfunction

function automatic bit ep_defer(input longint w, input ev_t e, input bit wb, input st_t base);
  return inj_core.ep_defer(w, e, wb, base);
endfunction

function automatic void ep_lane(input longint w, input longint c, input bit flag);
  inj_core.ep_lane(w, c, flag);
endfunction

function automatic longint el_horizon();
  return inj_core.el_horizon();
endfunction

// the monitor's entry points, one cycle's sample
function automatic void mon_begin(input longint c);
  mon_cyc = c;
  mon_in_n = 0;
  mon_out_n = 0;
  mon_take_v = 0;
endfunction

function automatic void mon_access(input int b, input int src, input int row);
  mon_in_bank[mon_in_n] = b;
  mon_in_src[mon_in_n] = src;
  mon_in_row[mon_in_n] = row;
  mon_in_n++;
  if (src != 2 * PORTS) sr_note_access(b, row, src, mon_cyc, 0, 0);  // repair hook: watched words
endfunction

function automatic void mon_output(input int b, input int src, input int row);
  mon_out_bank[mon_out_n] = b;
  mon_out_src[mon_out_n] = src;
  mon_out_row[mon_out_n] = row;
  mon_out_n++;
endfunction

function automatic void mon_take(input longint w, input logic [M_STORED_W-1:0] m);
  mon_take_v = 1;
  mon_take_word = w;
  mon_take_mask = m;
endfunction

function automatic int inj_rbeat(input int p, input logic [DATA_W-1:0] d, input logic [1:0] resp,
                                 input bit poison);
  return inj_core.inj_rbeat(p, d, resp, poison);
endfunction

function automatic void inj_cand(input int p, input int s, input longint w, ref st_t cand[$]);
  inj_core.inj_cand(p, s, w, cand);
endfunction

function automatic int inj_src(input int p, input int s);
  return inj_core.inj_src(p, s);
endfunction

function automatic ev_t inj_ev(input int p, input ev_t e);
  return inj_core.inj_ev(p, e);
endfunction

function automatic void el_event(input ev_t e, input longint due, input longint lo = -1);
  inj_core.el_event(e, due, lo);
endfunction

function automatic void el_written(input longint w, input longint lo = -1, input int port = -1);
  inj_core.el_written(w, lo, port);
endfunction

function automatic void el_window(input logic [M_FOLD_W-1:0] f, input longint lo);
  inj_core.el_window(f, lo);
endfunction

function automatic void el_mark(input logic [M_FOLD_W-1:0] f, input string why = "");
  inj_core.el_mark(f, why);
endfunction

function automatic void el_before_write(input string what, input int lag = 0);
  inj_core.el_before_write(what, lag);
endfunction

function automatic int el_hard_since(input longint t, input int lag);
  return inj_core.el_hard_since(t, lag);
endfunction

function automatic bit el_held();
  return inj_core.el_held();
endfunction

function automatic bit el_irq_late();
  return inj_core.el_irq_late();
endfunction

function automatic logic [4:0] el_alarms_known();
  return inj_core.el_alarms_known();
endfunction

function automatic bit el_irq_cond();
  return inj_core.el_irq_cond();
endfunction

function automatic bit el_irq_level(input bit cond);
  return inj_core.el_irq_level(cond);
endfunction

function automatic void inj_apb_write_seen(input logic [11:0] a);
  inj_core.inj_apb_write_seen(a);
endfunction

function automatic void inj_apb_xfer(input logic [11:0] a);
  inj_core.inj_apb_xfer(a);
endfunction

function automatic bit el_apb_xfer(input logic [11:0] a);
  return inj_core.el_apb_xfer(a);
endfunction
