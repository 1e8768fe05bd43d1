module sk_chirp_fv #(
    parameter DATA_W = 16,
    parameter ECC_T  = 2,
    parameter GF_M   = 5,
    parameter BANKS  = 2,
    parameter ROWS   = 4,
    parameter PORTS  = 1,
    parameter ID_W   = 2,
    parameter ADDR_W = 32
) (
    clk,
    rst_n,
    ch_level,
    cfg_chirp_align,
    cfg_chirp_guard,
    cfg_chirp_window
);

  `include "sk_params.vh"

  // the level and the configuration are free in every cycle
  input logic clk;
  input logic rst_n;
  input logic ch_level;
  input logic cfg_chirp_align;
  input logic [CH_CFG_W-1:0] cfg_chirp_guard;
  input logic [CH_CFG_W-1:0] cfg_chirp_window;

  logic ch_window;
  logic [CH_COUNT_W-1:0] ch_count;

  sk_chirp #(
      .DATA_W(DATA_W),
      .ECC_T (ECC_T),
      .GF_M  (GF_M),
      .BANKS (BANKS),
      .ROWS  (ROWS),
      .PORTS (PORTS),
      .ID_W  (ID_W),
      .ADDR_W(ADDR_W)
  ) u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .ch_level        (ch_level),
      .cfg_chirp_align (cfg_chirp_align),
      .cfg_chirp_guard (cfg_chirp_guard),
      .cfg_chirp_window(cfg_chirp_window),
      .ch_window       (ch_window),
      .ch_count        (ch_count)
  );

  // reset in the first cycle; later resets are free
  logic fv_init_q;

  initial fv_init_q = 1'b1;

  always_ff @(posedge clk) fv_init_q <= 1'b0;

  always_comb begin
    if (fv_init_q) assume (!rst_n);
  end

  // the counts of the window rules, kept from the ports
  logic fv_prev_q;
  logic [CH_COUNT_W-1:0] fv_rises_q;
  logic [CH_CFG_W-1:0] fv_low_q;
  logic [CH_CFG_W-1:0] fv_open_q;
  logic fv_spent_q;
  logic fv_gap;
  logic fv_spend;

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
      .sh_prev_q       (fv_prev_q),
      .sh_rises_q      (fv_rises_q),
      .sh_low_q        (fv_low_q),
      .sh_open_q       (fv_open_q),
      .sh_spent_q      (fv_spent_q),
      .sh_gap          (fv_gap),
      .sh_spend        (fv_spend)
  );

  // what the last cycle asked of the window
  logic fv_up_q;
  logic fv_must_close_q;
  logic fv_must_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fv_up_q <= 1'b0;
      fv_must_close_q <= 1'b1;
      fv_must_open_q <= 1'b0;
    end else begin
      fv_up_q <= 1'b1;
      fv_must_close_q <= !fv_gap || fv_low_q < cfg_chirp_guard || fv_spend || fv_spent_q;
      fv_must_open_q <= fv_gap && fv_low_q >= cfg_chirp_guard && !fv_spend && !fv_spent_q;
    end
  end

  always_comb begin
    if (rst_n) begin
      // close, guard and cancel, spent
      if (fv_must_close_q) assert (!ch_window);
      // open on time, closed in a ramp's first cycle
      if (fv_must_open_q) assert (ch_window || ch_level);
      if (ch_level) assert (!ch_window);
      assert (ch_count == fv_rises_q);
    end
  end

`ifdef FV_COVER
  // a window after a guard, closed by WINDOW and by a ramp, a rise in the guard, a second window
  // after a spent one, a rise as the window would open, all with the configuration held and no
  // second reset
  logic [2*CH_CFG_W:0] fv_cfg_q;

  always_ff @(posedge clk) fv_cfg_q <= {cfg_chirp_align, cfg_chirp_guard, cfg_chirp_window};

  always_comb begin
    if (!fv_init_q) assume (rst_n);
    if (fv_up_q) assume ({cfg_chirp_align, cfg_chirp_guard, cfg_chirp_window} == fv_cfg_q);
  end

  logic fv_window_q;
  logic fv_spent_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fv_window_q <= 1'b0;
      fv_spent_seen_q <= 1'b0;
    end else begin
      fv_window_q <= ch_window;
      if (fv_spent_q && ch_level) fv_spent_seen_q <= 1'b1;
    end
  end

  always_comb begin
    if (rst_n && fv_up_q) begin
      cover (ch_window && !fv_window_q && cfg_chirp_guard >= 16'd2);
      cover (!ch_window && fv_window_q && fv_spent_q && cfg_chirp_window >= 16'd2);
      cover (!ch_window && fv_window_q && ch_level && !fv_prev_q);
      cover (ch_level && !fv_prev_q && fv_low_q >= 16'd2 && fv_low_q < cfg_chirp_guard);
      cover (ch_window && fv_spent_seen_q);
      cover (fv_must_open_q && ch_level);
      cover (ch_count >= 32'd3);
    end
  end
`endif

endmodule
