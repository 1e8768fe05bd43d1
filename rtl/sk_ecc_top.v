module sk_ecc_top #(
    parameter DATA_W     = 256,
    parameter ECC_T      = 2,
    parameter GF_M       = 9,
    parameter BANKS      = 16,
    parameter ROWS       = 33554432 / (BANKS * DATA_W),
    parameter PORTS      = 4,
    parameter ID_W       = 6,
    parameter ADDR_W     = 32,
    parameter SPARE_ROWS = 4
) (
    input clk,
    input rst_n,

    // axi write address
    input  [       PORTS-1:0] s_axi_awvalid,
    output [       PORTS-1:0] s_axi_awready,
    input  [  PORTS*ID_W-1:0] s_axi_awid,
    input  [PORTS*ADDR_W-1:0] s_axi_awaddr,
    input  [     PORTS*8-1:0] s_axi_awlen,
    input  [     PORTS*3-1:0] s_axi_awsize,
    input  [     PORTS*2-1:0] s_axi_awburst,
    input  [       PORTS-1:0] s_axi_awlock,

    // axi write data
    input  [         PORTS-1:0] s_axi_wvalid,
    output [         PORTS-1:0] s_axi_wready,
    input  [  PORTS*DATA_W-1:0] s_axi_wdata,
    input  [PORTS*DATA_W/8-1:0] s_axi_wstrb,
    input  [         PORTS-1:0] s_axi_wlast,

    // axi write response
    output [     PORTS-1:0] s_axi_bvalid,
    input  [     PORTS-1:0] s_axi_bready,
    output [PORTS*ID_W-1:0] s_axi_bid,
    output [   PORTS*2-1:0] s_axi_bresp,

    // axi read address
    input  [       PORTS-1:0] s_axi_arvalid,
    output [       PORTS-1:0] s_axi_arready,
    input  [  PORTS*ID_W-1:0] s_axi_arid,
    input  [PORTS*ADDR_W-1:0] s_axi_araddr,
    input  [     PORTS*8-1:0] s_axi_arlen,
    input  [     PORTS*3-1:0] s_axi_arsize,
    input  [     PORTS*2-1:0] s_axi_arburst,
    input  [       PORTS-1:0] s_axi_arlock,

    // axi read data
    output [       PORTS-1:0] s_axi_rvalid,
    input  [       PORTS-1:0] s_axi_rready,
    output [  PORTS*ID_W-1:0] s_axi_rid,
    output [PORTS*DATA_W-1:0] s_axi_rdata,
    output [     PORTS*2-1:0] s_axi_rresp,
    output [       PORTS-1:0] s_axi_rlast,
    output [       PORTS-1:0] s_axi_rpoison,

    // apb4
    input         apb_psel,
    input         apb_penable,
    input         apb_pwrite,
    input  [11:0] apb_paddr,
    input  [31:0] apb_pwdata,
    input  [ 3:0] apb_pstrb,
    input  [ 2:0] apb_pprot,
    output [31:0] apb_prdata,
    output        apb_pready,
    output        apb_pslverr,

    // q-channels
    input  [BANKS-1:0] q_reqn,
    output [BANKS-1:0] q_acceptn,
    output [BANKS-1:0] q_deny,
    output [BANKS-1:0] q_active,

    // injection strap
    input inj_strap,

    // chirp timing
    input chirp_ramp,

    // safety manager
    output alarm_ce,
    output alarm_ue,
    output alarm_hard,
    output alarm_cfg,
    output alarm_dec,
    output irq
);

  `include "sk_params.vh"
  `include "sk_hash.vh"
  `include "sk_regs_map.vh"
  `include "sk_spare.vh"

  // repair results that mark the hard-fault list (retirement, lanes, command), spares in use
  localparam MK_N = 2;
  localparam USED_W = 4;

  // reset
  wire top_rst_n;

  sk_reset_sync u_reset_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(top_rst_n)
  );

  // crossbar requester buses
  wire [    NREQ*BANKS-1:0] xb_req;
  wire [ STREAMS*BANKS-1:0] xb_head;
  wire [    NREQ*BANKS-1:0] xb_gnt;
  wire [          NREQ-1:0] xb_acc_valid;
  wire [   NREQ*BANK_W-1:0] xb_acc_bank;
  wire [          NREQ-1:0] xb_acc_we;
  wire [    NREQ*ROW_W-1:0] xb_acc_row;
  wire [ NREQ*STORED_W-1:0] xb_acc_code;
  wire [    NREQ*TAG_W-1:0] xb_acc_tag;
  wire [    NREQ*BANKS-1:0] req_pend;
  wire [    NREQ*BANKS-1:0] req_queued;
  wire [    NREQ*HAZ_N-1:0] req_lock_wait;

  // bank side of the crossbar
  wire [         BANKS-1:0] bk_in_valid;
  wire [         BANKS-1:0] bk_in_we;
  wire [   BANKS*ROW_W-1:0] bk_in_row;
  wire [BANKS*STORED_W-1:0] bk_in_code;
  wire [   BANKS*REQ_W-1:0] bk_in_src;
  wire [   BANKS*TAG_W-1:0] bk_in_tag;
  wire [         BANKS-1:0] bk_out_valid;
  wire [   BANKS*REQ_W-1:0] bk_out_src;
  wire [   BANKS*TAG_W-1:0] bk_out_tag;
  wire [BANKS*STORED_W-1:0] bk_out_code;
  wire [   BANKS*ROW_W-1:0] bk_out_row;

  // lanes; port lanes use the fast outputs, the rmw lane the raw word
  wire [         LANES-1:0] ln_valid;
  wire [LANES*STORED_W-1:0] ln_code;
  wire [  LANES*FOLD_W-1:0] ln_fold;
  wire [   LANES*TAG_W-1:0] ln_tag;
  wire [         LANES-1:0] ln_chk_valid;
  wire [LANES*STORED_W-1:0] ln_chk_code;
  wire [  LANES*FOLD_W-1:0] ln_chk_fold;
  /* verilator lint_off UNUSEDSIGNAL */
  // each lane's user takes a subset of the lane outputs
  wire [         LANES-1:0] ln_fast_valid;
  wire [  LANES*DATA_W-1:0] ln_fast_data;
  wire [   LANES*TAG_W-1:0] ln_fast_tag;
  wire [  LANES*FOLD_W-1:0] ln_fast_fold;
  wire [         LANES-1:0] ln_fast_fault;
  wire [         LANES-1:0] ln_out_valid;
  wire [       LANES*3-1:0] ln_out_status;
  wire [       LANES*2-1:0] ln_out_count;
  wire [  LANES*DATA_W-1:0] ln_out_data;
  wire [LANES*STORED_W-1:0] ln_out_raw;
  wire [   LANES*SYN_W-1:0] ln_out_syndrome;
  wire [  LANES*FOLD_W-1:0] ln_out_fold;
  wire [   LANES*TAG_W-1:0] ln_out_tag;
  wire [         LANES-1:0] ln_out_fault;
  wire [         LANES-1:0] ln_out_fault_new;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [         LANES-1:0] ev_valid;
  wire [         LANES-1:0] ev_inj;
  wire [         LANES-1:0] ev_flip;
  wire [         LANES-1:0] ev_spare;
  wire [         LANES-1:0] ev_norep;

  // lane inputs after the read-return fault point
  wire [         LANES-1:0] ln_flip_en;
  wire [LANES*FLIP_REP-1:0] ln_flip_rep;
  wire [LANES*FLIP_REP-1:0] ln_chk_rep;
  wire [      STORED_W-1:0] ln_flip_code;
  wire [        FOLD_W-1:0] ln_flip_fold;

  // decoder-fault flag to the rmw engine, decoder-fault events to the log
  wire                      rmw_ln_fault;
  wire [         LANES-1:0] dc_out_valid;
  wire [  LANES*FOLD_W-1:0] dc_out_fold;
  wire [   LANES*TAG_W-1:0] dc_out_tag;
  wire [         LANES-1:0] dc_fast_valid;
  wire [  LANES*FOLD_W-1:0] dc_fast_fold;
  wire [   LANES*TAG_W-1:0] dc_fast_tag;

  // hazard table broadcast
  wire [         HAZ_N-1:0] lock_valid;
  wire [  HAZ_N*WORD_W-1:0] lock_word;
  /* verilator lint_off UNUSEDSIGNAL */
  /* verilator lint_on UNUSEDSIGNAL */
  wire [         BANKS-1:0] haz_bank_busy;

  // rmw intake and completion
  wire [         PORTS-1:0] rmw_in_valid;
  wire [         PORTS-1:0] rmw_in_ready;
  wire [  PORTS*WORD_W-1:0] rmw_in_word;
  wire [  PORTS*BANK_W-1:0] rmw_in_bank;
  wire [  PORTS*DATA_W-1:0] rmw_in_data;
  wire [  PORTS*STRB_W-1:0] rmw_in_strb;
  wire [   PORTS*TAG_W-1:0] rmw_in_tag;
  wire [         PORTS-1:0] rmw_done_valid;
  wire [   PORTS*TAG_W-1:0] rmw_done_tag;
  wire [         PORTS-1:0] rmw_done_err;

  // scrubber write-back and injection intake
  wire                      scrub_wb_valid;
  wire                      scrub_wb_ready;
  wire [        WORD_W-1:0] scrub_wb_word;
  wire [        BANK_W-1:0] scrub_wb_bank;
  wire [         BANKS-1:0] scrub_wb_pend;
  wire                      scrub_urgent;
  wire                      inj_valid;
  wire                      inj_ready;
  wire [        WORD_W-1:0] inj_word;
  wire [        BANK_W-1:0] inj_bank;
  wire [      STORED_W-1:0] inj_mask;
  wire [         BANKS-1:0] bk_addr_flip_en;
  wire [         ROW_W-1:0] bk_addr_flip;

  // bank state
  wire [         BANKS-1:0] bank_run;
  wire [         BANKS-1:0] bank_clk_en;
  wire [         BANKS-1:0] bank_waiting;
  wire [         BANKS-1:0] bank_acc_hold;
  wire                      axi_hold;
  wire [         BANKS-1:0] fill_start;
  wire [         BANKS-1:0] fill_valid;
  wire [   BANKS*ROW_W-1:0] fill_row;
  wire [         BANKS-1:0] fill_done;
  wire [         BANKS-1:0] exit_start;
  wire [         BANKS-1:0] exit_done;
  wire [         BANKS-1:0] bank_retained;
  wire [         BANKS-1:0] bank_in_pass;
  wire [         BANKS-1:0] bank_wr_valid;
  wire [   BANKS*ROW_W-1:0] bank_wr_row;

  // configuration
  wire [        NREQ*4-1:0] cfg_weight;
  wire [              15:0] cfg_ce_thresh;
  wire [              23:0] cfg_scrub_period;
  wire [              15:0] cfg_scrub_backlog;
  wire [         BANKS-1:0] cfg_exit_mode;
  wire [              15:0] cfg_irq_spacing;
  wire [          ST_W-1:0] cfg_irq_enable;
  wire                      cfg_scrub_enable;
  wire                      cfg_repair_auto;
  wire                      cfg_chirp_align;
  wire [      CH_CFG_W-1:0] cfg_chirp_guard;
  wire [      CH_CFG_W-1:0] cfg_chirp_window;
  wire                      cfg_mismatch;

  // patrol status
  wire [              31:0] sc_passes;
  wire [              31:0] sc_last_cycles;
  wire [        WORD_W-1:0] sc_pos;
  wire                      sc_on;
  wire                      sc_late;
  wire [              31:0] sc_forced;
  wire                      sc_forced_clear;

  // chirp window
  wire                      ch_level;
  wire                      ch_window;
  wire [    CH_COUNT_W-1:0] ch_count;

  // injection register window
  wire                      inj_strap_sync;
  wire                      ij_apb_wr;
  wire                      ij_wr_en;
  wire [               4:0] ij_wr_addr;
  wire [              31:0] ij_wdata;
  wire [               3:0] ij_wstrb;
  wire [               4:0] ij_rd_addr;
  wire [              31:0] ij_rd_data;
  wire                      ij_rd_map;
  wire                      ij_rd_ro;
  wire                      ij_unlocked;

  // remap entries of every bank, entry s of bank b at b * SPARE_ROWS + s
  wire [         MAP_N-1:0] bk_map_valid;
  wire [   MAP_N*ROW_W-1:0] bk_map_row;
  wire [         MAP_N-1:0] bk_map_par;
  wire [         BANKS-1:0] bk_map_perr;
  wire                      map_perr;

  // repair requests, hand-off to the rmw engine and results
  wire [         LANES-1:0] rq_valid;
  wire [  LANES*FOLD_W-1:0] rq_fold;
  wire [         LANES-1:0] rq_spare;
  wire                      cmd_valid;
  wire [     RP_FOLD_W-1:0] cmd_fold;
  wire                      rp_valid;
  wire                      rp_ready;
  wire [        WORD_W-1:0] rp_word;
  wire [        BANK_W-1:0] rp_bank;
  wire [   TAG_SPARE_W-1:0] rp_spare;
  wire                      rp_done_valid;
  wire [      RP_OUT_W-1:0] rp_done_outcome;
  wire [         BANKS-1:0] rp_bank_pend;
  wire [          MK_N-1:0] mk_valid;
  wire [   MK_N*FOLD_W-1:0] mk_fold;
  wire [          MK_N-1:0] mk_repaired;
  wire                      rs_refused;
  wire                      rs_valid;
  wire [     RP_CODE_W-1:0] rs_code;
  wire                      rs_trigger;
  wire [        FOLD_W-1:0] rs_fold;
  wire                      rs_busy;
  wire [   REPAIR_PEND_W:0] rs_pend_n;
  wire                      rs_inflight;
  wire [    RG_COUNT_W-1:0] rs_dropped;
  wire                      rs_dropped_clr;
  wire [  BANKS*USED_W-1:0] rs_spares_used;
  wire [         MAP_N-1:0] rs_map_valid;
  wire [   MAP_N*ROW_W-1:0] rs_map_row;
  wire [         MAP_N-1:0] rs_map_par;

  sk_sync3 #(
      .RESET_VALUE(1'b0)
  ) u_strap_sync (
      .clk(clk),
      .rst_n(top_rst_n),
      .sync_in(inj_strap),
      .sync_out(inj_strap_sync)
  );

  sk_sync3 #(
      .RESET_VALUE(1'b0)
  ) u_chirp_sync (
      .clk(clk),
      .rst_n(top_rst_n),
      .sync_in(chirp_ramp),
      .sync_out(ch_level)
  );

  sk_chirp #(
      .DATA_W(DATA_W),
      .ECC_T (ECC_T),
      .GF_M  (GF_M),
      .BANKS (BANKS),
      .ROWS  (ROWS),
      .PORTS (PORTS),
      .ID_W  (ID_W),
      .ADDR_W(ADDR_W)
  ) u_chirp (
      .clk             (clk),
      .rst_n           (top_rst_n),
      .ch_level        (ch_level),
      .cfg_chirp_align (cfg_chirp_align),
      .cfg_chirp_guard (cfg_chirp_guard),
      .cfg_chirp_window(cfg_chirp_window),
      .ch_window       (ch_window),
      .ch_count        (ch_count)
  );

  // axi ports and their reorder buffers
  genvar p;
  generate
    for (p = 0; p < PORTS; p = p + 1) begin : g_port
      wire             rob_alloc_valid;
      wire             rob_alloc_ready;
      wire [ROB_W-1:0] rob_alloc_slot;
      wire [ ID_W-1:0] rob_alloc_id;
      wire             rob_alloc_last;
      wire             rob_alloc_done;
      wire [      1:0] rob_alloc_resp;

      sk_axi_port #(
          .DATA_W(DATA_W),
          .ECC_T (ECC_T),
          .GF_M  (GF_M),
          .BANKS (BANKS),
          .ROWS  (ROWS),
          .PORTS (PORTS),
          .ID_W  (ID_W),
          .ADDR_W(ADDR_W)
      ) u_port (
          .clk            (clk),
          .rst_n          (top_rst_n),
          .s_axi_awvalid  (s_axi_awvalid[p]),
          .s_axi_awready  (s_axi_awready[p]),
          .s_axi_awid     (s_axi_awid[p*ID_W+:ID_W]),
          .s_axi_awaddr   (s_axi_awaddr[p*ADDR_W+:ADDR_W]),
          .s_axi_awlen    (s_axi_awlen[p*8+:8]),
          .s_axi_awsize   (s_axi_awsize[p*3+:3]),
          .s_axi_awburst  (s_axi_awburst[p*2+:2]),
          .s_axi_awlock   (s_axi_awlock[p]),
          .s_axi_wvalid   (s_axi_wvalid[p]),
          .s_axi_wready   (s_axi_wready[p]),
          .s_axi_wdata    (s_axi_wdata[p*DATA_W+:DATA_W]),
          .s_axi_wstrb    (s_axi_wstrb[p*STRB_W+:STRB_W]),
          .s_axi_wlast    (s_axi_wlast[p]),
          .s_axi_bvalid   (s_axi_bvalid[p]),
          .s_axi_bready   (s_axi_bready[p]),
          .s_axi_bid      (s_axi_bid[p*ID_W+:ID_W]),
          .s_axi_bresp    (s_axi_bresp[p*2+:2]),
          .s_axi_arvalid  (s_axi_arvalid[p]),
          .s_axi_arready  (s_axi_arready[p]),
          .s_axi_arid     (s_axi_arid[p*ID_W+:ID_W]),
          .s_axi_araddr   (s_axi_araddr[p*ADDR_W+:ADDR_W]),
          .s_axi_arlen    (s_axi_arlen[p*8+:8]),
          .s_axi_arsize   (s_axi_arsize[p*3+:3]),
          .s_axi_arburst  (s_axi_arburst[p*2+:2]),
          .s_axi_arlock   (s_axi_arlock[p]),
          .rob_alloc_valid(rob_alloc_valid),
          .rob_alloc_ready(rob_alloc_ready),
          .rob_alloc_slot (rob_alloc_slot),
          .rob_alloc_id   (rob_alloc_id),
          .rob_alloc_last (rob_alloc_last),
          .rob_alloc_done (rob_alloc_done),
          .rob_alloc_resp (rob_alloc_resp),
          .rd_req         (xb_req[(REQ_RD0+p)*BANKS+:BANKS]),
          .rd_head        (xb_head[(REQ_RD0+p)*BANKS+:BANKS]),
          .rd_gnt         (xb_gnt[(REQ_RD0+p)*BANKS+:BANKS]),
          .rd_acc_valid   (xb_acc_valid[REQ_RD0+p]),
          .rd_acc_bank    (xb_acc_bank[(REQ_RD0+p)*BANK_W+:BANK_W]),
          .rd_acc_we      (xb_acc_we[REQ_RD0+p]),
          .rd_acc_row     (xb_acc_row[(REQ_RD0+p)*ROW_W+:ROW_W]),
          .rd_acc_code    (xb_acc_code[(REQ_RD0+p)*STORED_W+:STORED_W]),
          .rd_acc_tag     (xb_acc_tag[(REQ_RD0+p)*TAG_W+:TAG_W]),
          .rd_pend        (req_pend[(REQ_RD0+p)*BANKS+:BANKS]),
          .rd_queued      (req_queued[(REQ_RD0+p)*BANKS+:BANKS]),
          .rd_lock_wait   (req_lock_wait[(REQ_RD0+p)*HAZ_N+:HAZ_N]),
          .wr_req         (xb_req[(REQ_WR0+p)*BANKS+:BANKS]),
          .wr_head        (xb_head[(REQ_WR0+p)*BANKS+:BANKS]),
          .wr_gnt         (xb_gnt[(REQ_WR0+p)*BANKS+:BANKS]),
          .wr_acc_valid   (xb_acc_valid[REQ_WR0+p]),
          .wr_acc_bank    (xb_acc_bank[(REQ_WR0+p)*BANK_W+:BANK_W]),
          .wr_acc_we      (xb_acc_we[REQ_WR0+p]),
          .wr_acc_row     (xb_acc_row[(REQ_WR0+p)*ROW_W+:ROW_W]),
          .wr_acc_code    (xb_acc_code[(REQ_WR0+p)*STORED_W+:STORED_W]),
          .wr_acc_tag     (xb_acc_tag[(REQ_WR0+p)*TAG_W+:TAG_W]),
          .wr_pend        (req_pend[(REQ_WR0+p)*BANKS+:BANKS]),
          .wr_queued      (req_queued[(REQ_WR0+p)*BANKS+:BANKS]),
          .wr_lock_wait   (req_lock_wait[(REQ_WR0+p)*HAZ_N+:HAZ_N]),
          .rmw_valid      (rmw_in_valid[p]),
          .rmw_ready      (rmw_in_ready[p]),
          .rmw_word       (rmw_in_word[p*WORD_W+:WORD_W]),
          .rmw_bank       (rmw_in_bank[p*BANK_W+:BANK_W]),
          .rmw_data       (rmw_in_data[p*DATA_W+:DATA_W]),
          .rmw_strb       (rmw_in_strb[p*STRB_W+:STRB_W]),
          .rmw_tag        (rmw_in_tag[p*TAG_W+:TAG_W]),
          .rmw_done_valid (rmw_done_valid[p]),
          .rmw_done_tag   (rmw_done_tag[p*TAG_W+:TAG_W]),
          .rmw_done_err   (rmw_done_err[p]),
          .lock_valid     (lock_valid),
          .lock_word      (lock_word),
          .bank_run       (bank_run),
          .axi_hold       (axi_hold)
      );

      // port lane outcomes into the reorder buffer
      wire rob_full_valid;
      assign rob_full_valid = ln_out_valid[p] && (ln_out_status[p*3+:3] != DEC_CLEAN);

      sk_rob #(
          .DATA_W(DATA_W),
          .ECC_T (ECC_T),
          .GF_M  (GF_M),
          .BANKS (BANKS),
          .ROWS  (ROWS),
          .PORTS (PORTS),
          .ID_W  (ID_W),
          .ADDR_W(ADDR_W)
      ) u_rob (
          .clk            (clk),
          .rst_n          (top_rst_n),
          .rob_alloc_valid(rob_alloc_valid),
          .rob_alloc_ready(rob_alloc_ready),
          .rob_alloc_slot (rob_alloc_slot),
          .rob_alloc_id   (rob_alloc_id),
          .rob_alloc_last (rob_alloc_last),
          .rob_alloc_done (rob_alloc_done),
          .rob_alloc_resp (rob_alloc_resp),
          .rob_fast_valid (ln_fast_valid[p]),
          .rob_fast_slot  (ln_fast_tag[p*TAG_W+:ROB_W]),
          .rob_fast_data  (ln_fast_data[p*DATA_W+:DATA_W]),
          .rob_fast_fault (ln_fast_fault[p]),
          .rob_full_valid (rob_full_valid),
          .rob_full_slot  (ln_out_tag[p*TAG_W+:ROB_W]),
          .rob_full_data  (ln_out_data[p*DATA_W+:DATA_W]),
          .rob_full_status(ln_out_status[p*3+:3]),
          .s_axi_rvalid   (s_axi_rvalid[p]),
          .s_axi_rready   (s_axi_rready[p]),
          .s_axi_rid      (s_axi_rid[p*ID_W+:ID_W]),
          .s_axi_rdata    (s_axi_rdata[p*DATA_W+:DATA_W]),
          .s_axi_rresp    (s_axi_rresp[p*2+:2]),
          .s_axi_rlast    (s_axi_rlast[p]),
          .s_axi_rpoison  (s_axi_rpoison[p])
      );
    end
  endgenerate

  // crossbar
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
      .rst_n       (top_rst_n),
      .xb_req      (xb_req),
      .xb_head     (xb_head),
      .xb_gnt      (xb_gnt),
      .xb_acc_valid(xb_acc_valid),
      .xb_acc_bank (xb_acc_bank),
      .xb_acc_we   (xb_acc_we),
      .xb_acc_row  (xb_acc_row),
      .xb_acc_code (xb_acc_code),
      .xb_acc_tag  (xb_acc_tag),
      .xb_weight   (cfg_weight),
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

  // banks and their power control
  genvar b;
  generate
    for (b = 0; b < BANKS; b = b + 1) begin : g_bank
      localparam [BANK_W-1:0] BANK_NUM = b;
      wire [NREQ-1:0] pend_of_bank;
      wire [NREQ-1:0] queued_of_bank;
      genvar r;
      for (r = 0; r < NREQ; r = r + 1) begin : g_pend
        assign pend_of_bank[r]   = req_pend[r*BANKS+b];
        assign queued_of_bank[r] = req_queued[r*BANKS+b];
      end
      assign bank_waiting[b] = |pend_of_bank || |queued_of_bank ||
          (inj_valid && inj_bank == BANK_NUM) || rp_bank_pend[b];

      sk_bank #(
          .DATA_W    (DATA_W),
          .ECC_T     (ECC_T),
          .GF_M      (GF_M),
          .BANKS     (BANKS),
          .ROWS      (ROWS),
          .PORTS     (PORTS),
          .ID_W      (ID_W),
          .ADDR_W    (ADDR_W),
          .SPARE_ROWS(SPARE_ROWS),
          .BANK_IDX  (b)
      ) u_bank (
          .clk            (clk),
          .rst_n          (top_rst_n),
          .bk_clk_en      (bank_clk_en[b]),
          .bk_in_valid    (bk_in_valid[b]),
          .bk_in_we       (bk_in_we[b]),
          .bk_in_row      (bk_in_row[b*ROW_W+:ROW_W]),
          .bk_in_code     (bk_in_code[b*STORED_W+:STORED_W]),
          .bk_in_src      (bk_in_src[b*REQ_W+:REQ_W]),
          .bk_in_tag      (bk_in_tag[b*TAG_W+:TAG_W]),
          .fill_valid     (fill_valid[b]),
          .fill_row       (fill_row[b*ROW_W+:ROW_W]),
          .bk_addr_flip_en(bk_addr_flip_en[b]),
          .bk_addr_flip   (bk_addr_flip),
          .bk_out_valid   (bk_out_valid[b]),
          .bk_out_src     (bk_out_src[b*REQ_W+:REQ_W]),
          .bk_out_tag     (bk_out_tag[b*TAG_W+:TAG_W]),
          .bk_out_code    (bk_out_code[b*STORED_W+:STORED_W]),
          .bk_out_row     (bk_out_row[b*ROW_W+:ROW_W]),
          .bk_map_valid   (bk_map_valid[b*SPARE_ROWS+:SPARE_ROWS]),
          .bk_map_row     (bk_map_row[b*SPARE_ROWS*ROW_W+:SPARE_ROWS*ROW_W]),
          .bk_map_par     (bk_map_par[b*SPARE_ROWS+:SPARE_ROWS]),
          .bk_map_perr    (bk_map_perr[b])
      );

      sk_pwr #(
          .DATA_W  (DATA_W),
          .ECC_T   (ECC_T),
          .GF_M    (GF_M),
          .BANKS   (BANKS),
          .ROWS    (ROWS),
          .PORTS   (PORTS),
          .ID_W    (ID_W),
          .ADDR_W  (ADDR_W),
          .BANK_IDX(b)
      ) u_pwr (
          .clk           (clk),
          .rst_n         (top_rst_n),
          .q_reqn        (q_reqn[b]),
          .q_acceptn     (q_acceptn[b]),
          .q_deny        (q_deny[b]),
          .q_active      (q_active[b]),
          .pwr_waiting   (bank_waiting[b]),
          .pwr_haz_busy  (haz_bank_busy[b]),
          .pwr_wb_pend   (scrub_wb_pend[b]),
          .pwr_exit_mode (cfg_exit_mode[b]),
          .pwr_run       (bank_run[b]),
          .pwr_acc_hold  (bank_acc_hold[b]),
          .pwr_clk_en    (bank_clk_en[b]),
          .pwr_retained  (bank_retained[b]),
          .pwr_in_pass   (bank_in_pass[b]),
          .pwr_fill_start(fill_start[b]),
          .pwr_fill_done (fill_done[b]),
          .pwr_exit_start(exit_start[b]),
          .pwr_exit_done (exit_done[b])
      );

      // bank writes seen by repeat-address detection, fill rows included
      assign bank_wr_valid[b] = fill_valid[b] || (bk_in_valid[b] && bk_in_we[b]);
      assign bank_wr_row[b*ROW_W+:ROW_W] = fill_valid[b] ? fill_row[b*ROW_W+:ROW_W] :
          bk_in_row[b*ROW_W+:ROW_W];
    end
  endgenerate

  // scrubber: fills, patrol and exit passes
  sk_scrub #(
      .DATA_W(DATA_W),
      .ECC_T (ECC_T),
      .GF_M  (GF_M),
      .BANKS (BANKS),
      .ROWS  (ROWS),
      .PORTS (PORTS),
      .ID_W  (ID_W),
      .ADDR_W(ADDR_W)
  ) u_scrub (
      .clk              (clk),
      .rst_n            (top_rst_n),
      .fill_start       (fill_start),
      .fill_valid       (fill_valid),
      .fill_row         (fill_row),
      .fill_done        (fill_done),
      .exit_start       (exit_start),
      .exit_done        (exit_done),
      .bank_run         (bank_run),
      .sc_req           (xb_req[REQ_SCRUB*BANKS+:BANKS]),
      .sc_gnt           (xb_gnt[REQ_SCRUB*BANKS+:BANKS]),
      .sc_acc_valid     (xb_acc_valid[REQ_SCRUB]),
      .sc_acc_bank      (xb_acc_bank[REQ_SCRUB*BANK_W+:BANK_W]),
      .sc_acc_we        (xb_acc_we[REQ_SCRUB]),
      .sc_acc_row       (xb_acc_row[REQ_SCRUB*ROW_W+:ROW_W]),
      .sc_acc_code      (xb_acc_code[REQ_SCRUB*STORED_W+:STORED_W]),
      .sc_acc_tag       (xb_acc_tag[REQ_SCRUB*TAG_W+:TAG_W]),
      .sc_ln_fast_valid (ln_fast_valid[LANE_SCRUB]),
      .sc_ln_fast_tag   (ln_fast_tag[LANE_SCRUB*TAG_W+:TAG_W]),
      .sc_ln_fast_fault (ln_fast_fault[LANE_SCRUB]),
      .sc_ln_valid      (ln_out_valid[LANE_SCRUB]),
      .sc_ln_status     (ln_out_status[LANE_SCRUB*3+:3]),
      .sc_ln_data       (ln_out_data[LANE_SCRUB*DATA_W+:DATA_W]),
      .sc_ln_raw        (ln_out_raw[LANE_SCRUB*STORED_W+:STORED_W]),
      .sc_ln_fold       (ln_out_fold[LANE_SCRUB*FOLD_W+:FOLD_W]),
      .sc_ln_tag        (ln_out_tag[LANE_SCRUB*TAG_W+:TAG_W]),
      .sc_ln_fault      (ln_out_fault[LANE_SCRUB]),
      .sc_wb_valid      (scrub_wb_valid),
      .sc_wb_ready      (scrub_wb_ready),
      .sc_wb_word       (scrub_wb_word),
      .sc_wb_bank       (scrub_wb_bank),
      .sc_wb_pend       (scrub_wb_pend),
      .scrub_urgent     (scrub_urgent),
      .cfg_scrub_enable (cfg_scrub_enable),
      .cfg_scrub_period (cfg_scrub_period),
      .cfg_scrub_backlog(cfg_scrub_backlog),
      .cfg_chirp_align  (cfg_chirp_align),
      .ch_window        (ch_window),
      .sc_forced        (sc_forced),
      .sc_forced_clear  (sc_forced_clear),
      .sc_passes        (sc_passes),
      .sc_last_cycles   (sc_last_cycles),
      .sc_pos           (sc_pos),
      .sc_on            (sc_on),
      .sc_late          (sc_late),
      .lock_valid       (lock_valid),
      .lock_word        (lock_word),
      .sc_lock_wait     (req_lock_wait[REQ_SCRUB*HAZ_N+:HAZ_N])
  );
  assign req_pend[REQ_SCRUB*BANKS+:BANKS]   = {BANKS{1'b0}};
  assign req_queued[REQ_SCRUB*BANKS+:BANKS] = {BANKS{1'b0}};
  assign req_queued[REQ_RMW*BANKS+:BANKS]   = {BANKS{1'b0}};

  // decoder lanes
  genvar l;
  genvar g;
  generate
    for (l = 0; l < LANES; l = l + 1) begin : g_lane
      // read-return fault point; the tag's top bit marks the word for the error log
      wire [STORED_W-1:0] ln_in_code;
      wire [  FOLD_W-1:0] ln_in_fold;
      wire [   TAG_W-1:0] ln_in_tag;
      wire [  FLIP_W-1:0] ln_flip_mask;
      wire [STORED_W-1:0] ln_chk_in_code;
      wire [  FOLD_W-1:0] ln_chk_in_fold;
      wire [  FLIP_W-1:0] ln_chk_mask;

      // each group of flipped bits takes its own copy of the lane enable
      for (g = 0; g < FLIP_W; g = g + 1) begin : g_flip
        assign ln_flip_mask[g] = ln_flip_rep[l*FLIP_REP+g/FLIP_GRP];
        assign ln_chk_mask[g]  = ln_chk_rep[l*FLIP_REP+g/FLIP_GRP];
      end

      assign ln_in_code = ln_code[l*STORED_W+:STORED_W] ^
          (ln_flip_code & ln_flip_mask[STORED_W-1:0]);
      assign ln_in_fold = ln_fold[l*FOLD_W+:FOLD_W] ^
          (ln_flip_fold & ln_flip_mask[FLIP_W-1:STORED_W]);
      assign ln_in_tag = ln_tag[l*TAG_W+:TAG_W] | ({{(TAG_W - 1) {1'b0}}, ln_flip_en[l]} << TAG_INJ);
      assign ln_chk_in_code = ln_chk_code[l*STORED_W+:STORED_W] ^
          (ln_flip_code & ln_chk_mask[STORED_W-1:0]);
      assign ln_chk_in_fold = ln_chk_fold[l*FOLD_W+:FOLD_W] ^
          (ln_flip_fold & ln_chk_mask[FLIP_W-1:STORED_W]);

      // decoder copies; the comparator carries the tag, so the copies take one constant bit
      /* verilator lint_off UNUSEDSIGNAL */
      wire                primary_fast_valid;
      wire [  DATA_W-1:0] primary_fast_data;
      wire                primary_fast_tag;
      wire                primary_out_valid;
      wire [         2:0] primary_out_status;
      wire [         1:0] primary_out_count;
      wire [  DATA_W-1:0] primary_out_data;
      wire [STORED_W-1:0] primary_out_raw;
      wire [   SYN_W-1:0] primary_out_syndrome;
      wire [  FOLD_W-1:0] primary_out_fold;
      wire                primary_out_tag;
      wire [ ROOTS_W-1:0] primary_out_roots;
      wire                checker_fast_valid;
      wire [  DATA_W-1:0] checker_fast_data;
      wire                checker_fast_tag;
      wire                checker_out_valid;
      wire [         2:0] checker_out_status;
      wire [         1:0] checker_out_count;
      wire [  DATA_W-1:0] checker_out_data;
      wire [STORED_W-1:0] checker_out_raw;
      wire [   SYN_W-1:0] checker_out_syndrome;
      wire [  FOLD_W-1:0] checker_out_fold;
      wire                checker_out_tag;
      wire [ ROOTS_W-1:0] checker_out_roots;
      /* verilator lint_on UNUSEDSIGNAL */

      sk_bch_dec #(
          .GF_M  (GF_M),
          .ECC_T (ECC_T),
          .DATA_W(DATA_W),
          .FOLD_W(FOLD_W),
          .TAG_W (1)
      ) u_dec (
          .clk             (clk),
          .rst_n           (top_rst_n),
          .dec_in_valid    (ln_valid[l]),
          .dec_in_code     (ln_in_code),
          .dec_in_fold     (ln_in_fold),
          .dec_in_tag      (1'b0),
          .dec_fast_valid  (primary_fast_valid),
          .dec_fast_data   (primary_fast_data),
          .dec_fast_tag    (primary_fast_tag),
          .dec_out_valid   (primary_out_valid),
          .dec_out_status  (primary_out_status),
          .dec_out_count   (primary_out_count),
          .dec_out_data    (primary_out_data),
          .dec_out_raw     (primary_out_raw),
          .dec_out_syndrome(primary_out_syndrome),
          .dec_out_fold    (primary_out_fold),
          .dec_out_tag     (primary_out_tag),
          .dec_out_roots   (primary_out_roots)
      );

      // kept as its own instance, so that synthesis does not share logic between the copies
      (* keep = "true" *)
      sk_bch_dec #(
          .GF_M  (GF_M),
          .ECC_T (ECC_T),
          .DATA_W(DATA_W),
          .FOLD_W(FOLD_W),
          .TAG_W (1)
      ) u_chk (
          .clk             (clk),
          .rst_n           (top_rst_n),
          .dec_in_valid    (ln_chk_valid[l]),
          .dec_in_code     (ln_chk_in_code),
          .dec_in_fold     (ln_chk_in_fold),
          .dec_in_tag      (1'b0),
          .dec_fast_valid  (checker_fast_valid),
          .dec_fast_data   (checker_fast_data),
          .dec_fast_tag    (checker_fast_tag),
          .dec_out_valid   (checker_out_valid),
          .dec_out_status  (checker_out_status),
          .dec_out_count   (checker_out_count),
          .dec_out_data    (checker_out_data),
          .dec_out_raw     (checker_out_raw),
          .dec_out_syndrome(checker_out_syndrome),
          .dec_out_fold    (checker_out_fold),
          .dec_out_tag     (checker_out_tag),
          .dec_out_roots   (checker_out_roots)
      );

      // token pipeline, comparison and lane output register
      sk_dec_cmp #(
          .DATA_W(DATA_W),
          .ECC_T (ECC_T),
          .GF_M  (GF_M),
          .BANKS (BANKS),
          .ROWS  (ROWS),
          .PORTS (PORTS),
          .ID_W  (ID_W),
          .ADDR_W(ADDR_W),
          .LANE  (l)
      ) u_cmp (
          .clk                 (clk),
          .rst_n               (top_rst_n),
          .cmp_in_valid        (ln_valid[l]),
          .cmp_in_tag          (ln_in_tag),
          .cmp_in_fold         (ln_in_fold),
          .primary_fast_valid  (primary_fast_valid),
          .primary_fast_data   (primary_fast_data),
          .primary_out_valid   (primary_out_valid),
          .primary_out_status  (primary_out_status),
          .primary_out_count   (primary_out_count),
          .primary_out_data    (primary_out_data),
          .primary_out_raw     (primary_out_raw),
          .primary_out_syndrome(primary_out_syndrome),
          .primary_out_roots   (primary_out_roots),
          .checker_fast_valid  (checker_fast_valid),
          .checker_fast_data   (checker_fast_data),
          .checker_out_valid   (checker_out_valid),
          .checker_out_status  (checker_out_status),
          .checker_out_count   (checker_out_count),
          .checker_out_data    (checker_out_data),
          .checker_out_syndrome(checker_out_syndrome),
          .checker_out_roots   (checker_out_roots),
          .ln_fast_valid       (ln_fast_valid[l]),
          .ln_fast_data        (ln_fast_data[l*DATA_W+:DATA_W]),
          .ln_fast_tag         (ln_fast_tag[l*TAG_W+:TAG_W]),
          .ln_fast_fold        (ln_fast_fold[l*FOLD_W+:FOLD_W]),
          .ln_fast_fault       (ln_fast_fault[l]),
          .ln_out_valid        (ln_out_valid[l]),
          .ln_out_status       (ln_out_status[l*3+:3]),
          .ln_out_count        (ln_out_count[l*2+:2]),
          .ln_out_data         (ln_out_data[l*DATA_W+:DATA_W]),
          .ln_out_raw          (ln_out_raw[l*STORED_W+:STORED_W]),
          .ln_out_syndrome     (ln_out_syndrome[l*SYN_W+:SYN_W]),
          .ln_out_fold         (ln_out_fold[l*FOLD_W+:FOLD_W]),
          .ln_out_tag          (ln_out_tag[l*TAG_W+:TAG_W]),
          .ln_out_fault        (ln_out_fault[l]),
          .ln_out_fault_new    (ln_out_fault_new[l])
      );

      // a flagged access is a decoder fault, not an event of its bank
      assign ev_valid[l] = ln_out_valid[l] && (ln_out_status[l*3+:3] != DEC_CLEAN) &&
          !ln_out_fault[l];
      assign ev_inj[l] = ln_out_tag[l*TAG_W+TAG_INJ];
      assign ev_flip[l] = ln_out_tag[l*TAG_W+TAG_FLIP];
      assign ev_spare[l] = ln_out_tag[l*TAG_W+TAG_REMAP];

      // only the rmw engine sets the repair mark, on a repair's copy read
      if (l == LANE_RMW) begin : g_norep
        assign ev_norep[l] = ln_out_tag[l*TAG_W+TAG_REPAIR];
      end else begin : g_rep
        assign ev_norep[l] = 1'b0;
      end
    end
  endgenerate

  // decoder-fault flag of the engine lane
  assign rmw_ln_fault = ln_out_fault[LANE_RMW];

  // decoder-fault events; a slow-exit event belongs to an older access than a fast-point event
  assign dc_out_valid = ln_out_valid & ln_out_fault_new;
  assign dc_out_fold = ln_out_fold;
  assign dc_out_tag = ln_out_tag;
  assign dc_fast_valid = ln_fast_valid & ln_fast_fault;
  assign dc_fast_fold = ln_fast_fold;
  assign dc_fast_tag = ln_fast_tag;

  // no address handshake in any bank's last three drain cycles
  assign axi_hold = |bank_acc_hold;

  // error injection
  sk_inject #(
      .DATA_W(DATA_W),
      .ECC_T (ECC_T),
      .GF_M  (GF_M),
      .BANKS (BANKS),
      .ROWS  (ROWS),
      .PORTS (PORTS),
      .ID_W  (ID_W),
      .ADDR_W(ADDR_W)
  ) u_inject (
      .clk            (clk),
      .rst_n          (top_rst_n),
      .inj_strap      (inj_strap_sync),
      .ij_apb_wr      (ij_apb_wr),
      .ij_wr_en       (ij_wr_en),
      .ij_wr_addr     (ij_wr_addr),
      .ij_wdata       (ij_wdata),
      .ij_wstrb       (ij_wstrb),
      .ij_rd_addr     (ij_rd_addr),
      .ij_rd_data     (ij_rd_data),
      .ij_rd_map      (ij_rd_map),
      .ij_rd_ro       (ij_rd_ro),
      .ij_unlocked    (ij_unlocked),
      .bk_in_valid    (bk_in_valid),
      .bk_in_src      (bk_in_src),
      .bk_in_row      (bk_in_row),
      .bk_out_valid   (bk_out_valid),
      .bk_out_src     (bk_out_src),
      .bk_out_row     (bk_out_row),
      .inj_valid      (inj_valid),
      .inj_ready      (inj_ready),
      .inj_word       (inj_word),
      .inj_bank       (inj_bank),
      .inj_mask       (inj_mask),
      .ln_flip_en     (ln_flip_en),
      .ln_flip_rep    (ln_flip_rep),
      .ln_chk_rep     (ln_chk_rep),
      .ln_flip_code   (ln_flip_code),
      .ln_flip_fold   (ln_flip_fold),
      .bk_addr_flip_en(bk_addr_flip_en),
      .bk_addr_flip   (bk_addr_flip)
  );

  // read-modify-write engine and hazard table
  sk_rmw #(
      .DATA_W(DATA_W),
      .ECC_T (ECC_T),
      .GF_M  (GF_M),
      .BANKS (BANKS),
      .ROWS  (ROWS),
      .PORTS (PORTS),
      .ID_W  (ID_W),
      .ADDR_W(ADDR_W)
  ) u_rmw (
      .clk             (clk),
      .rst_n           (top_rst_n),
      .in_port_valid   (rmw_in_valid),
      .in_port_ready   (rmw_in_ready),
      .in_port_word    (rmw_in_word),
      .in_port_bank    (rmw_in_bank),
      .in_port_data    (rmw_in_data),
      .in_port_strb    (rmw_in_strb),
      .in_port_tag     (rmw_in_tag),
      .in_scrub_valid  (scrub_wb_valid),
      .in_scrub_ready  (scrub_wb_ready),
      .in_scrub_word   (scrub_wb_word),
      .in_scrub_bank   (scrub_wb_bank),
      .in_inj_valid    (inj_valid),
      .in_inj_ready    (inj_ready),
      .in_inj_word     (inj_word),
      .in_inj_bank     (inj_bank),
      .in_inj_mask     (inj_mask),
      .in_rep_valid    (rp_valid),
      .in_rep_ready    (rp_ready),
      .in_rep_word     (rp_word),
      .in_rep_bank     (rp_bank),
      .in_rep_spare    (rp_spare),
      .bank_run        (bank_run),
      .lock_valid      (lock_valid),
      .lock_word       (lock_word),
      .lock_wait       (req_lock_wait),
      .xb_acc_valid    (xb_acc_valid),
      .xb_acc_bank     (xb_acc_bank),
      .rmw_req         (xb_req[REQ_RMW*BANKS+:BANKS]),
      .rmw_gnt         (xb_gnt[REQ_RMW*BANKS+:BANKS]),
      .rmw_acc_valid   (xb_acc_valid[REQ_RMW]),
      .rmw_acc_bank    (xb_acc_bank[REQ_RMW*BANK_W+:BANK_W]),
      .rmw_acc_we      (xb_acc_we[REQ_RMW]),
      .rmw_acc_row     (xb_acc_row[REQ_RMW*ROW_W+:ROW_W]),
      .rmw_acc_code    (xb_acc_code[REQ_RMW*STORED_W+:STORED_W]),
      .rmw_acc_tag     (xb_acc_tag[REQ_RMW*TAG_W+:TAG_W]),
      .rmw_ln_valid    (ln_out_valid[LANE_RMW]),
      .rmw_ln_status   (ln_out_status[LANE_RMW*3+:3]),
      .rmw_ln_data     (ln_out_data[LANE_RMW*DATA_W+:DATA_W]),
      .rmw_ln_raw      (ln_out_raw[LANE_RMW*STORED_W+:STORED_W]),
      .rmw_ln_tag      (ln_out_tag[LANE_RMW*TAG_W+:TAG_W]),
      .rmw_ln_fault    (rmw_ln_fault),
      .done_valid      (rmw_done_valid),
      .done_tag        (rmw_done_tag),
      .done_err        (rmw_done_err),
      .rep_done_valid  (rp_done_valid),
      .rep_done_outcome(rp_done_outcome),
      .haz_bank_busy   (haz_bank_busy)
  );
  assign req_pend[REQ_RMW*BANKS+:BANKS]      = haz_bank_busy;
  assign req_lock_wait[REQ_RMW*HAZ_N+:HAZ_N] = {HAZ_N{1'b0}};

  // error log and registers
  wire                     el_status_w1c;
  wire [         ST_W-1:0] el_status_w1c_mask;
  wire [        BANKS-1:0] el_ce_clr;
  wire                     el_ue_clr;
  wire                     el_addr_clr;
  wire                     el_poison_clr;
  wire                     el_first_clr;
  wire                     el_last_clr;
  wire                     el_hard_clr;
  wire                     el_hard_list_clr;
  wire [             15:0] el_hard_count;
  wire [         HARD_W:0] el_hard_n;
  wire                     el_hard_ovf;
  wire [       HARD_N-1:0] el_hard_valid;
  wire [HARD_N*FOLD_W-1:0] el_hard_addr;
  wire [     BANKS*16-1:0] el_ce_count;
  wire [             15:0] el_ue_count;
  wire [             15:0] el_addr_count;
  wire [             15:0] el_poison_count;
  wire                     el_first_valid;
  wire [              2:0] el_first_kind;
  wire [              3:0] el_first_src;
  wire [       FOLD_W-1:0] el_first_addr;
  wire [        SYN_W-1:0] el_first_syn;
  wire                     el_last_valid;
  wire [              2:0] el_last_kind;
  wire [              3:0] el_last_src;
  wire [       FOLD_W-1:0] el_last_addr;
  wire [        SYN_W-1:0] el_last_syn;
  wire [         ST_W-1:0] el_status;
  wire [       HARD_N-1:0] el_hard_repaired;
  wire [       HARD_N-1:0] el_hard_refused;
  wire [      LANES*3-1:0] ev_status;
  wire                     el_dec_clr;
  wire                     el_dec_first_clr;
  wire                     el_dec_last_clr;
  wire [             15:0] el_dec_count;
  wire                     el_dec_first_valid;
  wire [              3:0] el_dec_first_src;
  wire [              2:0] el_dec_first_read;
  wire                     el_dec_first_slow;
  wire [       FOLD_W-1:0] el_dec_first_addr;
  wire                     el_dec_last_valid;
  wire [              3:0] el_dec_last_src;
  wire [              2:0] el_dec_last_read;
  wire                     el_dec_last_slow;
  wire [       FOLD_W-1:0] el_dec_last_addr;

  assign ev_status = ln_out_status;
  assign map_perr  = |bk_map_perr;

  sk_errlog #(
      .DATA_W(DATA_W),
      .ECC_T (ECC_T),
      .GF_M  (GF_M),
      .BANKS (BANKS),
      .ROWS  (ROWS),
      .PORTS (PORTS),
      .ID_W  (ID_W),
      .ADDR_W(ADDR_W)
  ) u_errlog (
      .clk               (clk),
      .rst_n             (top_rst_n),
      .ev_valid          (ev_valid),
      .ev_status         (ev_status),
      .ev_fold           (ln_out_fold),
      .ev_syn            (ln_out_syndrome),
      .ev_inj            (ev_inj),
      .ev_flip           (ev_flip),
      .ev_spare          (ev_spare),
      .ev_norep          (ev_norep),
      .ev_scrub_late     (sc_late),
      .dc_out_valid      (dc_out_valid),
      .dc_out_fold       (dc_out_fold),
      .dc_out_tag        (dc_out_tag),
      .dc_fast_valid     (dc_fast_valid),
      .dc_fast_fold      (dc_fast_fold),
      .dc_fast_tag       (dc_fast_tag),
      .el_wr_valid       (bank_wr_valid),
      .el_wr_row         (bank_wr_row),
      .cfg_ce_thresh     (cfg_ce_thresh),
      .cfg_irq_enable    (cfg_irq_enable),
      .cfg_irq_spacing   (cfg_irq_spacing),
      .cfg_mismatch      (cfg_mismatch),
      .map_perr          (map_perr),
      .rs_refused        (rs_refused),
      .mk_valid          (mk_valid),
      .mk_fold           (mk_fold),
      .mk_repaired       (mk_repaired),
      .rq_valid          (rq_valid),
      .rq_fold           (rq_fold),
      .rq_spare          (rq_spare),
      .el_status_w1c     (el_status_w1c),
      .el_status_w1c_mask(el_status_w1c_mask),
      .el_ce_clr         (el_ce_clr),
      .el_ue_clr         (el_ue_clr),
      .el_addr_clr       (el_addr_clr),
      .el_poison_clr     (el_poison_clr),
      .el_first_clr      (el_first_clr),
      .el_last_clr       (el_last_clr),
      .el_hard_clr       (el_hard_clr),
      .el_hard_list_clr  (el_hard_list_clr),
      .el_dec_clr        (el_dec_clr),
      .el_dec_first_clr  (el_dec_first_clr),
      .el_dec_last_clr   (el_dec_last_clr),
      .el_ce_count       (el_ce_count),
      .el_ue_count       (el_ue_count),
      .el_addr_count     (el_addr_count),
      .el_poison_count   (el_poison_count),
      .el_first_valid    (el_first_valid),
      .el_first_kind     (el_first_kind),
      .el_first_src      (el_first_src),
      .el_first_addr     (el_first_addr),
      .el_first_syn      (el_first_syn),
      .el_last_valid     (el_last_valid),
      .el_last_kind      (el_last_kind),
      .el_last_src       (el_last_src),
      .el_last_addr      (el_last_addr),
      .el_last_syn       (el_last_syn),
      .el_hard_count     (el_hard_count),
      .el_hard_n         (el_hard_n),
      .el_hard_ovf       (el_hard_ovf),
      .el_hard_valid     (el_hard_valid),
      .el_hard_addr      (el_hard_addr),
      .el_hard_repaired  (el_hard_repaired),
      .el_hard_refused   (el_hard_refused),
      .el_dec_count      (el_dec_count),
      .el_dec_first_valid(el_dec_first_valid),
      .el_dec_first_src  (el_dec_first_src),
      .el_dec_first_read (el_dec_first_read),
      .el_dec_first_slow (el_dec_first_slow),
      .el_dec_first_addr (el_dec_first_addr),
      .el_dec_last_valid (el_dec_last_valid),
      .el_dec_last_src   (el_dec_last_src),
      .el_dec_last_read  (el_dec_last_read),
      .el_dec_last_slow  (el_dec_last_slow),
      .el_dec_last_addr  (el_dec_last_addr),
      .el_status         (el_status),
      .alarm_ce          (alarm_ce),
      .alarm_ue          (alarm_ue),
      .alarm_hard        (alarm_hard),
      .alarm_cfg         (alarm_cfg),
      .alarm_dec         (alarm_dec),
      .irq               (irq)
  );

  sk_regs #(
      .DATA_W    (DATA_W),
      .ECC_T     (ECC_T),
      .GF_M      (GF_M),
      .BANKS     (BANKS),
      .ROWS      (ROWS),
      .PORTS     (PORTS),
      .ID_W      (ID_W),
      .ADDR_W    (ADDR_W),
      .SPARE_ROWS(SPARE_ROWS)
  ) u_regs (
      .clk               (clk),
      .rst_n             (top_rst_n),
      .apb_psel          (apb_psel),
      .apb_penable       (apb_penable),
      .apb_pwrite        (apb_pwrite),
      .apb_paddr         (apb_paddr),
      .apb_pwdata        (apb_pwdata),
      .apb_pstrb         (apb_pstrb),
      .apb_pprot         (apb_pprot),
      .apb_prdata        (apb_prdata),
      .apb_pready        (apb_pready),
      .apb_pslverr       (apb_pslverr),
      .cfg_weight        (cfg_weight),
      .cfg_ce_thresh     (cfg_ce_thresh),
      .cfg_scrub_period  (cfg_scrub_period),
      .cfg_scrub_backlog (cfg_scrub_backlog),
      .cfg_exit_mode     (cfg_exit_mode),
      .cfg_irq_spacing   (cfg_irq_spacing),
      .cfg_irq_enable    (cfg_irq_enable),
      .cfg_scrub_enable  (cfg_scrub_enable),
      .cfg_repair_auto   (cfg_repair_auto),
      .cfg_chirp_align   (cfg_chirp_align),
      .cfg_chirp_guard   (cfg_chirp_guard),
      .cfg_chirp_window  (cfg_chirp_window),
      .cfg_mismatch      (cfg_mismatch),
      .bank_run          (bank_run),
      .bank_retained     (bank_retained),
      .bank_in_pass      (bank_in_pass),
      .sc_passes         (sc_passes),
      .sc_last_cycles    (sc_last_cycles),
      .sc_pos            (sc_pos),
      .sc_on             (sc_on),
      .sc_forced         (sc_forced),
      .sc_forced_clear   (sc_forced_clear),
      .ch_window         (ch_window),
      .ch_count          (ch_count),
      .ij_apb_wr         (ij_apb_wr),
      .ij_wr_en          (ij_wr_en),
      .ij_wr_addr        (ij_wr_addr),
      .ij_wdata          (ij_wdata),
      .ij_wstrb          (ij_wstrb),
      .ij_rd_addr        (ij_rd_addr),
      .ij_rd_data        (ij_rd_data),
      .ij_rd_map         (ij_rd_map),
      .ij_rd_ro          (ij_rd_ro),
      .ij_unlocked       (ij_unlocked),
      .el_status_w1c     (el_status_w1c),
      .el_status_w1c_mask(el_status_w1c_mask),
      .el_ce_clr         (el_ce_clr),
      .el_ue_clr         (el_ue_clr),
      .el_addr_clr       (el_addr_clr),
      .el_poison_clr     (el_poison_clr),
      .el_first_clr      (el_first_clr),
      .el_last_clr       (el_last_clr),
      .el_hard_clr       (el_hard_clr),
      .el_hard_list_clr  (el_hard_list_clr),
      .el_dec_clr        (el_dec_clr),
      .el_dec_first_clr  (el_dec_first_clr),
      .el_dec_last_clr   (el_dec_last_clr),
      .el_ce_count       (el_ce_count),
      .el_ue_count       (el_ue_count),
      .el_addr_count     (el_addr_count),
      .el_poison_count   (el_poison_count),
      .el_first_valid    (el_first_valid),
      .el_first_kind     (el_first_kind),
      .el_first_src      (el_first_src),
      .el_first_addr     (el_first_addr),
      .el_first_syn      (el_first_syn),
      .el_last_valid     (el_last_valid),
      .el_last_kind      (el_last_kind),
      .el_last_src       (el_last_src),
      .el_last_addr      (el_last_addr),
      .el_last_syn       (el_last_syn),
      .el_hard_count     (el_hard_count),
      .el_hard_n         (el_hard_n),
      .el_hard_ovf       (el_hard_ovf),
      .el_hard_valid     (el_hard_valid),
      .el_hard_addr      (el_hard_addr),
      .el_hard_repaired  (el_hard_repaired),
      .el_hard_refused   (el_hard_refused),
      .el_dec_count      (el_dec_count),
      .el_dec_first_valid(el_dec_first_valid),
      .el_dec_first_src  (el_dec_first_src),
      .el_dec_first_read (el_dec_first_read),
      .el_dec_first_slow (el_dec_first_slow),
      .el_dec_first_addr (el_dec_first_addr),
      .el_dec_last_valid (el_dec_last_valid),
      .el_dec_last_src   (el_dec_last_src),
      .el_dec_last_read  (el_dec_last_read),
      .el_dec_last_slow  (el_dec_last_slow),
      .el_dec_last_addr  (el_dec_last_addr),
      .el_status         (el_status),
      .alarm_ce          (alarm_ce),
      .alarm_ue          (alarm_ue),
      .alarm_hard        (alarm_hard),
      .alarm_cfg         (alarm_cfg),
      .alarm_dec         (alarm_dec),
      .irq               (irq),
      .cmd_valid         (cmd_valid),
      .cmd_fold          (cmd_fold),
      .rs_valid          (rs_valid),
      .rs_code           (rs_code),
      .rs_trigger        (rs_trigger),
      .rs_fold           (rs_fold),
      .rs_busy           (rs_busy),
      .rs_pend_n         (rs_pend_n),
      .rs_inflight       (rs_inflight),
      .rs_dropped        (rs_dropped),
      .rs_dropped_clr    (rs_dropped_clr),
      .rs_spares_used    (rs_spares_used),
      .rs_map_valid      (rs_map_valid),
      .rs_map_row        (rs_map_row),
      .rs_map_par        (rs_map_par)
  );

  // spare-row repair
  sk_repair #(
      .DATA_W    (DATA_W),
      .ECC_T     (ECC_T),
      .GF_M      (GF_M),
      .BANKS     (BANKS),
      .ROWS      (ROWS),
      .PORTS     (PORTS),
      .ID_W      (ID_W),
      .ADDR_W    (ADDR_W),
      .SPARE_ROWS(SPARE_ROWS)
  ) u_repair (
      .clk            (clk),
      .rst_n          (top_rst_n),
      .rq_valid       (rq_valid),
      .rq_fold        (rq_fold),
      .rq_spare       (rq_spare),
      .cmd_valid      (cmd_valid),
      .cmd_fold       (cmd_fold),
      .cfg_repair_auto(cfg_repair_auto),
      .ij_unlocked    (ij_unlocked),
      .bank_run       (bank_run),
      .rp_valid       (rp_valid),
      .rp_ready       (rp_ready),
      .rp_word        (rp_word),
      .rp_bank        (rp_bank),
      .rp_spare       (rp_spare),
      .rp_done_valid  (rp_done_valid),
      .rp_done_outcome(rp_done_outcome),
      .rp_bank_pend   (rp_bank_pend),
      .mk_valid       (mk_valid),
      .mk_fold        (mk_fold),
      .mk_repaired    (mk_repaired),
      .rs_refused     (rs_refused),
      .rs_valid       (rs_valid),
      .rs_code        (rs_code),
      .rs_trigger     (rs_trigger),
      .rs_fold        (rs_fold),
      .rs_busy        (rs_busy),
      .rs_pend_n      (rs_pend_n),
      .rs_inflight    (rs_inflight),
      .rs_dropped     (rs_dropped),
      .rs_dropped_clr (rs_dropped_clr),
      .rs_spares_used (rs_spares_used),
      .bk_map_valid   (bk_map_valid),
      .bk_map_row     (bk_map_row),
      .bk_map_par     (bk_map_par),
      .rs_map_valid   (rs_map_valid),
      .rs_map_row     (rs_map_row),
      .rs_map_par     (rs_map_par)
  );

endmodule
