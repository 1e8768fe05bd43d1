module sk_scrub #(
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
    fill_start,
    fill_valid,
    fill_row,
    fill_done,
    exit_start,
    exit_done,
    bank_run,
    sc_req,
    sc_gnt,
    sc_acc_valid,
    sc_acc_bank,
    sc_acc_we,
    sc_acc_row,
    sc_acc_code,
    sc_acc_tag,
    sc_ln_valid,
    sc_ln_status,
    sc_ln_data,
    sc_ln_raw,
    sc_ln_fold,
    sc_ln_tag,
    sc_wb_valid,
    sc_wb_ready,
    sc_wb_word,
    sc_wb_pend,
    scrub_urgent,
    cfg_scrub_enable,
    cfg_scrub_period,
    cfg_scrub_backlog,
    sc_passes,
    sc_last_cycles,
    sc_pos,
    sc_on,
    sc_late
);

  `include "sk_params.vh"

  input clk;
  input rst_n;

  // zero fill, one row counter per bank
  input [BANKS-1:0] fill_start;
  output [BANKS-1:0] fill_valid;
  output [BANKS*ROW_W-1:0] fill_row;
  output [BANKS-1:0] fill_done;

  /* verilator lint_off UNUSEDSIGNAL */
  // patrol and exit ports, tied off until built
  input [BANKS-1:0] exit_start;
  output [BANKS-1:0] exit_done;
  input [BANKS-1:0] bank_run;

  // crossbar requester
  output [BANKS-1:0] sc_req;
  input [BANKS-1:0] sc_gnt;
  output sc_acc_valid;
  output [BANK_W-1:0] sc_acc_bank;
  output sc_acc_we;
  output [ROW_W-1:0] sc_acc_row;
  output [STORED_W-1:0] sc_acc_code;
  output [TAG_W-1:0] sc_acc_tag;

  // scrub lane, full decoder output
  input sc_ln_valid;
  input [2:0] sc_ln_status;
  input [DATA_W-1:0] sc_ln_data;
  input [STORED_W-1:0] sc_ln_raw;
  input [FOLD_W-1:0] sc_ln_fold;
  input [TAG_W-1:0] sc_ln_tag;

  // write-back requests to the rmw intake
  output sc_wb_valid;
  input sc_wb_ready;
  output [WORD_W-1:0] sc_wb_word;
  output [BANKS-1:0] sc_wb_pend;

  // guaranteed slot
  output scrub_urgent;

  // configuration
  input cfg_scrub_enable;
  input [23:0] cfg_scrub_period;
  input [15:0] cfg_scrub_backlog;

  // patrol status
  output [31:0] sc_passes;
  output [31:0] sc_last_cycles;
  output [WORD_W-1:0] sc_pos;
  output sc_on;
  output sc_late;
  /* verilator lint_on UNUSEDSIGNAL */

  localparam [ROW_W-1:0] LAST_ROW = {ROW_W{1'b1}};

  // fill counters
  genvar bank;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_fill
      reg              fill_active_q;
      reg              fill_done_q;
      reg  [ROW_W-1:0] fill_row_q;

      wire             fill_last_row = fill_active_q && fill_row_q == LAST_ROW;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          fill_active_q <= 1'b0;
          fill_done_q   <= 1'b0;
          fill_row_q    <= {ROW_W{1'b0}};
        end else begin
          fill_done_q <= fill_last_row;
          if (fill_start[bank]) begin
            fill_active_q <= 1'b1;
            fill_row_q    <= {ROW_W{1'b0}};
          end else if (fill_active_q) begin
            fill_active_q <= !fill_last_row;
            fill_row_q    <= fill_row_q + 1'b1;
          end
        end
      end

      assign fill_valid[bank]            = fill_active_q;
      assign fill_row[bank*ROW_W+:ROW_W] = fill_row_q;
      assign fill_done[bank]             = fill_done_q;
    end
  endgenerate

  // patrol tied off
  assign sc_req         = {BANKS{1'b0}};
  assign sc_acc_valid   = 1'b0;
  assign sc_acc_bank    = {BANK_W{1'b0}};
  assign sc_acc_we      = 1'b0;
  assign sc_acc_row     = {ROW_W{1'b0}};
  assign sc_acc_code    = {STORED_W{1'b0}};
  assign sc_acc_tag     = {TAG_W{1'b0}};
  assign sc_wb_valid    = 1'b0;
  assign sc_wb_word     = {WORD_W{1'b0}};
  assign scrub_urgent   = 1'b0;
  assign sc_wb_pend     = {BANKS{1'b0}};
  assign exit_done      = {BANKS{1'b0}};
  assign sc_passes      = 32'd0;
  assign sc_last_cycles = 32'd0;
  assign sc_pos         = {WORD_W{1'b0}};
  assign sc_on          = 1'b0;
  assign sc_late        = 1'b0;

endmodule
