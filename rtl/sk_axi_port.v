module sk_axi_port #(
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

  // read-stream requester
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

  // write-stream requester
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

  // write stream
  sk_axi_wr #(
      .DATA_W(DATA_W),
      .ECC_T (ECC_T),
      .GF_M  (GF_M),
      .BANKS (BANKS),
      .ROWS  (ROWS),
      .PORTS (PORTS),
      .ID_W  (ID_W),
      .ADDR_W(ADDR_W)
  ) u_wr (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axi_awvalid (s_axi_awvalid),
      .s_axi_awready (s_axi_awready),
      .s_axi_awid    (s_axi_awid),
      .s_axi_awaddr  (s_axi_awaddr),
      .s_axi_awlen   (s_axi_awlen),
      .s_axi_awsize  (s_axi_awsize),
      .s_axi_awburst (s_axi_awburst),
      .s_axi_awlock  (s_axi_awlock),
      .s_axi_wvalid  (s_axi_wvalid),
      .s_axi_wready  (s_axi_wready),
      .s_axi_wdata   (s_axi_wdata),
      .s_axi_wstrb   (s_axi_wstrb),
      .s_axi_wlast   (s_axi_wlast),
      .s_axi_bvalid  (s_axi_bvalid),
      .s_axi_bready  (s_axi_bready),
      .s_axi_bid     (s_axi_bid),
      .s_axi_bresp   (s_axi_bresp),
      .wr_req        (wr_req),
      .wr_head       (wr_head),
      .wr_gnt        (wr_gnt),
      .wr_acc_valid  (wr_acc_valid),
      .wr_acc_bank   (wr_acc_bank),
      .wr_acc_we     (wr_acc_we),
      .wr_acc_row    (wr_acc_row),
      .wr_acc_code   (wr_acc_code),
      .wr_acc_tag    (wr_acc_tag),
      .wr_pend       (wr_pend),
      .wr_queued     (wr_queued),
      .wr_lock_wait  (wr_lock_wait),
      .rmw_valid     (rmw_valid),
      .rmw_ready     (rmw_ready),
      .rmw_word      (rmw_word),
      .rmw_bank      (rmw_bank),
      .rmw_data      (rmw_data),
      .rmw_strb      (rmw_strb),
      .rmw_tag       (rmw_tag),
      .rmw_done_valid(rmw_done_valid),
      .rmw_done_tag  (rmw_done_tag),
      .rmw_done_err  (rmw_done_err),
      .lock_valid    (lock_valid),
      .lock_word     (lock_word),
      .bank_run      (bank_run),
      .axi_hold      (axi_hold)
  );

  // read stream
  sk_axi_rd #(
      .DATA_W(DATA_W),
      .ECC_T (ECC_T),
      .GF_M  (GF_M),
      .BANKS (BANKS),
      .ROWS  (ROWS),
      .PORTS (PORTS),
      .ID_W  (ID_W),
      .ADDR_W(ADDR_W)
  ) u_rd (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_axi_arvalid  (s_axi_arvalid),
      .s_axi_arready  (s_axi_arready),
      .s_axi_arid     (s_axi_arid),
      .s_axi_araddr   (s_axi_araddr),
      .s_axi_arlen    (s_axi_arlen),
      .s_axi_arsize   (s_axi_arsize),
      .s_axi_arburst  (s_axi_arburst),
      .s_axi_arlock   (s_axi_arlock),
      .rob_alloc_valid(rob_alloc_valid),
      .rob_alloc_ready(rob_alloc_ready),
      .rob_alloc_slot (rob_alloc_slot),
      .rob_alloc_id   (rob_alloc_id),
      .rob_alloc_last (rob_alloc_last),
      .rob_alloc_done (rob_alloc_done),
      .rob_alloc_resp (rob_alloc_resp),
      .rd_req         (rd_req),
      .rd_head        (rd_head),
      .rd_gnt         (rd_gnt),
      .rd_acc_valid   (rd_acc_valid),
      .rd_acc_bank    (rd_acc_bank),
      .rd_acc_we      (rd_acc_we),
      .rd_acc_row     (rd_acc_row),
      .rd_acc_code    (rd_acc_code),
      .rd_acc_tag     (rd_acc_tag),
      .rd_pend        (rd_pend),
      .rd_queued      (rd_queued),
      .rd_lock_wait   (rd_lock_wait),
      .lock_valid     (lock_valid),
      .lock_word      (lock_word),
      .bank_run       (bank_run),
      .axi_hold       (axi_hold)
  );

endmodule
