module sk_chirp_chk #(
    /* verilator lint_off UNUSEDPARAM */
    // top parameter set, kept on every module
    parameter DATA_W = 256,
    parameter ECC_T  = 2,
    parameter GF_M   = 9,
    parameter BANKS  = 16,
    parameter ROWS   = 33554432 / (BANKS * DATA_W),
    parameter PORTS  = 4,
    parameter ID_W   = 6,
    parameter ADDR_W = 32
    /* verilator lint_on UNUSEDPARAM */
) (
    clk,
    rst_n,
    ch_level,
    cfg_chirp_align,
    cfg_chirp_guard,
    cfg_chirp_window,
    ch_window,
    ch_count
);

  `include "sk_params.vh"

  input logic clk;
  input logic rst_n;
  input logic ch_level;
  input logic cfg_chirp_align;
  input logic [CH_CFG_W-1:0] cfg_chirp_guard;
  input logic [CH_CFG_W-1:0] cfg_chirp_window;
  input logic ch_window;
  input logic [CH_COUNT_W-1:0] ch_count;

  // the counts of the window rules, kept from the ports
  logic chk_prev_q;
  logic [CH_COUNT_W-1:0] chk_rises_q;
  logic [CH_CFG_W-1:0] chk_low_q;
  logic [CH_CFG_W-1:0] chk_open_q;
  logic chk_spent_q;
  logic chk_gap;
  logic chk_spend;

  sk_chirp_shadow #(
      .DATA_W(DATA_W),
      .ECC_T (ECC_T),
      .GF_M  (GF_M),
      .BANKS (BANKS),
      .ROWS  (ROWS),
      .PORTS (PORTS),
      .ID_W  (ID_W),
      .ADDR_W(ADDR_W)
  ) u_shadow (
      .clk             (clk),
      .rst_n           (rst_n),
      .ch_level        (ch_level),
      .cfg_chirp_align (cfg_chirp_align),
      .cfg_chirp_window(cfg_chirp_window),
      .ch_window       (ch_window),
      .sh_prev_q       (chk_prev_q),
      .sh_rises_q      (chk_rises_q),
      .sh_low_q        (chk_low_q),
      .sh_open_q       (chk_open_q),
      .sh_spent_q      (chk_spent_q),
      .sh_gap          (chk_gap),
      .sh_spend        (chk_spend)
  );

  // closed in a ramp cycle and after it, and after a cycle with alignment off
  a_ramp :
  assert property (@(posedge clk) disable iff (!rst_n) ch_level |-> !ch_window);
  a_close :
  assert property (@(posedge clk) disable iff (!rst_n) !chk_gap |=> !ch_window);

  // a gap opens the window only after GUARD low cycles, so a rise in the guard cancels it
  a_guard :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_gap && chk_low_q < cfg_chirp_guard |=> !ch_window);

  // open in the cycle after the guard is met, unless WINDOW has been spent
  a_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_gap && chk_low_q >= cfg_chirp_guard && !chk_spent_q && !chk_spend |=>
      ch_window || ch_level);

  // at most WINDOW open cycles, and no reopening before the next ramp
  a_spent :
  assert property (@(posedge clk) disable iff (!rst_n) chk_spend || chk_spent_q |=> !ch_window);

  a_count :
  assert property (@(posedge clk) disable iff (!rst_n) ch_count == chk_rises_q);

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({ch_window, ch_count}));

  cover property (@(posedge clk) disable iff (!rst_n) $rose(ch_window) && cfg_chirp_guard != '0);
  cover property (@(posedge clk) disable iff (!rst_n) $fell(ch_window) && chk_gap);
  cover property (@(posedge clk) disable iff (!rst_n) $fell(ch_window) && ch_level);
  cover property (@(posedge clk) disable iff (!rst_n)
      ch_level && !chk_prev_q && chk_low_q != '0 && chk_low_q < cfg_chirp_guard);

endmodule

bind sk_chirp sk_chirp_chk #(
    .DATA_W(DATA_W),
    .ECC_T (ECC_T),
    .GF_M  (GF_M),
    .BANKS (BANKS),
    .ROWS  (ROWS),
    .PORTS (PORTS),
    .ID_W  (ID_W),
    .ADDR_W(ADDR_W)
) u_chirp_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .ch_level        (ch_level),
    .cfg_chirp_align (cfg_chirp_align),
    .cfg_chirp_guard (cfg_chirp_guard),
    .cfg_chirp_window(cfg_chirp_window),
    .ch_window       (ch_window),
    .ch_count        (ch_count)
);
