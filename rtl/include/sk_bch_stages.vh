// decoder stage numbers, lane input register in stage 0
localparam BCH_ST_SYN = 1;
localparam BCH_ST_LOC = BCH_ST_SYN + 3;
localparam BCH_ST_CHIEN = BCH_ST_LOC + 1;
localparam BCH_ST_GROUP = BCH_ST_CHIEN + 1;
localparam BCH_ST_COUNT = BCH_ST_GROUP + 1;
localparam BCH_ST_DECIDE = BCH_ST_COUNT + 1;

// the full output is the decision register, the fast output the syndrome register
localparam BCH_DEC_LAT = BCH_ST_DECIDE;
localparam BCH_FAST_LAT = BCH_ST_SYN;
