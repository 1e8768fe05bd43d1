module sk_rob_fv #(
    parameter DATA_W = 2,
    parameter ECC_T  = 2,
    parameter GF_M   = 5,
    parameter BANKS  = 2,
    parameter ROWS   = 8,
    parameter PORTS  = 1,
    parameter ID_W   = 2,
    parameter ADDR_W = 32
) (
    clk,
    rst_n,
    rob_alloc_valid,
    rob_alloc_id,
    rob_alloc_last,
    rob_alloc_done,
    rob_alloc_resp,
    ln_in_valid,
    ln_in_slot,
    ln_in_data,
    ln_in_clean,
    ln_in_fault,
    ln_in_status,
    s_axi_rready
);

  `include "sk_params.vh"

  localparam CNT_W = ROB_W + 2;
  localparam STAT_W = 3;

  input logic clk;
  input logic rst_n;
  input logic rob_alloc_valid;
  input logic [ID_W-1:0] rob_alloc_id;
  input logic rob_alloc_last;
  input logic rob_alloc_done;
  input logic [1:0] rob_alloc_resp;
  input logic ln_in_valid;
  input logic [ROB_W-1:0] ln_in_slot;
  input logic [DATA_W-1:0] ln_in_data;
  input logic ln_in_clean;
  input logic ln_in_fault;
  input logic [STAT_W-1:0] ln_in_status;
  input logic s_axi_rready;

  logic rob_alloc_ready;
  logic [ROB_W-1:0] rob_alloc_slot;
  logic rob_fast_valid;
  logic [ROB_W-1:0] rob_fast_slot;
  logic [DATA_W-1:0] rob_fast_data;
  logic rob_fast_fault;
  logic rob_full_valid;
  logic [ROB_W-1:0] rob_full_slot;
  logic [DATA_W-1:0] rob_full_data;
  logic [STAT_W-1:0] rob_full_status;
  logic s_axi_rvalid;
  logic [ID_W-1:0] s_axi_rid;
  logic [DATA_W-1:0] s_axi_rdata;
  logic [1:0] s_axi_rresp;
  logic s_axi_rlast;
  logic s_axi_rpoison;

  sk_rob #(
      .DATA_W(DATA_W),
      .ECC_T (ECC_T),
      .GF_M  (GF_M),
      .BANKS (BANKS),
      .ROWS  (ROWS),
      .PORTS (PORTS),
      .ID_W  (ID_W),
      .ADDR_W(ADDR_W)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .rob_alloc_valid(rob_alloc_valid),
      .rob_alloc_ready(rob_alloc_ready),
      .rob_alloc_slot (rob_alloc_slot),
      .rob_alloc_id   (rob_alloc_id),
      .rob_alloc_last (rob_alloc_last),
      .rob_alloc_done (rob_alloc_done),
      .rob_alloc_resp (rob_alloc_resp),
      .rob_fast_valid (rob_fast_valid),
      .rob_fast_slot  (rob_fast_slot),
      .rob_fast_data  (rob_fast_data),
      .rob_fast_fault (rob_fast_fault),
      .rob_full_valid (rob_full_valid),
      .rob_full_slot  (rob_full_slot),
      .rob_full_data  (rob_full_data),
      .rob_full_status(rob_full_status),
      .s_axi_rvalid   (s_axi_rvalid),
      .s_axi_rready   (s_axi_rready),
      .s_axi_rid      (s_axi_rid),
      .s_axi_rdata    (s_axi_rdata),
      .s_axi_rresp    (s_axi_rresp),
      .s_axi_rlast    (s_axi_rlast),
      .s_axi_rpoison  (s_axi_rpoison)
  );

  // reset in the first cycle only
  logic fv_init_q;
  logic fv_live_q;

  initial fv_init_q = 1'b1;
  initial fv_live_q = 1'b0;

  always_ff @(posedge clk) begin
    fv_init_q <= 1'b0;
    fv_live_q <= rst_n;
  end

  always_comb begin
    if (fv_init_q) assume (!rst_n);
    else assume (rst_n);
  end

  // lane: a clean word leaves the fast output DEC_FAST_LAT cycles after the lane input, flagged
  // or not, any other word the full output DEC_LAT cycles after it
  logic [DEC_FAST_LAT-1:0] fast_v_q;
  logic [DEC_FAST_LAT-1:0] fast_f_q;
  logic [DEC_FAST_LAT*ROB_W-1:0] fast_slot_q;
  logic [DEC_FAST_LAT*DATA_W-1:0] fast_data_q;
  logic [DEC_LAT-1:0] full_v_q;
  logic [DEC_LAT*ROB_W-1:0] full_slot_q;
  logic [DEC_LAT*DATA_W-1:0] full_data_q;
  logic [DEC_LAT*STAT_W-1:0] full_stat_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fast_v_q <= '0;
      full_v_q <= '0;
    end else begin
      fast_v_q <= {fast_v_q, ln_in_valid && ln_in_clean};
      full_v_q <= {full_v_q, ln_in_valid && !ln_in_clean};
    end
    fast_f_q    <= {fast_f_q, ln_in_fault};
    fast_slot_q <= {fast_slot_q, ln_in_slot};
    fast_data_q <= {fast_data_q, ln_in_data};
    full_slot_q <= {full_slot_q, ln_in_slot};
    full_data_q <= {full_data_q, ln_in_data};
    full_stat_q <= {full_stat_q, ln_in_status};
  end

  assign rob_fast_valid  = fast_v_q[DEC_FAST_LAT-1];
  assign rob_fast_slot   = fast_slot_q[(DEC_FAST_LAT-1)*ROB_W+:ROB_W];
  assign rob_fast_data   = fast_data_q[(DEC_FAST_LAT-1)*DATA_W+:DATA_W];
  assign rob_fast_fault  = fast_f_q[DEC_FAST_LAT-1];
  assign rob_full_valid  = full_v_q[DEC_LAT-1];
  assign rob_full_slot   = full_slot_q[(DEC_LAT-1)*ROB_W+:ROB_W];
  assign rob_full_data   = full_data_q[(DEC_LAT-1)*DATA_W+:DATA_W];
  assign rob_full_status = full_stat_q[(DEC_LAT-1)*STAT_W+:STAT_W];

  // slots waiting for their word, and those whose word has entered the lane
  wire alloc_fire = rob_alloc_valid && rob_alloc_ready;
  wire r_fire = s_axi_rvalid && s_axi_rready;
  logic [ROB_N-1:0] await_q;
  logic [ROB_N-1:0] issued_q;
  logic [CNT_W-1:0] open_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      await_q  <= '0;
      issued_q <= '0;
      open_q   <= '0;
    end else begin
      if (rob_fast_valid) await_q[rob_fast_slot] <= 1'b0;
      if (rob_full_valid) await_q[rob_full_slot] <= 1'b0;
      if (ln_in_valid) issued_q[ln_in_slot] <= 1'b1;
      if (alloc_fire) begin
        await_q[rob_alloc_slot]  <= !rob_alloc_done;
        issued_q[rob_alloc_slot] <= 1'b0;
      end
      open_q <= open_q + alloc_fire - r_fire;
    end
  end

  // input protocol: one word a cycle enters the lane, for a slot that waits for it, with a
  // decoder outcome other than clean on the full path
  always_comb begin
    if (ln_in_valid) begin
      assume (await_q[ln_in_slot] && !issued_q[ln_in_slot]);
      assume (ln_in_clean || (ln_in_status >= DEC_CORR && ln_in_status <= DEC_POISON));
    end
    if (!fv_live_q) assume (!ln_in_valid);
  end

  // one tracked beat, any allocation
  (* anyseq *) logic fv_pick;
  logic [ROB_W-1:0] trk_slot_q;
  logic trk_on_q;
  logic trk_used_q;
  logic trk_got_q;
  logic [CNT_W-1:0] trk_ahead_q;
  logic [ID_W-1:0] trk_id_q;
  logic trk_last_q;
  logic trk_done_q;
  logic [1:0] trk_resp_q;
  logic [DATA_W-1:0] trk_data_q;
  logic trk_bad_q;
  logic trk_fast_q;

  wire trk_start = alloc_fire && fv_pick && !trk_used_q;
  wire trk_out = trk_on_q && r_fire && trk_ahead_q == '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      trk_on_q   <= 1'b0;
      trk_used_q <= 1'b0;
      trk_got_q  <= 1'b0;
    end else begin
      if (trk_start) begin
        trk_on_q   <= 1'b1;
        trk_used_q <= 1'b1;
        trk_got_q  <= 1'b0;
        trk_ahead_q <= open_q - r_fire;
        trk_slot_q <= rob_alloc_slot;
        trk_id_q   <= rob_alloc_id;
        trk_last_q <= rob_alloc_last;
        trk_done_q <= rob_alloc_done;
        trk_resp_q <= rob_alloc_resp;
      end
      if (trk_on_q && ln_in_valid && ln_in_slot == trk_slot_q && !trk_done_q && !trk_got_q) begin
        trk_got_q  <= 1'b1;
        trk_data_q <= ln_in_data;
        trk_bad_q  <= ln_in_clean ? ln_in_fault : ln_in_status != DEC_CORR;
        trk_fast_q <= ln_in_clean;
      end
      if (trk_on_q && r_fire) trk_ahead_q <= trk_ahead_q - 1'b1;
      if (trk_out) trk_on_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n && fv_live_q) begin
      // no beat without an allocation, and a slot is never handed out while it waits
      if (r_fire) a_r_allocated : assert (open_q != '0);
      if (alloc_fire) a_alloc_free : assert (!await_q[rob_alloc_slot]);

      // a slot is free whenever fewer beats than slots are open, so allocation is taken then
      if (open_q < ROB_N) a_alloc_open : assert (rob_alloc_ready);

      // the tracked beat leaves in allocation order, with its own fields and word
      if (trk_out) begin
        a_trk_id : assert (s_axi_rid == trk_id_q && s_axi_rlast == trk_last_q);
        if (trk_done_q)
          a_trk_done : assert (s_axi_rresp == trk_resp_q && !s_axi_rpoison && s_axi_rdata == '0);
        else if (trk_bad_q)
          a_trk_bad : assert (trk_got_q && s_axi_rresp == RESP_SLVERR && s_axi_rpoison);
        else
          a_trk_good : assert (trk_got_q && s_axi_rresp == RESP_OKAY && !s_axi_rpoison &&
              s_axi_rdata == trk_data_q);
      end
    end
  end

`ifdef FV_HELP
  // Helper invariants for the induction. They name the buffer's own state, which the proof
  // needs to rule out states that no reset sequence reaches.
  localparam SKID_N = DEC_LAT;
  localparam ENTRY_W = DATA_W + 8;

  function automatic logic [7:0] fv_parity(input logic [DATA_W-1:0] data);
    fv_parity = '0;
    for (int i = 0; i < DATA_W; i++) fv_parity[i%8] ^= data[i];
  endfunction

  wire [ROB_W:0] h_count = u_dut.rob_count_q;
  wire [ROB_W-1:0] h_head = u_dut.rob_head_q;
  wire h_rvalid = u_dut.rob_rvalid_q;
  wire h_held = u_dut.rob_held_q;
  wire [ROB_N-1:0] h_rdy = u_dut.rob_rdy_q;
  wire [ROB_N-1:0] h_zero = u_dut.rob_zero_q;
  logic [ROB_N-1:0] h_inrob;
  logic [ROB_N-1:0] h_inskid;
  logic [SKID_N-1:0] h_skid_valid;
  logic h_skid_fault[SKID_N];
  logic [ROB_W-1:0] h_skid_slot[SKID_N];
  logic [ENTRY_W-1:0] h_skid_entry[SKID_N];
  logic [$clog2(SKID_N)-1:0] h_rd_idx;
  logic [$clog2(SKID_N)-1:0] h_wr_idx;
  logic [ROB_N-1:0] h_inlane;
  wire [ROB_W-1:0] h_trk_off = ROB_W'(trk_ahead_q - h_rvalid - h_held);
  wire [ENTRY_W-1:0] h_trk_entry = {fv_parity(trk_data_q), trk_data_q};

  always_comb begin
    for (int k = 0; k < ROB_N; k++) h_inrob[k] = {1'b0, ROB_W'(k - h_head)} < h_count;
    h_rd_idx = '0;
    h_wr_idx = '0;
    for (int i = 0; i < SKID_N; i++) begin
      if (u_dut.u_skid.skid_rd_q[i]) h_rd_idx = i;
      if (u_dut.u_skid.skid_wr_q[i]) h_wr_idx = i;
    end
    h_inskid = '0;
    for (int i = 0; i < SKID_N; i++) begin
      h_skid_valid[i] = ((i + SKID_N - h_rd_idx) % SKID_N) < u_dut.u_skid.skid_count_q;
      {h_skid_fault[i], h_skid_slot[i], h_skid_entry[i]} = u_dut.u_skid.skid_mem_q[i];
      if (h_skid_valid[i]) h_inskid[h_skid_slot[i]] = 1'b1;
    end
    h_inlane = '0;
    for (int i = 0; i < DEC_FAST_LAT; i++)
      if (fast_v_q[i]) h_inlane[fast_slot_q[i*ROB_W+:ROB_W]] = 1'b1;
    for (int i = 0; i < DEC_LAT; i++)
      if (full_v_q[i]) h_inlane[full_slot_q[i*ROB_W+:ROB_W]] = 1'b1;
  end

  always_ff @(posedge clk) begin
    if (rst_n && fv_live_q) begin
      // pointers and occupancy
      assert (h_count <= ROB_N);
      assert (u_dut.rob_tail_q == h_head + h_count[ROB_W-1:0]);
      assert (open_q == h_count + h_rvalid + h_held);
      assert (!h_held || h_rvalid);
      assert (u_dut.rob_alloc_ready_q == (h_count != ROB_N));
      assert (!u_dut.rob_rd_pend_q || (h_count != 0 && h_rdy[h_head] && !h_zero[h_head]));
      // registered flags of the head and the slot behind it
      assert (u_dut.rob_head_rdy_q == h_rdy[h_head] && u_dut.rob_head_zero_q == h_zero[h_head]);
      assert (u_dut.rob_next_rdy_q == h_rdy[ROB_W'(h_head + 1)] &&
              u_dut.rob_next_zero_q == h_zero[ROB_W'(h_head + 1)]);

      // skid pointers
      assert (u_dut.u_skid.skid_rd_q == SKID_N'(1) << h_rd_idx && u_dut.u_skid.skid_wr_q == SKID_N'(1) << h_wr_idx);
      assert (u_dut.u_skid.skid_count_q <= SKID_N - 1);
      // a skid push needs a full-path word at the write port and a fast word beside it, and
      // every word takes one lane slot, so the skid and the lane never hold more than DEC_LAT
      assert (u_dut.u_skid.skid_count_q + $countones(fast_v_q) + $countones(full_v_q) <= DEC_LAT);
      assert (h_wr_idx == (h_rd_idx + u_dut.u_skid.skid_count_q) % SKID_N);

      // every open slot is in exactly one place: waiting for its word, in the skid, or ready
      for (int k = 0; k < ROB_N; k++) begin
        assert (!h_rdy[k] || h_inrob[k]);
        assert (!await_q[k] || (h_inrob[k] && !h_rdy[k] && !h_zero[k]));
        assert (!(h_inrob[k] && h_zero[k]) || h_rdy[k]);
        assert (!h_inskid[k] || (h_inrob[k] && !h_rdy[k] && !await_q[k] && !h_zero[k]));
        assert (!h_inrob[k] || h_rdy[k] || await_q[k] || h_inskid[k]);
        assert (!h_inlane[k] || (await_q[k] && issued_q[k]));
        assert (!(await_q[k] && issued_q[k]) || h_inlane[k]);
      end
      for (int i = 0; i < SKID_N; i++)
        for (int j = i + 1; j < SKID_N; j++)
          assert (!(h_skid_valid[i] && h_skid_valid[j]) || h_skid_slot[i] != h_skid_slot[j]);
      for (int i = 0; i < DEC_LAT; i++) begin
        assert (!full_v_q[i] || (full_stat_q[i*STAT_W+:STAT_W] >= DEC_CORR &&
                                 full_stat_q[i*STAT_W+:STAT_W] <= DEC_POISON));
        for (int j = i + 1; j < DEC_LAT; j++)
          assert (!(full_v_q[i] && full_v_q[j]) || full_slot_q[i*ROB_W+:ROB_W] != full_slot_q[j*ROB_W+:ROB_W]);
        for (int j = 0; j < DEC_FAST_LAT; j++)
          assert (!(full_v_q[i] && fast_v_q[j]) || full_slot_q[i*ROB_W+:ROB_W] != fast_slot_q[j*ROB_W+:ROB_W]);
      end

      // the tracked beat: ahead of it only open beats, and its fields wherever it is
      assert (!trk_on_q || trk_used_q);
      if (trk_on_q) begin
        assert (trk_ahead_q < open_q);
        assert (trk_done_q || trk_got_q || (await_q[trk_slot_q] && !issued_q[trk_slot_q]));
        if (trk_ahead_q == 0 && h_rvalid) begin
          assert (u_dut.rob_rid_q == trk_id_q && u_dut.rob_rlast_q == trk_last_q);
          if (trk_done_q)
            assert (u_dut.rob_rresp_q == trk_resp_q && !u_dut.rob_rpoison_q && u_dut.rob_rdata_q == '0);
          else if (trk_bad_q)
            assert (trk_got_q && u_dut.rob_rresp_q == RESP_SLVERR && u_dut.rob_rpoison_q);
          else
            assert (trk_got_q && u_dut.rob_rresp_q == RESP_OKAY && !u_dut.rob_rpoison_q &&
                    u_dut.rob_rdata_q == trk_data_q);
        end else if (trk_ahead_q == 1 && h_held) begin
          assert (u_dut.rob_held_id_q == trk_id_q && u_dut.rob_held_last_q == trk_last_q);
          if (trk_done_q)
            assert (u_dut.rob_held_resp_q == trk_resp_q && !u_dut.rob_held_poison_q &&
                    u_dut.rob_held_data_q == '0);
          else if (trk_bad_q)
            assert (trk_got_q && u_dut.rob_held_resp_q == RESP_SLVERR && u_dut.rob_held_poison_q);
          else
            assert (trk_got_q && u_dut.rob_held_resp_q == RESP_OKAY && !u_dut.rob_held_poison_q &&
                    u_dut.rob_held_data_q == trk_data_q);
        end else begin
          assert (trk_ahead_q >= h_rvalid + h_held);
          assert (h_head + h_trk_off == trk_slot_q && h_inrob[trk_slot_q]);
          assert (u_dut.rob_id_q[trk_slot_q] == trk_id_q && u_dut.rob_last_q[trk_slot_q] == trk_last_q);
          assert (h_zero[trk_slot_q] == trk_done_q);
          assert (!trk_got_q || !await_q[trk_slot_q] || issued_q[trk_slot_q]);
          if (trk_done_q) assert (u_dut.rob_resp_q[trk_slot_q] == trk_resp_q);
          if (!trk_done_q && h_rdy[trk_slot_q]) begin
            assert (trk_got_q && u_dut.u_rf.g_flops.rf_mem_q[trk_slot_q] == h_trk_entry);
            assert (u_dut.rob_resp_q[trk_slot_q] == (trk_bad_q ? RESP_SLVERR : RESP_OKAY));
            if (u_dut.rob_rd_pend_q && h_head == trk_slot_q)
              assert (u_dut.u_rf.g_flops.rf_rd_q == h_trk_entry);
          end
          for (int i = 0; i < SKID_N; i++)
            if (h_skid_valid[i] && h_skid_slot[i] == trk_slot_q)
              assert (trk_got_q && h_skid_fault[i] == trk_bad_q && h_skid_entry[i] == h_trk_entry);
          for (int i = 0; i < DEC_FAST_LAT; i++)
            if (fast_v_q[i] && fast_slot_q[i*ROB_W+:ROB_W] == trk_slot_q)
              assert (trk_got_q && fast_f_q[i] == trk_bad_q &&
                      fast_data_q[i*DATA_W+:DATA_W] == trk_data_q);
          for (int i = 0; i < DEC_LAT; i++)
            if (full_v_q[i] && full_slot_q[i*ROB_W+:ROB_W] == trk_slot_q)
              assert (trk_got_q && full_data_q[i*DATA_W+:DATA_W] == trk_data_q &&
                      trk_bad_q == (full_stat_q[i*STAT_W+:STAT_W] != DEC_CORR));
        end
      end
    end
  end
`endif

  // reachability of each kind of tracked beat
  always_ff @(posedge clk) begin
    if (rst_n && fv_live_q) begin
      c_trk_done : cover (trk_out && trk_done_q);
      c_trk_bad : cover (trk_out && !trk_done_q && trk_bad_q && !trk_fast_q);
      c_trk_flagged : cover (trk_out && !trk_done_q && trk_bad_q && trk_fast_q);
      c_trk_good : cover (trk_out && !trk_done_q && !trk_bad_q && open_q > 2);
`ifdef FV_HELP
      c_skid_full : cover (u_dut.u_skid.skid_count_q == DEC_LAT - 1);
      c_hold : cover (u_dut.rob_held_q);
      c_bypass : cover (u_dut.rob_ld_fast);
      c_wrap : cover (alloc_fire && rob_alloc_slot == '0 && open_q > 1);
`endif
    end
  end

endmodule
