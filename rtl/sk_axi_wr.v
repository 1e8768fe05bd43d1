module sk_axi_wr #(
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
    wr_req,
    wr_head,
    wr_gnt,
    wr_acc_valid,
    wr_acc_bank,
    wr_acc_we,
    wr_acc_row,
    wr_acc_code,
    wr_acc_tag,
    wr_pend,
    wr_queued,
    wr_lock_wait,
    rmw_valid,
    rmw_ready,
    rmw_word,
    rmw_bank,
    rmw_data,
    rmw_strb,
    rmw_tag,
    rmw_done_valid,
    rmw_done_tag,
    rmw_done_err,
    lock_valid,
    lock_word,
    bank_run,
    axi_hold
);

  `include "sk_params.vh"
  /* verilator lint_off UNUSEDSIGNAL */
  // sk_row_of drops the low field of its argument
  `include "sk_hash.vh"
  /* verilator lint_on UNUSEDSIGNAL */

  localparam PAGE_W = 12;
  localparam CUBE_AW = WORD_W + BYTE_OFF_W;
  localparam SEQ_AW = (CUBE_AW > PAGE_W) ? CUBE_AW : PAGE_W;
  localparam WR_PAY_W = (STORED_W > DATA_W + STRB_W) ? STORED_W : DATA_W + STRB_W;
  localparam EF_DEPTH = 2;
  localparam BT_CNT_W = 9;

  // aw queue entry fields
  localparam AQ_BURST_LSB = 0;
  localparam AQ_SIZE_LSB = AQ_BURST_LSB + 2;
  localparam AQ_LEN_LSB = AQ_SIZE_LSB + 3;
  localparam AQ_ADDR_LSB = AQ_LEN_LSB + 8;
  localparam AQ_ID_LSB = AQ_ADDR_LSB + SEQ_AW;
  localparam AQ_KIND_LSB = AQ_ID_LSB + ID_W;
  localparam AQ_W = AQ_KIND_LSB + 2;

  // encoder stage entry fields
  localparam EF_DATA_LSB = 0;
  localparam EF_STRB_LSB = EF_DATA_LSB + DATA_W;
  localparam EF_WORD_LSB = EF_STRB_LSB + STRB_W;
  localparam EF_ENTRY_LSB = EF_WORD_LSB + WORD_W;
  localparam EF_W = EF_ENTRY_LSB + BTRK_W;

  localparam [BT_CNT_W-1:0] BT_CNT_ONE = 1;
  localparam [BT_CNT_W-1:0] BT_CNT_TWO = 2;

  input clk;
  input rst_n;

  // axi write address
  input s_axi_awvalid;
  output s_axi_awready;
  input [ID_W-1:0] s_axi_awid;
  input [ADDR_W-1:0] s_axi_awaddr;
  input [7:0] s_axi_awlen;
  input [2:0] s_axi_awsize;
  input [1:0] s_axi_awburst;
  input s_axi_awlock;

  // axi write data
  input s_axi_wvalid;
  output s_axi_wready;
  input [DATA_W-1:0] s_axi_wdata;
  input [STRB_W-1:0] s_axi_wstrb;
  input s_axi_wlast;

  // axi write response
  output s_axi_bvalid;
  input s_axi_bready;
  output [ID_W-1:0] s_axi_bid;
  output [1:0] s_axi_bresp;

  // crossbar requester
  output [BANKS-1:0] wr_req;
  output [BANKS-1:0] wr_head;
  input [BANKS-1:0] wr_gnt;
  output wr_acc_valid;
  output [BANK_W-1:0] wr_acc_bank;
  output wr_acc_we;
  output [ROW_W-1:0] wr_acc_row;
  output [STORED_W-1:0] wr_acc_code;
  output [TAG_W-1:0] wr_acc_tag;
  output [BANKS-1:0] wr_pend;
  output [BANKS-1:0] wr_queued;
  output [HAZ_N-1:0] wr_lock_wait;

  // rmw intake and completion
  output rmw_valid;
  input rmw_ready;
  output [WORD_W-1:0] rmw_word;
  output [BANK_W-1:0] rmw_bank;
  output [DATA_W-1:0] rmw_data;
  output [STRB_W-1:0] rmw_strb;
  output [TAG_W-1:0] rmw_tag;
  input rmw_done_valid;
  input [TAG_W-1:0] rmw_done_tag;
  input rmw_done_err;

  // lock broadcast and bank state
  input [HAZ_N-1:0] lock_valid;
  input [HAZ_N*WORD_W-1:0] lock_word;
  input [BANKS-1:0] bank_run;
  input axi_hold;

  // ready only once out of reset
  reg wr_run_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_run_q <= 1'b0;
    end else begin
      wr_run_q <= 1'b1;
    end
  end

  // burst check and aw queue
  wire [1:0] aw_kind;
  wire aw_full;
  wire aw_empty;
  wire aw_pop;
  wire [AQ_W-1:0] aw_head;
  wire [$clog2(AQ_DEPTH+1)-1:0] aw_count;
  wire aw_push = s_axi_awvalid && s_axi_awready;

  assign s_axi_awready = wr_run_q && !aw_full && !axi_hold;

  sk_fifo #(
      .WIDTH(AQ_W),
      .DEPTH(AQ_DEPTH)
  ) u_awq (
      .clk(clk),
      .rst_n(rst_n),
      .fifo_push(aw_push),
      .fifo_push_data({
        aw_kind, s_axi_awid, s_axi_awaddr[SEQ_AW-1:0], s_axi_awlen, s_axi_awsize, s_axi_awburst
      }),
      .fifo_full(aw_full),
      .fifo_pop(aw_pop),
      .fifo_pop_data(aw_head),
      .fifo_empty(aw_empty),
      .fifo_count(aw_count)
  );

  // w sequencer, the queue head starts a burst directly
  reg wr_busy_q;
  reg wr_drain_q;
  reg [1:0] wr_kind_q;
  reg [SEQ_AW-1:0] wr_addr_q;
  reg [7:0] wr_left_q;
  reg [3:0] wr_wrap_len_q;
  reg [2:0] wr_size_q;
  reg [1:0] wr_burst_q;
  reg [BTRK_W-1:0] wr_entry_q;

  wire bt_full;
  reg [BTRK_W-1:0] bt_tail_q;

  wire wr_cur_valid = wr_busy_q || !aw_empty;
  wire [1:0] wr_cur_kind = wr_busy_q ? wr_kind_q : aw_head[AQ_KIND_LSB+:2];
  wire [SEQ_AW-1:0] wr_cur_addr = wr_busy_q ? wr_addr_q : aw_head[AQ_ADDR_LSB+:SEQ_AW];
  wire [7:0] wr_cur_left = wr_busy_q ? wr_left_q : aw_head[AQ_LEN_LSB+:8];
  wire [3:0] wr_cur_wrap_len = wr_busy_q ? wr_wrap_len_q : aw_head[AQ_LEN_LSB+:4];
  wire [2:0] wr_cur_size = wr_busy_q ? wr_size_q : aw_head[AQ_SIZE_LSB+:3];
  wire [1:0] wr_cur_burst = wr_busy_q ? wr_burst_q : aw_head[AQ_BURST_LSB+:2];
  wire [BTRK_W-1:0] wr_cur_entry = wr_busy_q ? wr_entry_q : bt_tail_q;
  wire wr_cur_access = wr_cur_kind == RESP_OKAY;
  wire wr_len_last = wr_cur_left == 8'd0;

  wire [WORD_W-1:0] wr_cur_word;
  wire [SEQ_AW-1:0] wr_next_addr;
  wire wr_next_same;
  wire [STRB_W-1:0] wr_lanes;

  sk_axi_addr #(
      .DATA_W(DATA_W),
      .ECC_T (ECC_T),
      .GF_M  (GF_M),
      .BANKS (BANKS),
      .ROWS  (ROWS),
      .PORTS (PORTS),
      .ID_W  (ID_W),
      .ADDR_W(ADDR_W)
  ) u_addr (
      .chk_addr      (s_axi_awaddr),
      .chk_len       (s_axi_awlen),
      .chk_size      (s_axi_awsize),
      .chk_burst     (s_axi_awburst),
      .chk_kind      (aw_kind),
      .beat_addr     (wr_cur_addr),
      .beat_wrap_len (wr_cur_wrap_len),
      .beat_size     (wr_cur_size),
      .beat_burst    (wr_cur_burst),
      .beat_word     (wr_cur_word),
      .beat_next_addr(wr_next_addr),
      .beat_next_same(wr_next_same),
      .beat_lanes    (wr_lanes)
  );

  // w framing, beats past the burst's length dropped until wlast
  wire ef_full;
  wire wr_start_ok = wr_busy_q || !bt_full;

  assign s_axi_wready = wr_run_q && (wr_drain_q || (wr_cur_valid && wr_start_ok && !ef_full));

  wire wr_take = s_axi_wvalid && s_axi_wready;
  wire wr_beat = wr_take && !wr_drain_q;
  wire wr_drop = wr_take && wr_drain_q;
  wire wr_start = wr_beat && !wr_busy_q;
  wire wr_end = wr_len_last || s_axi_wlast;
  wire wr_frame_err = s_axi_wlast != wr_len_last;

  assign aw_pop = wr_start;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_busy_q     <= 1'b0;
      wr_drain_q    <= 1'b0;
      wr_kind_q     <= RESP_OKAY;
      wr_addr_q     <= {SEQ_AW{1'b0}};
      wr_left_q     <= 8'd0;
      wr_wrap_len_q <= 4'd0;
      wr_size_q     <= 3'd0;
      wr_burst_q    <= BURST_FIXED;
      wr_entry_q    <= {BTRK_W{1'b0}};
    end else begin
      if (wr_beat) begin
        wr_busy_q     <= !wr_end;
        wr_drain_q    <= wr_len_last && !s_axi_wlast;
        wr_kind_q     <= wr_cur_kind;
        wr_addr_q     <= wr_next_addr;
        wr_left_q     <= wr_cur_left - 8'd1;
        wr_wrap_len_q <= wr_cur_wrap_len;
        wr_size_q     <= wr_cur_size;
        wr_burst_q    <= wr_cur_burst;
        wr_entry_q    <= wr_cur_entry;
      end else if (wr_drop && s_axi_wlast) begin
        wr_drain_q <= 1'b0;
      end
    end
  end

  // same-word merge of consecutive beats, inactive lanes masked
  reg [DATA_W-1:0] wm_data_q;
  reg [STRB_W-1:0] wm_strb_q;
  reg [DATA_W-1:0] wm_merge_data;

  wire [STRB_W-1:0] wm_beat_strb = s_axi_wstrb & wr_lanes;
  wire [STRB_W-1:0] wm_merge_strb = wm_strb_q | wm_beat_strb;
  wire wm_beat = wr_beat && wr_cur_access;
  wire wm_emit = wm_beat && (wr_end || !wr_next_same);

  integer byte_idx;

  // bytes without a strobe leave as zero, so a partial word carries no stale data
  always @(*) begin
    for (byte_idx = 0; byte_idx < STRB_W; byte_idx = byte_idx + 1) begin
      if (wm_beat_strb[byte_idx]) begin
        wm_merge_data[byte_idx*8+:8] = s_axi_wdata[byte_idx*8+:8];
      end else if (wm_strb_q[byte_idx]) begin
        wm_merge_data[byte_idx*8+:8] = wm_data_q[byte_idx*8+:8];
      end else begin
        wm_merge_data[byte_idx*8+:8] = 8'h00;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wm_strb_q <= {STRB_W{1'b0}};
    end else if (wm_beat) begin
      wm_strb_q <= wm_emit ? {STRB_W{1'b0}} : wm_merge_strb;
    end
  end

  always @(posedge clk) begin
    if (wm_beat) begin
      wm_data_q <= wm_merge_data;
    end
  end

  // encoder stage, words without a strobe dropped
  wire ef_push = wm_emit && (wm_merge_strb != {STRB_W{1'b0}});
  wire ef_empty;
  wire ef_pop;
  wire [EF_W-1:0] ef_head;
  wire [$clog2(EF_DEPTH+1)-1:0] ef_count;

  sk_fifo #(
      .WIDTH(EF_W),
      .DEPTH(EF_DEPTH)
  ) u_enc_stage (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_push     (ef_push),
      .fifo_push_data({wr_cur_entry, wr_cur_word, wm_merge_strb, wm_merge_data}),
      .fifo_full     (ef_full),
      .fifo_pop      (ef_pop),
      .fifo_pop_data (ef_head),
      .fifo_empty    (ef_empty),
      .fifo_count    (ef_count)
  );

  wire [DATA_W-1:0] ef_data = ef_head[EF_DATA_LSB+:DATA_W];
  wire [STRB_W-1:0] ef_strb = ef_head[EF_STRB_LSB+:STRB_W];
  wire [WORD_W-1:0] ef_word = ef_head[EF_WORD_LSB+:WORD_W];
  wire [BTRK_W-1:0] ef_entry = ef_head[EF_ENTRY_LSB+:BTRK_W];
  wire ef_full_word = &ef_strb;
  wire [STORED_W-1:0] ef_code;
  reg [WR_PAY_W-1:0] ef_payload;

  sk_bch_enc #(
      .GF_M  (GF_M),
      .ECC_T (ECC_T),
      .DATA_W(DATA_W),
      .FOLD_W(FOLD_W)
  ) u_enc (
      .enc_data  (ef_data),
      .enc_fold  (sk_fold_of(ef_word)),
      .enc_poison(1'b0),
      .enc_code  (ef_code)
  );

  always @(*) begin
    ef_payload = {WR_PAY_W{1'b0}};
    if (ef_full_word) begin
      ef_payload[STORED_W-1:0] = ef_code;
    end else begin
      ef_payload[DATA_W+STRB_W-1:0] = {ef_strb, ef_data};
    end
  end

  // write window
  wire ef_win_ready;

  assign ef_pop = !ef_empty && ef_win_ready;

  // banks of the words in the encoder stage, a shadow of its two entries
  reg [BANKS-1:0] eb_head_q;
  reg [BANKS-1:0] eb_next_q;
  reg eb_head_valid_q;
  reg eb_next_valid_q;
  reg [BANKS-1:0] eb_push_boh;

  always @(*) begin
    eb_push_boh = {BANKS{1'b0}};
    eb_push_boh[sk_bank_of(wr_cur_word)] = 1'b1;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eb_head_q       <= {BANKS{1'b0}};
      eb_next_q       <= {BANKS{1'b0}};
      eb_head_valid_q <= 1'b0;
      eb_next_valid_q <= 1'b0;
    end else begin
      case ({
        ef_push, ef_pop
      })
        2'b01: begin
          eb_head_q       <= eb_next_q;
          eb_head_valid_q <= eb_next_valid_q;
          eb_next_valid_q <= 1'b0;
        end
        2'b10: begin
          if (eb_head_valid_q) begin
            eb_next_q       <= eb_push_boh;
            eb_next_valid_q <= 1'b1;
          end else begin
            eb_head_q       <= eb_push_boh;
            eb_head_valid_q <= 1'b1;
          end
        end
        2'b11: begin
          eb_head_q       <= eb_next_valid_q ? eb_next_q : eb_push_boh;
          eb_head_valid_q <= 1'b1;
          eb_next_q       <= eb_push_boh;
          eb_next_valid_q <= eb_next_valid_q;
        end
        default: ;
      endcase
    end
  end

  wire [BANKS-1:0] wr_seq_banks;

  assign wr_queued = wr_seq_banks | (eb_head_q & {BANKS{eb_head_valid_q}}) |
      (eb_next_q & {BANKS{eb_next_valid_q}});

  // banks of the bursts not yet sequenced
  sk_axi_banks #(
      .DATA_W(DATA_W),
      .ECC_T (ECC_T),
      .GF_M  (GF_M),
      .BANKS (BANKS),
      .ROWS  (ROWS),
      .PORTS (PORTS),
      .ID_W  (ID_W),
      .ADDR_W(ADDR_W)
  ) u_banks (
      .clk     (clk),
      .rst_n   (rst_n),
      .bq_push (aw_push),
      .bq_addr (s_axi_awaddr[SEQ_AW-1:0]),
      .bq_len  (s_axi_awlen),
      .bq_size (s_axi_awsize),
      .bq_burst(s_axi_awburst),
      .bq_kind (aw_kind),
      .bq_pop  (wr_beat && wr_end),
      .bq_banks(wr_seq_banks)
  );

  sk_xbar_win #(
      .DATA_W(DATA_W),
      .ECC_T (ECC_T),
      .GF_M  (GF_M),
      .BANKS (BANKS),
      .ROWS  (ROWS),
      .PORTS (PORTS),
      .ID_W  (ID_W),
      .ADDR_W(ADDR_W),
      .PAY_W (WR_PAY_W)
  ) u_win (
      .clk             (clk),
      .rst_n           (rst_n),
      .win_push_valid  (!ef_empty),
      .win_push_ready  (ef_win_ready),
      .win_push_word   (ef_word),
      .win_push_we     (ef_full_word),
      .win_push_partial(!ef_full_word),
      .win_push_payload(ef_payload),
      .win_push_tag    ({{(TAG_W - BTRK_W) {1'b0}}, ef_entry}),
      .lock_valid      (lock_valid),
      .lock_word       (lock_word),
      .bank_run        (bank_run),
      .win_req         (wr_req),
      .win_head        (wr_head),
      .win_gnt         (wr_gnt),
      .win_acc_valid   (wr_acc_valid),
      .win_acc_bank    (wr_acc_bank),
      .win_acc_we      (wr_acc_we),
      .win_acc_row     (wr_acc_row),
      .win_acc_code    (wr_acc_code),
      .win_acc_tag     (wr_acc_tag),
      .win_rmw_valid   (rmw_valid),
      .win_rmw_ready   (rmw_ready),
      .win_rmw_word    (rmw_word),
      .win_rmw_bank    (rmw_bank),
      .win_rmw_data    (rmw_data),
      .win_rmw_strb    (rmw_strb),
      .win_rmw_tag     (rmw_tag),
      .win_pend        (wr_pend),
      .win_lock_wait   (wr_lock_wait)
  );

  // b tracker, one entry per burst in aw order counting words not yet visible
  reg [BTRK_W-1:0] bt_head_q;
  reg b_valid_q;
  reg [ID_W-1:0] b_id_q;
  reg [1:0] b_resp_q;

  wire [BTRK_N-1:0] bt_valid;
  wire [BTRK_N-1:0] bt_ready;
  wire [BTRK_N*ID_W-1:0] bt_id;
  wire [BTRK_N*2-1:0] bt_resp;
  wire bt_head_ready = bt_ready[bt_head_q];
  wire bt_retire = bt_head_ready && (!b_valid_q || s_axi_bready);
  wire bt_full_acc = wr_acc_valid && wr_acc_we;

  assign bt_full = bt_valid[bt_tail_q];

  genvar entry;
  generate
    for (entry = 0; entry < BTRK_N; entry = entry + 1) begin : g_bt
      localparam [BTRK_W-1:0] ENTRY_IDX = entry;

      reg bt_valid_q;
      reg bt_last_q;
      reg bt_slverr_q;
      reg bt_decerr_q;
      reg [ID_W-1:0] bt_id_q;
      reg [BT_CNT_W-1:0] bt_cnt_q;

      wire bt_alloc = wr_start && (bt_tail_q == ENTRY_IDX);
      wire bt_cur = wr_beat && (wr_cur_entry == ENTRY_IDX);
      wire bt_drop_last = wr_drop && s_axi_wlast && (wr_entry_q == ENTRY_IDX);
      wire bt_inc = ef_push && (wr_cur_entry == ENTRY_IDX);
      wire bt_dec_acc = bt_full_acc && (wr_acc_tag[BTRK_W-1:0] == ENTRY_IDX);
      wire bt_dec_done = rmw_done_valid && (rmw_done_tag[BTRK_W-1:0] == ENTRY_IDX);
      wire bt_free = bt_retire && (bt_head_q == ENTRY_IDX);
      reg [BT_CNT_W-1:0] bt_cnt_keep;
      reg [BT_CNT_W-1:0] bt_cnt_inc;

      // the late word push only picks between two precomputed counts
      wire [BT_CNT_W-1:0] bt_cnt_up = bt_cnt_q + BT_CNT_ONE;
      wire [BT_CNT_W-1:0] bt_cnt_down = bt_cnt_q - BT_CNT_ONE;
      wire [BT_CNT_W-1:0] bt_cnt_down2 = bt_cnt_q - BT_CNT_TWO;
      wire [BT_CNT_W-1:0] bt_cnt_d = bt_inc ? bt_cnt_inc : bt_cnt_keep;

      always @(*) begin
        case ({
          bt_dec_acc, bt_dec_done
        })
          2'b00: begin
            bt_cnt_keep = bt_cnt_q;
            bt_cnt_inc  = bt_cnt_up;
          end
          2'b11: begin
            bt_cnt_keep = bt_cnt_down2;
            bt_cnt_inc  = bt_cnt_down;
          end
          default: begin
            bt_cnt_keep = bt_cnt_down;
            bt_cnt_inc  = bt_cnt_q;
          end
        endcase
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          bt_valid_q  <= 1'b0;
          bt_last_q   <= 1'b0;
          bt_slverr_q <= 1'b0;
          bt_decerr_q <= 1'b0;
          bt_id_q     <= {ID_W{1'b0}};
          bt_cnt_q    <= {BT_CNT_W{1'b0}};
        end else begin
          bt_cnt_q <= bt_cnt_d;
          if (bt_alloc) begin
            bt_valid_q  <= 1'b1;
            bt_last_q   <= s_axi_wlast;
            bt_slverr_q <= (wr_cur_kind == RESP_SLVERR) || wr_frame_err;
            bt_decerr_q <= wr_cur_kind == RESP_DECERR;
            bt_id_q     <= aw_head[AQ_ID_LSB+:ID_W];
          end else begin
            if (bt_free) begin
              bt_valid_q <= 1'b0;
            end
            if ((bt_cur && s_axi_wlast) || bt_drop_last) begin
              bt_last_q <= 1'b1;
            end
            if ((bt_cur && wr_frame_err) || (bt_dec_done && rmw_done_err)) begin
              bt_slverr_q <= 1'b1;
            end
          end
        end
      end

      assign bt_valid[entry] = bt_valid_q;
      assign bt_ready[entry] = bt_valid_q && bt_last_q && (bt_cnt_q == {BT_CNT_W{1'b0}});
      assign bt_id[entry*ID_W+:ID_W] = bt_id_q;
      assign bt_resp[entry*2+:2] = bt_decerr_q ? RESP_DECERR : (bt_slverr_q ? RESP_SLVERR : RESP_OKAY);
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bt_tail_q <= {BTRK_W{1'b0}};
      bt_head_q <= {BTRK_W{1'b0}};
    end else begin
      if (wr_start) begin
        bt_tail_q <= bt_tail_q + 1'b1;
      end
      if (bt_retire) begin
        bt_head_q <= bt_head_q + 1'b1;
      end
    end
  end

  // b channel register
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_valid_q <= 1'b0;
      b_id_q    <= {ID_W{1'b0}};
      b_resp_q  <= RESP_OKAY;
    end else if (bt_retire) begin
      b_valid_q <= 1'b1;
      b_id_q    <= bt_id[bt_head_q*ID_W+:ID_W];
      b_resp_q  <= bt_resp[bt_head_q*2+:2];
    end else if (s_axi_bready) begin
      b_valid_q <= 1'b0;
    end
  end

  assign s_axi_bvalid = b_valid_q;
  assign s_axi_bid = b_id_q;
  assign s_axi_bresp = b_resp_q;

  /* verilator lint_off UNUSEDSIGNAL */
  // exclusives are plain writes, counts are for the bound checker, tags hold the entry in low bits
  wire wr_unused = s_axi_awlock ^ (^aw_count) ^ (^ef_count) ^ (^wr_acc_tag) ^ (^rmw_done_tag);
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
