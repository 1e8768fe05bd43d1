module sk_errlog_dec #(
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
    dc_out_valid,
    dc_out_fold,
    dc_out_tag,
    dc_fast_valid,
    dc_fast_fold,
    dc_fast_tag,
    el_dec_clr,
    el_dec_first_clr,
    el_dec_last_clr,
    dc_any_s1,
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
    el_dec_last_addr
);

  `include "sk_params.vh"
  `include "sk_regs_map.vh"

  // event slot 2l is lane l's slow exit, slot 2l + 1 its fast point
  localparam DC_N = 2 * LANES;
  localparam DC_INC_W = $clog2(DC_N + 1);
  localparam [RG_COUNT_W-1:0] COUNT_MAX = {RG_COUNT_W{1'b1}};

  input clk;
  input rst_n;

  // flagged accesses handed on by the lanes
  input [LANES-1:0] dc_out_valid;
  input [LANES*FOLD_W-1:0] dc_out_fold;
  input [LANES-1:0] dc_fast_valid;
  input [LANES*FOLD_W-1:0] dc_fast_fold;
  // only the injection mark, the repair mark and the exit-pass bit are read
  /* verilator lint_off UNUSEDSIGNAL */
  input [LANES*TAG_W-1:0] dc_out_tag;
  input [LANES*TAG_W-1:0] dc_fast_tag;
  /* verilator lint_on UNUSEDSIGNAL */

  // register-side clears
  input el_dec_clr;
  input el_dec_first_clr;
  input el_dec_last_clr;

  // any event in stage 1, for the status bit
  output dc_any_s1;

  // count and captures
  output [RG_COUNT_W-1:0] el_dec_count;
  output el_dec_first_valid;
  output [RG_SRC_W-1:0] el_dec_first_src;
  output [RG_READ_W-1:0] el_dec_first_read;
  output el_dec_first_slow;
  output [FOLD_W-1:0] el_dec_first_addr;
  output el_dec_last_valid;
  output [RG_SRC_W-1:0] el_dec_last_src;
  output [RG_READ_W-1:0] el_dec_last_read;
  output el_dec_last_slow;
  output [FOLD_W-1:0] el_dec_last_addr;

  // Count update with a clear of the same cycle. A cleared count takes the cycle's events
  // alone, which never saturate.
  function [RG_COUNT_W-1:0] dc_count_next;
    input [RG_COUNT_W-1:0] base;
    input [DC_INC_W-1:0] inc;
    input clr;
    reg [RG_COUNT_W:0] sum;
    begin
      sum = {1'b0, base} + {{(RG_COUNT_W + 1 - DC_INC_W) {1'b0}}, inc};
      if (clr) dc_count_next = {{(RG_COUNT_W - DC_INC_W) {1'b0}}, inc};
      else if (sum[RG_COUNT_W]) dc_count_next = COUNT_MAX;
      else dc_count_next = sum[RG_COUNT_W-1:0];
    end
  endfunction

  // reading of a flagged access, from its lane and the engine's or the scrubber's tag bit
  function [RG_READ_W-1:0] dc_reading;
    input integer lane;
    input alt;
    begin
      if (lane == LANE_RMW) dc_reading = alt ? RG_READ_REPAIR : RG_READ_ENGINE;
      else if (lane == LANE_SCRUB) dc_reading = alt ? RG_READ_EXIT : RG_READ_PATROL;
      else dc_reading = RG_READ_PORT;
    end
  endfunction

  // event slots
  reg     [       DC_N-1:0] dc_valid_in;
  reg     [DC_N*FOLD_W-1:0] dc_fold_in;
  reg     [       DC_N-1:0] dc_inj_in;
  reg     [       DC_N-1:0] dc_alt_in;

  // stage 1
  reg     [       DC_N-1:0] dc_valid_s1;
  reg     [DC_N*FOLD_W-1:0] dc_fold_s1;
  reg     [       DC_N-1:0] dc_inj_s1;
  reg     [       DC_N-1:0] dc_alt_s1;
  reg     [   DC_INC_W-1:0] dc_inc_s1;
  reg     [   RG_SRC_W-1:0] dc_low_src_s1;
  reg     [  RG_READ_W-1:0] dc_low_read_s1;
  reg                       dc_low_slow_s1;
  reg     [     FOLD_W-1:0] dc_low_fold_s1;
  reg     [   RG_SRC_W-1:0] dc_high_src_s1;
  reg     [  RG_READ_W-1:0] dc_high_read_s1;
  reg                       dc_high_slow_s1;
  reg     [     FOLD_W-1:0] dc_high_fold_s1;
  wire                      dc_first_full_s1;

  // count and captures
  reg     [ RG_COUNT_W-1:0] dc_count_q;
  reg                       dc_first_valid_q;
  reg     [   RG_SRC_W-1:0] dc_first_src_q;
  reg     [  RG_READ_W-1:0] dc_first_read_q;
  reg                       dc_first_slow_q;
  reg     [     FOLD_W-1:0] dc_first_addr_q;
  reg                       dc_last_valid_q;
  reg     [   RG_SRC_W-1:0] dc_last_src_q;
  reg     [  RG_READ_W-1:0] dc_last_read_q;
  reg                       dc_last_slow_q;
  reg     [     FOLD_W-1:0] dc_last_addr_q;

  integer                   l;
  integer                   pt;

  // Slots in capture order: by lane, and within a lane the older access, at the slow exit, ahead
  // of the younger one at the fast point. The engine marks a repair's copy read, the scrubber an
  // exit-pass read.
  always @* begin
    for (l = 0; l < LANES; l = l + 1) begin
      dc_valid_in[2*l] = dc_out_valid[l];
      dc_valid_in[2*l+1] = dc_fast_valid[l];
      dc_fold_in[2*l*FOLD_W+:FOLD_W] = dc_out_fold[l*FOLD_W+:FOLD_W];
      dc_fold_in[(2*l+1)*FOLD_W+:FOLD_W] = dc_fast_fold[l*FOLD_W+:FOLD_W];
      dc_inj_in[2*l] = dc_out_tag[l*TAG_W+TAG_INJ];
      dc_inj_in[2*l+1] = dc_fast_tag[l*TAG_W+TAG_INJ];
      dc_alt_in[2*l] = (l == LANE_RMW && dc_out_tag[l*TAG_W+TAG_REPAIR]) ||
          (l == LANE_SCRUB && dc_out_tag[l*TAG_W]);
      dc_alt_in[2*l+1] = (l == LANE_RMW && dc_fast_tag[l*TAG_W+TAG_REPAIR]) ||
          (l == LANE_SCRUB && dc_fast_tag[l*TAG_W]);
    end
  end

  // stage 1 registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dc_valid_s1 <= {DC_N{1'b0}};
    end else begin
      dc_valid_s1 <= dc_valid_in;
    end
  end

  always @(posedge clk) begin
    dc_fold_s1 <= dc_fold_in;
    dc_inj_s1  <= dc_inj_in;
    dc_alt_s1  <= dc_alt_in;
  end

  // event count, the first slot for the first capture and the last for the last capture
  always @* begin
    dc_inc_s1       = {DC_INC_W{1'b0}};
    dc_low_src_s1   = {RG_SRC_W{1'b0}};
    dc_low_read_s1  = RG_READ_PORT;
    dc_low_slow_s1  = 1'b0;
    dc_low_fold_s1  = {FOLD_W{1'b0}};
    dc_high_src_s1  = {RG_SRC_W{1'b0}};
    dc_high_read_s1 = RG_READ_PORT;
    dc_high_slow_s1 = 1'b0;
    dc_high_fold_s1 = {FOLD_W{1'b0}};
    for (l = LANES - 1; l >= 0; l = l - 1) begin
      for (pt = 1; pt >= 0; pt = pt - 1) begin
        if (dc_valid_s1[2*l+pt]) begin
          dc_inc_s1      = dc_inc_s1 + 1'b1;
          dc_low_src_s1  = {dc_inj_s1[2*l+pt], l[RG_SRC_W-2:0]};
          dc_low_read_s1 = dc_reading(l, dc_alt_s1[2*l+pt]);
          dc_low_slow_s1 = (pt == 0);
          dc_low_fold_s1 = dc_fold_s1[(2*l+pt)*FOLD_W+:FOLD_W];
        end
      end
    end
    for (l = 0; l < LANES; l = l + 1) begin
      for (pt = 0; pt < 2; pt = pt + 1) begin
        if (dc_valid_s1[2*l+pt]) begin
          dc_high_src_s1  = {dc_inj_s1[2*l+pt], l[RG_SRC_W-2:0]};
          dc_high_read_s1 = dc_reading(l, dc_alt_s1[2*l+pt]);
          dc_high_slow_s1 = (pt == 0);
          dc_high_fold_s1 = dc_fold_s1[(2*l+pt)*FOLD_W+:FOLD_W];
        end
      end
    end
  end

  assign dc_any_s1 = |dc_valid_s1;

  // a clear in the same cycle empties the first capture before the events look at it
  assign dc_first_full_s1 = dc_first_valid_q && !el_dec_first_clr;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dc_count_q <= {RG_COUNT_W{1'b0}};
    end else begin
      dc_count_q <= dc_count_next(dc_count_q, dc_inc_s1, el_dec_clr);
    end
  end

  // first capture
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dc_first_valid_q <= 1'b0;
      dc_first_src_q   <= {RG_SRC_W{1'b0}};
      dc_first_read_q  <= RG_READ_PORT;
      dc_first_slow_q  <= 1'b0;
      dc_first_addr_q  <= {FOLD_W{1'b0}};
    end else if (dc_any_s1 && !dc_first_full_s1) begin
      dc_first_valid_q <= 1'b1;
      dc_first_src_q   <= dc_low_src_s1;
      dc_first_read_q  <= dc_low_read_s1;
      dc_first_slow_q  <= dc_low_slow_s1;
      dc_first_addr_q  <= dc_low_fold_s1;
    end else if (el_dec_first_clr) begin
      dc_first_valid_q <= 1'b0;
      dc_first_src_q   <= {RG_SRC_W{1'b0}};
      dc_first_read_q  <= RG_READ_PORT;
      dc_first_slow_q  <= 1'b0;
      dc_first_addr_q  <= {FOLD_W{1'b0}};
    end
  end

  // last capture
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dc_last_valid_q <= 1'b0;
      dc_last_src_q   <= {RG_SRC_W{1'b0}};
      dc_last_read_q  <= RG_READ_PORT;
      dc_last_slow_q  <= 1'b0;
      dc_last_addr_q  <= {FOLD_W{1'b0}};
    end else if (dc_any_s1) begin
      dc_last_valid_q <= 1'b1;
      dc_last_src_q   <= dc_high_src_s1;
      dc_last_read_q  <= dc_high_read_s1;
      dc_last_slow_q  <= dc_high_slow_s1;
      dc_last_addr_q  <= dc_high_fold_s1;
    end else if (el_dec_last_clr) begin
      dc_last_valid_q <= 1'b0;
      dc_last_src_q   <= {RG_SRC_W{1'b0}};
      dc_last_read_q  <= RG_READ_PORT;
      dc_last_slow_q  <= 1'b0;
      dc_last_addr_q  <= {FOLD_W{1'b0}};
    end
  end

  assign el_dec_count       = dc_count_q;
  assign el_dec_first_valid = dc_first_valid_q;
  assign el_dec_first_src   = dc_first_src_q;
  assign el_dec_first_read  = dc_first_read_q;
  assign el_dec_first_slow  = dc_first_slow_q;
  assign el_dec_first_addr  = dc_first_addr_q;
  assign el_dec_last_valid  = dc_last_valid_q;
  assign el_dec_last_src    = dc_last_src_q;
  assign el_dec_last_read   = dc_last_read_q;
  assign el_dec_last_slow   = dc_last_slow_q;
  assign el_dec_last_addr   = dc_last_addr_q;

endmodule
