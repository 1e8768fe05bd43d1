// spare-row geometry, included after sk_params.vh by the units that take SPARE_ROWS
/* verilator lint_off UNUSEDPARAM */
localparam SPARE_W = (SPARE_ROWS > 1) ? $clog2(SPARE_ROWS) : 1;
localparam MAP_N   = BANKS * SPARE_ROWS;
/* verilator lint_on UNUSEDPARAM */
