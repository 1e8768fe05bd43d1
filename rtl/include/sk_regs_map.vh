// register map, included after sk_params.vh
/* verilator lint_off UNUSEDPARAM */

// word offsets (byte offset / 4)
localparam RG_IDX_W = 10;
localparam RG_ID = 10'h000;
localparam RG_GEOMETRY = 10'h001;
localparam RG_CTRL = 10'h002;
localparam RG_WRR_WEIGHT0 = 10'h004;
localparam RG_WRR_WEIGHT1 = 10'h005;
localparam RG_CE_THRESH = 10'h006;
localparam RG_SCRUB_PERIOD = 10'h007;
localparam RG_SCRUB_BACKLOG = 10'h008;
localparam RG_EXIT_MODE = 10'h009;
localparam RG_IRQ_SPACING = 10'h00A;
localparam RG_IRQ_ENABLE = 10'h00B;
localparam RG_SCRUB_CTRL = 10'h00C;
localparam RG_SCRUB_PASSES = 10'h00D;
localparam RG_SCRUB_LAST = 10'h00E;
localparam RG_SCRUB_POS = 10'h00F;
localparam RG_STATUS = 10'h010;
localparam RG_ALARM = 10'h011;
localparam RG_UE_COUNT = 10'h012;
localparam RG_ADDR_COUNT = 10'h013;
localparam RG_POISON_COUNT = 10'h014;
localparam RG_HARD_COUNT = 10'h015;
localparam RG_HARD_INFO = 10'h016;
localparam RG_HARD_CLEAR = 10'h017;
localparam RG_FIRST_ADDR = 10'h018;
localparam RG_FIRST_SYN = 10'h019;
localparam RG_FIRST_INFO = 10'h01A;
localparam RG_CAPTURE_CLEAR = 10'h01B;
localparam RG_LAST_ADDR = 10'h01C;
localparam RG_LAST_SYN = 10'h01D;
localparam RG_LAST_INFO = 10'h01E;
localparam RG_INJ_BASE = 10'h020;
localparam RG_CE_COUNT = 10'h040;
localparam RG_HARD_ADDR = 10'h060;
localparam RG_REPAIR_CTRL = 10'h080;
localparam RG_REPAIR_CMD = 10'h081;
localparam RG_REPAIR_STATUS = 10'h082;
localparam RG_REPAIR_RESULT = 10'h083;
localparam RG_REPAIR_ADDR = 10'h084;
localparam RG_REPAIR_DROPPED = 10'h085;
localparam RG_SPARES_USED = 10'h088;
localparam RG_DEC_COUNT = 10'h090;
localparam RG_DEC_FIRST_ADDR = 10'h091;
localparam RG_DEC_FIRST_INFO = 10'h092;
localparam RG_DEC_LAST_ADDR = 10'h093;
localparam RG_DEC_LAST_INFO = 10'h094;
localparam RG_SCRUB_ALIGN = 10'h098;
localparam RG_SCRUB_FORCED = 10'h099;
localparam RG_CHIRP_COUNT = 10'h09A;
localparam RG_BANK_RUN = 10'h0C0;
localparam RG_BANK_RETAINED = 10'h0C1;
localparam RG_BANK_PASS = 10'h0C2;
localparam RG_REMAP = 10'h100;

// injection window, word index within it
localparam IJ_IDX_W = 5;
localparam IJ_KEY = 5'd0;
localparam IJ_CTRL = 5'd1;
localparam IJ_MATCH = 5'd2;
localparam IJ_MATCH_MASK = 5'd3;
localparam IJ_NTH = 5'd4;
localparam IJ_SEED = 5'd5;
localparam IJ_ROW_FLIP = 5'd6;
localparam IJ_FOLD_FLIP = 5'd7;
localparam IJ_MASK0 = 5'd8;
localparam IJ_STATUS = 5'd17;
localparam IJ_FIRED = 5'd18;
localparam IJ_LAST = 5'd19;
localparam [31:0] IJ_KEY1 = 32'h494E4A31;
localparam [31:0] IJ_KEY2 = 32'h494E4A32;

// configuration write enables, one per register
localparam CFG_N = 12;
localparam CFG_CTRL = 0;
localparam CFG_WEIGHT0 = 1;
localparam CFG_WEIGHT1 = 2;
localparam CFG_THRESH = 3;
localparam CFG_PERIOD = 4;
localparam CFG_BACKLOG = 5;
localparam CFG_EXIT = 6;
localparam CFG_SPACING = 7;
localparam CFG_IRQ_EN = 8;
localparam CFG_SCRUB = 9;
localparam CFG_REPAIR = 10;
localparam CFG_ALIGN = 11;

// field widths
localparam RG_DATA_W = 32;
localparam RG_STRB_W = 4;
localparam RG_WEIGHT_W = 4;
localparam RG_WEIGHT_VIEW_W = 64;
localparam RG_THRESH_W = 16;
localparam RG_PERIOD_W = 24;
localparam RG_BACKLOG_W = 16;
localparam RG_SPACING_W = 16;
localparam RG_COUNT_W = 16;
localparam RG_KIND_W = 3;
localparam RG_SRC_W = 4;
localparam RG_READ_W = 3;

// readings of a decoder-fault capture
localparam [RG_READ_W-1:0] RG_READ_PORT = 3'd0;
localparam [RG_READ_W-1:0] RG_READ_ENGINE = 3'd1;
localparam [RG_READ_W-1:0] RG_READ_REPAIR = 3'd2;
localparam [RG_READ_W-1:0] RG_READ_PATROL = 3'd3;
localparam [RG_READ_W-1:0] RG_READ_EXIT = 3'd4;

// reset values
localparam [31:0] RG_ID_VALUE = 32'h534B4543;
localparam [3:0] RG_WEIGHT_RST = 4'h1;
localparam [15:0] RG_THRESH_RST = 16'h0010;
localparam [23:0] RG_PERIOD_RST = 24'h000000;
localparam [15:0] RG_BACKLOG_RST = 16'h0004;
localparam [15:0] RG_SPACING_RST = 16'h0000;

// status and alarm bits
localparam ST_W = 9;
localparam ST_CE = 0;
localparam ST_UE = 1;
localparam ST_HARD = 2;
localparam ST_CFG = 3;
localparam ST_OVF = 4;
localparam ST_LATE = 5;
localparam ST_REFUSED = 6;
localparam ST_REMAP = 7;
localparam ST_DEC = 8;
localparam ALARM_W = 6;
/* verilator lint_on UNUSEDPARAM */

// byte-masked write of a 32-bit register
function [31:0] rg_merge;
  input [31:0] old_value;
  input [31:0] wdata;
  input [3:0] wstrb;
  integer k;
  begin
    rg_merge = old_value;
    for (k = 0; k < 4; k = k + 1) begin
      if (wstrb[k]) rg_merge[k*8+:8] = wdata[k*8+:8];
    end
  end
endfunction
