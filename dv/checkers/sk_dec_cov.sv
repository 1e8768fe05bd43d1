module sk_dec_cov #(
    parameter DATA_W = 256,
    parameter ECC_T  = 2,
    parameter GF_M   = 9,
    parameter BANKS  = 16,
    parameter ROWS   = 33554432 / (BANKS * DATA_W),
    parameter PORTS  = 4
) (
    clk,
    rst_n,
    fast_valid,
    fast_fault,
    fast_fold,
    fast_tag,
    out_valid,
    out_fault_new,
    out_fold,
    out_tag,
    bank_in_pass
);

  `include "sk_params.vh"

  input logic clk;
  input logic rst_n;
  input logic [LANES-1:0] fast_valid;
  input logic [LANES-1:0] fast_fault;
  input logic [LANES*FOLD_W-1:0] fast_fold;
  input logic [LANES*TAG_W-1:0] fast_tag;
  input logic [LANES-1:0] out_valid;
  input logic [LANES-1:0] out_fault_new;
  input logic [LANES*FOLD_W-1:0] out_fold;
  input logic [LANES*TAG_W-1:0] out_tag;
  input logic [BANKS-1:0] bank_in_pass;

  // sources: the port lanes, then the engine lane's reads and the scrub lane's reads
  localparam int SRC_ENGINE = PORTS;
  localparam int SRC_REPAIR = PORTS + 1;
  localparam int SRC_PATROL = PORTS + 2;
  localparam int SRC_EXIT = PORTS + 3;

  // kinds of disagreement
  localparam int KIND_PATH = 0;
  localparam int KIND_OUTCOME = 1;
  localparam int KIND_DATA = 2;
  localparam int KIND_COUNT = 3;
  localparam int KIND_POSITIONS = 4;
  localparam int KIND_SYNDROME = 5;

  localparam int POINT_FAST = 0;
  localparam int POINT_SLOW = 1;

  // flagged accesses by source and kind of disagreement of the copies
  covergroup cg_dec_fault with function sample (int source, int kind);
    cp_source: coverpoint source {
      bins port[] = {[0 : PORTS - 1]}; bins engine = {SRC_ENGINE}; bins repair = {SRC_REPAIR};
      bins patrol = {SRC_PATROL}; bins exit_pass = {SRC_EXIT};
    }
    cp_kind: coverpoint kind {
      bins path = {KIND_PATH}; bins outcome = {KIND_OUTCOME}; bins data = {KIND_DATA};
      bins count = {KIND_COUNT}; bins positions = {KIND_POSITIONS}; bins syndrome = {KIND_SYNDROME};
    }
    x_fault: cross cp_source, cp_kind;
  endgroup

  // flagged accesses by source, the point at which they were handed on, and whether a self-test
  // made them
  covergroup cg_dec_point with function sample (int source, int point, bit self_test);
    cp_source: coverpoint source {
      bins port[] = {[0 : PORTS - 1]}; bins engine = {SRC_ENGINE}; bins repair = {SRC_REPAIR};
      bins patrol = {SRC_PATROL}; bins exit_pass = {SRC_EXIT};
    }
    cp_point: coverpoint point {bins fast = {POINT_FAST}; bins slow = {POINT_SLOW};}
    cp_cause: coverpoint self_test {bins copy_fault = {1'b0}; bins self_test = {1'b1};}
    x_point: cross cp_source, cp_point, cp_cause;
  endgroup

  cg_dec_fault cov_fault = new;
  cg_dec_point cov_point = new;

  bit cov_on = 1'b0;
  always @(posedge clk) if (!rst_n) cov_on <= 1'b1;

  // the copies' outputs as the comparison saw them, one cycle before the lane's output register
  logic                   p_fast_valid_q[LANES];
  logic                   c_fast_valid_q[LANES];
  logic [   DATA_W-1:0]   p_fast_data_q [LANES];
  logic [   DATA_W-1:0]   c_fast_data_q [LANES];
  logic                   p_valid_q     [LANES];
  logic                   c_valid_q     [LANES];
  logic [          2:0]   p_status_q    [LANES];
  logic [          2:0]   c_status_q    [LANES];
  logic [          1:0]   p_count_q     [LANES];
  logic [          1:0]   c_count_q     [LANES];
  logic [   DATA_W-1:0]   p_data_q      [LANES];
  logic [   DATA_W-1:0]   c_data_q      [LANES];
  logic [    SYN_W-1:0]   p_syn_q       [LANES];
  logic [    SYN_W-1:0]   c_syn_q       [LANES];
  logic [  ROOTS_W-1:0]   p_roots_q     [LANES];
  logic [  ROOTS_W-1:0]   c_roots_q     [LANES];

  for (genvar l = 0; l < LANES; l++) begin : g_copy
    always @(posedge clk) begin
      p_fast_valid_q[l] <= g_lane[l].u_dec.dec_fast_valid;
      c_fast_valid_q[l] <= g_lane[l].u_chk.dec_fast_valid;
      p_fast_data_q[l]  <= g_lane[l].u_dec.dec_fast_data;
      c_fast_data_q[l]  <= g_lane[l].u_chk.dec_fast_data;
      p_valid_q[l]      <= g_lane[l].u_dec.dec_out_valid;
      c_valid_q[l]      <= g_lane[l].u_chk.dec_out_valid;
      p_status_q[l]     <= g_lane[l].u_dec.dec_out_status;
      c_status_q[l]     <= g_lane[l].u_chk.dec_out_status;
      p_count_q[l]      <= g_lane[l].u_dec.dec_out_count;
      c_count_q[l]      <= g_lane[l].u_chk.dec_out_count;
      p_data_q[l]       <= g_lane[l].u_dec.dec_out_data;
      c_data_q[l]       <= g_lane[l].u_chk.dec_out_data;
      p_syn_q[l]        <= g_lane[l].u_dec.dec_out_syndrome;
      c_syn_q[l]        <= g_lane[l].u_chk.dec_out_syndrome;
      p_roots_q[l]      <= g_lane[l].u_dec.dec_out_roots;
      c_roots_q[l]      <= g_lane[l].u_chk.dec_out_roots;
    end
  end

  function automatic int source_of(input int l, input logic [TAG_W-1:0] tag,
                                   input logic [FOLD_W-1:0] fold);
    int bank;
    bank = (BANKS > 1) ? int'(fold[BANK_W-1:0]) : 0;
    if (l < PORTS) return l;
    if (l == LANE_RMW) return tag[TAG_REPAIR] ? SRC_REPAIR : SRC_ENGINE;
    return bank_in_pass[bank] ? SRC_EXIT : SRC_PATROL;
  endfunction

  always @(posedge clk) begin
    if (rst_n && cov_on) begin
      for (int l = 0; l < LANES; l++) begin
        // slow exit first, the older access
        if (out_valid[l] && out_fault_new[l]) begin
          int  src;
          bit  any;
          src = source_of(l, out_tag[l*TAG_W+:TAG_W], out_fold[l*FOLD_W+:FOLD_W]);
          cov_point.sample(src, POINT_SLOW, out_tag[l*TAG_W+TAG_INJ]);
          any = 1'b0;
          if (p_valid_q[l] !== 1'b1 || c_valid_q[l] !== 1'b1) begin
            cov_fault.sample(src, KIND_PATH);
            any = 1'b1;
          end else begin
            if (p_status_q[l] !== c_status_q[l]) begin
              cov_fault.sample(src, KIND_OUTCOME);
              any = 1'b1;
            end
            if (p_data_q[l] !== c_data_q[l]) begin
              cov_fault.sample(src, KIND_DATA);
              any = 1'b1;
            end
            if (p_count_q[l] !== c_count_q[l]) begin
              cov_fault.sample(src, KIND_COUNT);
              any = 1'b1;
            end
            if (p_roots_q[l] !== c_roots_q[l]) begin
              cov_fault.sample(src, KIND_POSITIONS);
              any = 1'b1;
            end
            if (p_syn_q[l] !== c_syn_q[l]) begin
              cov_fault.sample(src, KIND_SYNDROME);
              any = 1'b1;
            end
          end
          assert (any)
          else $error("sk_dec_cov: lane %0d flagged at the slow exit with copies that agree", l);
        end
        if (fast_valid[l] && fast_fault[l]) begin
          int src;
          bit any;
          src = source_of(l, fast_tag[l*TAG_W+:TAG_W], fast_fold[l*FOLD_W+:FOLD_W]);
          cov_point.sample(src, POINT_FAST, fast_tag[l*TAG_W+TAG_INJ]);
          any = 1'b0;
          if (p_fast_valid_q[l] !== c_fast_valid_q[l]) begin
            cov_fault.sample(src, KIND_PATH);
            any = 1'b1;
          end
          if (p_fast_data_q[l] !== c_fast_data_q[l]) begin
            cov_fault.sample(src, KIND_DATA);
            any = 1'b1;
          end
          assert (any)
          else $error("sk_dec_cov: lane %0d flagged at the fast point with copies that agree", l);
        end
        // an access handed on unflagged at the fast point has copies that agree
        if (fast_valid[l] && !fast_fault[l])
          assert (p_fast_valid_q[l] === c_fast_valid_q[l] && p_fast_data_q[l] === c_fast_data_q[l])
          else $error("sk_dec_cov: lane %0d handed on unflagged at the fast point with copies that differ", l);
      end
    end
  end

endmodule

bind sk_ecc_top sk_dec_cov #(
    .DATA_W(DATA_W),
    .ECC_T (ECC_T),
    .GF_M  (GF_M),
    .BANKS (BANKS),
    .ROWS  (ROWS),
    .PORTS (PORTS)
) u_dec_cov (
    .clk          (clk),
    .rst_n        (top_rst_n),
    .fast_valid   (ln_fast_valid),
    .fast_fault   (ln_fast_fault),
    .fast_fold    (ln_fast_fold),
    .fast_tag     (ln_fast_tag),
    .out_valid    (ln_out_valid),
    .out_fault_new(ln_out_fault_new),
    .out_fold     (ln_out_fold),
    .out_tag      (ln_out_tag),
    .bank_in_pass (bank_in_pass)
);
