// derived geometry, included after the top parameter list
/* verilator lint_off UNUSEDPARAM */
localparam STRB_W     = DATA_W / 8;
localparam BYTE_OFF_W = $clog2(STRB_W);
localparam BANK_W     = (BANKS > 1) ? $clog2(BANKS) : 1;
localparam ROW_W      = $clog2(ROWS);
localparam WORD_W     = ROW_W + BANK_W;
localparam FOLD_W     = WORD_W;
localparam CUBE_BYTES = BANKS * ROWS * STRB_W;
localparam CHECK_W    = GF_M * ECC_T;
localparam STORED_W   = DATA_W + CHECK_W + 1;
localparam SYN_W      = GF_M * ECC_T + 1;

// requester numbering
localparam NREQ       = 2 * PORTS + 2;
localparam STREAMS    = 2 * PORTS;
localparam REQ_W      = $clog2(NREQ);
localparam REQ_RD0    = 0;
localparam REQ_WR0    = PORTS;
localparam REQ_RMW    = 2 * PORTS;
localparam REQ_SCRUB  = 2 * PORTS + 1;

// lanes: one per port, then rmw and scrub
localparam LANES      = PORTS + 2;
localparam LANE_RMW   = PORTS;
localparam LANE_SCRUB = PORTS + 1;

// copies of the read-return fault enable, one for each group of flipped lane bits
localparam FLIP_W     = STORED_W + FOLD_W;
localparam FLIP_GRP   = 32;
localparam FLIP_REP   = (FLIP_W + FLIP_GRP - 1) / FLIP_GRP;

// queue and table depths
localparam AQ_DEPTH   = 16;
localparam WIN_N      = 8;
localparam WIN_W      = 3;
localparam ROB_N      = 64;
localparam ROB_W      = 6;
localparam HAZ_N      = 16;
localparam HAZ_W      = 4;
localparam BTRK_N     = 16;
localparam BTRK_W     = 4;

// access tag carried from requester through bank to lane
localparam TAG_W      = 13;
localparam TAG_FLIP   = 6;
localparam TAG_REPAIR = 7;
localparam TAG_SPARE  = 8;
localparam TAG_SPARE_W = 3;
localparam TAG_REMAP  = 11;
localparam TAG_INJ    = TAG_W - 1;

// patrol, retention and fault lists
localparam NWORDS     = BANKS * ROWS;
localparam SC_WBQ_N   = 4;
localparam SC_CREDIT_W = 16;
localparam HARD_N     = 8;
localparam HARD_W     = 3;
localparam REPEAT_N   = 8;
localparam INJ_REGS   = 20;
localparam INJ_MASK_N = 9;

// chirp window and the patrol's default lag limit
localparam CH_CFG_W   = 16;
localparam CH_COUNT_W = 32;
localparam SC_LAG_DEFAULT = (NWORDS >= 64) ? NWORDS / 32 : 1;

// spare-row repair: pending set, result codes, copy outcomes
localparam REPAIR_PEND_N = 8;
localparam REPAIR_PEND_W = 3;
localparam RP_CODE_W     = 4;
localparam [RP_CODE_W-1:0] RP_NONE      = 4'd0;
localparam [RP_CODE_W-1:0] RP_COPIED    = 4'd1;
localparam [RP_CODE_W-1:0] RP_CORRECTED = 4'd2;
localparam [RP_CODE_W-1:0] RP_POISONED  = 4'd3;
localparam [RP_CODE_W-1:0] RP_OUTSIDE   = 4'd4;
localparam [RP_CODE_W-1:0] RP_INSTALLED = 4'd5;
localparam [RP_CODE_W-1:0] RP_QUEUED    = 4'd6;
localparam [RP_CODE_W-1:0] RP_NO_SPARE  = 4'd7;
localparam [RP_CODE_W-1:0] RP_FULL      = 4'd8;
localparam [RP_CODE_W-1:0] RP_FAULT     = 4'd9;
localparam RP_OUT_W      = 2;
localparam [RP_OUT_W-1:0] RP_OUT_CLEAN  = 2'd0;
localparam [RP_OUT_W-1:0] RP_OUT_CORR   = 2'd1;
localparam [RP_OUT_W-1:0] RP_OUT_POISON = 2'd2;
localparam [RP_OUT_W-1:0] RP_OUT_FAULT  = 2'd3;
localparam RP_FOLD_W     = 24;

// decoder outcome codes
localparam DEC_CLEAN   = 3'd0;
localparam DEC_CORR    = 3'd1;
localparam DEC_UNCORR  = 3'd2;
localparam DEC_ADDRERR = 3'd3;
localparam DEC_POISON  = 3'd4;
`include "sk_bch_stages.vh"
localparam DEC_LAT     = BCH_DEC_LAT;
localparam DEC_FAST_LAT = BCH_FAST_LAT;

// decoder lane: two copies, compared, then the lane output register
localparam ROOTS_W       = CHECK_W + FOLD_W;
localparam LANE_LAT      = DEC_LAT + 1;
localparam LANE_FAST_LAT = DEC_FAST_LAT + 1;

// axi responses
localparam RESP_OKAY   = 2'b00;
localparam RESP_EXOKAY = 2'b01;
localparam RESP_SLVERR = 2'b10;
localparam RESP_DECERR = 2'b11;
localparam BURST_FIXED = 2'b00;
localparam BURST_INCR  = 2'b01;
localparam BURST_WRAP  = 2'b10;
/* verilator lint_on UNUSEDPARAM */
