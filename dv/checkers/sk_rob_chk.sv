module sk_rob_chk #(
    parameter DATA_W = 256,
    parameter ECC_T  = 2,
    parameter GF_M   = 9,
    parameter BANKS  = 16,
    parameter ROWS   = 33554432 / (BANKS * DATA_W),
    parameter PORTS  = 4,
    parameter ID_W   = 6,
    /* verilator lint_off UNUSEDPARAM */
    // top parameter set, kept on every module
    parameter ADDR_W = 32
    /* verilator lint_on UNUSEDPARAM */
) (
    clk,
    rst_n,
    rob_alloc_valid,
    rob_alloc_ready,
    rob_alloc_slot,
    rob_alloc_id,
    rob_alloc_last,
    rob_alloc_done,
    rob_alloc_resp,
    rob_fast_valid,
    rob_fast_slot,
    rob_fast_data,
    rob_fast_fault,
    rob_full_valid,
    rob_full_slot,
    rob_full_data,
    rob_full_status,
    s_axi_rvalid,
    s_axi_rready,
    s_axi_rid,
    s_axi_rdata,
    s_axi_rresp,
    s_axi_rlast,
    s_axi_rpoison,
    rob_count_q,
    rob_head_q,
    rob_rdy_q,
    rob_zero_q,
    rob_head_rdy_q,
    rob_head_zero_q,
    rob_next_rdy_q,
    rob_next_zero_q,
    rob_rd_pend_q,
    rob_held_q,
    rob_rd_issue,
    rob_rd_slot,
    rob_wr_en,
    rob_wr_slot,
    rob_advance,
    rob_ld_fast,
    rob_ld_full,
    rob_ld_rf,
    rob_par_err,
    rob_skid_push,
    rob_skid_pop,
    skid_count
);

  `include "sk_params.vh"

  localparam SKID_CNT_W = $clog2(DEC_LAT + 1);

  input logic clk;
  input logic rst_n;
  input logic rob_alloc_valid;
  input logic rob_alloc_ready;
  input logic [ROB_W-1:0] rob_alloc_slot;
  input logic [ID_W-1:0] rob_alloc_id;
  input logic rob_alloc_last;
  input logic rob_alloc_done;
  input logic [1:0] rob_alloc_resp;
  input logic rob_fast_valid;
  input logic [ROB_W-1:0] rob_fast_slot;
  input logic [DATA_W-1:0] rob_fast_data;
  input logic rob_fast_fault;
  input logic rob_full_valid;
  input logic [ROB_W-1:0] rob_full_slot;
  input logic [DATA_W-1:0] rob_full_data;
  input logic [2:0] rob_full_status;
  input logic s_axi_rvalid;
  input logic s_axi_rready;
  input logic [ID_W-1:0] s_axi_rid;
  input logic [DATA_W-1:0] s_axi_rdata;
  input logic [1:0] s_axi_rresp;
  input logic s_axi_rlast;
  input logic s_axi_rpoison;

  // internal state
  input logic [ROB_W:0] rob_count_q;
  input logic [ROB_W-1:0] rob_head_q;
  input logic [ROB_N-1:0] rob_rdy_q;
  input logic [ROB_N-1:0] rob_zero_q;
  input logic rob_head_rdy_q;
  input logic rob_head_zero_q;
  input logic rob_next_rdy_q;
  input logic rob_next_zero_q;
  input logic rob_rd_pend_q;
  input logic rob_held_q;
  input logic rob_rd_issue;
  input logic [ROB_W-1:0] rob_rd_slot;
  input logic rob_wr_en;
  input logic [ROB_W-1:0] rob_wr_slot;
  input logic rob_advance;
  input logic rob_ld_fast;
  input logic rob_ld_full;
  input logic rob_ld_rf;
  input logic rob_par_err;
  input logic rob_skid_push;
  input logic rob_skid_pop;
  input logic [SKID_CNT_W-1:0] skid_count;


  localparam SEQ_N = 2 * ROB_N;
  localparam SEQ_W = ROB_W + 1;

  // expected beats, kept by allocation sequence so that a slot may be reused while its last
  // beat still waits in the r register
  logic [ID_W-1:0] chk_id[SEQ_N];
  logic chk_last[SEQ_N];
  logic chk_done[SEQ_N];
  logic [1:0] chk_resp[SEQ_N];
  logic chk_bad[SEQ_N];
  logic [DATA_W-1:0] chk_data[SEQ_N];
  logic [SEQ_W-1:0] chk_seq_of_slot[ROB_N];
  logic [ROB_N-1:0] chk_got_q;
  logic [ROB_N-1:0] chk_wait_q;
  logic [SEQ_W-1:0] chk_in_q;
  logic [SEQ_W-1:0] chk_out_q;
  logic [ROB_W-1:0] chk_rd_slot_q;

  wire chk_alloc_fire = rob_alloc_valid && rob_alloc_ready;
  wire chk_r_fire = s_axi_rvalid && s_axi_rready;
  wire [SEQ_W-1:0] chk_fast_seq = chk_seq_of_slot[rob_fast_slot];
  wire [SEQ_W-1:0] chk_full_seq = chk_seq_of_slot[rob_full_slot];
  wire [ROB_W-1:0] chk_fast_off = rob_fast_slot - rob_head_q;
  wire [ROB_W-1:0] chk_full_off = rob_full_slot - rob_head_q;
  wire [ROB_W-1:0] chk_head_next = rob_head_q + 1'b1;
  wire chk_full_bad = !(rob_full_status == DEC_CLEAN || rob_full_status == DEC_CORR);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_in_q  <= '0;
      chk_out_q <= '0;
      chk_got_q <= '0;
      chk_wait_q <= '0;
    end else begin
      if (rob_fast_valid) chk_wait_q[rob_fast_slot] <= 1'b0;
      if (rob_full_valid) chk_wait_q[rob_full_slot] <= 1'b0;
      if (chk_alloc_fire) chk_wait_q[rob_alloc_slot] <= !rob_alloc_done;
      if (chk_alloc_fire) begin
        chk_in_q <= chk_in_q + 1'b1;
        chk_seq_of_slot[rob_alloc_slot] <= chk_in_q;
        chk_id[chk_in_q] <= rob_alloc_id;
        chk_last[chk_in_q] <= rob_alloc_last;
        chk_done[chk_in_q] <= rob_alloc_done;
        chk_resp[chk_in_q] <= rob_alloc_resp;
        chk_bad[chk_in_q] <= 1'b0;
        chk_data[chk_in_q] <= '0;
        chk_got_q[rob_alloc_slot] <= rob_alloc_done;
      end
      if (rob_fast_valid) begin
        chk_got_q[rob_fast_slot] <= 1'b1;
        chk_resp[chk_fast_seq] <= rob_fast_fault ? RESP_SLVERR : RESP_OKAY;
        chk_bad[chk_fast_seq] <= rob_fast_fault;
        chk_data[chk_fast_seq] <= rob_fast_data;
      end
      if (rob_full_valid) begin
        chk_got_q[rob_full_slot] <= 1'b1;
        chk_resp[chk_full_seq] <= chk_full_bad ? RESP_SLVERR : RESP_OKAY;
        chk_bad[chk_full_seq] <= chk_full_bad;
        chk_data[chk_full_seq] <= rob_full_data;
      end
      if (chk_r_fire) begin
        chk_out_q <= chk_out_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rob_rd_issue) begin
      chk_rd_slot_q <= rob_rd_slot;
    end
  end

  // r channel
  a_rvalid_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_axi_rvalid);
  a_r_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axi_rvalid && !s_axi_rready |=> s_axi_rvalid && $stable(
      {s_axi_rid, s_axi_rdata, s_axi_rresp, s_axi_rlast, s_axi_rpoison}
  ));
  a_r_known :
  assert property (@(posedge clk) disable iff (!rst_n) s_axi_rvalid |-> !$isunknown(
      {s_axi_rid, s_axi_rresp, s_axi_rlast, s_axi_rpoison}
  ));
  a_r_idle_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      !s_axi_rvalid |-> s_axi_rresp == RESP_OKAY && !s_axi_rlast && !s_axi_rpoison);

  // beats leave in allocation order with their own id, last, response and data
  a_r_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_r_fire |-> chk_out_q != chk_in_q && s_axi_rid == chk_id[chk_out_q] &&
      s_axi_rlast == chk_last[chk_out_q]);
  a_r_done_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_r_fire && chk_done[chk_out_q] |->
      s_axi_rresp == chk_resp[chk_out_q] && !s_axi_rpoison && s_axi_rdata == '0);
  a_r_bad_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_r_fire && !chk_done[chk_out_q] && chk_bad[chk_out_q] |->
      s_axi_rresp == RESP_SLVERR && s_axi_rpoison);
  // a good beat is either delivered whole or flagged by a buffer parity error
  a_r_good_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_r_fire && !chk_done[chk_out_q] && !chk_bad[chk_out_q] |->
      (s_axi_rresp == RESP_OKAY && !s_axi_rpoison && s_axi_rdata == chk_data[chk_out_q]) ||
      (s_axi_rresp == RESP_SLVERR && s_axi_rpoison));

  // allocation
  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) rob_count_q <= ROB_N);
  a_alloc_ready_full :
  assert property (@(posedge clk) disable iff (!rst_n) rob_alloc_ready |-> rob_count_q < ROB_N);
  a_alloc_ready_open :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && rob_count_q < ROB_N |-> rob_alloc_ready);
  a_alloc_ready_reset :
  assert property (@(posedge clk) !rst_n |-> !rob_alloc_ready);
  a_alloc_free_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_alloc_fire |-> !rob_rdy_q[rob_alloc_slot]);
  a_alloc_not_waiting :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_alloc_fire |-> !chk_wait_q[rob_alloc_slot]);

  // lane discipline: one word enters a lane a cycle, so a fast beat and a full beat never come
  // from the same lane input cycle
  a_lane_one_word :
  assert property (@(posedge clk) disable iff (!rst_n)
      rob_fast_valid |-> ##(DEC_LAT-1) !rob_full_valid);
  a_fast_slot_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      rob_fast_valid |-> {1'b0, chk_fast_off} < rob_count_q && !chk_got_q[rob_fast_slot]);
  a_full_slot_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      rob_full_valid |-> {1'b0, chk_full_off} < rob_count_q && !chk_got_q[rob_full_slot]);
  a_lane_distinct :
  assert property (@(posedge clk) disable iff (!rst_n)
      rob_fast_valid && rob_full_valid |-> rob_fast_slot != rob_full_slot);

  // skid: a full-path beat that blocks a fast one entered its lane DEC_LAT - 1 cycles before
  // the fast one and left the fast output empty then, so every push is matched by a write cycle
  // that an earlier word freed and the skid never holds more than DEC_LAT - 1 beats
  a_skid_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      rob_skid_push && !rob_skid_pop |-> skid_count < DEC_LAT);
  a_skid_bound :
  assert property (@(posedge clk) disable iff (!rst_n) skid_count <= DEC_LAT - 1);
  a_skid_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) rob_skid_pop |-> skid_count != 0);

  // buffer
  a_rf_no_collision :
  assert property (@(posedge clk) disable iff (!rst_n)
      rob_rd_issue && rob_wr_en |-> rob_rd_slot != rob_wr_slot);
  a_rf_write_open :
  assert property (@(posedge clk) disable iff (!rst_n) rob_wr_en |-> !rob_rdy_q[rob_wr_slot]);
  a_rf_pend_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      rob_rd_pend_q |-> chk_rd_slot_q == rob_head_q);
  a_rf_read_ready :
  assert property (@(posedge clk) disable iff (!rst_n) rob_rd_issue |-> rob_rdy_q[rob_rd_slot]);

  // registered flags of the head and the slot behind it
  a_head_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
      rob_head_rdy_q == rob_rdy_q[rob_head_q] && rob_head_zero_q == rob_zero_q[rob_head_q]);
  a_next_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
      rob_next_rdy_q == rob_rdy_q[chk_head_next] && rob_next_zero_q == rob_zero_q[chk_head_next]);

  // progress: a ready head reaches r within two cycles, and a streaming buffer has no bubble.
  // A beat that meets a stalled r register leaves the head at once into the slice's second
  // entry, so the head waits only while that entry is full, and r has a beat all that time.
  a_head_progress :
  assert property (@(posedge clk) disable iff (!rst_n)
      !s_axi_rvalid && rob_rdy_q[rob_head_q] && rob_count_q != 0 |-> ##[1:2] s_axi_rvalid);
  a_stream_no_bubble :
  assert property (@(posedge clk) disable iff (!rst_n)
      rob_advance && rob_rdy_q[chk_head_next] |=> rob_advance || rob_held_q);
  a_hold_stalled :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      rob_held_q
  ) |-> $past(
      s_axi_rvalid && !s_axi_rready
  ));
  a_hold_no_bubble :
  assert property (@(posedge clk) disable iff (!rst_n)
      rob_held_q |-> s_axi_rvalid ##1 s_axi_rvalid);
  a_hold_drains :
  assert property (@(posedge clk) disable iff (!rst_n) rob_held_q && s_axi_rready |=> !rob_held_q);

  a_stall_no_bubble :
  assert property (@(posedge clk) disable iff (!rst_n)
      (s_axi_rvalid && !s_axi_rready && rob_rdy_q[rob_head_q]) [* 2] ##1 chk_r_fire |=> s_axi_rvalid);

  c_skid_push :
  cover property (@(posedge clk) disable iff (!rst_n) rob_skid_push);
  c_skid_two :
  cover property (@(posedge clk) disable iff (!rst_n) skid_count >= 2);
  c_bypass_fast :
  cover property (@(posedge clk) disable iff (!rst_n) rob_ld_fast);
  c_fast_fault :
  cover property (@(posedge clk) disable iff (!rst_n) rob_fast_valid && rob_fast_fault);
  c_bypass_full :
  cover property (@(posedge clk) disable iff (!rst_n) rob_ld_full);
  c_hold_full :
  cover property (@(posedge clk) disable iff (!rst_n) rob_held_q);
  c_buffer_read :
  cover property (@(posedge clk) disable iff (!rst_n) rob_ld_rf);
  c_full_stop :
  cover property (@(posedge clk) disable iff (!rst_n) rob_alloc_valid && !rob_alloc_ready);
  c_parity_error :
  cover property (@(posedge clk) disable iff (!rst_n) rob_ld_rf && rob_par_err);

endmodule

bind sk_rob sk_rob_chk #(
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
    .s_axi_rpoison  (s_axi_rpoison),
    .rob_count_q    (rob_count_q),
    .rob_head_q     (rob_head_q),
    .rob_rdy_q      (rob_rdy_q),
    .rob_zero_q     (rob_zero_q),
    .rob_head_rdy_q (rob_head_rdy_q),
    .rob_head_zero_q(rob_head_zero_q),
    .rob_next_rdy_q (rob_next_rdy_q),
    .rob_next_zero_q(rob_next_zero_q),
    .rob_rd_pend_q  (rob_rd_pend_q),
    .rob_held_q     (rob_held_q),
    .rob_rd_issue   (rob_rd_issue),
    .rob_rd_slot    (rob_rd_slot),
    .rob_wr_en      (rob_wr_en),
    .rob_wr_slot    (rob_wr_slot),
    .rob_advance    (rob_advance),
    .rob_ld_fast    (rob_ld_fast),
    .rob_ld_full    (rob_ld_full),
    .rob_ld_rf      (rob_ld_rf),
    .rob_par_err    (rob_par_err),
    .rob_skid_push  (rob_skid_push),
    .rob_skid_pop   (rob_skid_pop),
    .skid_count     (u_skid.skid_count_q)
);
