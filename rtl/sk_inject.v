module sk_inject #(
    parameter DATA_W = 256,
    parameter ECC_T  = 2,
    parameter GF_M   = 9,
    parameter BANKS  = 16,
    parameter ROWS   = 33554432 / (BANKS * DATA_W),
    parameter PORTS  = 4,
    /* verilator lint_off UNUSEDPARAM */
    // top parameter set, kept on every module
    parameter ID_W   = 6,
    parameter ADDR_W = 32
    /* verilator lint_on UNUSEDPARAM */
) (
    clk,
    rst_n,
    inj_strap,
    ij_apb_wr,
    ij_wr_en,
    ij_wr_addr,
    ij_wdata,
    ij_wstrb,
    ij_rd_addr,
    ij_rd_data,
    ij_rd_map,
    ij_rd_ro,
    ij_unlocked,
    bk_in_valid,
    bk_in_src,
    bk_in_row,
    bk_out_valid,
    bk_out_src,
    bk_out_row,
    inj_valid,
    inj_ready,
    inj_word,
    inj_mask,
    ln_flip_en,
    ln_flip_code,
    ln_flip_fold,
    bk_addr_flip_en,
    bk_addr_flip
);

  `include "sk_params.vh"
  `include "sk_regs_map.vh"

  /* verilator lint_off UNUSEDSIGNAL */
  // tied off until built
  input clk;
  input rst_n;

  // synchronized strap
  input inj_strap;

  // register window, access phase of a completed apb write
  input ij_apb_wr;
  input ij_wr_en;
  input [IJ_IDX_W-1:0] ij_wr_addr;
  input [RG_DATA_W-1:0] ij_wdata;
  input [RG_STRB_W-1:0] ij_wstrb;

  // register window, setup-phase read
  input [IJ_IDX_W-1:0] ij_rd_addr;
  output [RG_DATA_W-1:0] ij_rd_data;
  output ij_rd_map;
  output ij_rd_ro;
  output ij_unlocked;

  // accesses at the bank inputs, before the address flip
  input [BANKS-1:0] bk_in_valid;
  input [BANKS*REQ_W-1:0] bk_in_src;
  input [BANKS*ROW_W-1:0] bk_in_row;

  // reads at the bank outputs, a cycle before the lane input
  input [BANKS-1:0] bk_out_valid;
  input [BANKS*REQ_W-1:0] bk_out_src;
  input [BANKS*ROW_W-1:0] bk_out_row;

  // stored faults to the rmw intake
  output inj_valid;
  input inj_ready;
  output [WORD_W-1:0] inj_word;
  output [STORED_W-1:0] inj_mask;

  // read-return faults, aligned with the lane input register
  output [LANES-1:0] ln_flip_en;
  output [STORED_W-1:0] ln_flip_code;
  output [FOLD_W-1:0] ln_flip_fold;

  // address faults at the bank inputs
  output [BANKS-1:0] bk_addr_flip_en;
  output [ROW_W-1:0] bk_addr_flip;
  /* verilator lint_on UNUSEDSIGNAL */

  assign ij_rd_data      = {RG_DATA_W{1'b0}};
  assign ij_rd_map       = 1'b0;
  assign ij_rd_ro        = 1'b0;
  assign ij_unlocked     = 1'b0;
  assign inj_valid       = 1'b0;
  assign inj_word        = {WORD_W{1'b0}};
  assign inj_mask        = {STORED_W{1'b0}};
  assign ln_flip_en      = {LANES{1'b0}};
  assign ln_flip_code    = {STORED_W{1'b0}};
  assign ln_flip_fold    = {FOLD_W{1'b0}};
  assign bk_addr_flip_en = {BANKS{1'b0}};
  assign bk_addr_flip    = {ROW_W{1'b0}};

endmodule
