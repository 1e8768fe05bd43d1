module sk_ecc_top #(
    parameter DATA_W = 256,
    parameter ECC_T  = 2,
    parameter GF_M   = 9,
    parameter BANKS  = 16,
    parameter ROWS   = 33554432 / (BANKS * DATA_W),
    parameter PORTS  = 4,
    parameter ID_W   = 6,
    parameter ADDR_W = 32
) (
    input clk,
    input rst_n,

    // axi write address
    input  [      PORTS-1:0] s_axi_awvalid,
    output [      PORTS-1:0] s_axi_awready,
    input  [ PORTS*ID_W-1:0] s_axi_awid,
    input  [PORTS*ADDR_W-1:0] s_axi_awaddr,
    input  [    PORTS*8-1:0] s_axi_awlen,
    input  [    PORTS*3-1:0] s_axi_awsize,
    input  [    PORTS*2-1:0] s_axi_awburst,
    input  [      PORTS-1:0] s_axi_awlock,

    // axi write data
    input  [        PORTS-1:0] s_axi_wvalid,
    output [        PORTS-1:0] s_axi_wready,
    input  [ PORTS*DATA_W-1:0] s_axi_wdata,
    input  [PORTS*DATA_W/8-1:0] s_axi_wstrb,
    input  [        PORTS-1:0] s_axi_wlast,

    // axi write response
    output [     PORTS-1:0] s_axi_bvalid,
    input  [     PORTS-1:0] s_axi_bready,
    output [PORTS*ID_W-1:0] s_axi_bid,
    output [   PORTS*2-1:0] s_axi_bresp,

    // axi read address
    input  [      PORTS-1:0] s_axi_arvalid,
    output [      PORTS-1:0] s_axi_arready,
    input  [ PORTS*ID_W-1:0] s_axi_arid,
    input  [PORTS*ADDR_W-1:0] s_axi_araddr,
    input  [    PORTS*8-1:0] s_axi_arlen,
    input  [    PORTS*3-1:0] s_axi_arsize,
    input  [    PORTS*2-1:0] s_axi_arburst,
    input  [      PORTS-1:0] s_axi_arlock,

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

    // safety manager
    output alarm_ce,
    output alarm_ue,
    output alarm_hard,
    output alarm_cfg,
    output irq
);

  `include "sk_params.vh"

  // placeholder body until the units are integrated
  assign s_axi_awready = {PORTS{1'b0}};
  assign s_axi_wready  = {PORTS{1'b0}};
  assign s_axi_bvalid  = {PORTS{1'b0}};
  assign s_axi_bid     = {PORTS * ID_W{1'b0}};
  assign s_axi_bresp   = {PORTS * 2{1'b0}};
  assign s_axi_arready = {PORTS{1'b0}};
  assign s_axi_rvalid  = {PORTS{1'b0}};
  assign s_axi_rid     = {PORTS * ID_W{1'b0}};
  assign s_axi_rdata   = {PORTS * DATA_W{1'b0}};
  assign s_axi_rresp   = {PORTS * 2{1'b0}};
  assign s_axi_rlast   = {PORTS{1'b0}};
  assign s_axi_rpoison = {PORTS{1'b0}};
  assign apb_prdata    = 32'd0;
  assign apb_pready    = 1'b0;
  assign apb_pslverr   = 1'b0;
  assign q_acceptn     = {BANKS{1'b0}};
  assign q_deny        = {BANKS{1'b0}};
  assign q_active      = {BANKS{1'b0}};
  assign alarm_ce      = 1'b0;
  assign alarm_ue      = 1'b0;
  assign alarm_hard    = 1'b0;
  assign alarm_cfg     = 1'b0;
  assign irq           = 1'b0;

endmodule
