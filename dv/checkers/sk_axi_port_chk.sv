module sk_axi_port_chk #(
    parameter DATA_W = 256,
    parameter ECC_T  = 2,
    parameter GF_M   = 9,
    parameter BANKS  = 16,
    parameter ROWS   = 33554432 / (BANKS * DATA_W),
    parameter PORTS  = 4,
    parameter ID_W   = 6,
    parameter ADDR_W = 32
) (
    clk,
    rst_n,
    s_axi_awvalid,
    s_axi_awready,
    s_axi_awid,
    s_axi_awaddr,
    s_axi_awlen,
    s_axi_awsize,
    s_axi_awburst,
    s_axi_awlock,
    s_axi_wvalid,
    s_axi_wready,
    s_axi_wdata,
    s_axi_wstrb,
    s_axi_wlast,
    s_axi_bvalid,
    s_axi_bready,
    s_axi_bid,
    s_axi_bresp,
    s_axi_arvalid,
    s_axi_arready,
    s_axi_arid,
    s_axi_araddr,
    s_axi_arlen,
    s_axi_arsize,
    s_axi_arburst,
    s_axi_arlock,
    rob_alloc_valid,
    rob_alloc_ready,
    rob_alloc_slot,
    rob_alloc_id,
    rob_alloc_last,
    rob_alloc_done,
    rob_alloc_resp,
    wr_acc_valid,
    wr_acc_we,
    wr_acc_tag,
    rd_acc_valid,
    rd_acc_we,
    rmw_valid,
    rmw_ready,
    rmw_word,
    rmw_data,
    rmw_strb,
    rmw_tag,
    rmw_done_valid,
    rmw_done_tag,
    ar_push,
    ar_pop,
    ar_full,
    ar_empty,
    ar_count,
    rd_busy,
    rd_cur_access,
    rd_win_push,
    rd_win_ready,
    rd_win_tag,
    aw_push,
    aw_pop,
    aw_full,
    aw_empty,
    aw_count,
    wr_drain,
    ef_push,
    ef_pop,
    ef_full,
    ef_empty,
    ef_entry_in,
    wr_start,
    bt_tail,
    bt_head,
    bt_retire,
    bt_valid
);

  `include "sk_params.vh"

  localparam AQ_CNT_W = $clog2(AQ_DEPTH + 1);
  localparam LOG_W = 32;

  input clk;
  input rst_n;

  input s_axi_awvalid;
  input s_axi_awready;
  input [ID_W-1:0] s_axi_awid;
  input [ADDR_W-1:0] s_axi_awaddr;
  input [7:0] s_axi_awlen;
  input [2:0] s_axi_awsize;
  input [1:0] s_axi_awburst;
  input s_axi_awlock;
  input s_axi_wvalid;
  input s_axi_wready;
  input [DATA_W-1:0] s_axi_wdata;
  input [STRB_W-1:0] s_axi_wstrb;
  input s_axi_wlast;
  input s_axi_bvalid;
  input s_axi_bready;
  input [ID_W-1:0] s_axi_bid;
  input [1:0] s_axi_bresp;
  input s_axi_arvalid;
  input s_axi_arready;
  input [ID_W-1:0] s_axi_arid;
  input [ADDR_W-1:0] s_axi_araddr;
  input [7:0] s_axi_arlen;
  input [2:0] s_axi_arsize;
  input [1:0] s_axi_arburst;
  input s_axi_arlock;

  input rob_alloc_valid;
  input rob_alloc_ready;
  input [ROB_W-1:0] rob_alloc_slot;
  input [ID_W-1:0] rob_alloc_id;
  input rob_alloc_last;
  input rob_alloc_done;
  input [1:0] rob_alloc_resp;
  input wr_acc_valid;
  input wr_acc_we;
  /* verilator lint_off UNUSEDSIGNAL */
  // tags carry the tracker entry in their low bits
  input [TAG_W-1:0] wr_acc_tag;
  /* verilator lint_on UNUSEDSIGNAL */
  input rd_acc_valid;
  input rd_acc_we;
  input rmw_valid;
  input rmw_ready;
  input [WORD_W-1:0] rmw_word;
  input [DATA_W-1:0] rmw_data;
  input [STRB_W-1:0] rmw_strb;
  input [TAG_W-1:0] rmw_tag;
  input rmw_done_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  // tags carry the tracker entry in their low bits
  input [TAG_W-1:0] rmw_done_tag;
  /* verilator lint_on UNUSEDSIGNAL */

  // internal state of the streams
  input ar_push;
  input ar_pop;
  input ar_full;
  input ar_empty;
  input [AQ_CNT_W-1:0] ar_count;
  input rd_busy;
  input rd_cur_access;
  input rd_win_push;
  input rd_win_ready;
  input [TAG_W-1:0] rd_win_tag;
  input aw_push;
  input aw_pop;
  input aw_full;
  input aw_empty;
  input [AQ_CNT_W-1:0] aw_count;
  input wr_drain;
  input ef_push;
  input ef_pop;
  input ef_full;
  input ef_empty;
  input [BTRK_W-1:0] ef_entry_in;
  input wr_start;
  input [BTRK_W-1:0] bt_tail;
  input [BTRK_W-1:0] bt_head;
  input bt_retire;
  input [BTRK_N-1:0] bt_valid;

  wire aw_hs = s_axi_awvalid && s_axi_awready;
  wire w_hs = s_axi_wvalid && s_axi_wready;
  wire b_hs = s_axi_bvalid && s_axi_bready;
  wire ar_hs = s_axi_arvalid && s_axi_arready;
  wire rob_fire = rob_alloc_valid && rob_alloc_ready;

  /* verilator lint_off SYNCASYNCNET */
  // the reset itself is sampled here, to see every ready low while it is held
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !s_axi_awready && !s_axi_wready && !s_axi_arready && !s_axi_bvalid);
  /* verilator lint_on SYNCASYNCNET */

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {s_axi_awready, s_axi_wready, s_axi_arready, s_axi_bvalid, rob_alloc_valid}
  ));

  a_rob_known :
  assert property (@(posedge clk) disable iff (!rst_n) rob_alloc_valid |-> !$isunknown(
      {rob_alloc_id, rob_alloc_last, rob_alloc_done, rob_alloc_resp}
  ));

  // a partial word is fully known, bytes without a strobe being zero
  a_rmw_known :
  assert property (@(posedge clk) disable iff (!rst_n) rmw_valid |-> !$isunknown(
      {rmw_word, rmw_data, rmw_strb, rmw_tag}
  ));

  a_rmw_partial :
  assert property (@(posedge clk) disable iff (!rst_n)
      rmw_valid |-> rmw_strb != {STRB_W{1'b0}} && rmw_strb != {STRB_W{1'b1}});

  // slave side of the b channel
  a_b_hold :
  assert property (@(posedge clk) disable iff (!rst_n) s_axi_bvalid && !s_axi_bready |=> s_axi_bvalid);

  a_b_stable :
  assert property (@(posedge clk) disable iff (!rst_n) s_axi_bvalid && !s_axi_bready |=> $stable(
      {s_axi_bid, s_axi_bresp}
  ));

  a_b_no_exokay :
  assert property (@(posedge clk) disable iff (!rst_n) s_axi_bvalid |-> s_axi_bresp != RESP_EXOKAY);

  // master side, checked so that a faulty bus model is caught
  a_master_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axi_awvalid && !s_axi_awready |=> s_axi_awvalid && $stable(
      {s_axi_awid, s_axi_awaddr, s_axi_awlen, s_axi_awsize, s_axi_awburst, s_axi_awlock}
  ));

  a_master_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axi_wvalid && !s_axi_wready |=> s_axi_wvalid && $stable(
      {s_axi_wdata, s_axi_wstrb, s_axi_wlast}
  ));

  a_master_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axi_arvalid && !s_axi_arready |=> s_axi_arvalid && $stable(
      {s_axi_arid, s_axi_araddr, s_axi_arlen, s_axi_arsize, s_axi_arburst, s_axi_arlock}
  ));

  // queues never over- or underflow
  a_arq_over :
  assert property (@(posedge clk) disable iff (!rst_n) ar_push |-> !ar_full);
  a_arq_under :
  assert property (@(posedge clk) disable iff (!rst_n) ar_pop |-> !ar_empty);
  a_arq_count :
  assert property (@(posedge clk) disable iff (!rst_n) ar_count <= AQ_DEPTH);
  a_awq_over :
  assert property (@(posedge clk) disable iff (!rst_n) aw_push |-> !aw_full);
  a_awq_under :
  assert property (@(posedge clk) disable iff (!rst_n) aw_pop |-> !aw_empty);
  a_awq_count :
  assert property (@(posedge clk) disable iff (!rst_n) aw_count <= AQ_DEPTH);
  a_enc_over :
  assert property (@(posedge clk) disable iff (!rst_n) ef_push |-> !ef_full);
  a_enc_under :
  assert property (@(posedge clk) disable iff (!rst_n) ef_pop |-> !ef_empty);
  a_arready_room :
  assert property (@(posedge clk) disable iff (!rst_n) s_axi_arready |-> ar_count < AQ_DEPTH);
  a_awready_room :
  assert property (@(posedge clk) disable iff (!rst_n) s_axi_awready |-> aw_count < AQ_DEPTH);

  // burst counts: every burst ends its w beats with exactly one wlast
  reg [LOG_W-1:0] aw_bursts_q;
  reg [LOG_W-1:0] w_bursts_q;
  reg [LOG_W-1:0] b_sent_q;
  reg [LOG_W-1:0] ar_bursts_q;
  reg [LOG_W-1:0] rob_bursts_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_bursts_q  <= {LOG_W{1'b0}};
      w_bursts_q   <= {LOG_W{1'b0}};
      b_sent_q     <= {LOG_W{1'b0}};
      ar_bursts_q  <= {LOG_W{1'b0}};
      rob_bursts_q <= {LOG_W{1'b0}};
    end else begin
      aw_bursts_q  <= aw_bursts_q + {{(LOG_W - 1) {1'b0}}, aw_hs};
      w_bursts_q   <= w_bursts_q + {{(LOG_W - 1) {1'b0}}, w_hs && s_axi_wlast};
      b_sent_q     <= b_sent_q + {{(LOG_W - 1) {1'b0}}, b_hs};
      ar_bursts_q  <= ar_bursts_q + {{(LOG_W - 1) {1'b0}}, ar_hs};
      rob_bursts_q <= rob_bursts_q + {{(LOG_W - 1) {1'b0}}, rob_fire && rob_alloc_last};
    end
  end

  // wready only for a burst whose aw is in
  a_w_after_aw :
  assert property (@(posedge clk) disable iff (!rst_n) s_axi_wready |-> aw_bursts_q > w_bursts_q);

  // b only after the burst's aw and its last w beat
  a_b_after_w :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axi_bvalid |-> b_sent_q < w_bursts_q && b_sent_q < aw_bursts_q);

  // reorder slots only for accepted bursts
  a_rob_after_ar :
  assert property (@(posedge clk) disable iff (!rst_n) rob_fire |-> rob_bursts_q < ar_bursts_q);

  // read beats: one window entry per slot with bank access, tagged with the slot
  a_rd_push_with_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rd_win_push && rd_win_ready) == (rob_fire && !rob_alloc_done));

  a_rd_tag_is_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_win_push |-> rd_win_tag == {{(TAG_W - ROB_W) {1'b0}}, rob_alloc_slot});

  a_rd_done_resp :
  assert property (@(posedge clk) disable iff (!rst_n)
      rob_fire && rob_alloc_done |-> rob_alloc_resp == RESP_DECERR || rob_alloc_resp == RESP_SLVERR);

  a_rd_stream_reads :
  assert property (@(posedge clk) disable iff (!rst_n) rd_acc_valid |-> !rd_acc_we);

  a_wr_stream_writes :
  assert property (@(posedge clk) disable iff (!rst_n) wr_acc_valid |-> wr_acc_we);

  // beat 0 reaches the read window in the cycle after the handshake
  a_rd_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      ar_hs && ar_empty && !rd_busy ##1 rob_alloc_ready && rd_win_ready && rd_cur_access
      |-> rd_win_push);

  /* verilator lint_off BLKSEQ */
  // the bookkeeping below updates queues and counters in place
  // per-burst ids and lengths of the reorder allocations follow ar order
  int unsigned ar_len_fifo[$];
  logic [ID_W-1:0] ar_id_fifo[$];
  int unsigned rob_beat;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_len_fifo.delete();
      ar_id_fifo.delete();
      rob_beat = 0;
    end else begin
      if (rob_fire) begin
        a_rob_burst_known : assert (ar_len_fifo.size() > 0);
        if (ar_len_fifo.size() > 0) begin
          a_rob_id : assert (rob_alloc_id == ar_id_fifo[0]);
          a_rob_last : assert (rob_alloc_last == (rob_beat == ar_len_fifo[0]));
          if (rob_beat == ar_len_fifo[0]) begin
            void'(ar_len_fifo.pop_front());
            void'(ar_id_fifo.pop_front());
            rob_beat = 0;
          end else begin
            rob_beat = rob_beat + 1;
          end
        end
      end
      if (ar_hs) begin
        ar_len_fifo.push_back({24'd0, s_axi_arlen});
        ar_id_fifo.push_back(s_axi_arid);
      end
    end
  end

  // b ids follow aw order
  logic [ID_W-1:0] aw_id_fifo[$];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_id_fifo.delete();
    end else begin
      if (b_hs) begin
        a_b_known : assert (aw_id_fifo.size() > 0);
        if (aw_id_fifo.size() > 0) begin
          a_b_id_order : assert (s_axi_bid == aw_id_fifo[0]);
          void'(aw_id_fifo.pop_front());
        end
      end
      if (aw_hs) begin
        aw_id_fifo.push_back(s_axi_awid);
      end
    end
  end

  // b only after every word of the burst is visible: words entering the encoder stage against
  // window accepts and rmw completions, per tracker entry
  int vis_pend[BTRK_N];
  int unsigned trk_head;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int e = 0; e < BTRK_N; e++) vis_pend[e] = 0;
      trk_head = 0;
    end else begin
      if (ef_push) vis_pend[ef_entry_in] = vis_pend[ef_entry_in] + 1;
      if (wr_acc_valid && wr_acc_we) begin
        a_vis_acc : assert (vis_pend[wr_acc_tag[BTRK_W-1:0]] > 0);
        vis_pend[wr_acc_tag[BTRK_W-1:0]] = vis_pend[wr_acc_tag[BTRK_W-1:0]] - 1;
      end
      if (rmw_done_valid) begin
        a_vis_done : assert (vis_pend[rmw_done_tag[BTRK_W-1:0]] > 0);
        vis_pend[rmw_done_tag[BTRK_W-1:0]] = vis_pend[rmw_done_tag[BTRK_W-1:0]] - 1;
      end
      if (bt_retire) begin
        a_b_all_visible : assert (vis_pend[trk_head] == 0);
        a_b_head : assert (bt_head == trk_head[BTRK_W-1:0]);
        trk_head = (trk_head + 1) % BTRK_N;
      end
    end
  end

  /* verilator lint_on BLKSEQ */

  // a tracker entry is never taken while it is live
  a_trk_alloc :
  assert property (@(posedge clk) disable iff (!rst_n) wr_start |-> !bt_valid[bt_tail]);

  a_trk_retire :
  assert property (@(posedge clk) disable iff (!rst_n) bt_retire |-> bt_valid[bt_head]);

  // covers
  c_arq_full :
  cover property (@(posedge clk) disable iff (!rst_n) ar_full);
  c_awq_full :
  cover property (@(posedge clk) disable iff (!rst_n) aw_full);
  c_enc_full :
  cover property (@(posedge clk) disable iff (!rst_n) ef_full);
  c_trk_full :
  cover property (@(posedge clk) disable iff (!rst_n) &bt_valid);
  c_drain :
  cover property (@(posedge clk) disable iff (!rst_n) wr_drain && w_hs);
  c_rob_stall :
  cover property (@(posedge clk) disable iff (!rst_n) rob_alloc_valid && !rob_alloc_ready);
  c_rmw_handoff :
  cover property (@(posedge clk) disable iff (!rst_n) rmw_valid && rmw_ready);
  c_b_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n) s_axi_bvalid && !s_axi_bready);

endmodule

bind sk_axi_port sk_axi_port_chk #(
    .DATA_W(DATA_W),
    .ECC_T (ECC_T),
    .GF_M  (GF_M),
    .BANKS (BANKS),
    .ROWS  (ROWS),
    .PORTS (PORTS),
    .ID_W  (ID_W),
    .ADDR_W(ADDR_W)
) u_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .s_axi_awvalid  (s_axi_awvalid),
    .s_axi_awready  (s_axi_awready),
    .s_axi_awid     (s_axi_awid),
    .s_axi_awaddr   (s_axi_awaddr),
    .s_axi_awlen    (s_axi_awlen),
    .s_axi_awsize   (s_axi_awsize),
    .s_axi_awburst  (s_axi_awburst),
    .s_axi_awlock   (s_axi_awlock),
    .s_axi_wvalid   (s_axi_wvalid),
    .s_axi_wready   (s_axi_wready),
    .s_axi_wdata    (s_axi_wdata),
    .s_axi_wstrb    (s_axi_wstrb),
    .s_axi_wlast    (s_axi_wlast),
    .s_axi_bvalid   (s_axi_bvalid),
    .s_axi_bready   (s_axi_bready),
    .s_axi_bid      (s_axi_bid),
    .s_axi_bresp    (s_axi_bresp),
    .s_axi_arvalid  (s_axi_arvalid),
    .s_axi_arready  (s_axi_arready),
    .s_axi_arid     (s_axi_arid),
    .s_axi_araddr   (s_axi_araddr),
    .s_axi_arlen    (s_axi_arlen),
    .s_axi_arsize   (s_axi_arsize),
    .s_axi_arburst  (s_axi_arburst),
    .s_axi_arlock   (s_axi_arlock),
    .rob_alloc_valid(rob_alloc_valid),
    .rob_alloc_ready(rob_alloc_ready),
    .rob_alloc_slot (rob_alloc_slot),
    .rob_alloc_id   (rob_alloc_id),
    .rob_alloc_last (rob_alloc_last),
    .rob_alloc_done (rob_alloc_done),
    .rob_alloc_resp (rob_alloc_resp),
    .wr_acc_valid   (wr_acc_valid),
    .wr_acc_we      (wr_acc_we),
    .wr_acc_tag     (wr_acc_tag),
    .rd_acc_valid   (rd_acc_valid),
    .rd_acc_we      (rd_acc_we),
    .rmw_valid      (rmw_valid),
    .rmw_ready      (rmw_ready),
    .rmw_word       (rmw_word),
    .rmw_data       (rmw_data),
    .rmw_strb       (rmw_strb),
    .rmw_tag        (rmw_tag),
    .rmw_done_valid (rmw_done_valid),
    .rmw_done_tag   (rmw_done_tag),
    .ar_push        (u_rd.ar_push),
    .ar_pop         (u_rd.ar_pop),
    .ar_full        (u_rd.ar_full),
    .ar_empty       (u_rd.ar_empty),
    .ar_count       (u_rd.ar_count),
    .rd_busy        (u_rd.rd_busy_q),
    .rd_cur_access  (u_rd.rd_cur_access),
    .rd_win_push    (u_rd.rd_win_push),
    .rd_win_ready   (u_rd.rd_win_ready),
    .rd_win_tag     (u_rd.u_win.win_push_tag),
    .aw_push        (u_wr.aw_push),
    .aw_pop         (u_wr.aw_pop),
    .aw_full        (u_wr.aw_full),
    .aw_empty       (u_wr.aw_empty),
    .aw_count       (u_wr.aw_count),
    .wr_drain       (u_wr.wr_drain_q),
    .ef_push        (u_wr.ef_push),
    .ef_pop         (u_wr.ef_pop),
    .ef_full        (u_wr.ef_full),
    .ef_empty       (u_wr.ef_empty),
    .ef_entry_in    (u_wr.wr_cur_entry),
    .wr_start       (u_wr.wr_start),
    .bt_tail        (u_wr.bt_tail_q),
    .bt_head        (u_wr.bt_head_q),
    .bt_retire      (u_wr.bt_retire),
    .bt_valid       (u_wr.bt_valid)
);
