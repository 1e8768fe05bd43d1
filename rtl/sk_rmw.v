module sk_rmw #(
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
    in_port_valid,
    in_port_ready,
    in_port_word,
    in_port_data,
    in_port_strb,
    in_port_tag,
    in_scrub_valid,
    in_scrub_ready,
    in_scrub_word,
    in_inj_valid,
    in_inj_ready,
    in_inj_word,
    in_inj_mask,
    bank_run,
    lock_valid,
    lock_word,
    lock_alloc_valid,
    lock_alloc_word,
    lock_wait,
    xb_acc_valid,
    xb_acc_bank,
    rmw_req,
    rmw_gnt,
    rmw_acc_valid,
    rmw_acc_bank,
    rmw_acc_we,
    rmw_acc_row,
    rmw_acc_code,
    rmw_acc_tag,
    rmw_ln_valid,
    rmw_ln_status,
    rmw_ln_data,
    rmw_ln_raw,
    rmw_ln_tag,
    done_valid,
    done_tag,
    done_err,
    haz_bank_busy
);

  `include "sk_params.vh"

  /* verilator lint_off UNUSEDSIGNAL */
  // placeholder: the engine takes no intake yet
  input clk;
  input rst_n;
  input [PORTS-1:0] in_port_valid;
  output [PORTS-1:0] in_port_ready;
  input [PORTS*WORD_W-1:0] in_port_word;
  input [PORTS*DATA_W-1:0] in_port_data;
  input [PORTS*STRB_W-1:0] in_port_strb;
  input [PORTS*TAG_W-1:0] in_port_tag;
  input in_scrub_valid;
  output in_scrub_ready;
  input [WORD_W-1:0] in_scrub_word;
  input in_inj_valid;
  output in_inj_ready;
  input [WORD_W-1:0] in_inj_word;
  input [STORED_W-1:0] in_inj_mask;
  input [BANKS-1:0] bank_run;
  output [HAZ_N-1:0] lock_valid;
  output [HAZ_N*WORD_W-1:0] lock_word;
  output lock_alloc_valid;
  output [WORD_W-1:0] lock_alloc_word;
  input [NREQ*HAZ_N-1:0] lock_wait;
  input [NREQ-1:0] xb_acc_valid;
  input [NREQ*BANK_W-1:0] xb_acc_bank;
  output [BANKS-1:0] rmw_req;
  input [BANKS-1:0] rmw_gnt;
  output rmw_acc_valid;
  output [BANK_W-1:0] rmw_acc_bank;
  output rmw_acc_we;
  output [ROW_W-1:0] rmw_acc_row;
  output [STORED_W-1:0] rmw_acc_code;
  output [TAG_W-1:0] rmw_acc_tag;
  input rmw_ln_valid;
  input [2:0] rmw_ln_status;
  input [DATA_W-1:0] rmw_ln_data;
  input [STORED_W-1:0] rmw_ln_raw;
  input [TAG_W-1:0] rmw_ln_tag;
  output [PORTS-1:0] done_valid;
  output [PORTS*TAG_W-1:0] done_tag;
  output [PORTS-1:0] done_err;
  output [BANKS-1:0] haz_bank_busy;
  /* verilator lint_on UNUSEDSIGNAL */

  assign in_port_ready    = {PORTS{1'b0}};
  assign in_scrub_ready   = 1'b0;
  assign in_inj_ready     = 1'b0;
  assign lock_valid       = {HAZ_N{1'b0}};
  assign lock_word        = {HAZ_N * WORD_W{1'b0}};
  assign lock_alloc_valid = 1'b0;
  assign lock_alloc_word  = {WORD_W{1'b0}};
  assign rmw_req          = {BANKS{1'b0}};
  assign rmw_acc_valid    = 1'b0;
  assign rmw_acc_bank     = {BANK_W{1'b0}};
  assign rmw_acc_we       = 1'b0;
  assign rmw_acc_row      = {ROW_W{1'b0}};
  assign rmw_acc_code     = {STORED_W{1'b0}};
  assign rmw_acc_tag      = {TAG_W{1'b0}};
  assign done_valid       = {PORTS{1'b0}};
  assign done_tag         = {PORTS * TAG_W{1'b0}};
  assign done_err         = {PORTS{1'b0}};
  assign haz_bank_busy    = {BANKS{1'b0}};

endmodule
