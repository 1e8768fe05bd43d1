module sk_dec_cmp #(
    parameter DATA_W = 256,
    parameter ECC_T  = 2,
    parameter GF_M   = 9,
    parameter BANKS  = 16,
    parameter ROWS   = 33554432 / (BANKS * DATA_W),
    parameter PORTS  = 4,
    /* verilator lint_off UNUSEDPARAM */
    // top parameter set, kept on every module; LANE is read by the bound checker only
    parameter ID_W   = 6,
    parameter ADDR_W = 32,
    parameter LANE   = 0
    /* verilator lint_on UNUSEDPARAM */
) (
    clk,
    rst_n,
    cmp_in_valid,
    cmp_in_tag,
    cmp_in_fold,
    primary_fast_valid,
    primary_fast_data,
    primary_out_valid,
    primary_out_status,
    primary_out_count,
    primary_out_data,
    primary_out_raw,
    primary_out_syndrome,
    primary_out_roots,
    checker_fast_valid,
    checker_fast_data,
    checker_out_valid,
    checker_out_status,
    checker_out_count,
    checker_out_data,
    checker_out_syndrome,
    checker_out_roots,
    ln_fast_valid,
    ln_fast_data,
    ln_fast_tag,
    ln_fast_fold,
    ln_fast_fault,
    ln_out_valid,
    ln_out_status,
    ln_out_count,
    ln_out_data,
    ln_out_raw,
    ln_out_syndrome,
    ln_out_fold,
    ln_out_tag,
    ln_out_fault,
    ln_out_fault_new
);

  `include "sk_params.vh"

  localparam STATUS_W = 3;
  localparam COUNT_W = 2;
  localparam ST_FAST = DEC_FAST_LAT;
  localparam ST_DONE = DEC_FAST_LAT + 1;
  localparam ST_EXIT = DEC_LAT;

  input clk;
  input rst_n;

  // lane input register, stage 0
  input cmp_in_valid;
  input [TAG_W-1:0] cmp_in_tag;
  input [FOLD_W-1:0] cmp_in_fold;

  // primary copy
  input primary_fast_valid;
  input [DATA_W-1:0] primary_fast_data;
  input primary_out_valid;
  input [STATUS_W-1:0] primary_out_status;
  input [COUNT_W-1:0] primary_out_count;
  input [DATA_W-1:0] primary_out_data;
  input [STORED_W-1:0] primary_out_raw;
  input [SYN_W-1:0] primary_out_syndrome;
  input [ROOTS_W-1:0] primary_out_roots;

  // checker copy
  input checker_fast_valid;
  input [DATA_W-1:0] checker_fast_data;
  input checker_out_valid;
  input [STATUS_W-1:0] checker_out_status;
  input [COUNT_W-1:0] checker_out_count;
  input [DATA_W-1:0] checker_out_data;
  input [SYN_W-1:0] checker_out_syndrome;
  input [ROOTS_W-1:0] checker_out_roots;

  // lane fast output
  output ln_fast_valid;
  output [DATA_W-1:0] ln_fast_data;
  output [TAG_W-1:0] ln_fast_tag;
  output [FOLD_W-1:0] ln_fast_fold;
  output ln_fast_fault;

  // lane full output
  output ln_out_valid;
  output [STATUS_W-1:0] ln_out_status;
  output [COUNT_W-1:0] ln_out_count;
  output [DATA_W-1:0] ln_out_data;
  output [STORED_W-1:0] ln_out_raw;
  output [SYN_W-1:0] ln_out_syndrome;
  output [FOLD_W-1:0] ln_out_fold;
  output [TAG_W-1:0] ln_out_tag;
  output ln_out_fault;
  output ln_out_fault_new;

  integer stage;

  // token pipeline
  reg [ST_EXIT:ST_FAST] cmp_valid_q;
  reg [TAG_W-1:0] cmp_tag_q[ST_FAST:ST_EXIT];
  reg [FOLD_W-1:0] cmp_fold_q[ST_FAST:ST_EXIT];
  reg [ST_EXIT:ST_DONE] cmp_done_q;
  reg [ST_EXIT:ST_DONE] cmp_fault_q;

  // fast point
  wire cmp_fast_hit_s1;
  wire cmp_fast_fault_s1;

  assign cmp_fast_hit_s1 = cmp_valid_q[ST_FAST] & (primary_fast_valid | checker_fast_valid);
  assign cmp_fast_fault_s1 = (primary_fast_valid != checker_fast_valid) |
      (primary_fast_data != checker_fast_data);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmp_valid_q <= {(ST_EXIT - ST_FAST + 1) {1'b0}};
      cmp_done_q  <= {(ST_EXIT - ST_DONE + 1) {1'b0}};
      cmp_fault_q <= {(ST_EXIT - ST_DONE + 1) {1'b0}};
    end else begin
      cmp_valid_q <= {cmp_valid_q[ST_EXIT-1:ST_FAST], cmp_in_valid};
      cmp_done_q  <= {cmp_done_q[ST_EXIT-1:ST_DONE], cmp_fast_hit_s1};
      cmp_fault_q <= {cmp_fault_q[ST_EXIT-1:ST_DONE], cmp_fast_hit_s1 & cmp_fast_fault_s1};
    end
  end

  always @(posedge clk) begin
    cmp_tag_q[ST_FAST]  <= cmp_in_tag;
    cmp_fold_q[ST_FAST] <= cmp_in_fold;
    for (stage = ST_FAST + 1; stage <= ST_EXIT; stage = stage + 1) begin
      cmp_tag_q[stage]  <= cmp_tag_q[stage-1];
      cmp_fold_q[stage] <= cmp_fold_q[stage-1];
    end
  end

  // fast output register
  reg ln_fast_valid_q;
  reg [DATA_W-1:0] ln_fast_data_q;
  reg [TAG_W-1:0] ln_fast_tag_q;
  reg [FOLD_W-1:0] ln_fast_fold_q;
  reg ln_fast_fault_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) ln_fast_valid_q <= 1'b0;
    else ln_fast_valid_q <= cmp_fast_hit_s1;
  end

  always @(posedge clk) begin
    ln_fast_data_q  <= primary_fast_data;
    ln_fast_tag_q   <= cmp_tag_q[ST_FAST];
    ln_fast_fold_q  <= cmp_fold_q[ST_FAST];
    ln_fast_fault_q <= cmp_fast_fault_s1;
  end

  assign ln_fast_valid = ln_fast_valid_q;
  assign ln_fast_data  = ln_fast_data_q;
  assign ln_fast_tag   = ln_fast_tag_q;
  assign ln_fast_fold  = ln_fast_fold_q;
  assign ln_fast_fault = ln_fast_fault_q;

  // slow exit; a token handed on at the fast point takes neither copy's slow result
  wire cmp_done_exit;
  wire cmp_mismatch_exit;
  wire cmp_flag_exit;
  reg [STATUS_W-1:0] cmp_status_exit;
  reg [COUNT_W-1:0] cmp_count_exit;
  reg [DATA_W-1:0] cmp_data_exit;

  assign cmp_done_exit = cmp_done_q[ST_EXIT];
  assign cmp_mismatch_exit = ~primary_out_valid | ~checker_out_valid |
      (primary_out_status != checker_out_status) | (primary_out_count != checker_out_count) |
      (primary_out_data != checker_out_data) | (primary_out_syndrome != checker_out_syndrome) |
      (primary_out_roots != checker_out_roots);
  assign cmp_flag_exit = ~cmp_done_exit & cmp_mismatch_exit;

  always @* begin
    cmp_status_exit = primary_out_status;
    cmp_count_exit  = primary_out_count;
    cmp_data_exit   = primary_out_data;
    if (cmp_done_exit) begin
      cmp_status_exit = DEC_CLEAN;
      cmp_count_exit  = {COUNT_W{1'b0}};
      cmp_data_exit   = primary_out_raw[DATA_W-1:0];
    end else if (cmp_mismatch_exit) begin
      // flagged words go out as uncorrectable, so the read return poisons them
      cmp_status_exit = DEC_UNCORR;
      cmp_count_exit  = {COUNT_W{1'b0}};
      if (!primary_out_valid) cmp_data_exit = primary_out_raw[DATA_W-1:0];
    end
  end

  // full output register
  reg ln_out_valid_q;
  reg [STATUS_W-1:0] ln_out_status_q;
  reg [COUNT_W-1:0] ln_out_count_q;
  reg [DATA_W-1:0] ln_out_data_q;
  reg [STORED_W-1:0] ln_out_raw_q;
  reg [SYN_W-1:0] ln_out_syndrome_q;
  reg [FOLD_W-1:0] ln_out_fold_q;
  reg [TAG_W-1:0] ln_out_tag_q;
  reg ln_out_fault_q;
  reg ln_out_fault_new_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) ln_out_valid_q <= 1'b0;
    else ln_out_valid_q <= cmp_valid_q[ST_EXIT];
  end

  always @(posedge clk) begin
    ln_out_status_q    <= cmp_status_exit;
    ln_out_count_q     <= cmp_count_exit;
    ln_out_data_q      <= cmp_data_exit;
    ln_out_raw_q       <= primary_out_raw;
    ln_out_syndrome_q  <= primary_out_syndrome;
    ln_out_fold_q      <= cmp_fold_q[ST_EXIT];
    ln_out_tag_q       <= cmp_tag_q[ST_EXIT];
    ln_out_fault_q     <= cmp_done_exit ? cmp_fault_q[ST_EXIT] : cmp_mismatch_exit;
    ln_out_fault_new_q <= cmp_flag_exit;
  end

  assign ln_out_valid     = ln_out_valid_q;
  assign ln_out_status    = ln_out_status_q;
  assign ln_out_count     = ln_out_count_q;
  assign ln_out_data      = ln_out_data_q;
  assign ln_out_raw       = ln_out_raw_q;
  assign ln_out_syndrome  = ln_out_syndrome_q;
  assign ln_out_fold      = ln_out_fold_q;
  assign ln_out_tag       = ln_out_tag_q;
  assign ln_out_fault     = ln_out_fault_q;
  assign ln_out_fault_new = ln_out_fault_new_q;

endmodule
