module tb_xbar #(
    parameter int DATA_W = 256,
    parameter int ECC_T  = 2,
    parameter int GF_M   = 9,
    parameter int BANKS  = 16,
    parameter int ROWS   = 256,
    parameter int PORTS  = 4,
    parameter int ID_W   = 6,
    parameter int ADDR_W = 32
);

  `include "sk_params.vh"

  localparam int NWIN = 2 * PORTS;
  localparam int PAY_W = (STORED_W > DATA_W + STRB_W) ? STORED_W : DATA_W + STRB_W;
  localparam int WT_W = 4;
  localparam int NONE = -1;

  // clock, reset, test control
  logic clk;
  logic rst_n;
  longint cycle;
  longint watchdog;
  int seed;
  int n_err;
  string test_name;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  task automatic fail(input string msg);
    n_err++;
    $display("FAIL cycle %0d: %s", cycle, msg);
    if (n_err > 20) $fatal(1, "too many errors");
  endtask

  // design under test: the crossbar and one window per port stream
  logic [NWIN-1:0] push_valid;
  wire [NWIN-1:0] push_ready;
  logic [NWIN*WORD_W-1:0] push_word;
  logic [NWIN-1:0] push_we;
  logic [NWIN-1:0] push_partial;
  logic [NWIN*PAY_W-1:0] push_payload;
  logic [NWIN*TAG_W-1:0] push_tag;
  logic [HAZ_N-1:0] lock_valid;
  logic [HAZ_N*WORD_W-1:0] lock_word;
  logic lock_alloc_valid;
  logic [WORD_W-1:0] lock_alloc_word;
  logic [BANKS-1:0] bank_run;
  logic [NWIN-1:0] rmw_ready;
  wire [NWIN-1:0] rmw_valid;
  wire [NWIN*WORD_W-1:0] rmw_word;
  wire [NWIN*DATA_W-1:0] rmw_data;
  wire [NWIN*STRB_W-1:0] rmw_strb;
  wire [NWIN*TAG_W-1:0] rmw_tag;
  wire [NWIN*BANKS-1:0] win_pend;
  wire [NWIN*HAZ_N-1:0] win_lock_wait;

  wire [NREQ*BANKS-1:0] xb_req;
  wire [NWIN*BANKS-1:0] xb_head;
  wire [NREQ*BANKS-1:0] xb_gnt;
  wire [NREQ-1:0] xb_acc_valid;
  wire [NREQ*BANK_W-1:0] xb_acc_bank;
  wire [NREQ-1:0] xb_acc_we;
  wire [NREQ*ROW_W-1:0] xb_acc_row;
  wire [NREQ*STORED_W-1:0] xb_acc_code;
  wire [NREQ*TAG_W-1:0] xb_acc_tag;
  logic [NREQ*WT_W-1:0] xb_weight;
  logic scrub_urgent;

  wire [BANKS-1:0] bk_in_valid;
  wire [BANKS-1:0] bk_in_we;
  wire [BANKS*ROW_W-1:0] bk_in_row;
  wire [BANKS*STORED_W-1:0] bk_in_code;
  wire [BANKS*REQ_W-1:0] bk_in_src;
  wire [BANKS*TAG_W-1:0] bk_in_tag;
  logic [BANKS-1:0] bk_out_valid;
  logic [BANKS*REQ_W-1:0] bk_out_src;
  logic [BANKS*TAG_W-1:0] bk_out_tag;
  logic [BANKS*STORED_W-1:0] bk_out_code;
  logic [BANKS*ROW_W-1:0] bk_out_row;
  wire [LANES-1:0] ln_valid;
  wire [LANES*STORED_W-1:0] ln_code;
  wire [LANES*WORD_W-1:0] ln_fold;
  wire [LANES*TAG_W-1:0] ln_tag;
  wire [LANES-1:0] ln_chk_valid;
  wire [LANES*STORED_W-1:0] ln_chk_code;
  wire [LANES*WORD_W-1:0] ln_chk_fold;

  // the rmw engine and scrubber requesters of the bench
  logic [2*BANKS-1:0] eng_req;
  logic [1:0] eng_acc_valid;
  logic [2*BANK_W-1:0] eng_acc_bank;
  logic [1:0] eng_acc_we;
  logic [2*ROW_W-1:0] eng_acc_row;
  logic [2*STORED_W-1:0] eng_acc_code;
  logic [2*TAG_W-1:0] eng_acc_tag;

  generate
    for (genvar gw = 0; gw < NWIN; gw++) begin : g_win
      sk_xbar_win #(
          .DATA_W(DATA_W),
          .ECC_T (ECC_T),
          .GF_M  (GF_M),
          .BANKS (BANKS),
          .ROWS  (ROWS),
          .PORTS (PORTS),
          .ID_W  (ID_W),
          .ADDR_W(ADDR_W),
          .PAY_W (PAY_W)
      ) u_win (
          .clk             (clk),
          .rst_n           (rst_n),
          .win_push_valid  (push_valid[gw]),
          .win_push_ready  (push_ready[gw]),
          .win_push_word   (push_word[gw*WORD_W+:WORD_W]),
          .win_push_we     (push_we[gw]),
          .win_push_partial(push_partial[gw]),
          .win_push_payload(push_payload[gw*PAY_W+:PAY_W]),
          .win_push_tag    (push_tag[gw*TAG_W+:TAG_W]),
          .lock_valid      (lock_valid),
          .lock_word       (lock_word),
          .bank_run        (bank_run),
          .win_req         (xb_req[gw*BANKS+:BANKS]),
          .win_head        (xb_head[gw*BANKS+:BANKS]),
          .win_gnt         (xb_gnt[gw*BANKS+:BANKS]),
          .win_acc_valid   (xb_acc_valid[gw]),
          .win_acc_bank    (xb_acc_bank[gw*BANK_W+:BANK_W]),
          .win_acc_we      (xb_acc_we[gw]),
          .win_acc_row     (xb_acc_row[gw*ROW_W+:ROW_W]),
          .win_acc_code    (xb_acc_code[gw*STORED_W+:STORED_W]),
          .win_acc_tag     (xb_acc_tag[gw*TAG_W+:TAG_W]),
          .win_rmw_valid   (rmw_valid[gw]),
          .win_rmw_ready   (rmw_ready[gw]),
          .win_rmw_word    (rmw_word[gw*WORD_W+:WORD_W]),
          .win_rmw_bank    (),
          .win_rmw_data    (rmw_data[gw*DATA_W+:DATA_W]),
          .win_rmw_strb    (rmw_strb[gw*STRB_W+:STRB_W]),
          .win_rmw_tag     (rmw_tag[gw*TAG_W+:TAG_W]),
          .win_pend        (win_pend[gw*BANKS+:BANKS]),
          .win_lock_wait   (win_lock_wait[gw*HAZ_N+:HAZ_N])
      );
    end
  endgenerate

  assign xb_req[REQ_RMW*BANKS+:2*BANKS] = eng_req;
  assign xb_acc_valid[REQ_RMW+:2] = eng_acc_valid;
  assign xb_acc_bank[REQ_RMW*BANK_W+:2*BANK_W] = eng_acc_bank;
  assign xb_acc_we[REQ_RMW+:2] = eng_acc_we;
  assign xb_acc_row[REQ_RMW*ROW_W+:2*ROW_W] = eng_acc_row;
  assign xb_acc_code[REQ_RMW*STORED_W+:2*STORED_W] = eng_acc_code;
  assign xb_acc_tag[REQ_RMW*TAG_W+:2*TAG_W] = eng_acc_tag;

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
      .xb_weight   (xb_weight),
      .scrub_urgent(scrub_urgent),
      .bk_in_valid (bk_in_valid),
      .bk_in_we    (bk_in_we),
      .bk_in_row   (bk_in_row),
      .bk_in_code  (bk_in_code),
      .bk_in_src   (bk_in_src),
      .bk_in_tag   (bk_in_tag),
      .bk_out_valid(bk_out_valid),
      .bk_out_src  (bk_out_src),
      .bk_out_tag  (bk_out_tag),
      .bk_out_code (bk_out_code),
      .bk_out_row  (bk_out_row),
      .ln_valid    (ln_valid),
      .ln_code     (ln_code),
      .ln_fold     (ln_fold),
      .ln_tag      (ln_tag),
      .ln_chk_valid(ln_chk_valid),
      .ln_chk_code (ln_chk_code),
      .ln_chk_fold (ln_chk_fold)
  );

  // hash property at 4, 16 and 32 banks
  logic hash_start;
  wire [2:0] hash_done;
  wire [2:0] hash_ok;

  tb_xbar_hash #(
      .BANKS(4)
  ) u_hash4 (
      .clk  (clk),
      .start(hash_start),
      .done (hash_done[0]),
      .ok   (hash_ok[0])
  );
  tb_xbar_hash #(
      .BANKS(16)
  ) u_hash16 (
      .clk  (clk),
      .start(hash_start),
      .done (hash_done[1]),
      .ok   (hash_ok[1])
  );
  tb_xbar_hash #(
      .BANKS(32)
  ) u_hash32 (
      .clk  (clk),
      .start(hash_start),
      .done (hash_done[2]),
      .ok   (hash_ok[2])
  );

  `include "tb_xbar_model.svh"

endmodule
