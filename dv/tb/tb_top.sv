`include "sk_tb_defs.svh"


module tb #(
    parameter int DATA_W = 256,
    parameter int ECC_T  = 2,
    parameter int GF_M   = 9,
    parameter int BANKS  = 16,
    parameter int ROWS   = 33554432 / (BANKS * DATA_W),
    parameter int PORTS  = 4,
    parameter int ID_W   = 6,
    parameter int ADDR_W = 32,
    parameter int SPARE_ROWS = 4
);

  localparam int STRB_W = DATA_W / 8;
  localparam int OFF_W = $clog2(STRB_W);
  localparam int BANK_W = $clog2(BANKS);
  localparam int ROW_W = $clog2(ROWS);
  localparam int WORD_W = ROW_W + BANK_W;
  localparam int STORED_W = DATA_W + GF_M * ECC_T + 1;
  localparam longint CUBE_BYTES = longint'(BANKS) * ROWS * STRB_W;
  localparam int NWORDS = BANKS * ROWS;

  // clock, reset, cycle count
  logic        clk;
  logic        rst_n;
  // set before any process starts, since the model's time-0 reset reads it
  logic [63:0] cycle = '0;
  int          n_err;
  int          n_checks;
  bit          armed;

  function automatic void sk_fail(input string msg);
    n_err++;
    $error("%s", msg);
  endfunction

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  `include "sk_axi_beats.svh"

  // per-port requests, progress and knobs of the axi masters
  typedef struct packed {
    logic [ID_W-1:0]   id;
    logic [ADDR_W-1:0] addr;
    logic [7:0]        len;
    logic [2:0]        size;
    logic [1:0]        burst;
    logic              lock;
  } ax_t;

  typedef struct packed {
    logic [DATA_W-1:0] data;
    logic [STRB_W-1:0] strb;
    logic              last;
  } wbeat_t;

  ax_t                       q_aw            [PORTS] [$];
  ax_t                       q_ar            [PORTS] [$];
  wbeat_t                    q_w             [PORTS] [$];
  int                        c_aw_pushed     [PORTS];
  int                        c_ar_pushed     [PORTS];
  int                        c_aw_done       [PORTS];
  int                        c_w_done        [PORTS];
  int                        c_ar_done       [PORTS];
  int                        c_b_done        [PORTS];
  int                        c_r_done        [PORTS];
  int                        c_rlast_done    [PORTS];
  int                        k_valid_pct     [PORTS];
  int                        k_rready_pct    [PORTS];
  int                        k_bready_pct    [PORTS];
  int                        k_max_len;
  int                        k_partial_pct;
  int                        k_zero_strb_pct;

  // dut signals
  wire    [       PORTS-1:0] s_axi_awvalid;
  wire    [       PORTS-1:0] s_axi_awready;
  wire    [  PORTS*ID_W-1:0] s_axi_awid;
  wire    [PORTS*ADDR_W-1:0] s_axi_awaddr;
  wire    [     PORTS*8-1:0] s_axi_awlen;
  wire    [     PORTS*3-1:0] s_axi_awsize;
  wire    [     PORTS*2-1:0] s_axi_awburst;
  wire    [       PORTS-1:0] s_axi_awlock;
  wire    [       PORTS-1:0] s_axi_wvalid;
  wire    [       PORTS-1:0] s_axi_wready;
  wire    [PORTS*DATA_W-1:0] s_axi_wdata;
  wire    [PORTS*STRB_W-1:0] s_axi_wstrb;
  wire    [       PORTS-1:0] s_axi_wlast;
  wire    [       PORTS-1:0] s_axi_bvalid;
  wire    [       PORTS-1:0] s_axi_bready;
  wire    [  PORTS*ID_W-1:0] s_axi_bid;
  wire    [     PORTS*2-1:0] s_axi_bresp;
  wire    [       PORTS-1:0] s_axi_arvalid;
  wire    [       PORTS-1:0] s_axi_arready;
  wire    [  PORTS*ID_W-1:0] s_axi_arid;
  wire    [PORTS*ADDR_W-1:0] s_axi_araddr;
  wire    [     PORTS*8-1:0] s_axi_arlen;
  wire    [     PORTS*3-1:0] s_axi_arsize;
  wire    [     PORTS*2-1:0] s_axi_arburst;
  wire    [       PORTS-1:0] s_axi_arlock;
  wire    [       PORTS-1:0] s_axi_rvalid;
  wire    [       PORTS-1:0] s_axi_rready;
  wire    [  PORTS*ID_W-1:0] s_axi_rid;
  wire    [PORTS*DATA_W-1:0] s_axi_rdata;
  wire    [     PORTS*2-1:0] s_axi_rresp;
  wire    [       PORTS-1:0] s_axi_rlast;
  wire    [       PORTS-1:0] s_axi_rpoison;
  wire                       apb_psel;
  wire                       apb_penable;
  wire                       apb_pwrite;
  wire    [            11:0] apb_paddr;
  wire    [            31:0] apb_pwdata;
  wire    [             3:0] apb_pstrb;
  wire    [             2:0] apb_pprot;
  wire    [            31:0] apb_prdata;
  wire                       apb_pready;
  wire                       apb_pslverr;
  wire    [       BANKS-1:0] q_reqn;
  wire    [       BANKS-1:0] q_acceptn;
  wire    [       BANKS-1:0] q_deny;
  wire    [       BANKS-1:0] q_active;
  logic                      inj_strap;
  logic                      chirp_ramp;
  logic   [       BANKS-1:0] qreqn_set;
  wire                       alarm_ce;
  wire                       alarm_ue;
  wire                       alarm_hard;
  wire                       alarm_cfg;
  wire                       alarm_dec;
  wire                       irq;

  // a synthesized netlist is built for one parameter set and takes none
  sk_ecc_top
`ifndef SK_NETLIST
  #(
      .DATA_W(DATA_W),
      .ECC_T (ECC_T),
      .GF_M  (GF_M),
      .BANKS (BANKS),
      .ROWS  (ROWS),
      .PORTS (PORTS),
      .ID_W  (ID_W),
      .ADDR_W(ADDR_W),
      .SPARE_ROWS(SPARE_ROWS)
  )
`endif
  u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axi_awvalid(s_axi_awvalid),
      .s_axi_awready(s_axi_awready),
      .s_axi_awid   (s_axi_awid),
      .s_axi_awaddr (s_axi_awaddr),
      .s_axi_awlen  (s_axi_awlen),
      .s_axi_awsize (s_axi_awsize),
      .s_axi_awburst(s_axi_awburst),
      .s_axi_awlock (s_axi_awlock),
      .s_axi_wvalid (s_axi_wvalid),
      .s_axi_wready (s_axi_wready),
      .s_axi_wdata  (s_axi_wdata),
      .s_axi_wstrb  (s_axi_wstrb),
      .s_axi_wlast  (s_axi_wlast),
      .s_axi_bvalid (s_axi_bvalid),
      .s_axi_bready (s_axi_bready),
      .s_axi_bid    (s_axi_bid),
      .s_axi_bresp  (s_axi_bresp),
      .s_axi_arvalid(s_axi_arvalid),
      .s_axi_arready(s_axi_arready),
      .s_axi_arid   (s_axi_arid),
      .s_axi_araddr (s_axi_araddr),
      .s_axi_arlen  (s_axi_arlen),
      .s_axi_arsize (s_axi_arsize),
      .s_axi_arburst(s_axi_arburst),
      .s_axi_arlock (s_axi_arlock),
      .s_axi_rvalid (s_axi_rvalid),
      .s_axi_rready (s_axi_rready),
      .s_axi_rid    (s_axi_rid),
      .s_axi_rdata  (s_axi_rdata),
      .s_axi_rresp  (s_axi_rresp),
      .s_axi_rlast  (s_axi_rlast),
      .s_axi_rpoison(s_axi_rpoison),
      .apb_psel     (apb_psel),
      .apb_penable  (apb_penable),
      .apb_pwrite   (apb_pwrite),
      .apb_paddr    (apb_paddr),
      .apb_pwdata   (apb_pwdata),
      .apb_pstrb    (apb_pstrb),
      .apb_pprot    (apb_pprot),
      .apb_prdata   (apb_prdata),
      .apb_pready   (apb_pready),
      .apb_pslverr  (apb_pslverr),
      .q_reqn       (q_reqn),
      .q_acceptn    (q_acceptn),
      .q_deny       (q_deny),
      .q_active     (q_active),
      .inj_strap    (inj_strap),
      .chirp_ramp   (chirp_ramp),
      .alarm_ce     (alarm_ce),
      .alarm_ue     (alarm_ue),
      .alarm_hard   (alarm_hard),
      .alarm_cfg    (alarm_cfg),
      .alarm_dec    (alarm_dec),
      .irq          (irq)
  );

  // axi masters
  for (genvar p = 0; p < PORTS; p++) begin : g_axi
    sk_axi_mst_bfm #(
        .DATA_W(DATA_W),
        .ID_W  (ID_W),
        .ADDR_W(ADDR_W),
        .PORT  (p)
    ) u_bfm (
        .clk    (clk),
        .rst_n  (rst_n),
        .awvalid(s_axi_awvalid[p]),
        .awready(s_axi_awready[p]),
        .awid   (s_axi_awid[p*ID_W+:ID_W]),
        .awaddr (s_axi_awaddr[p*ADDR_W+:ADDR_W]),
        .awlen  (s_axi_awlen[p*8+:8]),
        .awsize (s_axi_awsize[p*3+:3]),
        .awburst(s_axi_awburst[p*2+:2]),
        .awlock (s_axi_awlock[p]),
        .wvalid (s_axi_wvalid[p]),
        .wready (s_axi_wready[p]),
        .wdata  (s_axi_wdata[p*DATA_W+:DATA_W]),
        .wstrb  (s_axi_wstrb[p*STRB_W+:STRB_W]),
        .wlast  (s_axi_wlast[p]),
        .bvalid (s_axi_bvalid[p]),
        .bready (s_axi_bready[p]),
        .bid    (s_axi_bid[p*ID_W+:ID_W]),
        .bresp  (s_axi_bresp[p*2+:2]),
        .arvalid(s_axi_arvalid[p]),
        .arready(s_axi_arready[p]),
        .arid   (s_axi_arid[p*ID_W+:ID_W]),
        .araddr (s_axi_araddr[p*ADDR_W+:ADDR_W]),
        .arlen  (s_axi_arlen[p*8+:8]),
        .arsize (s_axi_arsize[p*3+:3]),
        .arburst(s_axi_arburst[p*2+:2]),
        .arlock (s_axi_arlock[p]),
        .rvalid (s_axi_rvalid[p]),
        .rready (s_axi_rready[p]),
        .rid    (s_axi_rid[p*ID_W+:ID_W]),
        .rdata  (s_axi_rdata[p*DATA_W+:DATA_W]),
        .rresp  (s_axi_rresp[p*2+:2]),
        .rlast  (s_axi_rlast[p]),
        .rpoison(s_axi_rpoison[p])
    );
  end

  sk_apb_mst_bfm u_apb (
      .clk    (clk),
      .rst_n  (rst_n),
      .psel   (apb_psel),
      .penable(apb_penable),
      .pwrite (apb_pwrite),
      .paddr  (apb_paddr),
      .pwdata (apb_pwdata),
      .pstrb  (apb_pstrb),
      .pprot  (apb_pprot),
      .prdata (apb_prdata),
      .pready (apb_pready),
      .pslverr(apb_pslverr)
  );

  for (genvar b = 0; b < BANKS; b++) begin : g_q
    sk_qch_bfm #(
        .BANK(b)
    ) u_bfm (
        .clk      (clk),
        .rst_n    (rst_n),
        .reqn_set (qreqn_set[b]),
        .q_reqn   (q_reqn[b]),
        .q_acceptn(q_acceptn[b]),
        .q_deny   (q_deny[b]),
        .q_active (q_active[b])
    );
  end

  sk_safety_bfm u_safety (
      .clk       (clk),
      .rst_n     (rst_n),
      .alarm_ce  (alarm_ce),
      .alarm_ue  (alarm_ue),
      .alarm_hard(alarm_hard),
      .alarm_cfg (alarm_cfg),
      .alarm_dec (alarm_dec),
      .irq       (irq),
      .cycle     (cycle)
  );

  sk_chirp_bfm u_chirp (.chirp_ramp(chirp_ramp));

  sk_ecc_model #(
      .DATA_W(DATA_W),
      .ECC_T (ECC_T),
      .GF_M  (GF_M),
      .BANKS (BANKS),
      .ROWS  (ROWS),
      .PORTS (PORTS),
      .ID_W  (ID_W),
      .ADDR_W(ADDR_W),
      .SPARE_ROWS(SPARE_ROWS)
  ) u_model (
      .clk       (clk),
      .rst_n     (rst_n),
      .cycle     (cycle),
      .awvalid   (s_axi_awvalid),
      .awready   (s_axi_awready),
      .awid      (s_axi_awid),
      .awaddr    (s_axi_awaddr),
      .awlen     (s_axi_awlen),
      .awsize    (s_axi_awsize),
      .awburst   (s_axi_awburst),
      .wvalid    (s_axi_wvalid),
      .wready    (s_axi_wready),
      .wdata     (s_axi_wdata),
      .wstrb     (s_axi_wstrb),
      .wlast     (s_axi_wlast),
      .bvalid    (s_axi_bvalid),
      .bready    (s_axi_bready),
      .bid       (s_axi_bid),
      .bresp     (s_axi_bresp),
      .arvalid   (s_axi_arvalid),
      .arready   (s_axi_arready),
      .arid      (s_axi_arid),
      .araddr    (s_axi_araddr),
      .arlen     (s_axi_arlen),
      .arsize    (s_axi_arsize),
      .arburst   (s_axi_arburst),
      .rvalid    (s_axi_rvalid),
      .rready    (s_axi_rready),
      .rid       (s_axi_rid),
      .rdata     (s_axi_rdata),
      .rresp     (s_axi_rresp),
      .rlast     (s_axi_rlast),
      .rpoison   (s_axi_rpoison),
      .psel      (apb_psel),
      .penable   (apb_penable),
      .pwrite    (apb_pwrite),
      .paddr     (apb_paddr),
      .pwdata    (apb_pwdata),
      .pstrb     (apb_pstrb),
      .pprot     (apb_pprot),
      .prdata    (apb_prdata),
      .pready    (apb_pready),
      .pslverr   (apb_pslverr),
      .alarm_ce  (alarm_ce),
      .alarm_ue  (alarm_ue),
      .alarm_hard(alarm_hard),
      .alarm_cfg (alarm_cfg),
      .alarm_dec (alarm_dec),
      .irq       (irq),
      .inj_strap (inj_strap)  // injection hook
  );

  // ---------------------------------------------------------------------------------------------
  // one process runs every apb transfer, so the callers stay small

  int          apb_req_seq;
  int          apb_done_seq;
  logic        apb_q_write;
  logic [11:0] apb_q_addr;
  logic [31:0] apb_q_wdata;
  logic [ 3:0] apb_q_strb;
  logic [ 2:0] apb_q_prot;
  logic [31:0] apb_q_rdata;
  logic        apb_q_err;
  int          apb_q_waits;

  initial begin
    apb_req_seq  = 0;
    apb_done_seq = 0;
    apb_q_waits  = 0;
    forever begin
      wait (apb_req_seq != apb_done_seq);
      u_apb.xfer(apb_q_write, apb_q_addr, apb_q_wdata, apb_q_strb, apb_q_prot, apb_q_rdata,
                 apb_q_err);
      apb_q_waits  = u_apb.last_waits;
      apb_done_seq = apb_req_seq;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // backdoor into the bank macros, one request at a time

  int                  bd_op;
  int                  bd_bank;
  int                  bd_row;
  int                  bd_col;
  logic [STORED_W-1:0] bd_word;
  bit                  bd_done;
  int                  bd_calls;
  event                bd_go;

`ifndef SK_NO_BACKDOOR
  for (genvar b = 0; b < BANKS; b++) begin : g_bd
    always @(bd_go) begin
      if (bd_bank == b) begin
        case (bd_op)
          0: u_dut.g_bank[b].u_bank.u_sram.u_backdoor.flip_bit(bd_row, bd_col);
          1: u_dut.g_bank[b].u_bank.u_sram.u_backdoor.peek(bd_row, bd_word);
          default: u_dut.g_bank[b].u_bank.u_sram.u_backdoor.poke(bd_row, bd_word);
        endcase
        bd_done = 1'b1;
      end
    end
  end
`endif

  task automatic bd_call(input int op, input int bank, input int row);
`ifdef SK_NO_BACKDOOR
    `SK_ERR(("tb: built without the macro backdoor, the test cannot run"));
`else
    // long backdoor loops let a clock pass, since Verilator bounds the iterations of a time step
    bd_calls++;
    if (bd_calls % 32 == 0) @(posedge clk);
    bd_op   = op;
    bd_bank = bank;
    bd_row  = row;
    bd_done = 1'b0;
    ->bd_go;
    wait (bd_done);
`endif
  endtask

  task automatic bd_flip(input int bank, input int row, input int col);
    bd_col = col;
    bd_call(0, bank, row);
  endtask

  task automatic bd_peek(input int bank, input int row, output logic [STORED_W-1:0] word);
    bd_call(1, bank, row);
    word = bd_word;
  endtask

  task automatic bd_poke(input int bank, input int row, input logic [STORED_W-1:0] word);
    bd_word = word;
    bd_call(2, bank, row);
  endtask

  // ---------------------------------------------------------------------------------------------
  // stuck macro bits: each is put back just after the falling edge that follows a write, before
  // the next access can sample the row, and clear of the backdoor calls of tests that start at
  // the edge

  int stk_bank[$];
  int stk_row [$];
  int stk_col [$];
  bit stk_val [$];

`ifndef SK_NO_BACKDOOR
  for (genvar b = 0; b < BANKS; b++) begin : g_stuck
    always @(negedge clk) begin
      #1;
      for (int k = 0; k < stk_bank.size(); k++) begin
        if (stk_bank[k] == b) begin
          logic [STORED_W-1:0] word;
          u_dut.g_bank[b].u_bank.u_sram.u_backdoor.peek(stk_row[k], word);
          if (word[stk_col[k]] !== stk_val[k]) begin
            word[stk_col[k]] = stk_val[k];
            u_dut.g_bank[b].u_bank.u_sram.u_backdoor.poke(stk_row[k], word);
          end
        end
      end
    end
  end
`endif

  // ---------------------------------------------------------------------------------------------
  // remap entries of the banks; the spare words are flops with no backdoor

  int   sp_bank;
  int   sp_spare;
  int   sp_field;
  bit   sp_done;
  event sp_go;

`ifndef SK_NETLIST
  for (genvar b = 0; b < BANKS; b++) begin : g_spare
    always @(sp_go) begin
      if (sp_bank == b) begin
        // an upset of a remap entry, deposited like a flop that changed on its own
        if (sp_field < 0)
          u_dut.g_bank[b].u_bank.bk_map_valid_q[sp_spare] <=
              ~u_dut.g_bank[b].u_bank.bk_map_valid_q[sp_spare];
        else
          u_dut.g_bank[b].u_bank.bk_map_row_q[sp_spare*ROW_W+sp_field] <=
              ~u_dut.g_bank[b].u_bank.bk_map_row_q[sp_spare*ROW_W+sp_field];
        sp_done = 1'b1;
      end
    end
  end
`endif

  task automatic sp_call(input int bank, input int spare, input int field);
`ifndef SK_NETLIST
    sp_bank  = bank;
    sp_spare = spare;
    sp_field = field;
    sp_done  = 1'b0;
    ->sp_go;
    wait (sp_done);
`else
    `SK_ERR(("tb: the netlist's remap entries are not reached by name, the test cannot run"));
`endif
  endtask

  // physical row content in logical bit order and back
  function automatic logic [STORED_W-1:0] phys_to_logical(input logic [STORED_W-1:0] ph);
    logic [STORED_W-1:0] lg;
    for (int i = 0; i < STORED_W; i++) lg[i] = ph[u_model.col_of(i)];
    return lg;
  endfunction

  // flip logical stored bit i of word w, in the macro and in the model
  task automatic flip_word_bit(input longint w, input int i);
    bd_flip(u_model.bank_of(w), u_model.row_of(w), u_model.col_of(i));
    u_model.flip_stored(w, i);
  endtask

  // ---------------------------------------------------------------------------------------------
  // common test steps

  string test_name;
  int    seed;
  longint watchdog = 2000000;
  longint stall_limit = 200000;
  string summary;

  `include "sk_tb_tasks.svh"
  `include "sk_tb_dec_force.svh"
  // test classes of this build and their dispatch, written by make
  `include "sk_tb_group.svh"

  initial begin
    n_err = 0;
    n_checks = 0;
    inj_strap = 1'b0;
    qreqn_set = '1;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "smoke";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("WATCHDOG=%d", watchdog)) watchdog = 2000000;
    if (!$value$plusargs("STALL=%d", stall_limit)) stall_limit = 200000;
    summary = "";
    for (int p = 0; p < PORTS; p++) begin
      k_valid_pct[p]  = 100;
      k_rready_pct[p] = 100;
      k_bready_pct[p] = 100;
      c_aw_pushed[p]  = 0;
      c_ar_pushed[p]  = 0;
      c_aw_done[p]    = 0;
      c_w_done[p]     = 0;
      c_ar_done[p]    = 0;
      c_b_done[p]     = 0;
      c_r_done[p]     = 0;
      c_rlast_done[p] = 0;
    end
    k_max_len = 255;
    k_partial_pct = 0;
    k_zero_strb_pct = 0;
    void'($urandom(seed));
    $display("tb: test %s seed %0d, DATA_W %0d ECC_T %0d BANKS %0d ROWS %0d PORTS %0d", test_name,
             seed, DATA_W, ECC_T, BANKS, ROWS, PORTS);
    // From a random start the reset synchronizer output may already be low, and then no
    // flop sees an asynchronous reset edge. The block first runs a few cycles with rst_n
    // high and every check off, so the synchronizer settles high and the assertion of rst_n
    // reaches every flop.
    armed = 1'b0;
    $assertoff;
`ifdef SK_NETLIST
    // A netlist started from unknown flops gives the macros unknown enables until its first reset,
    // so it starts in reset.
    rst_n = 1'b0;
    repeat (2) @(posedge clk);
`endif
    rst_n = 1'b1;
    repeat (4) @(posedge clk);
    @(negedge clk) rst_n = 1'b0;
    @(posedge clk);
    @(negedge clk);
    armed = 1'b1;
    $asserton;
    run_test(test_name);
    finish_test();
  end

  // watchdogs
  always @(posedge clk) begin
    if (cycle > watchdog) begin
      `SK_ERR(("tb: watchdog, test %s still running after %0d cycles", test_name, watchdog));
      $display("FAIL %s: watchdog after %0d cycles", test_name, watchdog);
      $fatal(1, "watchdog");
    end
  end

  // A test that stops making progress ends here rather than at the cycle limit. Progress is a
  // handshake on any AXI channel or APB, or a Q-channel change.
  logic [63:0]      stall_from = '0;
  logic [BANKS-1:0] stall_qreqn_q;
  logic [BANKS-1:0] stall_qacceptn_q;
  wire stall_progress = |(s_axi_awvalid & s_axi_awready) || |(s_axi_wvalid & s_axi_wready) ||
                        |(s_axi_bvalid & s_axi_bready) || |(s_axi_arvalid & s_axi_arready) ||
                        |(s_axi_rvalid & s_axi_rready) || (apb_psel && apb_penable && apb_pready) ||
                        q_reqn !== stall_qreqn_q || q_acceptn !== stall_qacceptn_q;
  always @(posedge clk) begin
    stall_qreqn_q    <= q_reqn;
    stall_qacceptn_q <= q_acceptn;
    if (!armed || stall_progress === 1'b1) begin
      stall_from <= cycle;
    end else if (cycle - stall_from > stall_limit) begin
      `SK_ERR(("tb: watchdog, test %s made no progress for %0d cycles", test_name, stall_limit));
      $display("FAIL %s: no progress for %0d cycles", test_name, stall_limit);
      $fatal(1, "watchdog");
    end
  end

endmodule
