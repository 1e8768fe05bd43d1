module sk_axi_rd #(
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
    rd_req,
    rd_head,
    rd_gnt,
    rd_acc_valid,
    rd_acc_bank,
    rd_acc_we,
    rd_acc_row,
    rd_acc_code,
    rd_acc_tag,
    rd_pend,
    rd_queued,
    rd_lock_wait,
    lock_valid,
    lock_word,
    bank_run,
    axi_hold
);

  `include "sk_params.vh"

  localparam PAGE_W = 12;
  localparam CUBE_AW = WORD_W + BYTE_OFF_W;
  localparam SEQ_AW = (CUBE_AW > PAGE_W) ? CUBE_AW : PAGE_W;

  // ar queue entry fields
  localparam AQ_BURST_LSB = 0;
  localparam AQ_SIZE_LSB = AQ_BURST_LSB + 2;
  localparam AQ_LEN_LSB = AQ_SIZE_LSB + 3;
  localparam AQ_ADDR_LSB = AQ_LEN_LSB + 8;
  localparam AQ_ID_LSB = AQ_ADDR_LSB + SEQ_AW;
  localparam AQ_KIND_LSB = AQ_ID_LSB + ID_W;
  localparam AQ_W = AQ_KIND_LSB + 2;

  input clk;
  input rst_n;

  // axi read address
  input s_axi_arvalid;
  output s_axi_arready;
  input [ID_W-1:0] s_axi_arid;
  input [ADDR_W-1:0] s_axi_araddr;
  input [7:0] s_axi_arlen;
  input [2:0] s_axi_arsize;
  input [1:0] s_axi_arburst;
  input s_axi_arlock;

  // reorder slot allocation
  output rob_alloc_valid;
  input rob_alloc_ready;
  input [ROB_W-1:0] rob_alloc_slot;
  output [ID_W-1:0] rob_alloc_id;
  output rob_alloc_last;
  output rob_alloc_done;
  output [1:0] rob_alloc_resp;

  // crossbar requester
  output [BANKS-1:0] rd_req;
  output [BANKS-1:0] rd_head;
  input [BANKS-1:0] rd_gnt;
  output rd_acc_valid;
  output [BANK_W-1:0] rd_acc_bank;
  output rd_acc_we;
  output [ROW_W-1:0] rd_acc_row;
  output [STORED_W-1:0] rd_acc_code;
  output [TAG_W-1:0] rd_acc_tag;
  output [BANKS-1:0] rd_pend;
  output [BANKS-1:0] rd_queued;
  output [HAZ_N-1:0] rd_lock_wait;

  // lock broadcast and bank state
  input [HAZ_N-1:0] lock_valid;
  input [HAZ_N*WORD_W-1:0] lock_word;
  input [BANKS-1:0] bank_run;
  input axi_hold;

  // ready only once out of reset
  reg rd_run_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_run_q <= 1'b0;
    end else begin
      rd_run_q <= 1'b1;
    end
  end

  // burst check and ar queue
  wire [1:0] ar_kind;
  wire ar_full;
  wire ar_empty;
  wire ar_pop;
  wire [AQ_W-1:0] ar_head;
  wire [$clog2(AQ_DEPTH+1)-1:0] ar_count;
  wire ar_push = s_axi_arvalid && s_axi_arready;

  assign s_axi_arready = rd_run_q && !ar_full && !axi_hold;

  sk_fifo #(
      .WIDTH(AQ_W),
      .DEPTH(AQ_DEPTH)
  ) u_arq (
      .clk(clk),
      .rst_n(rst_n),
      .fifo_push(ar_push),
      .fifo_push_data({
        ar_kind, s_axi_arid, s_axi_araddr[SEQ_AW-1:0], s_axi_arlen, s_axi_arsize, s_axi_arburst
      }),
      .fifo_full(ar_full),
      .fifo_pop(ar_pop),
      .fifo_pop_data(ar_head),
      .fifo_empty(ar_empty),
      .fifo_count(ar_count)
  );

  // the queue head starts a burst directly, so beat 0 leaves in the cycle after the handshake
  reg rd_busy_q;
  reg [1:0] rd_kind_q;
  reg [ID_W-1:0] rd_id_q;
  reg [SEQ_AW-1:0] rd_addr_q;
  reg [7:0] rd_left_q;
  reg [3:0] rd_wrap_len_q;
  reg [2:0] rd_size_q;
  reg [1:0] rd_burst_q;

  wire rd_cur_valid = rd_busy_q || !ar_empty;
  wire [1:0] rd_cur_kind = rd_busy_q ? rd_kind_q : ar_head[AQ_KIND_LSB+:2];
  wire [ID_W-1:0] rd_cur_id = rd_busy_q ? rd_id_q : ar_head[AQ_ID_LSB+:ID_W];
  wire [SEQ_AW-1:0] rd_cur_addr = rd_busy_q ? rd_addr_q : ar_head[AQ_ADDR_LSB+:SEQ_AW];
  wire [7:0] rd_cur_left = rd_busy_q ? rd_left_q : ar_head[AQ_LEN_LSB+:8];
  wire [3:0] rd_cur_wrap_len = rd_busy_q ? rd_wrap_len_q : ar_head[AQ_LEN_LSB+:4];
  wire [2:0] rd_cur_size = rd_busy_q ? rd_size_q : ar_head[AQ_SIZE_LSB+:3];
  wire [1:0] rd_cur_burst = rd_busy_q ? rd_burst_q : ar_head[AQ_BURST_LSB+:2];
  wire rd_cur_last = rd_cur_left == 8'd0;
  wire rd_cur_access = rd_cur_kind == RESP_OKAY;

  wire [WORD_W-1:0] rd_cur_word;
  wire [SEQ_AW-1:0] rd_next_addr;
  /* verilator lint_off UNUSEDSIGNAL */
  // reads return the whole word, so lanes and merging do not apply
  wire rd_next_same;
  wire [STRB_W-1:0] rd_lanes;
  /* verilator lint_on UNUSEDSIGNAL */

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
      .chk_addr      (s_axi_araddr),
      .chk_len       (s_axi_arlen),
      .chk_size      (s_axi_arsize),
      .chk_burst     (s_axi_arburst),
      .chk_kind      (ar_kind),
      .beat_addr     (rd_cur_addr),
      .beat_wrap_len (rd_cur_wrap_len),
      .beat_size     (rd_cur_size),
      .beat_burst    (rd_cur_burst),
      .beat_word     (rd_cur_word),
      .beat_next_addr(rd_next_addr),
      .beat_next_same(rd_next_same),
      .beat_lanes    (rd_lanes)
  );

  // one beat a cycle takes a reorder slot, and a window entry when the burst has bank access
  wire rd_win_ready;
  wire rd_fire = rd_cur_valid && rob_alloc_ready && (!rd_cur_access || rd_win_ready);
  wire rd_win_push = rd_cur_valid && rd_cur_access && rob_alloc_ready;

  assign rob_alloc_valid = rd_cur_valid && (!rd_cur_access || rd_win_ready);
  assign rob_alloc_id = rd_cur_id;
  assign rob_alloc_last = rd_cur_last;
  assign rob_alloc_done = !rd_cur_access;
  assign rob_alloc_resp = rd_cur_kind;
  assign ar_pop = rd_fire && !rd_busy_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_busy_q     <= 1'b0;
      rd_kind_q     <= RESP_OKAY;
      rd_left_q     <= 8'd0;
      rd_id_q       <= {ID_W{1'b0}};
      rd_addr_q     <= {SEQ_AW{1'b0}};
      rd_wrap_len_q <= 4'd0;
      rd_size_q     <= 3'd0;
      rd_burst_q    <= BURST_FIXED;
    end else if (rd_fire) begin
      rd_busy_q     <= !rd_cur_last;
      rd_kind_q     <= rd_cur_kind;
      rd_left_q     <= rd_cur_left - 8'd1;
      rd_id_q       <= rd_cur_id;
      rd_addr_q     <= rd_next_addr;
      rd_wrap_len_q <= rd_cur_wrap_len;
      rd_size_q     <= rd_cur_size;
      rd_burst_q    <= rd_cur_burst;
    end
  end

  // banks of the bursts not yet sequenced, for qactive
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
      .bq_push (ar_push),
      .bq_addr (s_axi_araddr[SEQ_AW-1:0]),
      .bq_len  (s_axi_arlen),
      .bq_size (s_axi_arsize),
      .bq_burst(s_axi_arburst),
      .bq_kind (ar_kind),
      .bq_pop  (rd_fire && rd_cur_last),
      .bq_banks(rd_queued)
  );

  // read window
  /* verilator lint_off UNUSEDSIGNAL */
  // the read window never holds partial entries
  wire rd_rmw_valid;
  wire [WORD_W-1:0] rd_rmw_word;
  wire [BANK_W-1:0] rd_rmw_bank;
  wire [DATA_W-1:0] rd_rmw_data;
  wire [STRB_W-1:0] rd_rmw_strb;
  wire [TAG_W-1:0] rd_rmw_tag;
  /* verilator lint_on UNUSEDSIGNAL */

  sk_xbar_win #(
      .DATA_W(DATA_W),
      .ECC_T (ECC_T),
      .GF_M  (GF_M),
      .BANKS (BANKS),
      .ROWS  (ROWS),
      .PORTS (PORTS),
      .ID_W  (ID_W),
      .ADDR_W(ADDR_W),
      // reads carry no payload, so one tied-off bit stands in for the codeword
      .PAY_W (1)
  ) u_win (
      .clk             (clk),
      .rst_n           (rst_n),
      .win_push_valid  (rd_win_push),
      .win_push_ready  (rd_win_ready),
      .win_push_word   (rd_cur_word),
      .win_push_we     (1'b0),
      .win_push_partial(1'b0),
      .win_push_payload(1'b0),
      .win_push_tag    ({{(TAG_W - ROB_W) {1'b0}}, rob_alloc_slot}),
      .lock_valid      (lock_valid),
      .lock_word       (lock_word),
      .bank_run        (bank_run),
      .win_req         (rd_req),
      .win_head        (rd_head),
      .win_gnt         (rd_gnt),
      .win_acc_valid   (rd_acc_valid),
      .win_acc_bank    (rd_acc_bank),
      .win_acc_we      (rd_acc_we),
      .win_acc_row     (rd_acc_row),
      .win_acc_code    (rd_acc_code),
      .win_acc_tag     (rd_acc_tag),
      .win_rmw_valid   (rd_rmw_valid),
      .win_rmw_ready   (1'b0),
      .win_rmw_word    (rd_rmw_word),
      .win_rmw_bank    (rd_rmw_bank),
      .win_rmw_data    (rd_rmw_data),
      .win_rmw_strb    (rd_rmw_strb),
      .win_rmw_tag     (rd_rmw_tag),
      .win_pend        (rd_pend),
      .win_lock_wait   (rd_lock_wait)
  );

  /* verilator lint_off UNUSEDSIGNAL */
  // exclusives are plain reads, and the count is for the bound checker
  wire rd_unused = s_axi_arlock ^ (^ar_count);
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
