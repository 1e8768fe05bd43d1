module sk_top_cov #(
    parameter DATA_W = 256,
    parameter ECC_T  = 2,
    parameter GF_M   = 9,
    parameter BANKS  = 16,
    parameter ROWS   = 33554432 / (BANKS * DATA_W),
    parameter PORTS  = 4,
    /* verilator lint_off UNUSEDPARAM */
    parameter ID_W   = 6,
    /* verilator lint_on UNUSEDPARAM */
    parameter ADDR_W = 32
) (
    clk,
    rst_n,
    awvalid,
    awready,
    awaddr,
    awlen,
    awsize,
    awburst,
    arvalid,
    arready,
    araddr,
    arlen,
    arsize,
    arburst,
    dec_valid,
    dec_status,
    dec_fold,
    bank_in_pass
);

  `include "sk_params.vh"

  input logic clk;
  input logic rst_n;
  input logic [PORTS-1:0] awvalid;
  input logic [PORTS-1:0] awready;
  input logic [PORTS*ADDR_W-1:0] awaddr;
  input logic [PORTS*8-1:0] awlen;
  input logic [PORTS*3-1:0] awsize;
  input logic [PORTS*2-1:0] awburst;
  input logic [PORTS-1:0] arvalid;
  input logic [PORTS-1:0] arready;
  input logic [PORTS*ADDR_W-1:0] araddr;
  input logic [PORTS*8-1:0] arlen;
  input logic [PORTS*3-1:0] arsize;
  input logic [PORTS*2-1:0] arburst;
  input logic [LANES-1:0] dec_valid;
  input logic [LANES*3-1:0] dec_status;
  input logic [LANES*FOLD_W-1:0] dec_fold;
  input logic [BANKS-1:0] bank_in_pass;

  localparam int MAX_SIZE = $clog2(STRB_W);
  localparam int SRC_PATROL = PORTS + 1;
  localparam int SRC_EXIT = PORTS + 2;

  // length classes of a burst
  localparam int LEN_SINGLE = 0;
  localparam int LEN_POW2 = 1;
  localparam int LEN_SHORT = 2;
  localparam int LEN_LONG = 3;

  function automatic int len_class(input logic [7:0] len);
    int beats;
    beats = int'(len) + 1;
    if (beats == 1) return LEN_SINGLE;
    if (beats > 16) return LEN_LONG;
    if ((beats & (beats - 1)) == 0) return LEN_POW2;
    return LEN_SHORT;
  endfunction

  // samples start after a clock edge in reset, not in the random state before the first reset
  bit cov_on = 1'b0;
  always @(posedge clk) if (!rst_n) cov_on <= 1'b1;

  // burst type, size and length at each port
  covergroup cg_burst with function sample (int port, logic [1:0] burst, logic [2:0] size, int len);
    cp_port: coverpoint port {bins port[] = {[0 : PORTS - 1]};}
    cp_burst: coverpoint burst {
      bins fixed = {BURST_FIXED}; bins incr = {BURST_INCR}; bins wrap = {BURST_WRAP};
    }
    cp_size: coverpoint size {bins size[] = {[0 : MAX_SIZE]};}
    cp_len: coverpoint len {
      bins single = {LEN_SINGLE}; bins pow2 = {LEN_POW2}; bins short_odd = {LEN_SHORT};
      bins long_incr = {LEN_LONG};
    }
    x_burst: cross cp_port, cp_burst, cp_size, cp_len;
  endgroup

  // a wrap burst whose wrap window is the top of the cube and spans more than one word
  covergroup cg_wrap_top with function sample (bit hit);
    cp_wrap_top: coverpoint hit {bins hit = {1'b1};}
  endgroup

  // every decode by outcome, source and bank; the scrub lane is split into patrol and exit pass
  covergroup cg_decode with function sample (logic [2:0] outcome, int source, int bank);
    cp_outcome: coverpoint outcome {
      bins clean = {DEC_CLEAN}; bins corrected = {DEC_CORR}; bins uncorrectable = {DEC_UNCORR};
      bins addr_error = {DEC_ADDRERR}; bins poison = {DEC_POISON};
    }
    cp_source: coverpoint source {
      bins port[] = {[0 : PORTS - 1]}; bins rmw = {PORTS}; bins patrol = {SRC_PATROL};
      bins exit_pass = {SRC_EXIT};
    }
    cp_bank: coverpoint bank {bins bank[] = {[0 : BANKS - 1]};}
    x_decode: cross cp_outcome, cp_source, cp_bank;
  endgroup

  cg_burst    cov_burst = new;
  cg_wrap_top cov_wrap_top = new;
  cg_decode   cov_decode = new;

  function automatic bit wrap_at_top(input logic [ADDR_W-1:0] addr, input logic [7:0] len,
                                     input logic [2:0] size);
    longint window;
    longint base;
    window = longint'(int'(len) + 1) << size;
    base   = longint'(addr) & ~(window - 1);
    return window > STRB_W && base + window == longint'(CUBE_BYTES);
  endfunction

  always @(posedge clk) begin
    if (rst_n && cov_on) begin
      for (int p = 0; p < PORTS; p++) begin
        if (awvalid[p] && awready[p]) begin
          cov_burst.sample(p, awburst[p*2+:2], awsize[p*3+:3], len_class(awlen[p*8+:8]));
          if (awburst[p*2+:2] == BURST_WRAP &&
              wrap_at_top(awaddr[p*ADDR_W+:ADDR_W], awlen[p*8+:8], awsize[p*3+:3]))
            cov_wrap_top.sample(1'b1);
        end
        if (arvalid[p] && arready[p]) begin
          cov_burst.sample(p, arburst[p*2+:2], arsize[p*3+:3], len_class(arlen[p*8+:8]));
          if (arburst[p*2+:2] == BURST_WRAP &&
              wrap_at_top(araddr[p*ADDR_W+:ADDR_W], arlen[p*8+:8], arsize[p*3+:3]))
            cov_wrap_top.sample(1'b1);
        end
      end
      for (int l = 0; l < LANES; l++) begin
        if (dec_valid[l]) begin
          int bank;
          int source;
          bank   = (BANKS > 1) ? int'(dec_fold[l*FOLD_W+:BANK_W]) : 0;
          source = l;
          if (l == LANE_SCRUB && bank_in_pass[bank]) source = SRC_EXIT;
          cov_decode.sample(dec_status[l*3+:3], source, bank);
        end
      end
    end
  end

endmodule

bind sk_ecc_top sk_top_cov #(
    .DATA_W(DATA_W),
    .ECC_T (ECC_T),
    .GF_M  (GF_M),
    .BANKS (BANKS),
    .ROWS  (ROWS),
    .PORTS (PORTS),
    .ID_W  (ID_W),
    .ADDR_W(ADDR_W)
) u_top_cov (
    .clk         (clk),
    .rst_n       (top_rst_n),
    .awvalid     (s_axi_awvalid),
    .awready     (s_axi_awready),
    .awaddr      (s_axi_awaddr),
    .awlen       (s_axi_awlen),
    .awsize      (s_axi_awsize),
    .awburst     (s_axi_awburst),
    .arvalid     (s_axi_arvalid),
    .arready     (s_axi_arready),
    .araddr      (s_axi_araddr),
    .arlen       (s_axi_arlen),
    .arsize      (s_axi_arsize),
    .arburst     (s_axi_arburst),
    .dec_valid   (ln_out_valid),
    .dec_status  (ln_out_status),
    .dec_fold    (ln_out_fold),
    .bank_in_pass(bank_in_pass)
);
