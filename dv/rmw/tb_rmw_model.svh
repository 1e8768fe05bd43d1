// bench model of the table's rules, sampled at every rising edge

// intake queues and bench controls
typedef struct packed {
  logic [WORD_W-1:0] word;
  logic [DATA_W-1:0] data;
  logic [STRB_W-1:0] strb;
  logic [TAG_W-1:0]  tag;
} part_t;

typedef struct packed {
  logic [WORD_W-1:0]   word;
  logic [STORED_W-1:0] mask;
} inj_t;

typedef struct packed {
  logic [WORD_W-1:0]      word;
  logic [TAG_SPARE_W-1:0] spare;
} rep_t;

part_t port_q[PORTS][$];
logic [WORD_W-1:0] scrub_q[$];
inj_t inj_q[$];
rep_t rep_q[$];
logic [TAG_W-1:0] port_tag[PORTS];
int items_made;
int p_gnt_now;
bit par_flip_req;
int par_flip_slot;
int par_flip_bit;
int stop_bank;
int stop_left;

// word set: a few words in three banks, the first ones hot
logic [WORD_W-1:0] wd_addr[NW];
int wd_bank[NW];
int hot_idx[NHOT];
int model_banks[3];

// stored codeword and its fault bookkeeping: mem = enc(d, fold ^ fe) ^ f ^ (p ? poison : 0)
logic [STORED_W-1:0] mem[NW];
logic [DATA_W-1:0] sh_d[NW];
logic [STORED_W-1:0] sh_f[NW];
logic [WORD_W-1:0] sh_fe[NW];
bit sh_p[NW];

// data every partial write so far leaves, in allocation order
logic [DATA_W-1:0] ref_d[NW];
bit ref_ok[NW];

// entry in flight per word (the lock makes it unique)
bit if_v[NW];
int if_kind[NW];
int if_port[NW];
logic [TAG_W-1:0] if_tag[NW];
logic [DATA_W-1:0] if_data[NW];
logic [STRB_W-1:0] if_strb[NW];
logic [STORED_W-1:0] if_mask[NW];
logic [DATA_W-1:0] if_ref[NW];
bit if_read[NW];
int if_slot[NW];
int if_class[NW];
bit if_par[NW];
bit if_ln[NW];
longint if_ln_cycle[NW];
bit if_exp_wr[NW];
logic [STORED_W-1:0] if_exp_code[NW];
bit if_exp_poison[NW];
bit if_wr[NW];
longint if_wr_cycle[NW];
bit inj_pend[NW];
int rep_pend[NW];
logic [TAG_SPARE_W-1:0] if_spare[NW];
longint if_alloc_cycle[NW];
// the entry's first read was flagged by the decoder comparator, and it reads again
bit if_retry[NW];

// anti-starvation record per word
logic [NREQ-1:0] bar_r[NW];

// completions expected: one per cycle at most
typedef struct packed {
  longint cyc;
  int port;
  logic [TAG_W-1:0] tag;
  bit err;
} done_exp_t;
done_exp_t done_q[$];

// repair retirements expected
typedef struct packed {
  longint cyc;
  logic [RP_OUT_W-1:0] outcome;
} rep_done_exp_t;
rep_done_exp_t rep_done_q[$];

// lane queue of the behavioural bank
typedef struct packed {
  longint due;
  logic [STORED_W-1:0] code;
  logic [WORD_W-1:0] fold;
  logic [1:0] flag;
  logic [TAG_W-1:0] tag;
} lane_t;
lane_t lane_q[$];

// previous cycle's lock broadcast
logic [HAZ_N-1:0] prev_lock_valid;
logic [HAZ_N*WORD_W-1:0] prev_lock_word;

// foreign requesters: waiting on a word, or idle
bit w_wait[NREQ];
int w_word[NREQ];
int w_run[NREQ];
int w_locks[NREQ];
bit w_seen[NREQ];
logic [NREQ*HAZ_N-1:0] lock_wait_next;
logic [NREQ-1:0] acc_next_valid;
logic [NREQ*BANK_W-1:0] acc_next_bank;
logic [BANKS-1:0] gnt_next;
logic [STORED_W-1:0] poison_p;

// figures
int st_alloc[4];
int st_read;
int st_write;
int st_retire;
int st_poison_wr;
int st_done;
int st_done_err;
int st_par;
int st_bar_set;
int st_bar_block;
int st_max_locks;
int st_max_occ;
int st_full_cycles;
int st_stops;
int st_class[4];
int st_waits_done;
int st_heal;
int st_victim;
int st_resets;
int st_dropped;
int st_dropped_part;
int st_released;
int st_relock_now;
int st_first_alloc;
bit first_cycle;
int st_rep_done;
int st_dropped_rep;
int st_rep_class[4];
int st_rep_status[5];
int st_rep_inflight;
int st_rep_max_inflight;
int st_life_max;
int st_rep_waits;
longint st_rep_wait_sum;
int st_rep_wait_max;
int st_rep_pass_word;
int st_rep_pass_max;
// flagged reads by entry kind: first flags, second reads that passed, second flags
int st_flag_first[4];
int st_flag_pass[4];
int st_flag_twice[4];
int st_flag_err;
longint rep_offer_start;
bit rep_offer_open;
int rep_pass_now;
// every intake source: offer open, allocations of its word by others while open, most in one wait
bit src_offer_open[PORTS+3];
int src_pass_now[PORTS+3];
int st_src_pass_max[PORTS+3];

// a port allocation waits for its registered ready, one cycle later
bit pa_v;
int pa_word;
part_t pa_offer[PORTS];
bit pa_valid[PORTS];

function automatic logic [BANK_W-1:0] m_bank_of(input logic [WORD_W-1:0] w);
  logic [BANK_W-1:0] b;
  b = '0;
  for (int k = 0; k < WORD_W; k += BANK_W) begin
    for (int i = 0; i < BANK_W; i++) if (k + i < WORD_W) b[i] ^= w[k+i];
  end
  return b;
endfunction

function automatic logic [WORD_W-1:0] m_fold_of(input logic [WORD_W-1:0] w);
  return {w[WORD_W-1:BANK_W], m_bank_of(w)};
endfunction

function automatic int widx(input logic [WORD_W-1:0] w);
  for (int i = 0; i < NW; i++) if (wd_addr[i] == w) return i;
  return -1;
endfunction

function automatic int widx_at(input logic [BANK_W-1:0] b, input logic [ROW_W-1:0] row);
  for (int i = 0; i < NW; i++)
  if (m_bank_of(wd_addr[i]) == b && wd_addr[i][WORD_W-1:BANK_W] == row) return i;
  return -1;
endfunction

function automatic int weight(input logic [STORED_W-1:0] v);
  return $countones(v);
endfunction

function automatic int class_of(input int i);
  int n;
  n = $countones(sh_f[i]) + $countones(sh_fe[i]);
  if (sh_p[i]) return (n == 0) ? CL_POISON : CL_BAD;
  if (n == 0) return CL_CLEAN;
  if (n <= ECC_T && sh_fe[i] == '0) return CL_CORR;
  return CL_BAD;
endfunction

function automatic logic [STORED_W-1:0] rand_mask(input int wt);
  logic [STORED_W-1:0] m;
  m = '0;
  while ($countones(m) < wt) m[$urandom_range(STORED_W-1, 0)] = 1'b1;
  return m;
endfunction

function automatic logic [DATA_W-1:0] rand_data();
  logic [DATA_W-1:0] d;
  for (int k = 0; k < DATA_W; k += 32) d[k+:32] = $urandom();
  return d;
endfunction

task automatic model_init();
  int n;
  logic [WORD_W-1:0] w;
  poison_p = STORED_W'(sk_poison_pattern(GF_M, ECC_T, DATA_W));
  if (poison_p == '0) $fatal(1, "no poison pattern for this build");
  model_banks[0] = 0;
  model_banks[1] = 1;
  model_banks[2] = BANKS - 1;
  n = 0;
  for (int b = 0; b < 3; b++) begin
    int got;
    got = 0;
    while (got < NW / 3) begin
      w = WORD_W'($urandom());
      if (m_bank_of(w) == BANK_W'(model_banks[b]) && widx(w) < 0) begin
        wd_addr[n] = w;
        wd_bank[n] = model_banks[b];
        n++;
        got++;
      end
    end
  end
  hot_idx[0] = 0;
  hot_idx[1] = NW / 3;
  hot_idx[2] = 2 * NW / 3;
  hot_idx[3] = 1;
  for (int i = 0; i < NW; i++) begin
    int pick;
    sh_d[i] = rand_data();
    sh_f[i] = '0;
    sh_fe[i] = '0;
    sh_p[i] = 1'b0;
    pick = $urandom_range(99, 0);
    if (pick < 25) sh_f[i] = rand_mask($urandom_range(ECC_T, 1));
    else if (pick < 35) sh_f[i] = rand_mask(ECC_T + 1);
    else if (pick < 40) begin
      sh_fe[i][$urandom_range(WORD_W-1, 0)] = 1'b1;
      sh_f[i] = rand_mask($urandom_range(ECC_T - 1, 0));
    end else if (pick < 50) sh_p[i] = 1'b1;
    mem[i] = gf_encode(sh_d[i], m_fold_of(wd_addr[i]) ^ sh_fe[i]) ^ sh_f[i] ^
        (sh_p[i] ? poison_p : '0);
    ref_d[i] = sh_d[i];
    ref_ok[i] = class_of(i) <= CL_CORR;
    if_v[i] = 1'b0;
    inj_pend[i] = 1'b0;
    rep_pend[i] = 0;
    bar_r[i] = '0;
  end
  for (int r = 0; r < NREQ; r++) begin
    w_wait[r]  = 1'b0;
    w_run[r]   = 0;
    w_locks[r] = 0;
    w_seen[r]  = 1'b0;
  end
  prev_lock_valid = '0;
  prev_lock_word = '0;
  lock_wait_next = '0;
  acc_next_valid = '0;
  acc_next_bank = '0;
  gnt_next = '0;
  last_progress = 0;
endtask

// reset: every entry, lane word, wait and completion in flight is dropped
task automatic model_reset();
  pa_v = 1'b0;
  for (int i = 0; i < NW; i++) begin
    if (if_v[i] && !(if_wr[i] || (if_ln[i] && !if_exp_wr[i]))) ref_ok[i] = 1'b0;
    if (if_v[i]) begin
      st_dropped++;
      if (if_kind[i] == K_PART) st_dropped_part++;
      if (if_kind[i] == K_REP) begin
        st_dropped_rep++;
        rep_pend[i]--;
      end
    end
    if_v[i] = 1'b0;
    inj_pend[i] = 1'b0;
    bar_r[i] = '0;
  end
  for (int r = 0; r < NREQ; r++) w_wait[r] = 1'b0;
  lane_q.delete();
  done_q.delete();
  rep_done_q.delete();
  inj_q.delete();
  st_rep_inflight = 0;
  rep_offer_open = 1'b0;
  for (int s = 0; s < PORTS + 3; s++) src_offer_open[s] = 1'b0;
  prev_lock_valid = '0;
  lock_wait_next = '0;
  acc_next_valid = '0;
  gnt_next = '0;
  par_flip_req = 1'b0;
  lock_wait = '0;
  xb_acc_valid = '0;
  rmw_gnt = '0;
  dec_in_valid = 1'b0;
  // the sources share the block reset, so nothing is offered in it
  in_port_valid = '0;
  in_scrub_valid = 1'b0;
  in_inj_valid = 1'b0;
  in_rep_valid = 1'b0;
endtask

// expected write of an entry from the word as read
task automatic expect_write(input int i, input logic [STORED_W-1:0] raw);
  logic [WORD_W-1:0] fold;
  logic [DATA_W-1:0] base;
  logic [DATA_W-1:0] merged;
  bit bad;
  fold = m_fold_of(wd_addr[i]);
  bad = if_class[i] >= CL_POISON;
  base = bad ? raw[DATA_W-1:0] : sh_d[i];
  if_exp_wr[i] = 1'b1;
  if_exp_poison[i] = 1'b0;
  case (if_kind[i])
    K_PART: begin
      for (int k = 0; k < STRB_W; k++)
      merged[k*8+:8] = if_strb[i][k] ? if_data[i][k*8+:8] : base[k*8+:8];
      if_exp_poison[i] = bad;
      if_exp_code[i]   = gf_encode(merged, fold) ^ (bad ? poison_p : '0);
    end
    K_SCRUB: begin
      if (if_class[i] == CL_CLEAN || if_class[i] == CL_POISON) if_exp_wr[i] = 1'b0;
      else if (if_class[i] == CL_CORR) if_exp_code[i] = gf_encode(sh_d[i], fold);
      else begin
        if_exp_poison[i] = 1'b1;
        if_exp_code[i]   = gf_encode(raw[DATA_W-1:0], fold) ^ poison_p;
      end
    end
    K_REP: begin
      // clean and corrected words are copied as decoded, anything else as poison over raw data
      if (if_class[i] <= CL_CORR) if_exp_code[i] = gf_encode(sh_d[i], fold);
      else begin
        if_exp_poison[i] = 1'b1;
        if_exp_code[i]   = gf_encode(raw[DATA_W-1:0], fold) ^ poison_p;
      end
    end
    default: if_exp_code[i] = raw ^ if_mask[i];
  endcase
endtask

// expected end of an entry whose second read was flagged too: a partial word merges its bytes
// over the raw data and writes poison, a scrub or repair entry writes nothing, and a repair
// retires in the next cycle with the fault outcome
task automatic expect_flagged(input int i, input logic [STORED_W-1:0] raw);
  logic [DATA_W-1:0] merged;
  if_exp_wr[i] = 1'b0;
  if_exp_poison[i] = 1'b0;
  if (if_kind[i] == K_PART) begin
    for (int k = 0; k < STRB_W; k++)
    merged[k*8+:8] = if_strb[i][k] ? if_data[i][k*8+:8] : raw[k*8+:8];
    if_exp_wr[i] = 1'b1;
    if_exp_poison[i] = 1'b1;
    if_exp_code[i] = gf_encode(merged, m_fold_of(wd_addr[i])) ^ poison_p;
    st_flag_err++;
  end else if (if_kind[i] == K_REP) begin
    rep_done_exp_t d;
    d.cyc = cycle + 1;
    d.outcome = RP_OUT_FAULT;
    rep_done_q.push_back(d);
    rep_pend[i]--;
  end
endtask

// intake: which source was allocated, and the lock rules at allocation. A port learns of its
// allocation from its ready in the next cycle, so a port allocation is completed then.
task automatic sample_alloc();
  int src;
  int i;
  int n_ready;
  // the port allocated last cycle raises its ready now
  if (pa_v) begin
    pa_v = 1'b0;
    src  = -1;
    if ($countones(in_port_ready) != 1) begin
      fail($sformatf("port ready %b after a port allocation", in_port_ready));
    end else begin
      for (int p = 0; p < PORTS; p++) if (in_port_ready[p]) src = p;
      i = widx(pa_word);
      if (!pa_valid[src] || pa_offer[src].word != pa_word) begin
        fail("allocation does not match the port's offer");
      end else if (i >= 0) begin
        if_port[i] = src;
        if_tag[i]  = pa_offer[src].tag;
        if_data[i] = pa_offer[src].data;
        if_strb[i] = pa_offer[src].strb;
        for (int k = 0; k < STRB_W; k++) if (if_strb[i][k]) ref_d[i][k*8+:8] = if_data[i][k*8+:8];
        if_ref[i] = ref_d[i];
        port_pop(src);
      end
    end
  end else if (in_port_ready != '0) begin
    fail($sformatf("port ready %b without a port allocation", in_port_ready));
  end
  // the first cycle after a reset takes an offer
  if (first_cycle) begin
    first_cycle = 1'b0;
    if ({in_rep_valid, in_inj_valid, in_scrub_valid, in_port_valid} != '0) begin
      if (!alloc_valid) fail("no allocation in the first cycle after reset");
      else st_first_alloc++;
    end
  end
  n_ready = $countones({in_rep_ready, in_inj_ready, in_scrub_ready});
  if (n_ready > (alloc_valid ? 1 : 0)) fail("intake ready and allocation disagree");
  if (!alloc_valid) return;
  last_progress = cycle;
  src = -1;
  if (in_scrub_ready) src = PORTS;
  if (in_inj_ready) src = PORTS + 1;
  if (in_rep_ready) src = PORTS + 2;
  i = widx(alloc_word);
  if (i < 0) begin
    fail($sformatf("allocation of a word never offered: %h", alloc_word));
    return;
  end
  if (if_v[i]) fail($sformatf("word %0d allocated while an entry holds it", i));
  if (!bank_run[wd_bank[i]]) fail($sformatf("word %0d allocated while its bank is stopped", i));
  if (src < 0) begin
    // a port's offer; which port is known from next cycle's ready
    pa_v = 1'b1;
    pa_word = int'(alloc_word);
    for (int p = 0; p < PORTS; p++) begin
      pa_valid[p] = in_port_valid[p];
      pa_offer[p].word = in_port_word[p*WORD_W+:WORD_W];
      pa_offer[p].data = in_port_data[p*DATA_W+:DATA_W];
      pa_offer[p].strb = in_port_strb[p*STRB_W+:STRB_W];
      pa_offer[p].tag = in_port_tag[p*TAG_W+:TAG_W];
    end
    if_kind[i] = K_PART;
  end else if (src == PORTS) begin
    if (!in_scrub_valid || in_scrub_word != alloc_word)
      fail("allocation does not match the scrub offer");
    if_kind[i] = K_SCRUB;
    scrub_pop();
  end else if (src == PORTS + 1) begin
    if (!in_inj_valid || in_inj_word != alloc_word)
      fail("allocation does not match the injection offer");
    if_kind[i] = K_INJ;
    if_mask[i] = in_inj_mask;
    inj_pop();
  end else begin
    if (!in_rep_valid || in_rep_word != alloc_word)
      fail("allocation does not match the repair offer");
    if_kind[i] = K_REP;
    if_spare[i] = in_rep_spare;
    st_rep_inflight++;
    if (st_rep_inflight > st_rep_max_inflight) st_rep_max_inflight = st_rep_inflight;
    rep_pop();
  end
  st_alloc[if_kind[i]]++;
  if_v[i] = 1'b1;
  if_alloc_cycle[i] = cycle;
  if_read[i] = 1'b0;
  if_par[i] = 1'b0;
  if_ln[i] = 1'b0;
  if_wr[i] = 1'b0;
  if_exp_wr[i] = 1'b0;
  if_retry[i] = 1'b0;
endtask

// the repair offer's wait, from its first offer to its allocation, and the allocations of its
// word by other sources in between
task automatic sample_rep_offer();
  int wait_now;
  if (in_rep_valid && !rep_offer_open) begin
    rep_offer_open  = 1'b1;
    rep_offer_start = cycle;
    rep_pass_now    = 0;
  end
  if (!rep_offer_open) return;
  if (alloc_valid && !in_rep_ready && in_rep_valid && alloc_word == in_rep_word) begin
    rep_pass_now++;
    st_rep_pass_word++;
    if (rep_pass_now > st_rep_pass_max) st_rep_pass_max = rep_pass_now;
  end
  if (!in_rep_ready) return;
  rep_offer_open = 1'b0;
  wait_now = int'(cycle - rep_offer_start);
  st_rep_waits++;
  st_rep_wait_sum += wait_now;
  if (wait_now > st_rep_wait_max) st_rep_wait_max = wait_now;
  // A source passed over is passed over at most PORTS + 2 times in all, so no other source takes
  // its word more often while it offers. Offered in every cycle with no bank stop and no waiter,
  // it waits at most for the lock it finds and one more after each pass, each within the longest
  // entry life and a release cycle.
  if (rep_load && wait_now > (PORTS + 3) * (st_life_max + 2))
    fail($sformatf("repair waited %0d cycles, bound %0d", wait_now, (PORTS + 3) * (st_life_max + 2)));
endtask

function automatic int src_pass_port_max();
  src_pass_port_max = 0;
  for (int p = 0; p < PORTS; p++)
    if (st_src_pass_max[p] > src_pass_port_max) src_pass_port_max = st_src_pass_max[p];
endfunction

// allocations of a waiting source's word by the other sources, for every source kind
task automatic sample_offers();
  logic [PORTS+2:0] offer;
  logic [PORTS+2:0] taken;
  logic [WORD_W-1:0] word;
  offer = {in_rep_valid, in_inj_valid, in_scrub_valid, in_port_valid & ~in_port_ready};
  taken = src_pick;
  for (int s = 0; s < PORTS + 3; s++) begin
    if (s < PORTS) word = in_port_word[s*WORD_W+:WORD_W];
    else if (s == PORTS) word = in_scrub_word;
    else if (s == PORTS + 1) word = in_inj_word;
    else word = in_rep_word;
    if (!offer[s]) begin
      src_offer_open[s] = 1'b0;
      continue;
    end
    if (!src_offer_open[s]) begin
      src_offer_open[s] = 1'b1;
      src_pass_now[s] = 0;
    end
    if (alloc_valid && !taken[s] && alloc_word == word) begin
      src_pass_now[s]++;
      if (src_pass_now[s] > st_src_pass_max[s]) st_src_pass_max[s] = src_pass_now[s];
      if (src_pass_now[s] > PORTS + 2)
        fail($sformatf("source %0d: its word taken %0d times by other sources while offered", s,
                       src_pass_now[s]));
    end
    if (taken[s]) src_offer_open[s] = 1'b0;
  end
endtask

// the behavioural bank: accepted accesses are performed in order
task automatic sample_access();
  int i;
  lane_t l;
  if (rmw_gnt != '0 && !rmw_acc_valid) fail("grant not accepted");
  if (!rmw_acc_valid) return;
  last_progress = cycle;
  if (!rmw_gnt[rmw_acc_bank]) fail("accept without a grant at its bank");
  i = widx_at(rmw_acc_bank, rmw_acc_row);
  if (i < 0 || !if_v[i]) begin
    fail($sformatf("access to bank %0d row %0d with no entry", rmw_acc_bank, rmw_acc_row));
    return;
  end
  check_acc_tag(i);
  if (!rmw_acc_we) begin
    if (if_read[i]) fail($sformatf("word %0d read twice", i));
    st_read++;
    if_read[i]  = 1'b1;
    if_slot[i]  = int'(rmw_acc_tag[HAZ_W-1:0]);
    if_class[i] = class_of(i);
    st_class[if_class[i]]++;
    expect_write(i, mem[i]);
    l.due  = cycle + BANK_LAT;
    l.code = mem[i];
    l.fold = m_fold_of(wd_addr[i]);
    l.tag  = rmw_acc_tag;
    l.flag = 2'(FL_NONE);
    if ($urandom_range(99, 0) < p_fault) l.flag = 2'($urandom_range(FL_SLOW_RAW, FL_FAST));
    lane_q.push_back(l);
    if (if_kind[i] == K_PART && !inj_pend[i] && $urandom_range(99, 0) < p_par) begin
      if_par[i] = 1'b1;
      st_par++;
      par_flip_slot = if_slot[i];
      par_flip_req  = 1'b1;
      par_flip_bit  = $urandom_range(RF_W - 1, 0);
    end
  end else begin
    st_write++;
    if (!if_ln[i]) fail($sformatf("word %0d written before its read outcome", i));
    if (!if_exp_wr[i]) fail($sformatf("word %0d written where it should retire", i));
    if (if_wr[i]) fail($sformatf("word %0d written twice", i));
    if (if_par[i] && if_kind[i] == K_PART) begin
      if ((rmw_acc_code ^ poison_p) != gf_encode(rmw_acc_code[DATA_W-1:0], m_fold_of(wd_addr[i])))
        fail($sformatf("word %0d: parity error did not write poison", i));
      if_exp_poison[i] = 1'b1;
    end else if (rmw_acc_code != if_exp_code[i]) begin
      fail($sformatf(
           "word %0d kind %0d class %0d: wrote %h expected %h",
           i,
           if_kind[i],
           if_class[i],
           rmw_acc_code,
           if_exp_code[i]
           ));
    end
    if_wr[i] = 1'b1;
    if_wr_cycle[i] = cycle;
    mem[i] = rmw_acc_code;
    if (rmw_acc_tag[HAZ_W-1:0] != HAZ_W'(if_slot[i]))
      fail($sformatf("word %0d written by entry %0d, read by %0d", i, rmw_acc_tag[HAZ_W-1:0],
                     if_slot[i]));
    if (if_kind[i] == K_INJ) begin
      sh_f[i] ^= if_mask[i];
      inj_pend[i] = 1'b0;
    end else begin
      sh_d[i]  = rmw_acc_code[DATA_W-1:0];
      sh_f[i]  = '0;
      sh_fe[i] = '0;
      sh_p[i]  = if_exp_poison[i];
      if (if_exp_poison[i]) begin
        st_poison_wr++;
        ref_ok[i] = 1'b0;
      end else if (ref_ok[i]) begin
        // order of allocation: the word holds every earlier partial write and this one
        if (if_kind[i] == K_PART && sh_d[i] != if_ref[i])
          fail($sformatf("word %0d: merge lost bytes of an earlier or this partial write", i));
        if (if_kind[i] == K_SCRUB && sh_d[i] != ref_d[i])
          fail($sformatf("word %0d: scrub write-back changed the data", i));
        if (if_kind[i] == K_REP && sh_d[i] != ref_d[i])
          fail($sformatf("word %0d: repair copy changed the data", i));
      end
    end
    if (if_kind[i] == K_PART) begin
      done_exp_t d;
      d.cyc  = cycle + 1;
      d.port = if_port[i];
      d.tag  = if_tag[i];
      d.err  = if_exp_poison[i];
      done_q.push_back(d);
    end
    if (if_kind[i] == K_REP) begin
      rep_done_exp_t d;
      d.cyc = cycle + 1;
      d.outcome = (if_class[i] == CL_CLEAN) ? RP_OUT_CLEAN :
          (if_class[i] == CL_CORR) ? RP_OUT_CORR : RP_OUT_POISON;
      rep_done_q.push_back(d);
      st_rep_class[if_class[i]]++;
      rep_pend[i]--;
    end
  end
endtask

// tag bits of an access: the entry number, the repair mark on both accesses of a repair entry
// and its spare on the write, and zero elsewhere
task automatic check_acc_tag(input int i);
  logic [TAG_W-1:0] exp_hi;
  exp_hi = '0;
  if (if_kind[i] == K_REP) begin
    exp_hi[TAG_REPAIR] = 1'b1;
    if (rmw_acc_we) exp_hi[TAG_SPARE+:TAG_SPARE_W] = if_spare[i];
  end
  if ((rmw_acc_tag & ~TAG_W'((1 << HAZ_W) - 1)) != exp_hi)
    fail($sformatf(
         "word %0d kind %0d %s: tag %h, expected high bits %h",
         i,
         if_kind[i],
         rmw_acc_we ? "write" : "read",
         rmw_acc_tag,
         exp_hi
         ));
endtask

// rmw lane outcome against the bench's own classification
task automatic sample_lane();
  int i;
  if (!rmw_ln_valid) return;
  last_progress = cycle;
  i = -1;
  for (int k = 0; k < NW; k++)
    if (if_v[k] && if_read[k] && !if_ln[k] && if_slot[k] == int'(rmw_ln_tag[HAZ_W-1:0])) i = k;
  if (i < 0) begin
    fail($sformatf("lane outcome with tag %0d for no entry", rmw_ln_tag));
    return;
  end
  if (rmw_ln_tag[TAG_REPAIR] != (if_kind[i] == K_REP))
    fail($sformatf("word %0d: lane tag %h, entry kind %0d", i, rmw_ln_tag, if_kind[i]));
  // a flagged read: read again under the lock, or after the second flag written as poison
  // (partial word) or not at all (scrub, repair); a stored fault ignores the flag
  if (rmw_ln_fault && if_kind[i] != K_INJ) begin
    if (!if_retry[i]) begin
      st_flag_first[if_kind[i]]++;
      if_retry[i] = 1'b1;
      if_read[i]  = 1'b0;
      return;
    end
    st_flag_twice[if_kind[i]]++;
    if_ln[i] = 1'b1;
    if_ln_cycle[i] = cycle;
    expect_flagged(i, rmw_ln_raw);
    return;
  end
  if (rmw_ln_fault) st_flag_first[K_INJ]++;
  else if (if_retry[i]) st_flag_pass[if_kind[i]]++;
  if_ln[i] = 1'b1;
  if_ln_cycle[i] = cycle;
  if (rmw_ln_fault) return;
  if (if_kind[i] == K_REP && rmw_ln_status <= DEC_POISON) st_rep_status[rmw_ln_status]++;
  if (!(if_class[i] == CL_CLEAN && rmw_ln_status == DEC_CLEAN) &&
      !(if_class[i] == CL_CORR && rmw_ln_status == DEC_CORR) &&
      !(if_class[i] == CL_POISON && rmw_ln_status == DEC_POISON) &&
      !(if_class[i] == CL_BAD && (rmw_ln_status == DEC_UNCORR || rmw_ln_status == DEC_ADDRERR)))
    $display(
        "note: word %0d poison %0d flips %0d fold flips %0d",
        i,
        sh_p[i],
        $countones(
            sh_f[i]
        ),
        $countones(
            sh_fe[i]
        )
    );
  case (if_class[i])
    CL_CLEAN: if (rmw_ln_status != DEC_CLEAN) fail($sformatf("word %0d: expected clean", i));
    CL_CORR:
    if (rmw_ln_status != DEC_CORR || rmw_ln_data != sh_d[i])
      fail($sformatf("word %0d: expected corrected", i));
    CL_POISON: if (rmw_ln_status != DEC_POISON) fail($sformatf("word %0d: expected poison", i));
    default:
    if (rmw_ln_status != DEC_UNCORR && rmw_ln_status != DEC_ADDRERR)
      fail($sformatf("word %0d: expected uncorrectable or address error, saw %0d", i, rmw_ln_status
           ));
  endcase
endtask

// completions
task automatic sample_done();
  for (int p = 0; p < PORTS; p++) begin
    if (done_valid[p]) begin
      last_progress = cycle;
      st_done++;
      if (done_err[p]) st_done_err++;
      if (done_q.size() == 0 || done_q[0].cyc != cycle || done_q[0].port != p ||
          done_q[0].tag != done_tag[p*TAG_W+:TAG_W] || done_q[0].err != done_err[p])
        fail($sformatf(
             "unexpected completion port %0d tag %0d err %0d",
             p,
             done_tag[p*TAG_W+:TAG_W],
             done_err[p]
             ));
      else void'(done_q.pop_front());
    end
  end
  if (done_q.size() != 0 && done_q[0].cyc <= cycle) begin
    fail($sformatf("missing completion port %0d tag %0d", done_q[0].port, done_q[0].tag));
    void'(done_q.pop_front());
  end
  if (rep_done_valid) begin
    last_progress = cycle;
    st_rep_done++;
    st_rep_inflight--;
    if (rep_done_q.size() == 0 || rep_done_q[0].cyc != cycle ||
        rep_done_q[0].outcome != rep_done_outcome)
      fail($sformatf("unexpected repair retirement, outcome %0d", rep_done_outcome));
    else void'(rep_done_q.pop_front());
  end
  if (rep_done_q.size() != 0 && rep_done_q[0].cyc <= cycle) begin
    fail($sformatf("missing repair retirement, outcome %0d", rep_done_q[0].outcome));
    void'(rep_done_q.pop_front());
  end
endtask

// releases: the lock ends the cycle after the write or after a retiring outcome
task automatic sample_release();
  logic [NREQ-1:0] acc_here;
  logic [NREQ-1:0] rec;
  int i;
  for (int h = 0; h < HAZ_N; h++) begin
    if (prev_lock_valid[h] && !lock_valid[h]) begin
      i = widx(prev_lock_word[h*WORD_W+:WORD_W]);
      if (i < 0 || !if_v[i]) begin
        fail($sformatf("slot %0d released a word with no entry", h));
        continue;
      end
      if (if_exp_wr[i]) begin
        if (!if_wr[i] || if_wr_cycle[i] != cycle - 1)
          fail($sformatf("word %0d released but not the cycle after its write", i));
      end else begin
        if (!if_ln[i] || if_ln_cycle[i] != cycle - 1)
          fail($sformatf("word %0d retired but not the cycle after its outcome", i));
        st_retire++;
      end
      if_v[i] = 1'b0;
      st_released++;
      if (int'(cycle - if_alloc_cycle[i]) > st_life_max)
        st_life_max = int'(cycle - if_alloc_cycle[i]);
      // bar: waiters of the release cycle, less those accepted at the bank in it
      acc_here = acc_at_bank(wd_bank[i]);
      rec = '0;
      for (int r = 0; r < NREQ; r++) rec[r] = lock_wait[r*HAZ_N+h] && r != REQ_RMW;
      rec = rec & ~acc_here;
      if (rec != '0) st_bar_set++;
      else if (alloc_valid && alloc_word == wd_addr[i]) st_relock_now++;
      bar_r[i] |= rec;
    end
  end
  // an entry still held must be released, never reused for another word, while in flight
  for (int h = 0; h < HAZ_N; h++) begin
    if (prev_lock_valid[h] && lock_valid[h] &&
        prev_lock_word[h*WORD_W+:WORD_W] != lock_word[h*WORD_W+:WORD_W])
      fail($sformatf("slot %0d changed word while locked", h));
  end
endtask

function automatic logic [NREQ-1:0] acc_at_bank(input int b);
  logic [NREQ-1:0] a;
  for (int r = 0; r < NREQ; r++) a[r] = xb_acc_valid[r] && xb_acc_bank[r*BANK_W+:BANK_W] == b;
  return a;
endfunction

// the bar: a recorded waiter is served before its word is allocated again
task automatic sample_bar();
  if (alloc_valid) begin
    int i;
    i = widx(alloc_word);
    if (i >= 0 && (bar_r[i] & ~acc_at_bank(wd_bank[i])) != '0)
      fail($sformatf("word %0d allocated before its recorded waiters %b were served", i, bar_r[i]));
  end
  for (int i = 0; i < NW; i++) begin
    if (bar_r[i] != '0 && !if_v[i]) begin
      for (int p = 0; p < PORTS; p++)
      if (in_port_valid[p] && in_port_word[p*WORD_W+:WORD_W] == wd_addr[i]) st_bar_block++;
    end
    bar_r[i] &= ~acc_at_bank(wd_bank[i]);
  end
endtask

// foreign requesters: lock waits registered like a window's, accepts once the word is free
task automatic sample_waiters();
  lock_wait_next = '0;
  acc_next_valid = '0;
  for (int r = 0; r < NREQ; r++) begin
    bit locked;
    bit alloc;
    if (r == REQ_RMW) continue;
    if (w_wait[r] && xb_acc_valid[r] && xb_acc_bank[r*BANK_W+:BANK_W] == wd_bank[w_word[r]]) begin
      w_wait[r] = 1'b0;
      st_waits_done++;
    end
    if (w_wait[r]) begin
      locked = 1'b0;
      for (int h = 0; h < HAZ_N; h++) begin
        if (lock_wait[r*HAZ_N+h]) w_seen[r] = 1'b1;
        if (lock_valid[h] && lock_word[h*WORD_W+:WORD_W] == wd_addr[w_word[r]]) begin
          locked = 1'b1;
          if (bank_run[wd_bank[w_word[r]]]) lock_wait_next[r*HAZ_N+h] = 1'b1;
        end
      end
      alloc = alloc_valid && alloc_word == wd_addr[w_word[r]];
      if (alloc && w_seen[r]) begin
        w_locks[r]++;
        if (w_locks[r] > st_max_locks) st_max_locks = w_locks[r];
        if (w_locks[r] > 1)
          fail($sformatf(
               "requester %0d: word %0d locked %0d times after its wait began",
               r,
               w_word[r],
               w_locks[r]
               ));
      end
      // a window sees an allocation through the table from the next cycle, so only the table
      // holds it back
      w_run[r] = locked ? 0 : w_run[r] + 1;
      if (w_run[r] >= 2 && bank_run[wd_bank[w_word[r]]] && $urandom_range(99, 0) < 40) begin
        acc_next_valid[r] = 1'b1;
        acc_next_bank[r*BANK_W+:BANK_W] = BANK_W'(wd_bank[w_word[r]]);
      end
    end else if (stim_on && $urandom_range(99, 0) < p_wait) begin
      w_wait[r]  = 1'b1;
      w_word[r]  = hot_idx[$urandom_range(NHOT-1, 0)];
      w_run[r]   = 0;
      w_locks[r] = 0;
      w_seen[r]  = 1'b0;
    end else if (stim_on && $urandom_range(99, 0) < p_noise) begin
      int b;
      b = model_banks[$urandom_range(2, 0)];
      if (bank_run[b]) begin
        acc_next_valid[r] = 1'b1;
        acc_next_bank[r*BANK_W+:BANK_W] = BANK_W'(b);
      end
    end
  end
endtask

// grants: registered, for the requested bank only, at random delays
task automatic sample_grant();
  if ($countones(rmw_req) > 1) fail("more than one bank requested");
  gnt_next = '0;
  if (rmw_req != '0 && (rmw_req & ~bank_run) != '0) fail("request for a stopped bank");
  if ($urandom_range(99, 0) < p_gnt_now) gnt_next = rmw_req & bank_run;
endtask

// background upsets within the bench's classification limits
task automatic sample_flips();
  int i;
  int n;
  if ($urandom_range(999, 0) >= p_flip * 10) return;
  i = $urandom_range(NW - 1, 0);
  if (inj_pend[i]) return;
  n = $countones(sh_f[i]) + $countones(sh_fe[i]);
  if (sh_p[i] ? n >= 1 : n >= ECC_T + 1) return;
  begin
    logic [STORED_W-1:0] m;
    m = rand_mask(1);
    if ((sh_f[i] & m) != '0) return;
    sh_f[i] ^= m;
    mem[i] ^= m;
  end
endtask

// a full-word write by a port replaces an idle word, poison included
task automatic sample_heal();
  int i;
  if ($urandom_range(999, 0) >= p_heal) return;
  i = $urandom_range(NW - 1, 0);
  if (if_v[i] || inj_pend[i] || (class_of(i) <= CL_CORR && ref_ok[i])) return;
  sh_d[i] = rand_data();
  sh_f[i] = '0;
  sh_fe[i] = '0;
  sh_p[i] = 1'b0;
  mem[i] = gf_encode(sh_d[i], m_fold_of(wd_addr[i]));
  ref_d[i] = sh_d[i];
  ref_ok[i] = 1'b1;
  st_heal++;
endtask

// the victim row of an address fault on a full write: another row's word lands here, which
// decodes as an address error
task automatic sample_victim();
  int i;
  if ($urandom_range(999, 0) >= p_victim) return;
  i = $urandom_range(NW - 1, 0);
  if (if_v[i] || inj_pend[i]) return;
  sh_d[i] = rand_data();
  sh_f[i] = '0;
  sh_fe[i] = '0;
  sh_fe[i][$urandom_range(WORD_W-1, 0)] = 1'b1;
  sh_p[i] = 1'b0;
  mem[i] = gf_encode(sh_d[i], m_fold_of(wd_addr[i]) ^ sh_fe[i]);
  ref_ok[i] = 1'b0;
  st_victim++;
endtask

task automatic sample_occupancy();
  int occ;
  occ = 0;
  for (int i = 0; i < NW; i++) if (if_v[i]) occ++;
  if (occ > HAZ_N) fail("more entries in flight than the table holds");
  if (occ > st_max_occ) st_max_occ = occ;
  // entries locked before this cycle's allocation
  if (alloc_valid) occ--;
  if (occ == HAZ_N) begin
    st_full_cycles++;
    if (alloc_valid) fail("allocation while the table is full");
  end
  // exclusive ownership seen at the ports
  for (int a = 0; a < HAZ_N; a++)
    for (int b = a + 1; b < HAZ_N; b++)
      if (lock_valid[a] && lock_valid[b] &&
          lock_word[a*WORD_W+:WORD_W] == lock_word[b*WORD_W+:WORD_W])
        fail($sformatf("slots %0d and %0d lock one word", a, b));
endtask

always @(posedge clk) begin
  if (rst_n) begin
    par_flip_req = 1'b0;
    sample_release();
    sample_bar();
    sample_rep_offer();
    sample_offers();
    sample_alloc();
    sample_access();
    sample_lane();
    sample_done();
    sample_waiters();
    sample_grant();
    sample_occupancy();
    sample_flips();
    sample_heal();
    sample_victim();
    stop_step();
    prev_lock_valid = lock_valid;
    prev_lock_word  = lock_word;
  end
end

task automatic wait_drain();
  int guard;
  guard = 0;
  while (1) begin
    bit busy;
    @(posedge clk);
    busy = port_items() != 0 || scrub_q.size() != 0 || inj_q.size() != 0 || rep_q.size() != 0 ||
        lane_q.size() != 0 || done_q.size() != 0 || rep_done_q.size() != 0 || haz_bank_busy != '0 ||
        stop_left != 0;
    for (int i = 0; i < NW; i++) if (if_v[i] || bar_r[i] != '0) busy = 1'b1;
    for (int r = 0; r < NREQ; r++) if (w_wait[r]) busy = 1'b1;
    if (!busy) break;
    guard++;
    if (guard > 50000) $fatal(1, "drain does not finish");
  end
  repeat (5) @(posedge clk);
endtask

task automatic final_checks();
  for (int i = 0; i < NW; i++) begin
    if (ref_ok[i] && !sh_p[i] && sh_d[i] != ref_d[i])
      fail($sformatf("word %0d: final data misses partial writes", i));
    if (mem[i] != (gf_encode(
            sh_d[i], m_fold_of(wd_addr[i]) ^ sh_fe[i]
        ) ^ sh_f[i] ^ (sh_p[i] ? poison_p : '0)))
      fail($sformatf("word %0d: bench bookkeeping broken", i));
  end
  if (st_alloc[K_PART] != st_done + st_dropped_part)
    fail("a partial write completed zero or several times");
  if (st_alloc[K_REP] != st_rep_done + st_dropped_rep)
    fail("a repair retired zero or several times");
  if (st_alloc[K_PART] + st_alloc[K_SCRUB] + st_alloc[K_INJ] + st_alloc[K_REP] !=
      st_released + st_dropped)
    fail("an entry was lost");
  if (p_rep > 0 && st_rep_done == 0) fail("no repair retired");
  // the fault test sees every kind flagged once and read clean again, flagged twice, and a
  // stored fault that ignores its flag
  if (test_name == "fault") begin
    for (int k = K_PART; k <= K_REP; k++) begin
      if (st_flag_first[k] == 0) fail($sformatf("no flagged read of entry kind %0d", k));
      if (k != K_INJ && st_flag_pass[k] == 0)
        fail($sformatf("no entry of kind %0d read clean after a flag", k));
      if (k != K_INJ && st_flag_twice[k] == 0)
        fail($sformatf("no entry of kind %0d flagged twice", k));
    end
  end
  // the repair test copies words of every decoder outcome
  if (test_name == "repair") begin
    for (int o = DEC_CLEAN; o <= DEC_POISON; o++)
      if (st_rep_status[o] == 0) fail($sformatf("no repair read of decoder outcome %0d", o));
  end
endtask

task automatic report();
  $display(
      "figures: alloc partial %0d scrub %0d inject %0d repair %0d, reads %0d, writes %0d, retires %0d",
      st_alloc[K_PART], st_alloc[K_SCRUB], st_alloc[K_INJ], st_alloc[K_REP], st_read, st_write,
      st_retire);
  $display("figures: repairs retired %0d (clean %0d corrected %0d poison %0d bad %0d), dropped %0d",
           st_rep_done, st_rep_class[CL_CLEAN], st_rep_class[CL_CORR], st_rep_class[CL_POISON],
           st_rep_class[CL_BAD], st_dropped_rep);
  $display(
      "figures: repair reads clean %0d corrected %0d uncorrectable %0d address error %0d poison %0d",
      st_rep_status[DEC_CLEAN], st_rep_status[DEC_CORR], st_rep_status[DEC_UNCORR],
      st_rep_status[DEC_ADDRERR], st_rep_status[DEC_POISON]);
  $display(
      "figures: repairs in flight at most %0d, repair wait max %0d mean %0.1f cycles over %0d, longest entry life %0d, its word taken by others %0d (most %0d in one wait)",
      st_rep_max_inflight, st_rep_wait_max,
      st_rep_waits ? real'(st_rep_wait_sum) / st_rep_waits : 0.0, st_rep_waits, st_life_max,
      st_rep_pass_word, st_rep_pass_max);
  $display("figures: a waiting source's word taken by others, most in one wait: ports %0d scrub %0d injection %0d repair %0d",
           src_pass_port_max(), st_src_pass_max[PORTS], st_src_pass_max[PORTS+1],
           st_src_pass_max[PORTS+2]);
  $display("figures: outcomes clean %0d corrected %0d poison %0d bad %0d, poison writes %0d",
           st_class[CL_CLEAN], st_class[CL_CORR], st_class[CL_POISON], st_class[CL_BAD],
           st_poison_wr);
  $display("figures: done %0d (err %0d), parity flips %0d, bars set %0d, offers held by a bar %0d",
           st_done, st_done_err, st_par, st_bar_set, st_bar_block);
  $display("figures: words locked again in their release cycle (no waiter) %0d", st_relock_now);
  $display(
      "figures: resets %0d, entries dropped by them %0d, allocations in the first cycle after reset %0d",
      st_resets, st_dropped, st_first_alloc);
  $display(
      "figures: waits served %0d, most relocks after a wait %0d, max occupancy %0d, full cycles %0d, bank stops %0d, full writes %0d, cycles %0d",
      st_waits_done, st_max_locks, st_max_occ, st_full_cycles, st_stops, st_heal, cycle);
  $display("figures: address-fault victims %0d", st_victim);
  $display(
      "figures: flagged reads first/passed/twice: partial %0d/%0d/%0d scrub %0d/%0d/%0d repair %0d/%0d/%0d, stored faults flagged %0d, poison writes after two flags %0d",
      st_flag_first[K_PART], st_flag_pass[K_PART], st_flag_twice[K_PART], st_flag_first[K_SCRUB],
      st_flag_pass[K_SCRUB], st_flag_twice[K_SCRUB], st_flag_first[K_REP], st_flag_pass[K_REP],
      st_flag_twice[K_REP], st_flag_first[K_INJ], st_flag_err);
endtask
