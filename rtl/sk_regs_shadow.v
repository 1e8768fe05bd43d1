// Second copy of the configuration registers. Both copies share clock, reset, write enable and
// data, so synthesis would otherwise merge them and fold the comparator in sk_regs to zero. The
// module keeps its own hierarchy and its flops carry keep, and it merges bytes against its own
// contents so that an upset in either copy stays visible.
(* keep_hierarchy = "yes" *)
module sk_regs_shadow #(
    // top parameter set, not every one is used here
    /* verilator lint_off UNUSEDPARAM */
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
    sh_cfg_we,
    sh_wdata,
    sh_wstrb,
    sh_lock,
    sh_weight,
    sh_ce_thresh,
    sh_scrub_period,
    sh_scrub_backlog,
    sh_exit_mode,
    sh_irq_spacing,
    sh_irq_enable,
    sh_scrub_enable,
    sh_repair_auto,
    sh_chirp_align,
    sh_chirp_guard,
    sh_chirp_window
);

  `include "sk_params.vh"
  `include "sk_regs_map.vh"

  input clk;
  input rst_n;

  // write from the apb side
  input [CFG_N-1:0] sh_cfg_we;
  input [RG_DATA_W-1:0] sh_wdata;
  input [RG_STRB_W-1:0] sh_wstrb;

  // stored copy
  output sh_lock;
  output [NREQ*RG_WEIGHT_W-1:0] sh_weight;
  output [RG_THRESH_W-1:0] sh_ce_thresh;
  output [RG_PERIOD_W-1:0] sh_scrub_period;
  output [RG_BACKLOG_W-1:0] sh_scrub_backlog;
  output [BANKS-1:0] sh_exit_mode;
  output [RG_SPACING_W-1:0] sh_irq_spacing;
  output [ST_W-1:0] sh_irq_enable;
  output sh_scrub_enable;
  output sh_repair_auto;
  output sh_chirp_align;
  output [CH_CFG_W-1:0] sh_chirp_guard;
  output [CH_CFG_W-1:0] sh_chirp_window;

  localparam WEIGHT_BITS = NREQ * RG_WEIGHT_W;

  (* keep = "true" *)reg                            sh_lock_q;
  (* keep = "true" *)reg     [     WEIGHT_BITS-1:0] sh_weight_q;
  (* keep = "true" *)reg     [     RG_THRESH_W-1:0] sh_thresh_q;
  (* keep = "true" *)reg     [     RG_PERIOD_W-1:0] sh_period_q;
  (* keep = "true" *)reg     [    RG_BACKLOG_W-1:0] sh_backlog_q;
  (* keep = "true" *)reg     [           BANKS-1:0] sh_exit_q;
  (* keep = "true" *)reg     [    RG_SPACING_W-1:0] sh_spacing_q;
  (* keep = "true" *)reg     [            ST_W-1:0] sh_irq_en_q;
  (* keep = "true" *)reg                            sh_scrub_en_q;
  (* keep = "true" *)reg                            sh_repair_auto_q;
  (* keep = "true" *)reg                            sh_align_q;
  (* keep = "true" *)reg     [        CH_CFG_W-1:0] sh_guard_q;
  (* keep = "true" *)reg     [        CH_CFG_W-1:0] sh_window_q;

  reg     [RG_WEIGHT_VIEW_W-1:0] sh_weight_view;
  // reserved bits above each field are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  reg     [RG_WEIGHT_VIEW_W-1:0] sh_weight_next;
  wire    [       RG_DATA_W-1:0] sh_weight0_next;
  wire    [       RG_DATA_W-1:0] sh_weight1_next;
  reg     [       RG_DATA_W-1:0] sh_thresh_view;
  reg     [       RG_DATA_W-1:0] sh_period_view;
  reg     [       RG_DATA_W-1:0] sh_backlog_view;
  reg     [       RG_DATA_W-1:0] sh_exit_view;
  reg     [       RG_DATA_W-1:0] sh_spacing_view;
  reg     [       RG_DATA_W-1:0] sh_irq_en_view;
  wire    [       RG_DATA_W-1:0] sh_thresh_next;
  wire    [       RG_DATA_W-1:0] sh_period_next;
  wire    [       RG_DATA_W-1:0] sh_backlog_next;
  wire    [       RG_DATA_W-1:0] sh_exit_next;
  wire    [       RG_DATA_W-1:0] sh_spacing_next;
  wire    [       RG_DATA_W-1:0] sh_irq_en_next;
  /* verilator lint_on UNUSEDSIGNAL */
  wire    [       RG_DATA_W-1:0] sh_chirp_next;
  integer                        r;

  // weights as two 32-bit registers
  always @* begin
    sh_weight_view = {RG_WEIGHT_VIEW_W{1'b0}};
    sh_weight_view[WEIGHT_BITS-1:0] = sh_weight_q;
  end

  assign sh_weight0_next = rg_merge(sh_weight_view[31:0], sh_wdata, sh_wstrb);
  assign sh_weight1_next = rg_merge(sh_weight_view[63:32], sh_wdata, sh_wstrb);

  always @* begin
    sh_weight_next = sh_weight_view;
    if (sh_cfg_we[CFG_WEIGHT0]) sh_weight_next[31:0] = sh_weight0_next;
    if (sh_cfg_we[CFG_WEIGHT1]) sh_weight_next[63:32] = sh_weight1_next;
  end

  // byte merge of the other registers
  always @* begin
    sh_thresh_view = {RG_DATA_W{1'b0}};
    sh_period_view = {RG_DATA_W{1'b0}};
    sh_backlog_view = {RG_DATA_W{1'b0}};
    sh_exit_view = {RG_DATA_W{1'b0}};
    sh_spacing_view = {RG_DATA_W{1'b0}};
    sh_irq_en_view = {RG_DATA_W{1'b0}};
    sh_thresh_view[RG_THRESH_W-1:0] = sh_thresh_q;
    sh_period_view[RG_PERIOD_W-1:0] = sh_period_q;
    sh_backlog_view[RG_BACKLOG_W-1:0] = sh_backlog_q;
    sh_exit_view[BANKS-1:0] = sh_exit_q;
    sh_spacing_view[RG_SPACING_W-1:0] = sh_spacing_q;
    sh_irq_en_view[ST_W-1:0] = sh_irq_en_q;
  end

  assign sh_thresh_next  = rg_merge(sh_thresh_view, sh_wdata, sh_wstrb);
  assign sh_period_next  = rg_merge(sh_period_view, sh_wdata, sh_wstrb);
  assign sh_backlog_next = rg_merge(sh_backlog_view, sh_wdata, sh_wstrb);
  assign sh_exit_next    = rg_merge(sh_exit_view, sh_wdata, sh_wstrb);
  assign sh_spacing_next = rg_merge(sh_spacing_view, sh_wdata, sh_wstrb);
  assign sh_irq_en_next  = rg_merge(sh_irq_en_view, sh_wdata, sh_wstrb);
  assign sh_chirp_next   = rg_merge({sh_window_q, sh_guard_q}, sh_wdata, sh_wstrb);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sh_lock_q    <= 1'b0;
      sh_thresh_q  <= RG_THRESH_RST;
      sh_period_q  <= RG_PERIOD_RST;
      sh_backlog_q <= RG_BACKLOG_RST;
      sh_exit_q    <= {BANKS{1'b0}};
      sh_spacing_q <= RG_SPACING_RST;
      sh_irq_en_q  <= {ST_W{1'b0}};
      sh_scrub_en_q <= 1'b0;
      sh_repair_auto_q <= 1'b0;
      sh_align_q   <= 1'b0;
      sh_guard_q   <= {CH_CFG_W{1'b0}};
      sh_window_q  <= {CH_CFG_W{1'b0}};
    end else begin
      if (sh_cfg_we[CFG_CTRL] && sh_wstrb[0] && sh_wdata[0]) sh_lock_q <= 1'b1;
      if (sh_cfg_we[CFG_THRESH]) sh_thresh_q <= sh_thresh_next[RG_THRESH_W-1:0];
      if (sh_cfg_we[CFG_PERIOD]) sh_period_q <= sh_period_next[RG_PERIOD_W-1:0];
      if (sh_cfg_we[CFG_BACKLOG]) sh_backlog_q <= sh_backlog_next[RG_BACKLOG_W-1:0];
      if (sh_cfg_we[CFG_EXIT]) sh_exit_q <= sh_exit_next[BANKS-1:0];
      if (sh_cfg_we[CFG_SPACING]) sh_spacing_q <= sh_spacing_next[RG_SPACING_W-1:0];
      if (sh_cfg_we[CFG_IRQ_EN]) sh_irq_en_q <= sh_irq_en_next[ST_W-1:0];
      if (sh_cfg_we[CFG_SCRUB] && sh_wstrb[0]) sh_scrub_en_q <= sh_wdata[0];
      if (sh_cfg_we[CFG_REPAIR] && sh_wstrb[0]) sh_repair_auto_q <= sh_wdata[0];
      if (sh_cfg_we[CFG_SCRUB] && sh_wstrb[0]) sh_align_q <= sh_wdata[1];
      if (sh_cfg_we[CFG_ALIGN]) begin
        sh_guard_q  <= sh_chirp_next[CH_CFG_W-1:0];
        sh_window_q <= sh_chirp_next[2*CH_CFG_W-1:CH_CFG_W];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (r = 0; r < NREQ; r = r + 1) begin
        sh_weight_q[r*RG_WEIGHT_W+:RG_WEIGHT_W] <= RG_WEIGHT_RST;
      end
    end else if (sh_cfg_we[CFG_WEIGHT0] || sh_cfg_we[CFG_WEIGHT1]) begin
      sh_weight_q <= sh_weight_next[WEIGHT_BITS-1:0];
    end
  end

  assign sh_lock          = sh_lock_q;
  assign sh_weight        = sh_weight_q;
  assign sh_ce_thresh     = sh_thresh_q;
  assign sh_scrub_period  = sh_period_q;
  assign sh_scrub_backlog = sh_backlog_q;
  assign sh_exit_mode     = sh_exit_q;
  assign sh_irq_spacing   = sh_spacing_q;
  assign sh_irq_enable    = sh_irq_en_q;
  assign sh_scrub_enable  = sh_scrub_en_q;
  assign sh_repair_auto   = sh_repair_auto_q;
  assign sh_chirp_align   = sh_align_q;
  assign sh_chirp_guard   = sh_guard_q;
  assign sh_chirp_window  = sh_window_q;

endmodule
