// allocation model, stimulus and checks of the crossbar bench, included in tb_xbar

// hash model, written apart from the design's
function automatic int m_bank_of(input int word);
  int bank;
  int rest;
  bank = 0;
  rest = word;
  while (rest != 0) begin
    bank = bank ^ (rest & (BANKS - 1));
    rest = rest >> BANK_W;
  end
  return bank;
endfunction

function automatic int m_word_at(input int bank, input int row);
  return (row << BANK_W) | (bank ^ m_bank_of(row << BANK_W));
endfunction

function automatic logic [PAY_W-1:0] m_rand_pay();
  logic [PAY_W-1:0] pay;
  for (int k = 0; k < PAY_W; k += 32) pay[k+:32] = $urandom;
  return pay;
endfunction

function automatic bit m_chance(input int percent);
  return ($urandom % 100) < percent;
endfunction

// traffic knobs
int k_push = 60;
int k_part = 20;
int k_bank_span = 4;
int k_row_span = 4;
int k_win_mask = '1;
int k_lock_alloc = 10;
int k_lock_free = 10;
int k_intake = 50;
int k_stop = 1;
int k_start = 10;
int k_urgent = 5;
int k_eng = 30;
int k_eng_write = 30;
int k_refuse = 5;
int k_age_limit = 20000;
bit k_fix_bank0 = 1'b0;

// window shadows in age order
typedef struct {
  int word;
  int bank;
  int row;
  bit part;
  bit we;
  logic [PAY_W-1:0] pay;
  int tag;
  longint born;
} ent_t;

ent_t sh[NWIN][WIN_N];
int sh_n[NWIN];
int tag_next[NWIN];

// partial entry allocated last cycle, removed when the registered ready arrives
bit rm_pend[NWIN];
int rm_tag[NWIN];

// inputs one and two cycles ago
logic [HAZ_N-1:0] lv1;
logic [HAZ_N-1:0] lv2;
logic [HAZ_N*WORD_W-1:0] lw1;
logic [HAZ_N*WORD_W-1:0] lw2;
logic [BANKS-1:0] run1;
logic [BANKS-1:0] run2;

// arbiter model: pointer as the set of requesters at or after it, count of the pointer's
// requester, head banks of the windows
int m_used[BANKS];
bit m_start[BANKS][NREQ];
int m_gq[BANKS];
bit m_ovr[BANKS];
bit m_head[NWIN][BANKS];

// bank and lane model
logic [STORED_W-1:0] mem[int];
bit s1_v[BANKS];
bit s1_we[BANKS];
int s1_row[BANKS];
logic [STORED_W-1:0] s1_code[BANKS];
int s1_src[BANKS];
int s1_tag[BANKS];
bit ln_v1[LANES];
logic [STORED_W-1:0] ln_code1[LANES];
int ln_fold1[LANES];
int ln_tag1[LANES];

// bench requesters for the rmw engine and the scrubber
bit e_pend[2];
int e_bank[2];
int e_row[2];
bit e_we[2];
logic [STORED_W-1:0] e_code[2];
int e_tag[2];
bit e_run_ok[2];
bit e_reqd[2];
bit e_refuse[2];

// lock table and intake of the bench
logic [NWIN-1:0] rmw_pick;
bit intake_en;
int intake_rr;
bit ralloc_v;
int ralloc_w;

// statistics
longint st_acc[NREQ];
longint st_bank_acc[BANKS];
longint st_cycles;

function automatic bit m_locked(input logic [HAZ_N-1:0] lv, input logic [HAZ_N*WORD_W-1:0] lw,
                                input int word);
  for (int h = 0; h < HAZ_N; h++) begin
    if (lv[h] && int'(lw[h*WORD_W+:WORD_W]) == word) return 1'b1;
  end
  return 1'b0;
endfunction

function automatic int m_weight(input int r);
  int w;
  w = int'(xb_weight[r*WT_W+:WT_W]);
  return (w == 0) ? 1 : w;
endfunction

function automatic int m_lane_req(input int lane);
  if (lane == LANE_RMW) return REQ_RMW;
  if (lane == LANE_SCRUB) return REQ_SCRUB;
  return lane;
endfunction

task automatic model_clear();
  for (int w = 0; w < NWIN; w++) begin
    sh_n[w] = 0;
    rm_pend[w] = 1'b0;
  end
  for (int b = 0; b < BANKS; b++) begin
    for (int r = 0; r < NREQ; r++) m_start[b][r] = 1'b1;
    m_used[b] = 0;
    m_gq[b]   = NONE;
    m_ovr[b]  = 1'b0;
    s1_v[b]  = 1'b0;
  end
  for (int l = 0; l < LANES; l++) ln_v1[l] = 1'b0;
  for (int e = 0; e < 2; e++) begin
    e_pend[e] <= 1'b0;
    e_reqd[e] <= 1'b0;
  end
endtask

// combinational parts of the bench requesters
always_comb begin
  eng_req = '0;
  eng_acc_valid = '0;
  eng_acc_bank = '0;
  eng_acc_we = '0;
  eng_acc_row = '0;
  eng_acc_code = '0;
  eng_acc_tag = '0;
  for (int e = 0; e < 2; e++) begin
    if (e_pend[e]) begin
      eng_req[e*BANKS+e_bank[e]] = e_run_ok[e] && !xb_gnt[(REQ_RMW+e)*BANKS+e_bank[e]];
      eng_acc_valid[e] = e_reqd[e] && xb_gnt[(REQ_RMW+e)*BANKS+e_bank[e]] && !e_refuse[e];
    end
    eng_acc_bank[e*BANK_W+:BANK_W] = BANK_W'(e_bank[e]);
    eng_acc_we[e] = e_we[e];
    eng_acc_row[e*ROW_W+:ROW_W] = ROW_W'(e_row[e]);
    eng_acc_code[e*STORED_W+:STORED_W] = e_code[e];
    eng_acc_tag[e*TAG_W+:TAG_W] = TAG_W'(e_tag[e]);
  end
end

// rmw intake of the bench: one partial word a cycle, else a random lock. The ready is
// registered, and a window's offer is ignored in the cycle after its allocation.
always_ff @(posedge clk or negedge rst_n) begin
  if (!rst_n) rmw_ready <= '0;
  else rmw_ready <= rmw_pick;
end

always_comb begin
  int pick;
  int free_n;
  rmw_pick = '0;
  lock_alloc_valid = 1'b0;
  lock_alloc_word = '0;
  pick = NONE;
  free_n = HAZ_N - $countones(lock_valid);
  if (free_n > 0 && intake_en) begin
    for (int k = 0; k < NWIN; k++) begin
      int w;
      w = (intake_rr + k) % NWIN;
      if (pick == NONE && rmw_valid[w] && !rmw_ready[w] && bank_run[m_bank_of(
              int'(rmw_word[w*WORD_W+:WORD_W])
          )] && !m_locked(
              lock_valid, lock_word, int'(rmw_word[w*WORD_W+:WORD_W])
          ))
        pick = w;
    end
  end
  if (pick != NONE) begin
    rmw_pick[pick]   = 1'b1;
    lock_alloc_valid = 1'b1;
    lock_alloc_word  = rmw_word[pick*WORD_W+:WORD_W];
  end else if (ralloc_v && free_n > 0 && !m_locked(lock_valid, lock_word, ralloc_w)) begin
    lock_alloc_valid = 1'b1;
    lock_alloc_word  = WORD_W'(ralloc_w);
  end
end

// one window against its shadow
task automatic check_window(input int w);
  bit blocked[WIN_N];
  bit elig[WIN_N];
  bit open[WIN_N];
  int first[BANKS];
  int second[BANKS];
  logic [BANKS-1:0] exp_req;
  logic [BANKS-1:0] exp_head;
  logic [BANKS-1:0] exp_pend;
  logic [HAZ_N-1:0] exp_wait;
  int acc_i;
  int rmw_i;
  int pick_tag;
  int n;

  n = sh_n[w];
  exp_req = '0;
  exp_head = '0;
  exp_pend = '0;
  exp_wait = '0;
  for (int b = 0; b < BANKS; b++) begin
    first[b]  = NONE;
    second[b] = NONE;
  end
  acc_i = NONE;
  rmw_i = NONE;

  for (int i = 0; i < n; i++) begin
    int b;
    bit fresh;
    b = sh[w][i].bank;
    blocked[i] = first[b] != NONE;
    if (first[b] == NONE) first[b] = i;
    else if (second[b] == NONE) second[b] = i;
    // pushed last cycle: no eligibility yet
    fresh = sh[w][i].born == cycle - 1;
    // a bank access whose word was not in the table and whose bank ran last cycle
    open[i] = !fresh && !sh[w][i].part && run1[b] && !m_locked(lv1, lw1, sh[w][i].word);
    elig[i] = open[i] && !blocked[i];
    // head bank: the oldest eligible entry's
    if (elig[i] && exp_head == '0) exp_head[b] = 1'b1;
    exp_pend[b] = 1'b1;
    if (!fresh && !sh[w][i].part && !blocked[i] && run1[sh[w][i].bank]) begin
      for (int h = 0; h < HAZ_N; h++) begin
        if (lv1[h] && int'(lw1[h*WORD_W+:WORD_W]) == sh[w][i].word) exp_wait[h] = 1'b1;
      end
    end
    // the grant of a bank goes to its oldest entry; the oldest holder is accepted
    if (acc_i == NONE && !blocked[i] && xb_gnt[w*BANKS+b]) begin
      acc_i = i;
      if (sh[w][i].part) fail($sformatf("window %0d: grant of bank %0d to a partial entry", w, b));
    end
    if (rmw_i == NONE && !fresh && sh[w][i].part && !blocked[i]) rmw_i = i;
    if (cycle - sh[w][i].born > k_age_limit)
      fail($sformatf(
           "window %0d: entry tag %0d waits %0d cycles", w, sh[w][i].tag, cycle - sh[w][i].born));
  end

  // request: the oldest entry of the bank without a grant, or the second behind the grant
  // accepted now; a dropped grant is not asked for in its own cycle
  for (int b = 0; b < BANKS; b++) begin
    if (first[b] == NONE) continue;
    if (!xb_gnt[w*BANKS+b]) exp_req[b] = elig[first[b]];
    else
      exp_req[b] = elig[first[b]] && acc_i == first[b] && second[b] != NONE && open[second[b]];
  end

  if (xb_req[w*BANKS+:BANKS] !== exp_req)
    fail($sformatf("window %0d: request %b, model %b", w, xb_req[w*BANKS+:BANKS], exp_req));
  if (xb_head[w*BANKS+:BANKS] !== exp_head)
    fail($sformatf("window %0d: head bank %b, model %b", w, xb_head[w*BANKS+:BANKS], exp_head));
  for (int b = 0; b < BANKS; b++) m_head[w][b] = exp_head[b];
  if (win_pend[w*BANKS+:BANKS] !== exp_pend)
    fail($sformatf("window %0d: pending banks %b, model %b", w, win_pend[w*BANKS+:BANKS], exp_pend
         ));
  if (win_lock_wait[w*HAZ_N+:HAZ_N] !== exp_wait)
    fail($sformatf("window %0d: lock wait %b, model %b", w, win_lock_wait[w*HAZ_N+:HAZ_N], exp_wait
         ));
  if (push_ready[w] !== (n < WIN_N))
    fail($sformatf("window %0d: push ready %b with %0d entries", w, push_ready[w], n));

  // accept
  if (xb_acc_valid[w] !== (acc_i != NONE)) begin
    fail($sformatf("window %0d: accept %b, model %0d", w, xb_acc_valid[w], acc_i != NONE));
  end else if (acc_i != NONE) begin
    ent_t e;
    e = sh[w][acc_i];
    if (int'(xb_acc_bank[w*BANK_W+:BANK_W]) != e.bank ||
        int'(xb_acc_row[w*ROW_W+:ROW_W]) != e.row || int'(xb_acc_tag[w*TAG_W+:TAG_W]) != e.tag ||
        xb_acc_we[w] !== e.we ||
        (e.we && xb_acc_code[w*STORED_W+:STORED_W] !== e.pay[STORED_W-1:0]))
      fail($sformatf(
           "window %0d: accepted bank %0d row %0d tag %0d, model bank %0d row %0d tag %0d",
           w,
           xb_acc_bank[w*BANK_W+:BANK_W],
           xb_acc_row[w*ROW_W+:ROW_W],
           xb_acc_tag[w*TAG_W+:TAG_W],
           e.bank,
           e.row,
           e.tag
           ));
    if (m_locked(lv2, lw2, e.word))
      fail($sformatf("window %0d: word %0h accepted, in the table two cycles ago", w, e.word));
    if (!run2[e.bank])
      fail($sformatf("window %0d: bank %0d accepted, stopped two cycles ago", w, e.bank));
  end

  // partial word offered to the intake
  if (rmw_valid[w] !== (rmw_i != NONE)) begin
    fail($sformatf("window %0d: rmw offer %b, model %0d", w, rmw_valid[w], rmw_i != NONE));
  end else if (rmw_i != NONE) begin
    ent_t e;
    e = sh[w][rmw_i];
    if (int'(rmw_word[w*WORD_W+:WORD_W]) != e.word || int'(rmw_tag[w*TAG_W+:TAG_W]) != e.tag ||
        rmw_data[w*DATA_W+:DATA_W] !== e.pay[DATA_W-1:0] ||
        rmw_strb[w*STRB_W+:STRB_W] !== e.pay[DATA_W+:STRB_W])
      fail($sformatf(
           "window %0d: rmw offer word %0h tag %0d, model word %0h tag %0d",
           w,
           rmw_word[w*WORD_W+:WORD_W],
           rmw_tag[w*TAG_W+:TAG_W],
           e.word,
           e.tag
           ));
  end

  // next shadow state: the entry allocated last cycle leaves with the registered ready
  pick_tag = (rmw_i != NONE) ? sh[w][rmw_i].tag : NONE;
  if (rmw_ready[w] !== rm_pend[w]) fail($sformatf("window %0d: rmw ready %b", w, rmw_ready[w]));
  if (rm_pend[w]) begin
    int k;
    k = NONE;
    for (int i = 0; i < n; i++) if (sh[w][i].tag == rm_tag[w] && sh[w][i].part) k = i;
    if (k == NONE) begin
      fail($sformatf("window %0d: allocated partial entry tag %0d is gone", w, rm_tag[w]));
    end else begin
      if (acc_i != NONE && acc_i > k) acc_i--;
      for (int i = k; i < n - 1; i++) sh[w][i] = sh[w][i+1];
      n--;
    end
  end
  rm_pend[w] = rmw_i != NONE && rmw_pick[w];
  if (rm_pend[w]) rm_tag[w] = pick_tag;
  if (acc_i != NONE) begin
    for (int i = acc_i; i < n - 1; i++) sh[w][i] = sh[w][i+1];
    n--;
  end
  if (push_valid[w] && push_ready[w]) begin
    ent_t e;
    e.word = int'(push_word[w*WORD_W+:WORD_W]);
    e.bank = m_bank_of(e.word);
    e.row = e.word >> BANK_W;
    e.part = push_partial[w];
    e.we = push_we[w];
    e.pay = push_payload[w*PAY_W+:PAY_W];
    e.tag = int'(push_tag[w*TAG_W+:TAG_W]);
    e.born = cycle;
    sh[w][n] = e;
    n++;
  end
  sh_n[w] = n;
endtask

// one bank's arbiter against its model, and the bank input
task automatic check_bank(input int b);
  int g;
  bit acc;
  bit start[NREQ];
  bit req[NREQ];
  bit head[NREQ];
  bit head_any;
  bit at_ptr;
  int used;
  bit override;
  int pick;

  g = m_gq[b];
  for (int r = 0; r < NREQ; r++) begin
    if (xb_gnt[r*BANKS+b] !== (r == g))
      fail($sformatf("bank %0d: grant to %0d is %b, model grants %0d", b, r, xb_gnt[r*BANKS+b], g));
  end
  if (g != NONE && !run2[b]) fail($sformatf("bank %0d: grant while stopped two cycles ago", b));

  acc = g != NONE && xb_acc_valid[g] && int'(xb_acc_bank[g*BANK_W+:BANK_W]) == b;
  if (bk_in_valid[b] !== acc) begin
    fail($sformatf("bank %0d: input valid %b, model %b", b, bk_in_valid[b], acc));
  end else if (acc) begin
    if (int'(bk_in_src[b*REQ_W+:REQ_W]) != g || bk_in_we[b] !== xb_acc_we[g] ||
        bk_in_row[b*ROW_W+:ROW_W] !== xb_acc_row[g*ROW_W+:ROW_W] ||
        bk_in_tag[b*TAG_W+:TAG_W] !== xb_acc_tag[g*TAG_W+:TAG_W] ||
        bk_in_code[b*STORED_W+:STORED_W] !== xb_acc_code[g*STORED_W+:STORED_W])
      fail($sformatf("bank %0d: input access differs from requester %0d's accept", b, g));
    st_acc[g]++;
    st_bank_acc[b]++;
  end

  // pointer and count as they will be if the grant is accepted
  for (int r = 0; r < NREQ; r++) start[r] = m_start[b][r];
  used = m_used[b];
  if (g != NONE && !m_ovr[b]) begin
    at_ptr = m_start[b][g];
    for (int r = 0; r < g; r++) if (m_start[b][r]) at_ptr = 1'b0;
    used = (at_ptr ? m_used[b] : 0) + 1;
    for (int r = 0; r < NREQ; r++) start[r] = (used >= m_weight(g)) ? (r > g) : (r >= g);
    if (used >= m_weight(g)) used = 0;
  end

  // head requesters first, then the first from the pointer
  head_any = 1'b0;
  for (int r = 0; r < NREQ; r++) begin
    req[r]  = xb_req[r*BANKS+b];
    head[r] = (r >= REQ_RMW) || m_head[r][b];
    if (req[r] && head[r]) head_any = 1'b1;
  end
  override = scrub_urgent && req[REQ_SCRUB];
  pick = NONE;
  if (override) pick = REQ_SCRUB;
  for (int r = 0; r < NREQ; r++)
  if (pick == NONE && req[r] && (head[r] || !head_any) && start[r]) pick = r;
  for (int r = 0; r < NREQ; r++) if (pick == NONE && req[r] && (head[r] || !head_any)) pick = r;

  // commit on accept
  if (acc && !m_ovr[b]) begin
    for (int r = 0; r < NREQ; r++) m_start[b][r] = start[r];
    m_used[b] = used;
  end
  m_gq[b]  = pick;
  m_ovr[b] = override;
endtask

// bank pipeline and return network
task automatic step_banks();
  // lanes take last cycle's bank outputs
  for (int l = 0; l < LANES; l++) begin
    if (ln_valid[l] !== ln_v1[l]) begin
      fail($sformatf("lane %0d: valid %b, model %b", l, ln_valid[l], ln_v1[l]));
    end else if (ln_v1[l]) begin
      if (ln_code[l*STORED_W+:STORED_W] !== ln_code1[l] ||
          int'(ln_fold[l*WORD_W+:WORD_W]) != ln_fold1[l] ||
          int'(ln_tag[l*TAG_W+:TAG_W]) != ln_tag1[l])
        fail($sformatf(
             "lane %0d: return fold %0h tag %0d, model fold %0h tag %0d",
             l,
             ln_fold[l*WORD_W+:WORD_W],
             ln_tag[l*TAG_W+:TAG_W],
             ln_fold1[l],
             ln_tag1[l]
             ));
    end
  end
  for (int l = 0; l < LANES; l++) begin
    ln_v1[l] = 1'b0;
    for (int b = 0; b < BANKS; b++) begin
      if (bk_out_valid[b] && int'(bk_out_src[b*REQ_W+:REQ_W]) == m_lane_req(l)) begin
        if (ln_v1[l]) fail($sformatf("lane %0d: two banks return in one cycle", l));
        ln_v1[l] = 1'b1;
        ln_code1[l] = bk_out_code[b*STORED_W+:STORED_W];
        ln_fold1[l] = (int'(bk_out_row[b*ROW_W+:ROW_W]) << BANK_W) | b;
        ln_tag1[l] = int'(bk_out_tag[b*TAG_W+:TAG_W]);
      end
    end
  end

  // macro stage, then the input register
  for (int b = 0; b < BANKS; b++) begin
    int key;
    key = b * ROWS + s1_row[b];
    bk_out_valid[b] <= s1_v[b] && !s1_we[b];
    bk_out_src[b*REQ_W+:REQ_W] <= REQ_W'(s1_src[b]);
    bk_out_tag[b*TAG_W+:TAG_W] <= TAG_W'(s1_tag[b]);
    bk_out_row[b*ROW_W+:ROW_W] <= ROW_W'(s1_row[b]);
    bk_out_code[b*STORED_W+:STORED_W] <= mem.exists(key) ? mem[key] : STORED_W'(key);
    if (s1_v[b] && s1_we[b]) mem[key] = s1_code[b];
    s1_v[b] = bk_in_valid[b];
    s1_we[b] = bk_in_we[b];
    s1_row[b] = int'(bk_in_row[b*ROW_W+:ROW_W]);
    s1_code[b] = bk_in_code[b*STORED_W+:STORED_W];
    s1_src[b] = int'(bk_in_src[b*REQ_W+:REQ_W]);
    s1_tag[b] = int'(bk_in_tag[b*TAG_W+:TAG_W]);
  end
endtask

// stimulus for the next cycle
function automatic int pick_word();
  int bank;
  int row;
  bank = k_fix_bank0 ? 0 : int'($urandom % k_bank_span);
  row  = int'($urandom % k_row_span);
  return m_word_at(bank, row);
endfunction

task automatic drive_next();
  for (int w = 0; w < NWIN; w++) begin
    if (!push_valid[w] || push_ready[w]) begin
      if (k_win_mask[w] && m_chance(k_push)) begin
        bit part;
        part = (w >= PORTS) && m_chance(k_part);
        push_valid[w] <= 1'b1;
        push_word[w*WORD_W+:WORD_W] <= WORD_W'(pick_word());
        push_we[w] <= (w >= PORTS) && !part;
        push_partial[w] <= part;
        push_payload[w*PAY_W+:PAY_W] <= m_rand_pay();
        push_tag[w*TAG_W+:TAG_W] <= TAG_W'(tag_next[w]);
        tag_next[w] = (tag_next[w] + 1) % 256;
      end else begin
        push_valid[w] <= 1'b0;
      end
    end
  end

  // bench requesters: an accepted access leaves, a new one may come
  for (int e = 0; e < 2; e++) begin
    bit pend;
    bit reqd;
    int bank;
    pend = e_pend[e] && !eng_acc_valid[e];
    reqd = eng_req[e*BANKS+e_bank[e]];
    bank = e_bank[e];
    if (!pend && m_chance(k_eng)) begin
      bank = k_fix_bank0 ? 0 : int'($urandom % BANKS);
      pend = 1'b1;
      reqd = 1'b0;
      e_bank[e] <= bank;
      e_row[e]  <= int'($urandom % ROWS);
      e_we[e]   <= m_chance(k_eng_write);
      e_code[e] <= m_rand_pay();
      e_tag[e]  <= (e_tag[e] + 1) % 256;
    end
    e_pend[e]   <= pend;
    e_reqd[e]   <= reqd;
    e_run_ok[e] <= bank_run[bank];
    e_refuse[e] <= m_chance(k_refuse);
  end

  // lock table: allocation of this cycle, random releases
  for (int h = 0; h < HAZ_N; h++) begin
    if (lock_valid[h] && m_chance(k_lock_free)) lock_valid[h] <= 1'b0;
  end
  if (lock_alloc_valid) begin
    int h;
    h = 0;
    while (lock_valid[h]) h++;
    lock_valid[h] <= 1'b1;
    lock_word[h*WORD_W+:WORD_W] <= lock_alloc_word;
  end
  for (int w = 0; w < NWIN; w++) if (rmw_pick[w]) intake_rr <= (w + 1) % NWIN;
  intake_en <= m_chance(k_intake);
  ralloc_v  <= m_chance(k_lock_alloc);
  ralloc_w  <= pick_word();

  // banks stop and start, scrubber urgency
  for (int b = 0; b < BANKS; b++) begin
    if (bank_run[b] && m_chance(k_stop)) bank_run[b] <= 1'b0;
    else if (!bank_run[b] && m_chance(k_start)) bank_run[b] <= 1'b1;
  end
  scrub_urgent <= m_chance(k_urgent);
endtask

// one clock edge of the model
always @(posedge clk) begin
  cycle <= cycle + 1;
  if (!rst_n) begin
    model_clear();
  end else begin
    st_cycles++;
    for (int w = 0; w < NWIN; w++) check_window(w);
    for (int b = 0; b < BANKS; b++) check_bank(b);
    step_banks();
    drive_next();
  end
  lv2  <= lv1;
  lw2  <= lw1;
  run2 <= run1;
  lv1  <= lock_valid;
  lw1  <= lock_word;
  run1 <= bank_run;
  if (cycle > watchdog)
    $fatal(1, "FAIL watchdog: test %s still running after %0d cycles", test_name, watchdog);
end

task automatic stats_clear();
  st_cycles = 0;
  for (int r = 0; r < NREQ; r++) st_acc[r] = 0;
  for (int b = 0; b < BANKS; b++) st_bank_acc[b] = 0;
endtask

task automatic quiet_inputs();
  push_valid = '0;
  push_word = '0;
  push_we = '0;
  push_partial = '0;
  push_payload = '0;
  push_tag = '0;
  lock_valid = '0;
  lock_word = '0;
  bank_run = '1;
  scrub_urgent = 1'b0;
  intake_en = 1'b0;
  ralloc_v = 1'b0;
  ralloc_w = 0;
  intake_rr = 0;
  for (int e = 0; e < 2; e++) begin
    e_pend[e] = 1'b0;
    e_bank[e] = 0;
    e_row[e] = 0;
    e_we[e] = 1'b0;
    e_code[e] = '0;
    e_tag[e] = 0;
    e_run_ok[e] = 1'b0;
    e_reqd[e] = 1'b0;
    e_refuse[e] = 1'b0;
  end
  for (int w = 0; w < NWIN; w++) tag_next[w] = 0;
  for (int b = 0; b < BANKS; b++) begin
    bk_out_valid[b] = 1'b0;
  end
  bk_out_src  = '0;
  bk_out_tag  = '0;
  bk_out_row  = '0;
  bk_out_code = '0;
endtask

task automatic set_weights_random();
  for (int r = 0; r < NREQ; r++) xb_weight[r*WT_W+:WT_W] = WT_W'($urandom);
endtask

task automatic reset_pulse(input int cycles);
  @(negedge clk);
  rst_n = 1'b0;
  repeat (cycles) @(negedge clk);
  rst_n = 1'b1;
endtask

task automatic run_cycles(input int n);
  repeat (n) @(posedge clk);
  @(negedge clk);
endtask

// tests
task automatic test_random(input int n, input bit with_reset);
  set_weights_random();
  k_bank_span = BANKS < 4 ? BANKS : 4;
  run_cycles(n / 4);
  k_bank_span = BANKS;
  k_row_span  = 16;
  run_cycles(n / 4);
  if (with_reset) begin
    reset_pulse(3);
    set_weights_random();
  end
  k_bank_span  = 2;
  k_row_span   = 2;
  k_lock_alloc = 30;
  run_cycles(n / 4);
  if (with_reset) reset_pulse(1);
  k_bank_span = BANKS;
  k_row_span = 4;
  k_push = 95;
  k_stop = 0;
  k_start = 100;
  k_lock_alloc = 2;
  run_cycles(n / 4);
  $display("random: %0d accesses in %0d cycles over %0d banks", sum_acc(), st_cycles, BANKS);
endtask

function automatic longint sum_acc();
  longint s;
  s = 0;
  for (int r = 0; r < NREQ; r++) s += st_acc[r];
  return s;
endfunction

task automatic traffic_off();
  k_win_mask = 0;
  k_eng = 0;
  k_lock_alloc = 0;
  k_intake = 0;
  k_stop = 0;
  k_start = 100;
  k_urgent = 0;
  k_refuse = 0;
  k_part = 0;
endtask

// finding 8: two requesters streaming to one bank keep it busy every cycle
task automatic test_dead_cycle();
  longint busy;
  traffic_off();
  for (int r = 0; r < NREQ; r++) xb_weight[r*WT_W+:WT_W] = 4'd1;
  k_fix_bank0 = 1'b1;
  k_row_span = ROWS;
  k_push = 100;
  k_win_mask = (NWIN > 1) ? 3 : 1;
  run_cycles(200);
  stats_clear();
  run_cycles(2000);
  busy = st_bank_acc[0];
  $display("dead-cycle: two requesters on bank 0, %0d accesses in %0d cycles (%0.3f per cycle)",
           busy, st_cycles, real'(busy) / real'(st_cycles));
  if (busy != st_cycles) fail("two requesters on one bank left dead cycles");
  k_win_mask = 1;
  run_cycles(200);
  stats_clear();
  run_cycles(2000);
  $display("dead-cycle: one requester on bank 0, %0d accesses in %0d cycles (%0.3f per cycle)",
           st_bank_acc[0], st_cycles, real'(st_bank_acc[0]) / real'(st_cycles));
  if (st_bank_acc[0] != st_cycles) fail("one requester streaming on one bank left dead cycles");
  k_win_mask = 0;
  run_cycles(50);
endtask

// two requesters saturating one bank share it by their weights, each within 5% of its share
task automatic test_wrr();
  int wa[3] = '{15, 8, 1};
  traffic_off();
  k_fix_bank0 = 1'b1;
  k_row_span = ROWS;
  k_push = 100;
  for (int s = 0; s < 3; s++) begin
    for (int r = 0; r < NREQ; r++) xb_weight[r*WT_W+:WT_W] = 4'd1;
    xb_weight[0+:WT_W] = WT_W'(wa[s]);
    xb_weight[WT_W+:WT_W] = WT_W'(16 - wa[s]);
    k_win_mask = 3;
    run_cycles(300);
    stats_clear();
    run_cycles(16000);
    for (int r = 0; r < 2; r++) begin
      real share;
      real want;
      share = real'(st_acc[r]) / real'(st_bank_acc[0]);
      want  = real'(m_weight(r)) / 16.0;
      $display("wrr: weights %0d:%0d requester %0d share %0.4f ideal %0.4f, bank busy %0.3f",
               wa[s], 16 - wa[s], r, share, want, real'(st_bank_acc[0]) / real'(st_cycles));
      if (share < 0.95 * want || share > 1.05 * want)
        fail($sformatf("weights %0d:%0d: requester %0d share %0.4f, ideal %0.4f", wa[s],
                       16 - wa[s], r, share, want));
    end
    k_win_mask = 0;
    run_cycles(50);
  end
  traffic_off();
endtask

// weighted shares of every requester streaming to one bank
task automatic test_share();
  int  sets;
  real tol;
  tol = 0.035;
  traffic_off();
  k_fix_bank0 = 1'b1;
  k_row_span = ROWS;
  k_push = 100;
  k_win_mask = '1;
  k_eng = 100;
  k_eng_write = 50;
  sets = 4;
  for (int s = 0; s < sets; s++) begin
    int  tw;
    real worst;
    real top;
    for (int r = 0; r < NREQ; r++) begin
      int w;
      case (s)
        0: w = 1;
        1: w = (r < NREQ / 2) ? 2 : 1;
        2: w = 1 + (r % 4);
        default: w = (r % 3 == 0) ? 3 : 1;
      endcase
      xb_weight[r*WT_W+:WT_W] = WT_W'(w);
    end
    // the bench engines pause a cycle after each access and get one access per pointer turn
    tw = 0;
    for (int r = 0; r < NREQ; r++) tw += (r >= NWIN) ? 1 : m_weight(r);
    run_cycles(300);
    stats_clear();
    run_cycles(20000);
    worst = 0.0;
    top   = 0.0;
    for (int r = 0; r < NREQ; r++) begin
      real share;
      real want;
      share = real'(st_acc[r]) / real'(st_bank_acc[0]);
      want  = real'((r >= NWIN) ? 1 : m_weight(r)) / real'(tw);
      if (want > top) top = want;
      if (share - want > worst) worst = share - want;
      if (want - share > worst) worst = want - share;
      $display("share: set %0d requester %0d weight %0d share %0.4f ideal %0.4f", s, r, m_weight(r
               ), share, want);
    end
    $display("share: set %0d bank 0 busy %0.3f, largest deviation %0.4f, largest ideal %0.3f", s,
             real'(st_bank_acc[0]) / real'(st_cycles), worst, top);
    if (worst > tol) fail($sformatf("weight set %0d: share deviation %0.4f", s, worst));
  end
  traffic_off();
  run_cycles(50);
endtask

// bank_run falling stops requests from the next cycle
task automatic test_stop();
  traffic_off();
  k_fix_bank0 = 1'b1;
  k_row_span = ROWS;
  k_push = 100;
  k_win_mask = '1;
  k_eng = 100;
  run_cycles(100);
  for (int n = 0; n < 20; n++) begin
    @(negedge clk);
    bank_run[0] = 1'b0;
    @(posedge clk);
    @(negedge clk);
    for (int r = 0; r < NREQ; r++)
    if (xb_req[r*BANKS]) fail($sformatf("requester %0d asks a stopped bank", r));
    repeat (3 + n % 5) @(negedge clk);
    bank_run[0] = 1'b1;
    repeat (n % 7) @(negedge clk);
  end
  traffic_off();
  run_cycles(50);
endtask

// aligned runs visit every bank once, at 4, 16 and 32 banks
task automatic test_hash();
  @(negedge clk);
  hash_start = 1'b1;
  @(negedge clk);
  hash_start = 1'b0;
  wait (&hash_done);
  if (!(&hash_ok)) fail("hash property failed");
  else
    $display(
        "hash: aligned sequential and strided runs visit every bank once at 4, 16 and 32 banks"
    );
endtask

initial begin
  int n;
  rst_n = 1'b0;
  cycle = 0;
  n_err = 0;
  hash_start = 1'b0;
  if (!$value$plusargs("SEED=%d", seed)) seed = 1;
  if (!$value$plusargs("TEST=%s", test_name)) test_name = "random";
  if (!$value$plusargs("CYCLES=%d", n)) n = 20000;
  if (!$value$plusargs("WATCHDOG=%d", watchdog)) watchdog = 400000;
  void'($urandom(seed));
  xb_weight = '0;
  quiet_inputs();
  stats_clear();
  for (int w = 0; w < NWIN; w++) tag_next[w] = 0;
  repeat (3) @(negedge clk);
  rst_n = 1'b1;

  case (test_name)
    "random": test_random(n, 1'b0);
    "reset":  test_random(n, 1'b1);
    "dead":   test_dead_cycle();
    "share":  test_share();
    "wrr":    test_wrr();
    "stop":   test_stop();
    "hash":   test_hash();
    default:  fail($sformatf("unknown test %s", test_name));
  endcase

  run_cycles(5);
  if (n_err == 0) $display("PASS tb_xbar %s seed %0d, %0d cycles", test_name, seed, cycle);
  else $display("FAIL tb_xbar %s seed %0d: %0d errors", test_name, seed, n_err);
  $finish;
end
