module sk_chirp_shadow #(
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
    cfg_chirp_window,
    ch_window,
    sh_prev_q,
    sh_rises_q,
    sh_low_q,
    sh_open_q,
    sh_spent_q,
    sh_gap,
    sh_spend
);

  `include "sk_params.vh"

  input logic clk;
  input logic rst_n;
  input logic ch_level;
  input logic cfg_chirp_align;
  input logic [CH_CFG_W-1:0] cfg_chirp_window;
  input logic ch_window;
  output logic sh_prev_q;
  output logic [CH_COUNT_W-1:0] sh_rises_q;
  output logic [CH_CFG_W-1:0] sh_low_q;
  output logic [CH_CFG_W-1:0] sh_open_q;
  output logic sh_spent_q;
  output logic sh_gap;
  output logic sh_spend;

  localparam logic [CH_CFG_W-1:0] SAT = '1;

  // the counts of the window rules, kept from the ports
  always_comb begin
    sh_gap = cfg_chirp_align && !ch_level;
    sh_spend = cfg_chirp_window != '0 &&
        {1'b0, sh_open_q} + {{CH_CFG_W{1'b0}}, ch_window} >= {1'b0, cfg_chirp_window};
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sh_prev_q  <= 1'b0;
      sh_rises_q <= '0;
      sh_low_q   <= '0;
      sh_open_q  <= '0;
      sh_spent_q <= 1'b0;
    end else begin
      sh_prev_q <= ch_level;
      if (ch_level && !sh_prev_q) sh_rises_q <= sh_rises_q + 1'b1;
      if (!sh_gap) begin
        sh_low_q   <= '0;
        sh_open_q  <= '0;
        sh_spent_q <= 1'b0;
      end else begin
        if (sh_low_q != SAT) sh_low_q <= sh_low_q + 1'b1;
        if (ch_window && sh_open_q != SAT) sh_open_q <= sh_open_q + 1'b1;
        if (sh_spend) sh_spent_q <= 1'b1;
      end
    end
  end

endmodule
