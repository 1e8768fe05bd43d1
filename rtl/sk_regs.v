module sk_regs #(
    parameter DATA_W     = 256,
    parameter ECC_T      = 2,
    parameter GF_M       = 9,
    parameter BANKS      = 16,
    parameter ROWS       = 33554432 / (BANKS * DATA_W),
    parameter PORTS      = 4,
    // top parameter set, not every one is used here
    /* verilator lint_off UNUSEDPARAM */
    parameter ID_W       = 6,
    parameter ADDR_W     = 32,
    /* verilator lint_on UNUSEDPARAM */
    parameter SPARE_ROWS = 4
) (
    clk,
    rst_n,
    apb_psel,
    apb_penable,
    apb_pwrite,
    apb_paddr,
    apb_pwdata,
    apb_pstrb,
    apb_pprot,
    apb_prdata,
    apb_pready,
    apb_pslverr,
    cfg_weight,
    cfg_ce_thresh,
    cfg_scrub_period,
    cfg_scrub_backlog,
    cfg_exit_mode,
    cfg_irq_spacing,
    cfg_irq_enable,
    cfg_scrub_enable,
    cfg_repair_auto,
    cfg_chirp_align,
    cfg_chirp_guard,
    cfg_chirp_window,
    cfg_mismatch,
    bank_run,
    bank_retained,
    bank_in_pass,
    sc_passes,
    sc_last_cycles,
    sc_pos,
    sc_on,
    sc_forced,
    sc_forced_clear,
    ch_window,
    ch_count,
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
    el_status_w1c,
    el_status_w1c_mask,
    el_ce_clr,
    el_ue_clr,
    el_addr_clr,
    el_poison_clr,
    el_first_clr,
    el_last_clr,
    el_hard_clr,
    el_hard_list_clr,
    el_dec_clr,
    el_dec_first_clr,
    el_dec_last_clr,
    el_ce_count,
    el_ue_count,
    el_addr_count,
    el_poison_count,
    el_first_valid,
    el_first_kind,
    el_first_src,
    el_first_addr,
    el_first_syn,
    el_last_valid,
    el_last_kind,
    el_last_src,
    el_last_addr,
    el_last_syn,
    el_hard_count,
    el_hard_n,
    el_hard_ovf,
    el_hard_valid,
    el_hard_addr,
    el_hard_repaired,
    el_hard_refused,
    el_dec_count,
    el_dec_first_valid,
    el_dec_first_src,
    el_dec_first_read,
    el_dec_first_slow,
    el_dec_first_addr,
    el_dec_last_valid,
    el_dec_last_src,
    el_dec_last_read,
    el_dec_last_slow,
    el_dec_last_addr,
    el_status,
    alarm_ce,
    alarm_ue,
    alarm_hard,
    alarm_cfg,
    alarm_dec,
    irq,
    cmd_valid,
    cmd_fold,
    rs_valid,
    rs_code,
    rs_trigger,
    rs_fold,
    rs_busy,
    rs_pend_n,
    rs_inflight,
    rs_dropped,
    rs_dropped_clr,
    rs_spares_used,
    rs_map_valid,
    rs_map_row,
    rs_map_par
);

  `include "sk_params.vh"
  `include "sk_regs_map.vh"
  `include "sk_spare.vh"

  localparam WEIGHT_BITS = NREQ * RG_WEIGHT_W;
  // build parameters always fit their GEOMETRY fields
  /* verilator lint_off WIDTHTRUNC */
  localparam [15:0] GEO_DATA_W = DATA_W;
  localparam [3:0] GEO_ECC_T = ECC_T;
  localparam [3:0] GEO_PORTS = PORTS;
  localparam [7:0] GEO_BANKS = BANKS;
  /* verilator lint_on WIDTHTRUNC */

  // SPARES_USED holds 8 banks of 4 bits a word, REMAP a window of 256 words
  localparam USED_W = 4;
  localparam USED_N = 4;
  localparam USED_BANKS = 8 * USED_N;
  localparam RG_MAP_IDX_W = 8;

  input clk;
  input rst_n;

  // apb4
  input apb_psel;
  input apb_penable;
  input apb_pwrite;
  /* verilator lint_off UNUSEDSIGNAL */
  // byte offset bits [1:0] are ignored, PPROT[2:1] carry no rule
  input [11:0] apb_paddr;
  input [RG_DATA_W-1:0] apb_pwdata;
  input [RG_STRB_W-1:0] apb_pstrb;
  input [2:0] apb_pprot;
  /* verilator lint_on UNUSEDSIGNAL */
  output [RG_DATA_W-1:0] apb_prdata;
  output apb_pready;
  output apb_pslverr;

  // configuration, copy A
  output [WEIGHT_BITS-1:0] cfg_weight;
  output [RG_THRESH_W-1:0] cfg_ce_thresh;
  output [RG_PERIOD_W-1:0] cfg_scrub_period;
  output [RG_BACKLOG_W-1:0] cfg_scrub_backlog;
  output [BANKS-1:0] cfg_exit_mode;
  output [RG_SPACING_W-1:0] cfg_irq_spacing;
  output [ST_W-1:0] cfg_irq_enable;
  output cfg_scrub_enable;
  output cfg_repair_auto;
  output cfg_chirp_align;
  output [CH_CFG_W-1:0] cfg_chirp_guard;
  output [CH_CFG_W-1:0] cfg_chirp_window;
  output cfg_mismatch;

  // bank and patrol state
  input [BANKS-1:0] bank_run;
  input [BANKS-1:0] bank_retained;
  input [BANKS-1:0] bank_in_pass;
  input [31:0] sc_passes;
  input [31:0] sc_last_cycles;
  input [WORD_W-1:0] sc_pos;
  input sc_on;

  // chirp window and forced patrol reads
  input [31:0] sc_forced;
  output sc_forced_clear;
  input ch_window;
  input [CH_COUNT_W-1:0] ch_count;

  // injection register window
  output ij_apb_wr;
  output ij_wr_en;
  output [IJ_IDX_W-1:0] ij_wr_addr;
  output [RG_DATA_W-1:0] ij_wdata;
  output [RG_STRB_W-1:0] ij_wstrb;
  output [IJ_IDX_W-1:0] ij_rd_addr;
  input [RG_DATA_W-1:0] ij_rd_data;
  input ij_rd_map;
  input ij_rd_ro;
  input ij_unlocked;

  // error log controls
  output el_status_w1c;
  output [ST_W-1:0] el_status_w1c_mask;
  output [BANKS-1:0] el_ce_clr;
  output el_ue_clr;
  output el_addr_clr;
  output el_poison_clr;
  output el_first_clr;
  output el_last_clr;
  output el_hard_clr;
  output el_hard_list_clr;
  output el_dec_clr;
  output el_dec_first_clr;
  output el_dec_last_clr;

  // error log read-back
  input [BANKS*RG_COUNT_W-1:0] el_ce_count;
  input [RG_COUNT_W-1:0] el_ue_count;
  input [RG_COUNT_W-1:0] el_addr_count;
  input [RG_COUNT_W-1:0] el_poison_count;
  input el_first_valid;
  input [RG_KIND_W-1:0] el_first_kind;
  input [RG_SRC_W-1:0] el_first_src;
  input [FOLD_W-1:0] el_first_addr;
  input [SYN_W-1:0] el_first_syn;
  input el_last_valid;
  input [RG_KIND_W-1:0] el_last_kind;
  input [RG_SRC_W-1:0] el_last_src;
  input [FOLD_W-1:0] el_last_addr;
  input [SYN_W-1:0] el_last_syn;
  input [RG_COUNT_W-1:0] el_hard_count;
  input [HARD_W:0] el_hard_n;
  input el_hard_ovf;
  input [HARD_N-1:0] el_hard_valid;
  input [HARD_N*FOLD_W-1:0] el_hard_addr;
  input [HARD_N-1:0] el_hard_repaired;
  input [HARD_N-1:0] el_hard_refused;
  input [RG_COUNT_W-1:0] el_dec_count;
  input el_dec_first_valid;
  input [RG_SRC_W-1:0] el_dec_first_src;
  input [RG_READ_W-1:0] el_dec_first_read;
  input el_dec_first_slow;
  input [FOLD_W-1:0] el_dec_first_addr;
  input el_dec_last_valid;
  input [RG_SRC_W-1:0] el_dec_last_src;
  input [RG_READ_W-1:0] el_dec_last_read;
  input el_dec_last_slow;
  input [FOLD_W-1:0] el_dec_last_addr;
  input [ST_W-1:0] el_status;
  input alarm_ce;
  input alarm_ue;
  input alarm_hard;
  input alarm_cfg;
  input alarm_dec;
  input irq;

  // spare-row repair: command, results, counts and the registered copy of the remap entries
  output cmd_valid;
  output [RP_FOLD_W-1:0] cmd_fold;
  input rs_valid;
  input [RP_CODE_W-1:0] rs_code;
  input rs_trigger;
  input [FOLD_W-1:0] rs_fold;
  input rs_busy;
  input [REPAIR_PEND_W:0] rs_pend_n;
  input rs_inflight;
  input [RG_COUNT_W-1:0] rs_dropped;
  output rs_dropped_clr;
  input [BANKS*USED_W-1:0] rs_spares_used;
  input [MAP_N-1:0] rs_map_valid;
  input [MAP_N*ROW_W-1:0] rs_map_row;
  input [MAP_N-1:0] rs_map_par;

  // register classes of one offset
  localparam CL_NONE = 2'd0;
  localparam CL_RO = 2'd1;
  localparam CL_CTL = 2'd2;
  localparam CL_CFG = 2'd3;

  // control write selects
  localparam CS_N = 13;
  localparam CS_STATUS = 0;
  localparam CS_UE = 1;
  localparam CS_ADDR = 2;
  localparam CS_POISON = 3;
  localparam CS_CAPTURE = 4;
  localparam CS_CE = 5;
  localparam CS_HARD = 6;
  localparam CS_HARD_CLR = 7;
  localparam CS_INJ = 8;
  localparam CS_REPAIR_CMD = 9;
  localparam CS_DROPPED = 10;
  localparam CS_DEC = 11;
  localparam CS_FORCED = 12;

  wire [RG_IDX_W-1:0] rg_idx;
  wire rg_capture;
  wire rg_access;
  wire rg_write;

  // decode of the setup phase
  reg [1:0] rg_class;
  reg [CFG_N-1:0] rg_cfg_sel;
  reg [CS_N-1:0] rg_ctl_sel;
  reg [RG_DATA_W-1:0] rg_rdata;
  wire rg_ce_hit;
  wire [BANK_W-1:0] rg_ce_bank;
  wire rg_hard_hit;
  wire [HARD_W-1:0] rg_hard_idx;
  wire rg_inj_hit;
  wire rg_map_hit;
  wire [RG_MAP_IDX_W-1:0] rg_map_idx;
  wire rg_err;

  // registered decode, used in the access phase
  reg rg_up_q;
  reg rg_err_q;
  reg rg_write_due_q;
  reg [RG_STRB_W-1:0] rg_strb_q;
  reg [CFG_N-1:0] rg_cfg_sel_q;
  reg [CS_N-1:0] rg_ctl_sel_q;
  reg [BANK_W-1:0] rg_ce_bank_q;
  reg [IJ_IDX_W-1:0] rg_inj_idx_q;
  reg [RG_DATA_W-1:0] rg_rdata_q;

  // configuration copy A
  reg rg_lock_q;
  reg [WEIGHT_BITS-1:0] rg_weight_q;
  reg [RG_THRESH_W-1:0] rg_thresh_q;
  reg [RG_PERIOD_W-1:0] rg_period_q;
  reg [RG_BACKLOG_W-1:0] rg_backlog_q;
  reg [BANKS-1:0] rg_exit_q;
  reg [RG_SPACING_W-1:0] rg_spacing_q;
  reg [ST_W-1:0] rg_irq_en_q;
  reg rg_scrub_en_q;
  reg rg_repair_auto_q;
  reg rg_align_q;
  reg [CH_CFG_W-1:0] rg_guard_q;
  reg [CH_CFG_W-1:0] rg_window_q;

  // register views and byte merges
  reg [RG_WEIGHT_VIEW_W-1:0] rg_weight_view;
  reg [RG_DATA_W-1:0] rg_thresh_view;
  reg [RG_DATA_W-1:0] rg_period_view;
  reg [RG_DATA_W-1:0] rg_backlog_view;
  reg [RG_DATA_W-1:0] rg_exit_view;
  reg [RG_DATA_W-1:0] rg_spacing_view;
  reg [RG_DATA_W-1:0] rg_irq_en_view;
  reg [RG_DATA_W-1:0] rg_bank_run_view;
  reg [RG_DATA_W-1:0] rg_first_addr_view;
  reg [RG_DATA_W-1:0] rg_first_syn_view;
  reg [RG_DATA_W-1:0] rg_last_addr_view;
  reg [RG_DATA_W-1:0] rg_last_syn_view;
  reg [RG_DATA_W-1:0] rg_dec_first_addr_view;
  reg [RG_DATA_W-1:0] rg_dec_first_info_view;
  reg [RG_DATA_W-1:0] rg_dec_last_addr_view;
  reg [RG_DATA_W-1:0] rg_dec_last_info_view;
  reg [RG_DATA_W-1:0] rg_retained_view;
  reg [RG_DATA_W-1:0] rg_in_pass_view;
  reg [RG_DATA_W-1:0] rg_pos_view;
  reg [RG_DATA_W-1:0] rg_hard_view;
  reg [RG_DATA_W-1:0] rg_repair_addr_view;
  reg [USED_BANKS*USED_W-1:0] rg_used_view;
  reg [RG_DATA_W-1:0] rg_map_view;
  // reserved bits above each field are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  reg [RG_WEIGHT_VIEW_W-1:0] rg_weight_next;
  wire [RG_DATA_W-1:0] rg_weight0_next;
  wire [RG_DATA_W-1:0] rg_weight1_next;
  wire [RG_DATA_W-1:0] rg_thresh_next;
  wire [RG_DATA_W-1:0] rg_period_next;
  wire [RG_DATA_W-1:0] rg_backlog_next;
  wire [RG_DATA_W-1:0] rg_exit_next;
  wire [RG_DATA_W-1:0] rg_spacing_next;
  wire [RG_DATA_W-1:0] rg_irq_en_next;
  wire [RG_DATA_W-1:0] rg_cmd_value;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [RG_DATA_W-1:0] rg_chirp_view;
  wire [RG_DATA_W-1:0] rg_chirp_next;
  wire [CFG_N-1:0] rg_cfg_we;

  // copy B and the comparison
  wire sh_lock;
  wire [WEIGHT_BITS-1:0] sh_weight;
  wire [RG_THRESH_W-1:0] sh_ce_thresh;
  wire [RG_PERIOD_W-1:0] sh_scrub_period;
  wire [RG_BACKLOG_W-1:0] sh_scrub_backlog;
  wire [BANKS-1:0] sh_exit_mode;
  wire [RG_SPACING_W-1:0] sh_irq_spacing;
  wire [ST_W-1:0] sh_irq_enable;
  wire sh_scrub_enable;
  wire sh_repair_auto;
  wire sh_chirp_align;
  wire [CH_CFG_W-1:0] sh_chirp_guard;
  wire [CH_CFG_W-1:0] sh_chirp_window;
  wire rg_differ;
  reg rg_mismatch_q;

  integer r;
  integer e;

  // apb phases
  assign rg_idx = apb_paddr[11:2];
  assign rg_capture = apb_psel && !apb_pready;
  assign rg_access = apb_psel && apb_penable && rg_up_q;
  assign rg_write = rg_write_due_q && !rg_err_q;

  // CE_COUNT[b] at 0x100 + 4b
  assign rg_ce_hit = (rg_idx[RG_IDX_W-1:6] == RG_CE_COUNT[RG_IDX_W-1:6]) &&
      ({26'd0, rg_idx[5:0]} < BANKS);
  assign rg_ce_bank = rg_idx[BANK_W-1:0];

  // HARD_ADDR[k] at 0x180 + 4k, injection window at 0x080
  assign rg_hard_hit = rg_idx[RG_IDX_W-1:HARD_W] == RG_HARD_ADDR[RG_IDX_W-1:HARD_W];
  assign rg_hard_idx = rg_idx[HARD_W-1:0];
  assign rg_inj_hit = (rg_idx[RG_IDX_W-1:IJ_IDX_W] == RG_INJ_BASE[RG_IDX_W-1:IJ_IDX_W]) &&
      ij_rd_map;
  assign ij_rd_addr = rg_idx[IJ_IDX_W-1:0];

  // REMAP[b][s] at 0x400 + 4(b SPARE_ROWS + s), entries above the build unmapped
  assign rg_map_hit = (rg_idx[RG_IDX_W-1:RG_MAP_IDX_W] == RG_REMAP[RG_IDX_W-1:RG_MAP_IDX_W]) &&
      ({24'd0, rg_idx[RG_MAP_IDX_W-1:0]} < MAP_N);
  assign rg_map_idx = rg_idx[RG_MAP_IDX_W-1:0];

  // views of stored fields as 32-bit registers
  always @* begin
    rg_weight_view = {RG_WEIGHT_VIEW_W{1'b0}};
    rg_thresh_view = {RG_DATA_W{1'b0}};
    rg_period_view = {RG_DATA_W{1'b0}};
    rg_backlog_view = {RG_DATA_W{1'b0}};
    rg_exit_view = {RG_DATA_W{1'b0}};
    rg_spacing_view = {RG_DATA_W{1'b0}};
    rg_irq_en_view = {RG_DATA_W{1'b0}};
    rg_bank_run_view = {RG_DATA_W{1'b0}};
    rg_first_addr_view = {RG_DATA_W{1'b0}};
    rg_first_syn_view = {RG_DATA_W{1'b0}};
    rg_last_addr_view = {RG_DATA_W{1'b0}};
    rg_last_syn_view = {RG_DATA_W{1'b0}};
    rg_dec_first_addr_view = {RG_DATA_W{1'b0}};
    rg_dec_first_info_view = {RG_DATA_W{1'b0}};
    rg_dec_last_addr_view = {RG_DATA_W{1'b0}};
    rg_dec_last_info_view = {RG_DATA_W{1'b0}};
    rg_retained_view = {RG_DATA_W{1'b0}};
    rg_in_pass_view = {RG_DATA_W{1'b0}};
    rg_pos_view = {RG_DATA_W{1'b0}};
    rg_hard_view = {RG_DATA_W{1'b0}};
    rg_repair_addr_view = {RG_DATA_W{1'b0}};
    rg_used_view = {USED_BANKS * USED_W{1'b0}};
    rg_weight_view[WEIGHT_BITS-1:0] = rg_weight_q;
    rg_thresh_view[RG_THRESH_W-1:0] = rg_thresh_q;
    rg_period_view[RG_PERIOD_W-1:0] = rg_period_q;
    rg_backlog_view[RG_BACKLOG_W-1:0] = rg_backlog_q;
    rg_exit_view[BANKS-1:0] = rg_exit_q;
    rg_spacing_view[RG_SPACING_W-1:0] = rg_spacing_q;
    rg_irq_en_view[ST_W-1:0] = rg_irq_en_q;
    rg_bank_run_view[BANKS-1:0] = bank_run;
    rg_first_addr_view[FOLD_W-1:0] = el_first_addr;
    rg_first_syn_view[SYN_W-1:0] = el_first_syn;
    rg_last_addr_view[FOLD_W-1:0] = el_last_addr;
    rg_last_syn_view[SYN_W-1:0] = el_last_syn;
    rg_dec_first_addr_view[FOLD_W-1:0] = el_dec_first_addr;
    rg_dec_first_info_view[7:4] = el_dec_first_src;
    rg_dec_first_info_view[10:8] = el_dec_first_read;
    rg_dec_first_info_view[12] = el_dec_first_slow;
    rg_dec_first_info_view[31] = el_dec_first_valid;
    rg_dec_last_addr_view[FOLD_W-1:0] = el_dec_last_addr;
    rg_dec_last_info_view[7:4] = el_dec_last_src;
    rg_dec_last_info_view[10:8] = el_dec_last_read;
    rg_dec_last_info_view[12] = el_dec_last_slow;
    rg_dec_last_info_view[31] = el_dec_last_valid;
    rg_retained_view[BANKS-1:0] = bank_retained;
    rg_in_pass_view[BANKS-1:0] = bank_in_pass;
    rg_pos_view[WORD_W-1:0] = sc_pos;
    rg_pos_view[30] = ch_window;
    rg_pos_view[31] = sc_on;
    rg_hard_view[FOLD_W-1:0] = el_hard_addr[rg_hard_idx*FOLD_W+:FOLD_W];
    rg_hard_view[29] = el_hard_refused[rg_hard_idx];
    rg_hard_view[30] = el_hard_repaired[rg_hard_idx];
    rg_hard_view[31] = el_hard_valid[rg_hard_idx];
    rg_repair_addr_view[FOLD_W-1:0] = rs_fold;
    rg_used_view[BANKS*USED_W-1:0] = rs_spares_used;
  end

  // remap entry read mux, from the registered copy
  always @* begin
    rg_map_view = {RG_DATA_W{1'b0}};
    for (e = 0; e < MAP_N; e = e + 1) begin
      if (rg_map_idx == e[RG_MAP_IDX_W-1:0]) begin
        rg_map_view[ROW_W-1:0] = rs_map_row[e*ROW_W+:ROW_W];
        rg_map_view[30] = rs_map_par[e];
        rg_map_view[31] = rs_map_valid[e];
      end
    end
  end

  // offset decode and read data
  always @* begin
    rg_class   = CL_NONE;
    rg_cfg_sel = {CFG_N{1'b0}};
    rg_ctl_sel = {CS_N{1'b0}};
    rg_rdata   = {RG_DATA_W{1'b0}};
    case (rg_idx)
      RG_ID: begin
        rg_class = CL_RO;
        rg_rdata = RG_ID_VALUE;
      end
      RG_GEOMETRY: begin
        rg_class = CL_RO;
        rg_rdata = {GEO_DATA_W, GEO_ECC_T, GEO_PORTS, GEO_BANKS};
      end
      RG_CTRL: begin
        rg_class = CL_CFG;
        rg_cfg_sel[CFG_CTRL] = 1'b1;
        rg_rdata[0] = rg_lock_q;
      end
      RG_WRR_WEIGHT0: begin
        rg_class = CL_CFG;
        rg_cfg_sel[CFG_WEIGHT0] = 1'b1;
        rg_rdata = rg_weight_view[31:0];
      end
      RG_WRR_WEIGHT1: begin
        rg_class = CL_CFG;
        rg_cfg_sel[CFG_WEIGHT1] = 1'b1;
        rg_rdata = rg_weight_view[63:32];
      end
      RG_CE_THRESH: begin
        rg_class = CL_CFG;
        rg_cfg_sel[CFG_THRESH] = 1'b1;
        rg_rdata = rg_thresh_view;
      end
      RG_SCRUB_PERIOD: begin
        rg_class = CL_CFG;
        rg_cfg_sel[CFG_PERIOD] = 1'b1;
        rg_rdata = rg_period_view;
      end
      RG_SCRUB_BACKLOG: begin
        rg_class = CL_CFG;
        rg_cfg_sel[CFG_BACKLOG] = 1'b1;
        rg_rdata = rg_backlog_view;
      end
      RG_EXIT_MODE: begin
        rg_class = CL_CFG;
        rg_cfg_sel[CFG_EXIT] = 1'b1;
        rg_rdata = rg_exit_view;
      end
      RG_IRQ_SPACING: begin
        rg_class = CL_CFG;
        rg_cfg_sel[CFG_SPACING] = 1'b1;
        rg_rdata = rg_spacing_view;
      end
      RG_IRQ_ENABLE: begin
        rg_class = CL_CFG;
        rg_cfg_sel[CFG_IRQ_EN] = 1'b1;
        rg_rdata = rg_irq_en_view;
      end
      RG_SCRUB_CTRL: begin
        rg_class = CL_CFG;
        rg_cfg_sel[CFG_SCRUB] = 1'b1;
        rg_rdata[0] = rg_scrub_en_q;
        rg_rdata[1] = rg_align_q;
      end
      RG_SCRUB_PASSES: begin
        rg_class = CL_RO;
        rg_rdata = sc_passes;
      end
      RG_SCRUB_LAST: begin
        rg_class = CL_RO;
        rg_rdata = sc_last_cycles;
      end
      RG_SCRUB_POS: begin
        rg_class = CL_RO;
        rg_rdata = rg_pos_view;
      end
      RG_STATUS: begin
        rg_class = CL_CTL;
        rg_ctl_sel[CS_STATUS] = 1'b1;
        rg_rdata[ST_W-1:0] = el_status;
      end
      RG_ALARM: begin
        rg_class = CL_RO;
        rg_rdata[ALARM_W-1:0] = {alarm_dec, irq, alarm_cfg, alarm_hard, alarm_ue, alarm_ce};
      end
      RG_UE_COUNT: begin
        rg_class = CL_CTL;
        rg_ctl_sel[CS_UE] = 1'b1;
        rg_rdata[RG_COUNT_W-1:0] = el_ue_count;
      end
      RG_ADDR_COUNT: begin
        rg_class = CL_CTL;
        rg_ctl_sel[CS_ADDR] = 1'b1;
        rg_rdata[RG_COUNT_W-1:0] = el_addr_count;
      end
      RG_POISON_COUNT: begin
        rg_class = CL_CTL;
        rg_ctl_sel[CS_POISON] = 1'b1;
        rg_rdata[RG_COUNT_W-1:0] = el_poison_count;
      end
      RG_HARD_COUNT: begin
        rg_class = CL_CTL;
        rg_ctl_sel[CS_HARD] = 1'b1;
        rg_rdata[RG_COUNT_W-1:0] = el_hard_count;
      end
      RG_HARD_INFO: begin
        rg_class = CL_RO;
        rg_rdata[HARD_W:0] = el_hard_n;
        rg_rdata[8] = el_hard_ovf;
      end
      RG_HARD_CLEAR: begin
        rg_class = CL_CTL;
        rg_ctl_sel[CS_HARD_CLR] = 1'b1;
      end
      RG_FIRST_ADDR: begin
        rg_class = CL_RO;
        rg_rdata = rg_first_addr_view;
      end
      RG_FIRST_SYN: begin
        rg_class = CL_RO;
        rg_rdata = rg_first_syn_view;
      end
      RG_FIRST_INFO: begin
        rg_class = CL_RO;
        rg_rdata = {el_first_valid, 23'd0, el_first_src, 1'b0, el_first_kind};
      end
      RG_CAPTURE_CLEAR: begin
        rg_class = CL_CTL;
        rg_ctl_sel[CS_CAPTURE] = 1'b1;
      end
      RG_LAST_ADDR: begin
        rg_class = CL_RO;
        rg_rdata = rg_last_addr_view;
      end
      RG_LAST_SYN: begin
        rg_class = CL_RO;
        rg_rdata = rg_last_syn_view;
      end
      RG_LAST_INFO: begin
        rg_class = CL_RO;
        rg_rdata = {el_last_valid, 23'd0, el_last_src, 1'b0, el_last_kind};
      end
      RG_REPAIR_CTRL: begin
        rg_class = CL_CFG;
        rg_cfg_sel[CFG_REPAIR] = 1'b1;
        rg_rdata[0] = rg_repair_auto_q;
      end
      RG_REPAIR_CMD: begin
        rg_class = CL_CTL;
        rg_ctl_sel[CS_REPAIR_CMD] = 1'b1;
      end
      RG_REPAIR_STATUS: begin
        rg_class = CL_RO;
        rg_rdata[0] = rs_busy;
        rg_rdata[7:4] = rs_pend_n;
        rg_rdata[8] = rs_inflight;
      end
      RG_REPAIR_RESULT: begin
        rg_class = CL_RO;
        rg_rdata = {rs_valid, 26'd0, rs_trigger, rs_code};
      end
      RG_REPAIR_ADDR: begin
        rg_class = CL_RO;
        rg_rdata = rg_repair_addr_view;
      end
      RG_REPAIR_DROPPED: begin
        rg_class = CL_CTL;
        rg_ctl_sel[CS_DROPPED] = 1'b1;
        rg_rdata[RG_COUNT_W-1:0] = rs_dropped;
      end
      RG_SPARES_USED: begin
        rg_class = CL_RO;
        rg_rdata = rg_used_view[0*RG_DATA_W+:RG_DATA_W];
      end
      RG_SPARES_USED + 10'd1: begin
        rg_class = CL_RO;
        rg_rdata = rg_used_view[1*RG_DATA_W+:RG_DATA_W];
      end
      RG_SPARES_USED + 10'd2: begin
        rg_class = CL_RO;
        rg_rdata = rg_used_view[2*RG_DATA_W+:RG_DATA_W];
      end
      RG_SPARES_USED + 10'd3: begin
        rg_class = CL_RO;
        rg_rdata = rg_used_view[3*RG_DATA_W+:RG_DATA_W];
      end
      RG_DEC_COUNT: begin
        rg_class = CL_CTL;
        rg_ctl_sel[CS_DEC] = 1'b1;
        rg_rdata[RG_COUNT_W-1:0] = el_dec_count;
      end
      RG_DEC_FIRST_ADDR: begin
        rg_class = CL_RO;
        rg_rdata = rg_dec_first_addr_view;
      end
      RG_DEC_FIRST_INFO: begin
        rg_class = CL_RO;
        rg_rdata = rg_dec_first_info_view;
      end
      RG_DEC_LAST_ADDR: begin
        rg_class = CL_RO;
        rg_rdata = rg_dec_last_addr_view;
      end
      RG_DEC_LAST_INFO: begin
        rg_class = CL_RO;
        rg_rdata = rg_dec_last_info_view;
      end
      RG_SCRUB_ALIGN: begin
        rg_class = CL_CFG;
        rg_cfg_sel[CFG_ALIGN] = 1'b1;
        rg_rdata = rg_chirp_view;
      end
      RG_SCRUB_FORCED: begin
        rg_class = CL_CTL;
        rg_ctl_sel[CS_FORCED] = 1'b1;
        rg_rdata = sc_forced;
      end
      RG_CHIRP_COUNT: begin
        rg_class = CL_RO;
        rg_rdata = ch_count;
      end
      RG_BANK_RUN: begin
        rg_class = CL_RO;
        rg_rdata = rg_bank_run_view;
      end
      RG_BANK_RETAINED: begin
        rg_class = CL_RO;
        rg_rdata = rg_retained_view;
      end
      RG_BANK_PASS: begin
        rg_class = CL_RO;
        rg_rdata = rg_in_pass_view;
      end
      default: ;
    endcase

    // The windows lie outside every offset of the case, so they are decoded beside it and not in
    // its default arm, whose no-match term was the longest path from PADDR.
    if (rg_ce_hit) begin
      rg_class = CL_CTL;
      rg_ctl_sel[CS_CE] = 1'b1;
      rg_rdata[RG_COUNT_W-1:0] = el_ce_count[rg_ce_bank*RG_COUNT_W+:RG_COUNT_W];
    end else if (rg_hard_hit) begin
      rg_class = CL_RO;
      rg_rdata = rg_hard_view;
    end else if (rg_inj_hit) begin
      rg_class = ij_rd_ro ? CL_RO : CL_CTL;
      rg_ctl_sel[CS_INJ] = !ij_rd_ro;
      rg_rdata = ij_rd_data;
    end else if (rg_map_hit) begin
      rg_class = CL_RO;
      rg_rdata = rg_map_view;
    end
  end

  // refusals: unmapped, locked configuration, locked injection unit, unprivileged write
  assign rg_err = (rg_class == CL_NONE) ||
      (apb_pwrite && rg_class == CL_CFG && rg_lock_q) ||
      (apb_pwrite && rg_ctl_sel[CS_INJ] && ij_rd_addr != IJ_KEY && !ij_unlocked) ||
      (apb_pwrite && (rg_class == CL_CFG || rg_class == CL_CTL) && !apb_pprot[0]);

  // The decode is captured in the setup phase, so the access phase only gates it. PREADY stays
  // low until the first edge after reset, and an access phase that is then already running
  // captures its decode in that cycle and completes in the next.
  // The write enables come from the registered capture, PWRITE and PSTRB, because a capture is
  // always followed by the access cycle that completes. PSEL and PENABLE of that cycle then reach
  // only PREADY, PSLVERR and the capture, and PWDATA is the one port input on the paths into the
  // registers.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rg_up_q        <= 1'b0;
      rg_err_q       <= 1'b0;
      rg_write_due_q <= 1'b0;
      rg_strb_q      <= {RG_STRB_W{1'b0}};
      rg_cfg_sel_q   <= {CFG_N{1'b0}};
      rg_ctl_sel_q   <= {CS_N{1'b0}};
      rg_ce_bank_q   <= {BANK_W{1'b0}};
      rg_inj_idx_q   <= {IJ_IDX_W{1'b0}};
      rg_rdata_q     <= {RG_DATA_W{1'b0}};
    end else begin
      rg_up_q <= 1'b1;
      rg_write_due_q <= rg_capture && apb_pwrite;
      if (rg_capture) begin
        rg_err_q     <= rg_err;
        rg_strb_q    <= apb_pstrb;
        rg_cfg_sel_q <= rg_cfg_sel;
        rg_ctl_sel_q <= rg_ctl_sel;
        rg_ce_bank_q <= rg_ce_bank;
        rg_inj_idx_q <= rg_idx[IJ_IDX_W-1:0];
        rg_rdata_q   <= rg_rdata;
      end
    end
  end

  assign apb_pready = rg_access;
  assign apb_pslverr = rg_access && rg_err_q;
  assign apb_prdata = rg_rdata_q;

  // configuration writes, copy A
  assign rg_cfg_we = rg_write ? rg_cfg_sel_q : {CFG_N{1'b0}};

  assign rg_weight0_next = rg_merge(rg_weight_view[31:0], apb_pwdata, rg_strb_q);
  assign rg_weight1_next = rg_merge(rg_weight_view[63:32], apb_pwdata, rg_strb_q);
  assign rg_thresh_next = rg_merge(rg_thresh_view, apb_pwdata, rg_strb_q);
  assign rg_period_next = rg_merge(rg_period_view, apb_pwdata, rg_strb_q);
  assign rg_backlog_next = rg_merge(rg_backlog_view, apb_pwdata, rg_strb_q);
  assign rg_exit_next = rg_merge(rg_exit_view, apb_pwdata, rg_strb_q);
  assign rg_spacing_next = rg_merge(rg_spacing_view, apb_pwdata, rg_strb_q);
  assign rg_irq_en_next = rg_merge(rg_irq_en_view, apb_pwdata, rg_strb_q);
  assign rg_chirp_view = {rg_window_q, rg_guard_q};
  assign rg_chirp_next = rg_merge(rg_chirp_view, apb_pwdata, rg_strb_q);

  always @* begin
    rg_weight_next = rg_weight_view;
    if (rg_cfg_we[CFG_WEIGHT0]) rg_weight_next[31:0] = rg_weight0_next;
    if (rg_cfg_we[CFG_WEIGHT1]) rg_weight_next[63:32] = rg_weight1_next;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rg_lock_q    <= 1'b0;
      rg_thresh_q  <= RG_THRESH_RST;
      rg_period_q  <= RG_PERIOD_RST;
      rg_backlog_q <= RG_BACKLOG_RST;
      rg_exit_q    <= {BANKS{1'b0}};
      rg_spacing_q <= RG_SPACING_RST;
      rg_irq_en_q  <= {ST_W{1'b0}};
      rg_scrub_en_q <= 1'b0;
      rg_repair_auto_q <= 1'b0;
      rg_align_q   <= 1'b0;
      rg_guard_q   <= {CH_CFG_W{1'b0}};
      rg_window_q  <= {CH_CFG_W{1'b0}};
    end else begin
      if (rg_cfg_we[CFG_CTRL] && rg_strb_q[0] && apb_pwdata[0]) rg_lock_q <= 1'b1;
      if (rg_cfg_we[CFG_THRESH]) rg_thresh_q <= rg_thresh_next[RG_THRESH_W-1:0];
      if (rg_cfg_we[CFG_PERIOD]) rg_period_q <= rg_period_next[RG_PERIOD_W-1:0];
      if (rg_cfg_we[CFG_BACKLOG]) rg_backlog_q <= rg_backlog_next[RG_BACKLOG_W-1:0];
      if (rg_cfg_we[CFG_EXIT]) rg_exit_q <= rg_exit_next[BANKS-1:0];
      if (rg_cfg_we[CFG_SPACING]) rg_spacing_q <= rg_spacing_next[RG_SPACING_W-1:0];
      if (rg_cfg_we[CFG_IRQ_EN]) rg_irq_en_q <= rg_irq_en_next[ST_W-1:0];
      if (rg_cfg_we[CFG_SCRUB] && rg_strb_q[0]) rg_scrub_en_q <= apb_pwdata[0];
      if (rg_cfg_we[CFG_REPAIR] && rg_strb_q[0]) rg_repair_auto_q <= apb_pwdata[0];
      if (rg_cfg_we[CFG_SCRUB] && rg_strb_q[0]) rg_align_q <= apb_pwdata[1];
      if (rg_cfg_we[CFG_ALIGN]) begin
        rg_guard_q  <= rg_chirp_next[CH_CFG_W-1:0];
        rg_window_q <= rg_chirp_next[2*CH_CFG_W-1:CH_CFG_W];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (r = 0; r < NREQ; r = r + 1) begin
        rg_weight_q[r*RG_WEIGHT_W+:RG_WEIGHT_W] <= RG_WEIGHT_RST;
      end
    end else if (rg_cfg_we[CFG_WEIGHT0] || rg_cfg_we[CFG_WEIGHT1]) begin
      rg_weight_q <= rg_weight_next[WEIGHT_BITS-1:0];
    end
  end

  // configuration copy B
  (* keep_hierarchy = "yes" *)
  sk_regs_shadow #(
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
      .sh_cfg_we       (rg_cfg_we),
      .sh_wdata        (apb_pwdata),
      .sh_wstrb        (rg_strb_q),
      .sh_lock         (sh_lock),
      .sh_weight       (sh_weight),
      .sh_ce_thresh    (sh_ce_thresh),
      .sh_scrub_period (sh_scrub_period),
      .sh_scrub_backlog(sh_scrub_backlog),
      .sh_exit_mode    (sh_exit_mode),
      .sh_irq_spacing  (sh_irq_spacing),
      .sh_irq_enable   (sh_irq_enable),
      .sh_scrub_enable (sh_scrub_enable),
      .sh_repair_auto  (sh_repair_auto),
      .sh_chirp_align  (sh_chirp_align),
      .sh_chirp_guard  (sh_chirp_guard),
      .sh_chirp_window (sh_chirp_window)
  );

  // copies compared every cycle
  assign rg_differ = (rg_lock_q != sh_lock) || (rg_weight_q != sh_weight) ||
      (rg_thresh_q != sh_ce_thresh) || (rg_period_q != sh_scrub_period) ||
      (rg_backlog_q != sh_scrub_backlog) || (rg_exit_q != sh_exit_mode) ||
      (rg_spacing_q != sh_irq_spacing) || (rg_irq_en_q != sh_irq_enable) ||
      (rg_scrub_en_q != sh_scrub_enable) || (rg_repair_auto_q != sh_repair_auto) ||
      (rg_align_q != sh_chirp_align) || (rg_guard_q != sh_chirp_guard) ||
      (rg_window_q != sh_chirp_window);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rg_mismatch_q <= 1'b0;
    end else begin
      rg_mismatch_q <= rg_differ;
    end
  end

  assign cfg_mismatch = rg_mismatch_q;
  assign cfg_weight = rg_weight_q;
  assign cfg_ce_thresh = rg_thresh_q;
  assign cfg_scrub_period = rg_period_q;
  assign cfg_scrub_backlog = rg_backlog_q;
  assign cfg_exit_mode = rg_exit_q;
  assign cfg_irq_spacing = rg_spacing_q;
  assign cfg_irq_enable = rg_irq_en_q;
  assign cfg_scrub_enable = rg_scrub_en_q;
  assign cfg_repair_auto = rg_repair_auto_q;
  assign cfg_chirp_align = rg_align_q;
  assign cfg_chirp_guard = rg_guard_q;
  assign cfg_chirp_window = rg_window_q;

  // error log controls, in the access phase of an accepted write
  assign el_status_w1c = rg_write && rg_ctl_sel_q[CS_STATUS] && rg_strb_q[0];
  assign el_status_w1c_mask = apb_pwdata[ST_W-1:0];
  assign el_ue_clr = rg_write && rg_ctl_sel_q[CS_UE] && (|rg_strb_q);
  assign el_addr_clr = rg_write && rg_ctl_sel_q[CS_ADDR] && (|rg_strb_q);
  assign el_poison_clr = rg_write && rg_ctl_sel_q[CS_POISON] && (|rg_strb_q);
  assign el_first_clr = rg_write && rg_ctl_sel_q[CS_CAPTURE] && rg_strb_q[0] && apb_pwdata[0];
  assign el_last_clr = rg_write && rg_ctl_sel_q[CS_CAPTURE] && rg_strb_q[0] && apb_pwdata[1];
  assign el_hard_clr = rg_write && rg_ctl_sel_q[CS_HARD] && (|rg_strb_q);
  assign el_dec_clr = rg_write && rg_ctl_sel_q[CS_DEC] && (|rg_strb_q);
  assign el_dec_first_clr = rg_write && rg_ctl_sel_q[CS_CAPTURE] && rg_strb_q[0] && apb_pwdata[2];
  assign el_dec_last_clr = rg_write && rg_ctl_sel_q[CS_CAPTURE] && rg_strb_q[0] && apb_pwdata[3];
  assign el_hard_list_clr = rg_write && rg_ctl_sel_q[CS_HARD_CLR] && rg_strb_q[0] && apb_pwdata[0];

  // repair command, unselected bytes zero, and the dropped count's clear
  assign rg_cmd_value = rg_merge({RG_DATA_W{1'b0}}, apb_pwdata, rg_strb_q);
  assign cmd_valid = rg_write && rg_ctl_sel_q[CS_REPAIR_CMD] && (|rg_strb_q);
  assign cmd_fold = rg_cmd_value[RP_FOLD_W-1:0];
  assign rs_dropped_clr = rg_write && rg_ctl_sel_q[CS_DROPPED] && (|rg_strb_q);

  // forced patrol count, cleared like the other counters
  assign sc_forced_clear = rg_write && rg_ctl_sel_q[CS_FORCED] && (|rg_strb_q);

  // injection window: every completed write drives its unlock sequence
  assign ij_apb_wr = rg_write_due_q;
  assign ij_wr_en = rg_write && rg_ctl_sel_q[CS_INJ];
  assign ij_wr_addr = rg_inj_idx_q;
  assign ij_wdata = apb_pwdata;
  assign ij_wstrb = rg_strb_q;

  generate
    genvar gb;
    for (gb = 0; gb < BANKS; gb = gb + 1) begin : g_ce_clr
      assign el_ce_clr[gb] = rg_write && rg_ctl_sel_q[CS_CE] && (rg_ce_bank_q == gb) &&
          (|rg_strb_q);
    end
  endgenerate

endmodule
