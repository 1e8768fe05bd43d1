module sk_chirp #(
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

  input clk;
  input rst_n;
  input ch_level;
  input cfg_chirp_align;
  input [CH_CFG_W-1:0] cfg_chirp_guard;
  input [CH_CFG_W-1:0] cfg_chirp_window;
  output ch_window;
  output [CH_COUNT_W-1:0] ch_count;

  localparam [CH_CFG_W-1:0] CH_SAT = {CH_CFG_W{1'b1}};

  reg ch_level_q;
  reg [CH_COUNT_W-1:0] ch_count_q;
  reg [CH_CFG_W-1:0] ch_guard_q;
  reg [CH_CFG_W-1:0] ch_open_q;
  reg ch_spent_q;
  reg ch_window_q;

  wire ch_gap;
  wire ch_rise;
  wire ch_guard_done;
  wire [CH_CFG_W:0] ch_open_now;
  wire ch_spend;

  // rises of the synchronized level
  assign ch_rise = ch_level && !ch_level_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ch_level_q <= 1'b0;
      ch_count_q <= {CH_COUNT_W{1'b0}};
    end else begin
      ch_level_q <= ch_level;
      if (ch_rise) ch_count_q <= ch_count_q + 1'b1;
    end
  end

  // guard and open counts of the present gap
  assign ch_gap = cfg_chirp_align && !ch_level;
  assign ch_guard_done = ch_guard_q >= cfg_chirp_guard;
  assign ch_open_now = {1'b0, ch_open_q} + {{CH_CFG_W{1'b0}}, ch_window_q};
  assign ch_spend = (cfg_chirp_window != {CH_CFG_W{1'b0}}) &&
      (ch_open_now >= {1'b0, cfg_chirp_window});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ch_guard_q  <= {CH_CFG_W{1'b0}};
      ch_open_q   <= {CH_CFG_W{1'b0}};
      ch_spent_q  <= 1'b0;
      ch_window_q <= 1'b0;
    end else if (!ch_gap) begin
      ch_guard_q  <= {CH_CFG_W{1'b0}};
      ch_open_q   <= {CH_CFG_W{1'b0}};
      ch_spent_q  <= 1'b0;
      ch_window_q <= 1'b0;
    end else begin
      if (ch_guard_q != CH_SAT) ch_guard_q <= ch_guard_q + 1'b1;
      if (ch_window_q && ch_open_q != CH_SAT) ch_open_q <= ch_open_q + 1'b1;
      if (ch_spend) ch_spent_q <= 1'b1;
      ch_window_q <= ch_guard_done && !ch_spent_q && !ch_spend;
    end
  end

  // The register holds for one cycle after a rise of the level, so the output is gated by the
  // level to close the window in the first cycle of a ramp.
  assign ch_window = ch_window_q && !ch_level;
  assign ch_count  = ch_count_q;

endmodule
