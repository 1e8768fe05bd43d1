// intake sources, grants, lane and bank state, driven at every falling edge

function automatic int port_items();
  int n;
  n = 0;
  for (int p = 0; p < PORTS; p++) n += port_q[p].size();
  return n;
endfunction

task automatic port_pop(input int p);
  void'(port_q[p].pop_front());
endtask

task automatic scrub_pop();
  void'(scrub_q.pop_front());
endtask

task automatic inj_pop();
  void'(inj_q.pop_front());
endtask

task automatic rep_pop();
  void'(rep_q.pop_front());
endtask

task automatic stim_reset();
  for (int p = 0; p < PORTS; p++) port_tag[p] = '0;
  items_made = 0;
  p_gnt_now = p_gnt;
  par_flip_req = 1'b0;
  stop_bank = 0;
  stop_left = 0;
  in_port_valid = '0;
  in_port_word = '0;
  in_port_data = '0;
  in_port_strb = '0;
  in_port_tag = '0;
  in_scrub_valid = 1'b0;
  in_scrub_word = '0;
  in_inj_valid = 1'b0;
  in_inj_word = '0;
  in_inj_mask = '0;
  in_rep_valid = 1'b0;
  in_rep_word = '0;
  in_rep_spare = '0;
  bank_run = '1;
  lock_wait = '0;
  xb_acc_valid = '0;
  xb_acc_bank = '0;
  rmw_gnt = '0;
  dec_in_valid = 1'b0;
  dec_in_code = '0;
  dec_in_fold = '0;
  dec_in_tag = '0;
endtask

function automatic int pick_word();
  if ($urandom_range(99, 0) < hot_pct) return hot_idx[$urandom_range(NHOT-1, 0)];
  return $urandom_range(NW - 1, 0);
endfunction

// word of a port's partial write; under the repair load one port writes elsewhere and the
// others mostly on the word of the repair offered
function automatic int pick_port_word(input int p);
  int i;
  if (!rep_load || rep_q.size() == 0) return pick_word();
  i = widx(rep_q[0].word);
  if (p == 0) begin
    int w;
    do w = $urandom_range(NW - 1, 0); while (w == i);
    return w;
  end
  if ($urandom_range(99, 0) < 80) return i;
  return pick_word();
endfunction

// new intake items
task automatic make_items();
  if (!stim_on) return;
  for (int p = 0; p < PORTS; p++) begin
    if (port_q[p].size() < 4 && $urandom_range(99, 0) < p_item) begin
      part_t it;
      it.word = wd_addr[pick_port_word(p)];
      it.data = rand_data();
      it.strb = '0;
      while (it.strb == '0 || &it.strb)
      for (int k = 0; k < STRB_W; k++) it.strb[k] = $urandom_range(2, 0) == 0;
      it.tag = port_tag[p];
      port_tag[p] = port_tag[p] + 1'b1;
      port_q[p].push_back(it);
      items_made++;
    end
  end
  if (scrub_q.size() < 2 && $urandom_range(99, 0) < p_scrub) begin
    scrub_q.push_back(wd_addr[pick_word()]);
    items_made++;
  end
  if (inj_q.size() == 0 && $urandom_range(99, 0) < p_inj) begin
    int i;
    int n;
    i = pick_word();
    n = $countones(sh_f[i]);
    // the result must stay within the bench's classification limits
    if (!inj_pend[i] && rep_pend[i] == 0 && !if_v[i] && !sh_p[i] && sh_fe[i] == '0 &&
        n <= ECC_T) begin
      inj_t it;
      it.word = wd_addr[i];
      it.mask = rand_mask($urandom_range(ECC_T + 1 - n, 1));
      inj_pend[i] = 1'b1;
      inj_q.push_back(it);
      items_made++;
    end
  end
  // Repairs of any word and outcome. A repair that writes poison would turn a pending stored
  // fault into a word outside the bench's classes, so the two are kept apart.
  if (rep_q.size() < rep_depth && (rep_load ? rep_q.size() == 0 :
                                   $urandom_range(999, 0) < p_rep)) begin
    int i;
    i = rep_load ? $urandom_range(NW - 1, 0) : pick_word();
    // the repair test favours words that hold an error now
    if (test_name == "repair" && class_of(i) == CL_CLEAN && $urandom_range(1, 0) == 0)
      i = $urandom_range(NW - 1, 0);
    if (!inj_pend[i]) begin
      rep_t it;
      it.word  = wd_addr[i];
      it.spare = TAG_SPARE_W'($urandom());
      rep_pend[i]++;
      rep_q.push_back(it);
      items_made++;
    end
  end
endtask

// table-filling phases hold every grant back for a while
task automatic grant_phase();
  if (!fill_phase) p_gnt_now = p_gnt;
  else if (!stim_on) p_gnt_now = p_gnt;
  else if ((cycle % 1000) < 400) p_gnt_now = 0;
  else p_gnt_now = p_gnt;
endtask

// bank stops, only for a bank the table does not hold
task automatic stop_step();
  if (stop_left > 0) begin
    stop_left--;
    return;
  end
  if (!stim_on || $urandom_range(999, 0) >= p_stop) return;
  stop_bank = model_banks[$urandom_range(2, 0)];
  if (haz_bank_busy[stop_bank]) return;
  if (alloc_valid && m_bank_of(alloc_word) == BANK_W'(stop_bank)) return;
  stop_left = $urandom_range(200, 20);
  st_stops++;
endtask

always @(negedge clk) begin
  if (rst_n) begin
    make_items();
    grant_phase();

    // offers: the head of each source, now and then withheld
    for (int p = 0; p < PORTS; p++) begin
      in_port_valid[p] = port_q[p].size() != 0 && (rep_load || $urandom_range(99, 0) < 85);
      if (port_q[p].size() != 0) begin
        in_port_word[p*WORD_W+:WORD_W] = port_q[p][0].word;
        in_port_data[p*DATA_W+:DATA_W] = port_q[p][0].data;
        in_port_strb[p*STRB_W+:STRB_W] = port_q[p][0].strb;
        in_port_tag[p*TAG_W+:TAG_W] = port_q[p][0].tag;
      end
    end
    in_scrub_valid = scrub_q.size() != 0 && $urandom_range(99, 0) < 85;
    if (scrub_q.size() != 0) in_scrub_word = scrub_q[0];
    in_inj_valid = inj_q.size() != 0 && $urandom_range(99, 0) < 85;
    if (inj_q.size() != 0) begin
      in_inj_word = inj_q[0].word;
      in_inj_mask = inj_q[0].mask;
    end
    // one repair at a time, as the repair unit hands them off, or several
    in_rep_valid = rep_q.size() != 0 && (rep_one ? st_rep_inflight == 0 : 1'b1) &&
        (rep_load || $urandom_range(99, 0) < 85);
    if (rep_q.size() != 0) begin
      in_rep_word  = rep_q[0].word;
      in_rep_spare = rep_q[0].spare;
    end

    // registered inputs of the crossbar side
    rmw_gnt   = gnt_next;
    lock_wait = lock_wait_next;
    bank_run  = '1;
    if (stop_left > 0) bank_run[stop_bank] = 1'b0;
    xb_acc_bank = acc_next_bank;
    for (int r = 0; r < NREQ; r++)
    xb_acc_valid[r] = acc_next_valid[r] && bank_run[acc_next_bank[r*BANK_W+:BANK_W]];

    // lane input from the bank
    dec_in_valid = 1'b0;
    if (lane_q.size() != 0 && lane_q[0].due == cycle) begin
      lane_t l;
      l = lane_q.pop_front();
      dec_in_valid = 1'b1;
      dec_in_code = l.code;
      dec_in_fold = l.fold;
      dec_in_tag = {l.flag, l.tag};
    end else if (lane_q.size() != 0 && lane_q[0].due < cycle) begin
      fail("lane queue fell behind");
    end

  end
end

// an upset in the entry data array, in whichever width tile holds the bit
localparam int RF_MAX_BITS = 4096;
localparam int DATA_TILES = (RF_W * HAZ_N + RF_MAX_BITS - 1) / RF_MAX_BITS;
localparam int DATA_TILE_W = (RF_W + DATA_TILES - 1) / DATA_TILES;

for (genvar gt = 0; gt < DATA_TILES; gt++) begin : g_flip
  always @(negedge clk) begin
    if (rst_n && par_flip_req && par_flip_bit / DATA_TILE_W == gt) begin
      dut.g_data_rf[gt].u_rf.g_flops.rf_mem_q[par_flip_slot][par_flip_bit%DATA_TILE_W] =
          ~dut.g_data_rf[gt].u_rf.g_flops.rf_mem_q[par_flip_slot][par_flip_bit%DATA_TILE_W];
    end
  end
end
