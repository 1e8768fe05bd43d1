// bank sharing among read streams

// r beats per port while the feeders run
bit     ws_feed    [2];
int     ws_bank;
int     ws_row     [2];
bit     ws_count;
longint ws_beats   [2];
longint ws_cycles;
bit     ws_starved;

always @(posedge clk) begin
  if (ws_count) begin
    ws_cycles++;
    for (int p = 0; p < 2 && p < PORTS; p++) begin
      ws_beats[p] += (s_axi_rvalid[p] && s_axi_rready[p]);
      // a fed port must never run out of queued bursts while counted
      if (ws_feed[p] && q_ar[p].size() == 0) ws_starved = 1;
    end
  end
end

// 16-beat fixed bursts on one bank, a new row each, kept queued while the feed is on
initial begin
  forever begin
    @(posedge clk);
    for (int p = 0; p < 2 && p < PORTS; p++) begin
      if (ws_feed[p] && q_ar[p].size() < 4) begin
        axi_read(p, ws_row[p] % 16, byte_of(u_model.word_at(ws_bank, ws_row[p] % ROWS)), 15,
                 MAX_SIZE, B_FIXED);
        ws_row[p]++;
      end
    end
  end
end

class sk_tests_alloc extends sk_tb_steps;

task automatic ws_measure(input bit two, input int warm, input int span);
  ws_feed[0] = 1;
  ws_feed[1] = two;
  repeat (warm) @(posedge clk);
  ws_beats[0] = 0;
  ws_beats[1] = 0;
  ws_cycles = 0;
  ws_starved = 0;
  ws_count = 1;
  repeat (span) @(posedge clk);
  ws_count   = 0;
  ws_feed[0] = 0;
  ws_feed[1] = 0;
  if (ws_starved) `SK_ERR(("wrr_shares: a port ran out of queued reads while measured"));
  quiesce();
endtask

// two ports saturate one bank at three weight pairs, then one port streams alone
task automatic t_wrr_shares();
  int    wt[3][2] = '{'{15, 1}, '{8, 8}, '{1, 15}};
  int    span;
  real   share;
  real   expect_share;
  real   rate;
  string text;
  if (!$value$plusargs("SPAN=%d", span)) span = 8000;
  start_all();
  set_backpressure(100, 100, 100);
  ws_bank = BANKS / 2 + 1;
  ws_row[0] = 0;
  ws_row[1] = ROWS / 2;
  text = "";
  if (PORTS < 2) `SK_ERR(("wrr_shares: needs two ports"));
  for (int k = 0; k < 3; k++) begin
    // requester p is read stream p, weight in bits [4p+3:4p]
    apb_wr(REG_WRR0, 32'h11111100 | (wt[k][1] << 4) | wt[k][0]);
    ws_measure(1, 300, span);
    for (int p = 0; p < 2; p++) begin
      expect_share = real'(wt[k][p]) / real'(wt[k][0] + wt[k][1]);
      share = (ws_beats[0] + ws_beats[1] == 0) ? 0.0 :
          real'(ws_beats[p]) / real'(ws_beats[0] + ws_beats[1]);
      $display("wrr_shares: weights %0d:%0d, port %0d share %.4f, weight share %.4f", wt[k][0],
               wt[k][1], p, share, expect_share);
      if (share < expect_share * 0.95 || share > expect_share * 1.05)
        `SK_ERR(
            ("wrr_shares: weights %0d:%0d, port %0d share %.4f, weight share %.4f +-5%%",
                 wt[k][0], wt[k][1], p, share, expect_share));
      n_checks++;
    end
    text = {
      text,
      $sformatf(
          "%0d:%0d gives %.4f/%.4f, ",
          wt[k][0],
          wt[k][1],
          real'(ws_beats[0]) / real'(ws_beats[0] + ws_beats[1]),
          real'(ws_beats[1]) / real'(ws_beats[0] + ws_beats[1])
      )
    };
  end

  // one requester alone uses its bank every cycle
  apb_wr(REG_WRR0, 32'h11111111);
  ws_measure(0, 300, span / 4);
  rate = real'(ws_beats[0]) / real'(ws_cycles);
  $display("wrr_shares: one port streaming one bank, %.4f r beats a cycle (one access a cycle)",
           rate);
  if (rate < 0.95)
    `SK_ERR(("wrr_shares: one stream gets %.4f accesses a cycle, not 1 +-5%%", rate));
  n_checks++;
  check_log();
  summary = $sformatf("shares %sone stream %.4f beats a cycle", text, rate);
endtask

task automatic t_dispatch_alloc(input string name, inout bit found);
  case (name)
    "wrr_shares": begin
      found = 1;
      t_wrr_shares();
    end
    default: ;
  endcase
endtask

endclass
