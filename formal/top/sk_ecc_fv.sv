module sk_ecc_fv #(
    parameter DATA_W = 16,
    parameter ECC_T  = 2,
    parameter GF_M   = 5,
    parameter BANKS  = 4,
    parameter ROWS   = 8,
    parameter PORTS  = 1,
    parameter ID_W   = 1,
    parameter ADDR_W = 12
) (
    input logic clk,
    input logic rst_n,
    input logic awvalid,
    input logic [ID_W-1:0] awid,
    input logic [ADDR_W-1:0] awaddr,
    input logic wvalid,
    input logic [DATA_W-1:0] wdata,
    input logic [DATA_W/8-1:0] wstrb,
    input logic bready,
    input logic arvalid,
    input logic [ID_W-1:0] arid,
    input logic [ADDR_W-1:0] araddr,
    input logic rready,
    input logic pick_write,
    input logic pick_read,
    input logic [ADDR_W-1:0] word_any
);

  `include "sk_params.vh"

  localparam SIZE_FULL = $clog2(STRB_W);
  localparam OUT_N = 32;
  localparam OUT_W = 5;

  logic awready;
  logic wready;
  logic bvalid;
  logic [ID_W-1:0] bid;
  logic [1:0] bresp;
  logic arready;
  logic rvalid;
  logic [ID_W-1:0] rid;
  logic [DATA_W-1:0] rdata;
  logic [1:0] rresp;
  logic rlast;
  logic rpoison;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [31:0] apb_prdata;
  logic apb_pready;
  logic apb_pslverr;
  logic [BANKS-1:0] q_acceptn;
  logic [BANKS-1:0] q_deny;
  logic [BANKS-1:0] q_active;
  logic alarm_ce;
  logic alarm_ue;
  logic alarm_hard;
  logic alarm_cfg;
  logic irq;
  /* verilator lint_on UNUSEDSIGNAL */

  // single-beat full-size transfers on one port; registers idle, no retention request and the
  // injection strap low
  sk_ecc_top #(
      .DATA_W(DATA_W),
      .ECC_T (ECC_T),
      .GF_M  (GF_M),
      .BANKS (BANKS),
      .ROWS  (ROWS),
      .PORTS (PORTS),
      .ID_W  (ID_W),
      .ADDR_W(ADDR_W)
  ) u_top (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axi_awvalid(awvalid),
      .s_axi_awready(awready),
      .s_axi_awid   (awid),
      .s_axi_awaddr (awaddr),
      .s_axi_awlen  (8'd0),
      .s_axi_awsize (3'(SIZE_FULL)),
      .s_axi_awburst(BURST_INCR),
      .s_axi_awlock (1'b0),
      .s_axi_wvalid (wvalid),
      .s_axi_wready (wready),
      .s_axi_wdata  (wdata),
      .s_axi_wstrb  (wstrb),
      .s_axi_wlast  (1'b1),
      .s_axi_bvalid (bvalid),
      .s_axi_bready (bready),
      .s_axi_bid    (bid),
      .s_axi_bresp  (bresp),
      .s_axi_arvalid(arvalid),
      .s_axi_arready(arready),
      .s_axi_arid   (arid),
      .s_axi_araddr (araddr),
      .s_axi_arlen  (8'd0),
      .s_axi_arsize (3'(SIZE_FULL)),
      .s_axi_arburst(BURST_INCR),
      .s_axi_arlock (1'b0),
      .s_axi_rvalid (rvalid),
      .s_axi_rready (rready),
      .s_axi_rid    (rid),
      .s_axi_rdata  (rdata),
      .s_axi_rresp  (rresp),
      .s_axi_rlast  (rlast),
      .s_axi_rpoison(rpoison),
      .apb_psel     (1'b0),
      .apb_penable  (1'b0),
      .apb_pwrite   (1'b0),
      .apb_paddr    (12'd0),
      .apb_pwdata   (32'd0),
      .apb_pstrb    (4'd0),
      .apb_pprot    (3'd0),
      .apb_prdata   (apb_prdata),
      .apb_pready   (apb_pready),
      .apb_pslverr  (apb_pslverr),
      .q_reqn       ({BANKS{1'b1}}),
      .q_acceptn    (q_acceptn),
      .q_deny       (q_deny),
      .q_active     (q_active),
      .inj_strap    (1'b0),
      .chirp_ramp   (1'b0),
      .alarm_ce     (alarm_ce),
      .alarm_ue     (alarm_ue),
      .alarm_hard   (alarm_hard),
      .alarm_cfg    (alarm_cfg),
      .irq          (irq)
  );

  // reset in the first cycle only
  logic fv_init = 1'b1;
  always_ff @(posedge clk) fv_init <= 1'b0;

  // the tracked word, any word of the cube. The formal front end ties a variable with the
  // anyconst attribute to x, which the solver may choose afresh in every cycle, so the word is a
  // free input held by an assumption instead.
  logic [WORD_W-1:0] fv_word;
  logic [WORD_W-1:0] fv_word_q;

  assign fv_word = word_any[WORD_W-1:0];

  always_ff @(posedge clk) fv_word_q <= fv_word;

  always_comb begin
    if (!fv_init) assume (fv_word == fv_word_q);
  end

  logic aw_fire;
  logic w_fire;
  logic b_fire;
  logic ar_fire;
  logic r_fire;
  logic aw_hit;
  logic ar_hit;

  assign aw_fire = awvalid && awready;
  assign w_fire  = wvalid && wready;
  assign b_fire  = bvalid && bready;
  assign ar_fire = arvalid && arready;
  assign r_fire  = rvalid && rready;
  assign aw_hit  = awaddr[ADDR_W-1:BYTE_OFF_W] == ADDR_W'(fv_word);
  assign ar_hit  = araddr[ADDR_W-1:BYTE_OFF_W] == ADDR_W'(fv_word);

  // axi source rules: a valid stays up with its payload until taken
  logic fv_aw_wait_q;
  logic fv_w_wait_q;
  logic fv_ar_wait_q;
  logic [ID_W+ADDR_W-1:0] fv_aw_q;
  logic [DATA_W+STRB_W-1:0] fv_w_q;
  logic [ID_W+ADDR_W-1:0] fv_ar_q;

  always_comb begin
    assume (rst_n == !fv_init);
    if (fv_aw_wait_q) assume (awvalid && {awid, awaddr} == fv_aw_q);
    if (fv_w_wait_q) assume (wvalid && {wdata, wstrb} == fv_w_q);
    if (fv_ar_wait_q) assume (arvalid && {arid, araddr} == fv_ar_q);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fv_aw_wait_q <= 1'b0;
      fv_w_wait_q  <= 1'b0;
      fv_ar_wait_q <= 1'b0;
    end else begin
      fv_aw_wait_q <= awvalid && !awready;
      fv_w_wait_q  <= wvalid && !wready;
      fv_ar_wait_q <= arvalid && !arready;
    end
  end

  always_ff @(posedge clk) begin
    fv_aw_q <= {awid, awaddr};
    fv_w_q  <= {wdata, wstrb};
    fv_ar_q <= {arid, araddr};
  end

  // per-id queues of outstanding writes and reads in request order, each entry marking whether
  // it is to the tracked word and whether it is the tracked transfer
  logic [(1<<ID_W)*OUT_N-1:0] fv_wq_hit_q;
  logic [(1<<ID_W)*OUT_N-1:0] fv_wq_mine_q;
  logic [(1<<ID_W)*OUT_W-1:0] fv_wq_n_q;
  logic [(1<<ID_W)*OUT_N-1:0] fv_rq_mine_q;
  logic [(1<<ID_W)*OUT_W-1:0] fv_rq_n_q;

  // aw order of write data: the beat that belongs to the tracked write
  logic [OUT_W+1:0] fv_aw_count_q;
  logic [OUT_W+1:0] fv_w_count_q;
  logic [OUT_W+1:0] fv_mine_beat_q;

  // tracked write and read
  logic fv_wr_picked_q;
  logic fv_wr_data_q;
  logic [DATA_W-1:0] fv_data_q;
  logic [STRB_W-1:0] fv_strb_q;
  logic [STRB_W-1:0] fv_lanes_q;
  logic fv_b_done_q;
  logic fv_rd_picked_q;
  logic fv_rd_done_q;
  logic fv_dirty_q;
  logic [OUT_W:0] fv_hit_out;

  logic pick_wr_now;
  logic pick_rd_now;
  logic b_head_hit;
  logic b_head_mine;
  logic r_head_mine;
  logic w_mine;

  always_comb begin
    fv_hit_out = '0;
    for (int q = 0; q < (1 << ID_W); q++) begin
      for (int k = 0; k < OUT_N; k++) begin
        if (k < int'(fv_wq_n_q[q*OUT_W+:OUT_W]) && fv_wq_hit_q[q*OUT_N+k])
          fv_hit_out = fv_hit_out + 1'b1;
      end
    end
  end

  assign pick_wr_now = aw_fire && aw_hit && pick_write && !fv_wr_picked_q;
  assign pick_rd_now = ar_fire && ar_hit && pick_read && fv_b_done_q && !fv_rd_picked_q;
  assign b_head_hit  = fv_wq_hit_q[bid*OUT_N];
  assign b_head_mine = fv_wq_mine_q[bid*OUT_N];
  assign r_head_mine = fv_rq_mine_q[rid*OUT_N];
  assign w_mine      = w_fire && fv_wr_picked_q && fv_w_count_q == fv_mine_beat_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fv_wq_hit_q <= '0;
      fv_wq_mine_q <= '0;
      fv_wq_n_q <= '0;
      fv_rq_mine_q <= '0;
      fv_rq_n_q <= '0;
      fv_aw_count_q <= '0;
      fv_w_count_q <= '0;
      fv_mine_beat_q <= '0;
      fv_wr_picked_q <= 1'b0;
      fv_wr_data_q <= 1'b0;
      fv_data_q <= '0;
      fv_strb_q <= '0;
      fv_lanes_q <= '0;
      fv_b_done_q <= 1'b0;
      fv_rd_picked_q <= 1'b0;
      fv_rd_done_q <= 1'b0;
      fv_dirty_q <= 1'b0;
    end else begin
      // write queues: pop at B, push at AW
      for (int q = 0; q < (1 << ID_W); q++) begin
        automatic logic [OUT_N-1:0] hit = fv_wq_hit_q[q*OUT_N+:OUT_N];
        automatic logic [OUT_N-1:0] mine = fv_wq_mine_q[q*OUT_N+:OUT_N];
        automatic logic [OUT_W-1:0] n = fv_wq_n_q[q*OUT_W+:OUT_W];
        if (b_fire && bid == q && n != '0) begin
          hit = hit >> 1;
          mine = mine >> 1;
          n = n - 1'b1;
        end
        if (aw_fire && awid == q) begin
          hit[n] = aw_hit;
          mine[n] = pick_wr_now;
          n = n + 1'b1;
        end
        fv_wq_hit_q[q*OUT_N+:OUT_N] <= hit;
        fv_wq_mine_q[q*OUT_N+:OUT_N] <= mine;
        fv_wq_n_q[q*OUT_W+:OUT_W] <= n;
      end

      // read queues
      for (int q = 0; q < (1 << ID_W); q++) begin
        automatic logic [OUT_N-1:0] mine = fv_rq_mine_q[q*OUT_N+:OUT_N];
        automatic logic [OUT_W-1:0] n = fv_rq_n_q[q*OUT_W+:OUT_W];
        if (r_fire && rid == q && n != '0) begin
          mine = mine >> 1;
          n = n - 1'b1;
        end
        if (ar_fire && arid == q) begin
          mine[n] = pick_rd_now;
          n = n + 1'b1;
        end
        fv_rq_mine_q[q*OUT_N+:OUT_N] <= mine;
        fv_rq_n_q[q*OUT_W+:OUT_W] <= n;
      end

      fv_aw_count_q <= fv_aw_count_q + (OUT_W + 2)'(aw_fire);
      fv_w_count_q  <= fv_w_count_q + (OUT_W + 2)'(w_fire);

      if (pick_wr_now) begin
        fv_wr_picked_q <= 1'b1;
        fv_mine_beat_q <= fv_aw_count_q;
        // an unaligned start leaves the lanes below the address inactive, and their strobes
        // are ignored
        fv_lanes_q <= {STRB_W{1'b1}} << awaddr[BYTE_OFF_W-1:0];
        // another write to the word still in flight, or one already granted its B in this
        // cycle, may land on either side of the tracked one
        if (fv_hit_out != '0) fv_dirty_q <= 1'b1;
      end
      if (w_mine) begin
        fv_wr_data_q <= 1'b1;
        fv_data_q <= wdata;
        fv_strb_q <= wstrb & fv_lanes_q;
      end
      if (b_fire && b_head_mine) fv_b_done_q <= 1'b1;
      // a later write to the word makes the tracked value stale
      if (fv_wr_picked_q && aw_fire && aw_hit && !fv_rd_done_q) fv_dirty_q <= 1'b1;
      if (pick_rd_now) fv_rd_picked_q <= 1'b1;
      if (r_fire && r_head_mine) fv_rd_done_q <= 1'b1;
    end
  end

`ifdef FV_ONE_EACH
  // one write and one read at most, for the search of the shortest trace
  logic fv_ar_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) fv_ar_seen_q <= 1'b0;
    else if (ar_fire) fv_ar_seen_q <= 1'b1;
  end

  always_comb begin
    if (fv_aw_count_q != '0) assume (!awvalid);
    if (fv_w_count_q != '0) assume (!wvalid);
    if (fv_ar_seen_q) assume (!arvalid);
  end
`endif

`ifdef FV_AFTER_FILL
  // every bank filled, sticky because no retention is requested
  logic fv_filled_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) fv_filled_q <= 1'b0;
    else if (&u_top.bank_run) fv_filled_q <= 1'b1;
  end

  always_comb begin
    if (!fv_filled_q) assume (!awvalid && !wvalid && !arvalid);
  end
`endif

  // properties at the port
  always_comb begin
    if (rst_n) begin
      // every B and R answers an outstanding request of its id, none twice
      if (bvalid) assert (fv_wq_n_q[bid*OUT_W+:OUT_W] != '0);
      if (rvalid) assert (fv_rq_n_q[rid*OUT_W+:OUT_W] != '0);
      if (rvalid) assert (rlast);

      // a write to the cube is answered OKAY
      if (bvalid && b_head_hit) assert (bresp == RESP_OKAY);

      // a read of the tracked word accepted after the tracked write's B returns that write's
      // bytes, unless another write to the word overlapped it
      if (r_fire && r_head_mine && fv_wr_data_q && !fv_dirty_q) begin
        assert (rresp == RESP_OKAY && !rpoison);
        for (int k = 0; k < STRB_W; k++) begin
          if (fv_strb_q[k]) assert (rdata[k*8+:8] == fv_data_q[k*8+:8]);
        end
      end
    end
  end

  // the bank clock gate passes every access, so the formal gate that passes the clock always
  // stands for it
  for (genvar gb = 0; gb < BANKS; gb++) begin : g_gate
    always_comb begin
      if (rst_n) assert (!u_top.g_bank[gb].u_bank.bk_acc_valid_s4 || u_top.g_bank[gb].u_bank.bk_clk_en);
    end
  end

  // the harness reaches the property; the steps on the way show how deep a run must go
  always_comb begin
    if (rst_n) begin
      cover (aw_fire);
      cover (w_fire);
      cover (b_fire);
      cover (fv_b_done_q);
      cover (pick_rd_now);
      cover (r_fire);
    end
  end

  always_comb begin
`ifdef FV_REACH
    if (rst_n) assert (!(r_fire && r_head_mine && fv_wr_data_q && !fv_dirty_q && fv_strb_q != '0));
`else
    if (rst_n) cover (r_fire && r_head_mine && fv_wr_data_q && !fv_dirty_q && fv_strb_q != '0);
`endif
  end

endmodule
