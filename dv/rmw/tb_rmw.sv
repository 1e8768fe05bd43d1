module tb_rmw #(
    parameter int DATA_W = 256,
    parameter int ECC_T  = 2,
    parameter int GF_M   = 9,
    parameter int BANKS  = 16,
    parameter int ROWS   = 64,
    parameter int PORTS  = 4,
    parameter int ID_W   = 6,
    parameter int ADDR_W = 32
);

  `include "sk_params.vh"

  localparam int M_FOLD_W = WORD_W;
  localparam int M_STORED_W = STORED_W;
  `include "sk_gf.svh"
  `include "sk_bch_tables.vh"

  localparam int NSRC = PORTS + 3;
  localparam int NW = 24;
  localparam int NHOT = 4;
  // bank latency of the bench, from the accept to the lane input
  localparam int BANK_LAT = 3;
  localparam int PAY_W = (DATA_W + STRB_W > STORED_W) ? DATA_W + STRB_W : STORED_W;
  localparam int RF_W = PAY_W + 8;

  // outcome classes of the bench's own fault bookkeeping
  localparam int CL_CLEAN = 0;
  localparam int CL_CORR = 1;
  localparam int CL_POISON = 2;
  localparam int CL_BAD = 3;

  localparam int K_PART = 0;
  localparam int K_SCRUB = 1;
  localparam int K_INJ = 2;
  localparam int K_REP = 3;

  // decoder comparator flags put on the lane by the bench: at the fast point (a clean word keeps
  // status clean), or at the slow exit with the primary's data or with the raw data
  localparam int FL_NONE = 0;
  localparam int FL_FAST = 1;
  localparam int FL_SLOW_DATA = 2;
  localparam int FL_SLOW_RAW = 3;

  // clock, reset, control
  logic clk;
  logic rst_n;
  longint cycle;
  longint last_progress;
  int seed;
  int n_err;
  string test_name;
  bit stim_on;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  task automatic fail(input string msg);
    n_err++;
    $display("FAIL cycle %0d: %s", cycle, msg);
    if (n_err > 20) $fatal(1, "too many errors");
  endtask

  // design under test
  logic [PORTS-1:0] in_port_valid;
  wire [PORTS-1:0] in_port_ready;
  logic [PORTS*WORD_W-1:0] in_port_word;
  logic [PORTS*BANK_W-1:0] in_port_bank;
  logic [PORTS*DATA_W-1:0] in_port_data;
  logic [PORTS*STRB_W-1:0] in_port_strb;
  logic [PORTS*TAG_W-1:0] in_port_tag;
  logic in_scrub_valid;
  wire in_scrub_ready;
  logic [WORD_W-1:0] in_scrub_word;
  logic [BANK_W-1:0] in_scrub_bank;
  logic in_inj_valid;
  wire in_inj_ready;
  logic [WORD_W-1:0] in_inj_word;
  logic [BANK_W-1:0] in_inj_bank;
  logic [STORED_W-1:0] in_inj_mask;
  logic in_rep_valid;
  wire in_rep_ready;
  logic [WORD_W-1:0] in_rep_word;
  logic [BANK_W-1:0] in_rep_bank;
  logic [TAG_SPARE_W-1:0] in_rep_spare;
  logic [BANKS-1:0] bank_run;
  wire [HAZ_N-1:0] lock_valid;
  wire [HAZ_N*WORD_W-1:0] lock_word;
  logic [NREQ*HAZ_N-1:0] lock_wait;
  logic [NREQ-1:0] xb_acc_valid;
  logic [NREQ*BANK_W-1:0] xb_acc_bank;
  wire [BANKS-1:0] rmw_req;
  logic [BANKS-1:0] rmw_gnt;
  wire rmw_acc_valid;
  wire [BANK_W-1:0] rmw_acc_bank;
  wire rmw_acc_we;
  wire [ROW_W-1:0] rmw_acc_row;
  wire [STORED_W-1:0] rmw_acc_code;
  wire [TAG_W-1:0] rmw_acc_tag;
  wire rmw_ln_valid;
  wire [2:0] rmw_ln_status;
  wire [DATA_W-1:0] rmw_ln_data;
  wire [STORED_W-1:0] rmw_ln_raw;
  wire [TAG_W-1:0] rmw_ln_tag;
  wire rmw_ln_fault;
  wire [PORTS-1:0] done_valid;
  wire [PORTS*TAG_W-1:0] done_tag;
  wire [PORTS-1:0] done_err;
  wire rep_done_valid;
  wire [RP_OUT_W-1:0] rep_done_outcome;
  wire [BANKS-1:0] haz_bank_busy;

  // the engine's allocation, probed inside it since no unit takes it as a port
  wire alloc_valid;
  wire [WORD_W-1:0] alloc_word;

  assign alloc_valid = dut.alloc_fire;
  assign alloc_word  = dut.alloc_word;

  // the source picked, to tell a source's own allocation from another's
  wire [PORTS+2:0] src_pick;
  assign src_pick = dut.src_pick;

  sk_rmw #(
      .DATA_W(DATA_W),
      .ECC_T (ECC_T),
      .GF_M  (GF_M),
      .BANKS (BANKS),
      .ROWS  (ROWS),
      .PORTS (PORTS),
      .ID_W  (ID_W),
      .ADDR_W(ADDR_W)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .in_port_valid   (in_port_valid),
      .in_port_ready   (in_port_ready),
      .in_port_word    (in_port_word),
      .in_port_bank    (in_port_bank),
      .in_port_data    (in_port_data),
      .in_port_strb    (in_port_strb),
      .in_port_tag     (in_port_tag),
      .in_scrub_valid  (in_scrub_valid),
      .in_scrub_ready  (in_scrub_ready),
      .in_scrub_word   (in_scrub_word),
      .in_scrub_bank   (in_scrub_bank),
      .in_inj_valid    (in_inj_valid),
      .in_inj_ready    (in_inj_ready),
      .in_inj_word     (in_inj_word),
      .in_inj_bank     (in_inj_bank),
      .in_inj_mask     (in_inj_mask),
      .in_rep_valid    (in_rep_valid),
      .in_rep_ready    (in_rep_ready),
      .in_rep_word     (in_rep_word),
      .in_rep_bank     (in_rep_bank),
      .in_rep_spare    (in_rep_spare),
      .bank_run        (bank_run),
      .lock_valid      (lock_valid),
      .lock_word       (lock_word),
      .lock_wait       (lock_wait),
      .xb_acc_valid    (xb_acc_valid),
      .xb_acc_bank     (xb_acc_bank),
      .rmw_req         (rmw_req),
      .rmw_gnt         (rmw_gnt),
      .rmw_acc_valid   (rmw_acc_valid),
      .rmw_acc_bank    (rmw_acc_bank),
      .rmw_acc_we      (rmw_acc_we),
      .rmw_acc_row     (rmw_acc_row),
      .rmw_acc_code    (rmw_acc_code),
      .rmw_acc_tag     (rmw_acc_tag),
      .rmw_ln_valid    (rmw_ln_valid),
      .rmw_ln_status   (rmw_ln_status),
      .rmw_ln_data     (rmw_ln_data),
      .rmw_ln_raw      (rmw_ln_raw),
      .rmw_ln_tag      (rmw_ln_tag),
      .rmw_ln_fault    (rmw_ln_fault),
      .done_valid      (done_valid),
      .done_tag        (done_tag),
      .done_err        (done_err),
      .rep_done_valid  (rep_done_valid),
      .rep_done_outcome(rep_done_outcome),
      .haz_bank_busy   (haz_bank_busy)
  );

  // The rmw lane: the committed decoder behind a fixed bank latency. The decoder's tag carries
  // the bench's flag kind beside the access tag, and the flag rewrites the lane output as the
  // comparator does.
  logic dec_in_valid;
  logic [STORED_W-1:0] dec_in_code;
  logic [WORD_W-1:0] dec_in_fold;
  logic [TAG_W+1:0] dec_in_tag;
  wire [TAG_W+1:0] dec_out_tag;
  wire [2:0] dec_out_status;
  wire [DATA_W-1:0] dec_out_data;
  wire [1:0] dec_out_flag = dec_out_tag[TAG_W+:2];
  /* verilator lint_off UNUSEDSIGNAL */
  wire dec_fast_valid;
  wire [DATA_W-1:0] dec_fast_data;
  wire [TAG_W+1:0] dec_fast_tag;
  wire [1:0] dec_out_count;
  wire [SYN_W-1:0] dec_out_syndrome;
  wire [WORD_W-1:0] dec_out_fold;
  wire [ROOTS_W-1:0] dec_out_roots;
  /* verilator lint_on UNUSEDSIGNAL */

  sk_bch_dec #(
      .GF_M  (GF_M),
      .ECC_T (ECC_T),
      .DATA_W(DATA_W),
      .FOLD_W(WORD_W),
      .TAG_W (TAG_W + 2)
  ) u_lane (
      .clk             (clk),
      .rst_n           (rst_n),
      .dec_in_valid    (dec_in_valid),
      .dec_in_code     (dec_in_code),
      .dec_in_fold     (dec_in_fold),
      .dec_in_tag      (dec_in_tag),
      .dec_fast_valid  (dec_fast_valid),
      .dec_fast_data   (dec_fast_data),
      .dec_fast_tag    (dec_fast_tag),
      .dec_out_valid   (rmw_ln_valid),
      .dec_out_status  (dec_out_status),
      .dec_out_count   (dec_out_count),
      .dec_out_data    (dec_out_data),
      .dec_out_raw     (rmw_ln_raw),
      .dec_out_syndrome(dec_out_syndrome),
      .dec_out_fold    (dec_out_fold),
      .dec_out_tag     (dec_out_tag),
      .dec_out_roots   (dec_out_roots)
  );

  assign rmw_ln_tag = dec_out_tag[TAG_W-1:0];
  assign rmw_ln_fault = rmw_ln_valid && dec_out_flag != 2'(FL_NONE);
  assign rmw_ln_status = (dec_out_flag == 2'(FL_NONE)) ? dec_out_status :
      (dec_out_flag == 2'(FL_FAST) && dec_out_status == DEC_CLEAN) ? DEC_CLEAN : DEC_UNCORR;
  assign rmw_ln_data = (dec_out_flag == 2'(FL_NONE) || dec_out_flag == 2'(FL_SLOW_DATA)) ?
      dec_out_data : rmw_ln_raw[DATA_W-1:0];

  // test settings
  int p_gnt;  // grant chance per request cycle, percent
  int p_item;  // new intake item chance per source and cycle, percent
  int p_scrub;
  int p_inj;
  int p_flip;
  int p_par;
  int p_wait;
  int p_noise;
  int p_stop;
  int p_heal;  // full-word writes by the ports, per mille
  int p_rep;  // new repair chance per cycle, per mille
  int p_victim;  // address-fault victims per cycle, per mille
  int p_fault;  // reads flagged by the decoder comparator, percent
  int rep_depth;  // repairs queued at once
  bit rep_one;  // one repair at a time, as the repair unit offers them
  bit rep_load;  // partial writes pressing on the repair's word
  int n_items;
  int hot_pct;
  bit fill_phase;

  `include "tb_rmw_model.svh"
  `include "tb_rmw_stim.svh"

  // every source sends the bank of its word with it
  always_comb begin
    for (int p = 0; p < PORTS; p++)
      in_port_bank[p*BANK_W+:BANK_W] = m_bank_of(in_port_word[p*WORD_W+:WORD_W]);
    in_scrub_bank = m_bank_of(in_scrub_word);
    in_inj_bank   = m_bank_of(in_inj_word);
    in_rep_bank   = m_bank_of(in_rep_word);
  end

  task automatic configure();
    p_gnt = 60;
    p_item = 8;
    p_scrub = 4;
    p_inj = 2;
    p_flip = 3;
    p_par = 0;
    p_wait = 3;
    p_noise = 2;
    p_stop = 0;
    p_heal = 200;
    p_rep = 20;
    p_victim = 0;
    p_fault = 0;
    rep_depth = 2;
    rep_one = 1'b0;
    rep_load = 1'b0;
    n_items = 1500;
    hot_pct = 70;
    fill_phase = 1'b0;
    case (test_name)
      "random": begin
        p_stop = 1;
        p_par  = 3;
      end
      "full": begin
        fill_phase = 1'b1;
        hot_pct = 10;
        p_item = 30;
        n_items = 1200;
      end
      "bar": begin
        hot_pct = 100;
        p_item  = 40;
        p_wait  = 20;
        p_noise = 0;
        p_scrub = 1;
        p_inj   = 0;
        n_items = 1200;
      end
      "parity": begin
        p_par  = 40;
        p_flip = 1;
      end
      "reset": begin
        p_par   = 3;
        n_items = 2000;
      end
      "slow": begin
        p_gnt  = 10;
        p_item = 15;
      end
      "repair": begin
        // repairs of words of every outcome, address-fault victims among them
        p_rep    = 150;
        p_par    = 3;
        p_stop   = 1;
        p_flip   = 20;
        p_heal   = 50;
        p_victim = 10;
        hot_pct  = 30;
        n_items  = 2000;
      end
      "repload": begin
        // every port always offers, one port elsewhere and the others on the repair's word
        rep_one  = 1'b1;
        rep_load = 1'b1;
        p_item   = 100;
        p_wait   = 0;
        p_heal   = 50;
        n_items  = 3000;
      end
      "fault": begin
        // flagged reads of every entry kind; repairs one at a time, as the repair unit hands
        // them off, because a repair may then retire at its lane outcome
        p_fault = 30;
        p_rep   = 60;
        rep_one = 1'b1;
        p_inj   = 4;
        p_scrub = 6;
        p_par   = 3;
        p_stop  = 1;
        n_items = 2500;
      end
      default: $fatal(1, "unknown test %s", test_name);
    endcase
  endtask

  initial begin
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "random";
    void'($urandom(seed));
    n_err   = 0;
    cycle   = 0;
    stim_on = 1'b0;
    gf_init();
    configure();
    model_init();
    stim_reset();
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    #1 rst_n = 1'b1;
    $display("tb_rmw: test %s seed %0d banks %0d ports %0d data %0d t %0d", test_name, seed, BANKS,
             PORTS, DATA_W, ECC_T);
    stim_on = 1'b1;
    if (test_name == "reset") begin
      while (items_made < n_items) begin
        repeat ($urandom_range(2500, 500)) @(posedge clk);
        if (items_made < n_items) reset_in_traffic();
      end
    end
    wait (items_made >= n_items);
    stim_on = 1'b0;
    wait_drain();
    final_checks();
    report();
    if (n_err == 0) $display("PASS tb_rmw %s", test_name);
    else $display("FAIL tb_rmw %s: %0d errors", test_name, n_err);
    $finish;
  end

  // block reset in mid-traffic: in-flight entries are lost, the banks keep their words
  task automatic reset_in_traffic();
    #1 rst_n = 1'b0;
    model_reset();
    repeat (3) begin
      @(posedge clk);
      if ({in_port_ready, in_scrub_ready, in_inj_ready, in_rep_ready, alloc_valid, done_valid,
           rep_done_valid} != '0 ||
          lock_valid != '0 || rmw_req != '0 || rmw_acc_valid || haz_bank_busy != '0)
        fail("engine active in reset");
    end
    #1 rst_n = 1'b1;
    first_cycle = 1'b1;
    st_resets++;
  endtask

  // cycle watchdog: some intake, access or completion within the bound, and a total cap
  always @(posedge clk) begin
    if (rst_n) begin
      cycle <= cycle + 1;
      if (cycle - last_progress > 4000) $fatal(1, "watchdog: no progress for 4000 cycles");
      if (cycle > 400000) $fatal(1, "watchdog: run exceeds 400000 cycles");
    end
  end

endmodule
