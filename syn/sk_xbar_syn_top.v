module sk_xbar_syn_top #(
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
    push_valid,
    push_ready,
    push_word,
    push_we,
    push_partial,
    push_payload,
    push_tag,
    rmw_ready,
    rmw_valid,
    rmw_word,
    rmw_data,
    rmw_strb,
    rmw_tag,
    pend,
    lock_wait,
    lock_valid,
    lock_word,
    bank_run,
    eng_req,
    eng_gnt,
    eng_acc_valid,
    eng_acc_bank,
    eng_acc_we,
    eng_acc_row,
    eng_acc_code,
    eng_acc_tag,
    xb_weight,
    scrub_urgent,
    bk_in_valid,
    bk_in_we,
    bk_in_row,
    bk_in_code,
    bk_in_src,
    bk_in_tag,
    bk_out_valid,
    bk_out_src,
    bk_out_tag,
    bk_out_code,
    bk_out_row,
    ln_valid,
    ln_code,
    ln_fold,
    ln_tag,
    ln_chk_valid,
    ln_chk_code,
    ln_chk_fold
);

  `include "sk_params.vh"

  // port streams own windows, the rmw engine and scrubber drive requests directly
  localparam NWIN = 2 * PORTS;
  localparam NENG = 2;
  localparam WPAY_W = DATA_W + STRB_W;
  localparam WT_W = 4;

  input clk;
  input rst_n;

  input [NWIN-1:0] push_valid;
  output [NWIN-1:0] push_ready;
  input [NWIN*WORD_W-1:0] push_word;
  input [NWIN-1:0] push_we;
  input [NWIN-1:0] push_partial;
  input [PORTS*WPAY_W-1:0] push_payload;
  input [NWIN*TAG_W-1:0] push_tag;
  input [PORTS-1:0] rmw_ready;
  output [PORTS-1:0] rmw_valid;
  output [PORTS*WORD_W-1:0] rmw_word;
  output [PORTS*DATA_W-1:0] rmw_data;
  output [PORTS*STRB_W-1:0] rmw_strb;
  output [PORTS*TAG_W-1:0] rmw_tag;
  output [NWIN*BANKS-1:0] pend;
  output [NWIN*HAZ_N-1:0] lock_wait;

  input [HAZ_N-1:0] lock_valid;
  input [HAZ_N*WORD_W-1:0] lock_word;
  input [BANKS-1:0] bank_run;

  input [NENG*BANKS-1:0] eng_req;
  output [NENG*BANKS-1:0] eng_gnt;
  input [NENG-1:0] eng_acc_valid;
  input [NENG*BANK_W-1:0] eng_acc_bank;
  input [NENG-1:0] eng_acc_we;
  input [NENG*ROW_W-1:0] eng_acc_row;
  input [NENG*STORED_W-1:0] eng_acc_code;
  input [NENG*TAG_W-1:0] eng_acc_tag;
  input [NREQ*WT_W-1:0] xb_weight;
  input scrub_urgent;

  output [BANKS-1:0] bk_in_valid;
  output [BANKS-1:0] bk_in_we;
  output [BANKS*ROW_W-1:0] bk_in_row;
  output [BANKS*STORED_W-1:0] bk_in_code;
  output [BANKS*REQ_W-1:0] bk_in_src;
  output [BANKS*TAG_W-1:0] bk_in_tag;
  input [BANKS-1:0] bk_out_valid;
  input [BANKS*REQ_W-1:0] bk_out_src;
  input [BANKS*TAG_W-1:0] bk_out_tag;
  input [BANKS*STORED_W-1:0] bk_out_code;
  input [BANKS*ROW_W-1:0] bk_out_row;

  output [LANES-1:0] ln_valid;
  output [LANES*STORED_W-1:0] ln_code;
  output [LANES*WORD_W-1:0] ln_fold;
  output [LANES*TAG_W-1:0] ln_tag;
  output [LANES-1:0] ln_chk_valid;
  output [LANES*STORED_W-1:0] ln_chk_code;
  output [LANES*WORD_W-1:0] ln_chk_fold;

  genvar gw;

  // input registers
  reg  [          NWIN-1:0] push_valid_q;
  reg  [   NWIN*WORD_W-1:0] push_word_q;
  reg  [          NWIN-1:0] push_we_q;
  reg  [          NWIN-1:0] push_partial_q;
  reg  [  PORTS*WPAY_W-1:0] push_payload_q;
  reg  [    NWIN*TAG_W-1:0] push_tag_q;
  reg  [         PORTS-1:0] rmw_ready_q;
  reg  [         HAZ_N-1:0] lock_valid_q;
  reg  [  HAZ_N*WORD_W-1:0] lock_word_q;
  reg  [         BANKS-1:0] bank_run_q;
  reg  [    NENG*BANKS-1:0] eng_req_q;
  reg  [          NENG-1:0] eng_acc_valid_q;
  reg  [   NENG*BANK_W-1:0] eng_acc_bank_q;
  reg  [          NENG-1:0] eng_acc_we_q;
  reg  [    NENG*ROW_W-1:0] eng_acc_row_q;
  reg  [ NENG*STORED_W-1:0] eng_acc_code_q;
  reg  [    NENG*TAG_W-1:0] eng_acc_tag_q;
  reg  [     NREQ*WT_W-1:0] xb_weight_q;
  reg                       scrub_urgent_q;
  reg  [         BANKS-1:0] bk_out_valid_q;
  reg  [   BANKS*REQ_W-1:0] bk_out_src_q;
  reg  [   BANKS*TAG_W-1:0] bk_out_tag_q;
  reg  [BANKS*STORED_W-1:0] bk_out_code_q;
  reg  [   BANKS*ROW_W-1:0] bk_out_row_q;

  // requester side of the crossbar
  wire [    NREQ*BANKS-1:0] xb_req;
  wire [    NWIN*BANKS-1:0] xb_head;
  wire [    NREQ*BANKS-1:0] xb_gnt;
  wire [          NREQ-1:0] xb_acc_valid;
  wire [   NREQ*BANK_W-1:0] xb_acc_bank;
  wire [          NREQ-1:0] xb_acc_we;
  wire [    NREQ*ROW_W-1:0] xb_acc_row;
  wire [ NREQ*STORED_W-1:0] xb_acc_code;
  wire [    NREQ*TAG_W-1:0] xb_acc_tag;

  wire [          NWIN-1:0] win_push_ready;
  wire [         PORTS-1:0] win_rmw_valid;
  wire [  PORTS*WORD_W-1:0] win_rmw_word;
  wire [  PORTS*DATA_W-1:0] win_rmw_data;
  wire [  PORTS*STRB_W-1:0] win_rmw_strb;
  wire [   PORTS*TAG_W-1:0] win_rmw_tag;
  wire [    NWIN*BANKS-1:0] win_pend;
  wire [    NWIN*HAZ_N-1:0] win_lock_wait;

  wire [         BANKS-1:0] xb_in_valid;
  wire [         BANKS-1:0] xb_in_we;
  wire [   BANKS*ROW_W-1:0] xb_in_row;
  wire [BANKS*STORED_W-1:0] xb_in_code;
  wire [   BANKS*REQ_W-1:0] xb_in_src;
  wire [   BANKS*TAG_W-1:0] xb_in_tag;

  // output registers
  reg  [          NWIN-1:0] push_ready_q;
  reg  [         PORTS-1:0] rmw_valid_q;
  reg  [  PORTS*WORD_W-1:0] rmw_word_q;
  reg  [  PORTS*DATA_W-1:0] rmw_data_q;
  reg  [  PORTS*STRB_W-1:0] rmw_strb_q;
  reg  [   PORTS*TAG_W-1:0] rmw_tag_q;
  reg  [    NWIN*BANKS-1:0] pend_q;
  reg  [    NWIN*HAZ_N-1:0] lock_wait_q;
  reg  [    NENG*BANKS-1:0] eng_gnt_q;
  reg  [         BANKS-1:0] bk_in_valid_q;
  reg  [         BANKS-1:0] bk_in_we_q;
  reg  [   BANKS*ROW_W-1:0] bk_in_row_q;
  reg  [BANKS*STORED_W-1:0] bk_in_code_q;
  reg  [   BANKS*REQ_W-1:0] bk_in_src_q;
  reg  [   BANKS*TAG_W-1:0] bk_in_tag_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_valid_q    <= {NWIN{1'b0}};
      rmw_ready_q     <= {PORTS{1'b0}};
      lock_valid_q    <= {HAZ_N{1'b0}};
      bank_run_q      <= {BANKS{1'b0}};
      eng_req_q       <= {NENG * BANKS{1'b0}};
      eng_acc_valid_q <= {NENG{1'b0}};
      scrub_urgent_q  <= 1'b0;
      bk_out_valid_q  <= {BANKS{1'b0}};
      push_ready_q    <= {NWIN{1'b0}};
      rmw_valid_q     <= {PORTS{1'b0}};
      eng_gnt_q       <= {NENG * BANKS{1'b0}};
      bk_in_valid_q   <= {BANKS{1'b0}};
    end else begin
      push_valid_q    <= push_valid;
      rmw_ready_q     <= rmw_ready;
      lock_valid_q    <= lock_valid;
      bank_run_q      <= bank_run;
      eng_req_q       <= eng_req;
      eng_acc_valid_q <= eng_acc_valid;
      scrub_urgent_q  <= scrub_urgent;
      bk_out_valid_q  <= bk_out_valid;
      push_ready_q    <= win_push_ready;
      rmw_valid_q     <= win_rmw_valid;
      eng_gnt_q       <= xb_gnt[REQ_RMW*BANKS+:NENG*BANKS];
      bk_in_valid_q   <= xb_in_valid;
    end
  end

  always @(posedge clk) begin
    push_word_q    <= push_word;
    push_we_q      <= push_we;
    push_partial_q <= push_partial;
    push_payload_q <= push_payload;
    push_tag_q     <= push_tag;
    lock_word_q    <= lock_word;
    eng_acc_bank_q <= eng_acc_bank;
    eng_acc_we_q   <= eng_acc_we;
    eng_acc_row_q  <= eng_acc_row;
    eng_acc_code_q <= eng_acc_code;
    eng_acc_tag_q  <= eng_acc_tag;
    xb_weight_q    <= xb_weight;
    bk_out_src_q   <= bk_out_src;
    bk_out_tag_q   <= bk_out_tag;
    bk_out_code_q  <= bk_out_code;
    bk_out_row_q   <= bk_out_row;
    rmw_word_q     <= win_rmw_word;
    rmw_data_q     <= win_rmw_data;
    rmw_strb_q     <= win_rmw_strb;
    rmw_tag_q      <= win_rmw_tag;
    pend_q         <= win_pend;
    lock_wait_q    <= win_lock_wait;
    bk_in_we_q     <= xb_in_we;
    bk_in_row_q    <= xb_in_row;
    bk_in_code_q   <= xb_in_code;
    bk_in_src_q    <= xb_in_src;
    bk_in_tag_q    <= xb_in_tag;
  end

  // read windows
  /* verilator lint_off PINCONNECTEMPTY */
  // read windows hand nothing to the rmw intake
  generate
    for (gw = 0; gw < PORTS; gw = gw + 1) begin : g_rd
      sk_xbar_win #(
          .DATA_W(DATA_W),
          .ECC_T (ECC_T),
          .GF_M  (GF_M),
          .BANKS (BANKS),
          .ROWS  (ROWS),
          .PORTS (PORTS),
          .ID_W  (ID_W),
          .ADDR_W(ADDR_W),
          .PAY_W (1)
      ) u_win (
          .clk             (clk),
          .rst_n           (rst_n),
          .win_push_valid  (push_valid_q[gw]),
          .win_push_ready  (win_push_ready[gw]),
          .win_push_word   (push_word_q[gw*WORD_W+:WORD_W]),
          .win_push_we     (1'b0),
          .win_push_partial(1'b0),
          .win_push_payload(1'b0),
          .win_push_tag    (push_tag_q[gw*TAG_W+:TAG_W]),
          .lock_valid      (lock_valid_q),
          .lock_word       (lock_word_q),
          .bank_run        (bank_run_q),
          .win_req         (xb_req[gw*BANKS+:BANKS]),
          .win_head        (xb_head[gw*BANKS+:BANKS]),
          .win_gnt         (xb_gnt[gw*BANKS+:BANKS]),
          .win_acc_valid   (xb_acc_valid[gw]),
          .win_acc_bank    (xb_acc_bank[gw*BANK_W+:BANK_W]),
          .win_acc_we      (xb_acc_we[gw]),
          .win_acc_row     (xb_acc_row[gw*ROW_W+:ROW_W]),
          .win_acc_code    (xb_acc_code[gw*STORED_W+:STORED_W]),
          .win_acc_tag     (xb_acc_tag[gw*TAG_W+:TAG_W]),
          .win_rmw_valid   (),
          .win_rmw_ready   (1'b0),
          .win_rmw_word    (),
          .win_rmw_bank    (),
          .win_rmw_data    (),
          .win_rmw_strb    (),
          .win_rmw_tag     (),
          .win_pend        (win_pend[gw*BANKS+:BANKS]),
          .win_lock_wait   (win_lock_wait[gw*HAZ_N+:HAZ_N])
      );
    end
  endgenerate
  /* verilator lint_on PINCONNECTEMPTY */

  // write windows
  generate
    for (gw = 0; gw < PORTS; gw = gw + 1) begin : g_wr
      sk_xbar_win #(
          .DATA_W(DATA_W),
          .ECC_T (ECC_T),
          .GF_M  (GF_M),
          .BANKS (BANKS),
          .ROWS  (ROWS),
          .PORTS (PORTS),
          .ID_W  (ID_W),
          .ADDR_W(ADDR_W),
          .PAY_W (WPAY_W)
      ) u_win (
          .clk             (clk),
          .rst_n           (rst_n),
          .win_push_valid  (push_valid_q[PORTS+gw]),
          .win_push_ready  (win_push_ready[PORTS+gw]),
          .win_push_word   (push_word_q[(PORTS+gw)*WORD_W+:WORD_W]),
          .win_push_we     (push_we_q[PORTS+gw]),
          .win_push_partial(push_partial_q[PORTS+gw]),
          .win_push_payload(push_payload_q[gw*WPAY_W+:WPAY_W]),
          .win_push_tag    (push_tag_q[(PORTS+gw)*TAG_W+:TAG_W]),
          .lock_valid      (lock_valid_q),
          .lock_word       (lock_word_q),
          .bank_run        (bank_run_q),
          .win_req         (xb_req[(PORTS+gw)*BANKS+:BANKS]),
          .win_head        (xb_head[(PORTS+gw)*BANKS+:BANKS]),
          .win_gnt         (xb_gnt[(PORTS+gw)*BANKS+:BANKS]),
          .win_acc_valid   (xb_acc_valid[PORTS+gw]),
          .win_acc_bank    (xb_acc_bank[(PORTS+gw)*BANK_W+:BANK_W]),
          .win_acc_we      (xb_acc_we[PORTS+gw]),
          .win_acc_row     (xb_acc_row[(PORTS+gw)*ROW_W+:ROW_W]),
          .win_acc_code    (xb_acc_code[(PORTS+gw)*STORED_W+:STORED_W]),
          .win_acc_tag     (xb_acc_tag[(PORTS+gw)*TAG_W+:TAG_W]),
          .win_rmw_valid   (win_rmw_valid[gw]),
          .win_rmw_ready   (rmw_ready_q[gw]),
          .win_rmw_word    (win_rmw_word[gw*WORD_W+:WORD_W]),
          .win_rmw_bank    (),
          .win_rmw_data    (win_rmw_data[gw*DATA_W+:DATA_W]),
          .win_rmw_strb    (win_rmw_strb[gw*STRB_W+:STRB_W]),
          .win_rmw_tag     (win_rmw_tag[gw*TAG_W+:TAG_W]),
          .win_pend        (win_pend[(PORTS+gw)*BANKS+:BANKS]),
          .win_lock_wait   (win_lock_wait[(PORTS+gw)*HAZ_N+:HAZ_N])
      );
    end
  endgenerate

  // rmw engine and scrubber
  assign xb_req[REQ_RMW*BANKS+:NENG*BANKS]            = eng_req_q;
  assign xb_acc_valid[REQ_RMW+:NENG]                  = eng_acc_valid_q;
  assign xb_acc_bank[REQ_RMW*BANK_W+:NENG*BANK_W]     = eng_acc_bank_q;
  assign xb_acc_we[REQ_RMW+:NENG]                     = eng_acc_we_q;
  assign xb_acc_row[REQ_RMW*ROW_W+:NENG*ROW_W]        = eng_acc_row_q;
  assign xb_acc_code[REQ_RMW*STORED_W+:NENG*STORED_W] = eng_acc_code_q;
  assign xb_acc_tag[REQ_RMW*TAG_W+:NENG*TAG_W]        = eng_acc_tag_q;

  sk_xbar #(
      .DATA_W(DATA_W),
      .ECC_T (ECC_T),
      .GF_M  (GF_M),
      .BANKS (BANKS),
      .ROWS  (ROWS),
      .PORTS (PORTS),
      .ID_W  (ID_W),
      .ADDR_W(ADDR_W)
  ) u_xbar (
      .clk         (clk),
      .rst_n       (rst_n),
      .xb_req      (xb_req),
      .xb_head     (xb_head),
      .xb_gnt      (xb_gnt),
      .xb_acc_valid(xb_acc_valid),
      .xb_acc_bank (xb_acc_bank),
      .xb_acc_we   (xb_acc_we),
      .xb_acc_row  (xb_acc_row),
      .xb_acc_code (xb_acc_code),
      .xb_acc_tag  (xb_acc_tag),
      .xb_weight   (xb_weight_q),
      .scrub_urgent(scrub_urgent_q),
      .bk_in_valid (xb_in_valid),
      .bk_in_we    (xb_in_we),
      .bk_in_row   (xb_in_row),
      .bk_in_code  (xb_in_code),
      .bk_in_src   (xb_in_src),
      .bk_in_tag   (xb_in_tag),
      .bk_out_valid(bk_out_valid_q),
      .bk_out_src  (bk_out_src_q),
      .bk_out_tag  (bk_out_tag_q),
      .bk_out_code (bk_out_code_q),
      .bk_out_row  (bk_out_row_q),
      .ln_valid    (ln_valid),
      .ln_code     (ln_code),
      .ln_fold     (ln_fold),
      .ln_tag      (ln_tag),
      .ln_chk_valid(ln_chk_valid),
      .ln_chk_code (ln_chk_code),
      .ln_chk_fold (ln_chk_fold)
  );

  assign push_ready  = push_ready_q;
  assign rmw_valid   = rmw_valid_q;
  assign rmw_word    = rmw_word_q;
  assign rmw_data    = rmw_data_q;
  assign rmw_strb    = rmw_strb_q;
  assign rmw_tag     = rmw_tag_q;
  assign pend        = pend_q;
  assign lock_wait   = lock_wait_q;
  assign eng_gnt     = eng_gnt_q;
  assign bk_in_valid = bk_in_valid_q;
  assign bk_in_we    = bk_in_we_q;
  assign bk_in_row   = bk_in_row_q;
  assign bk_in_code  = bk_in_code_q;
  assign bk_in_src   = bk_in_src_q;
  assign bk_in_tag   = bk_in_tag_q;

endmodule
