module sk_ecc_tag_chk #(
    parameter DATA_W = 256,
    parameter ECC_T  = 2,
    parameter GF_M   = 9,
    parameter BANKS  = 16,
    parameter ROWS   = 33554432 / (BANKS * DATA_W),
    parameter PORTS  = 4,
    /* verilator lint_off UNUSEDPARAM */
    // top parameter set, kept on every module
    parameter ID_W   = 6,
    parameter ADDR_W = 32
    /* verilator lint_on UNUSEDPARAM */
) (
    clk,
    rst_n,
    xb_acc_valid,
    xb_acc_tag
);

  `include "sk_params.vh"

  input logic clk;
  input logic rst_n;
  input logic [NREQ-1:0] xb_acc_valid;
  input logic [NREQ*TAG_W-1:0] xb_acc_tag;

  localparam int REP_LO = TAG_FLIP;
  localparam int REP_N = TAG_SPARE + TAG_SPARE_W - TAG_FLIP;

  // Only the bank sets the flip and spare-served marks and only the lane the read-return mark.
  // The repair fields belong to the rmw engine, so every other requester drives them zero.
  for (genvar gr = 0; gr < NREQ; gr++) begin : g_req
    a_remap_tag :
    assert property (@(posedge clk) disable iff (!rst_n)
      xb_acc_valid[gr] |-> !xb_acc_tag[gr*TAG_W+TAG_REMAP]);

    if (gr == REQ_RMW) begin : g_rmw
      a_rmw_tag :
      assert property (@(posedge clk) disable iff (!rst_n)
        xb_acc_valid[gr] |-> !xb_acc_tag[gr*TAG_W+TAG_FLIP] && !xb_acc_tag[gr*TAG_W+TAG_INJ]);
    end else begin : g_other
      a_tag :
      assert property (@(posedge clk) disable iff (!rst_n)
        xb_acc_valid[gr] |-> xb_acc_tag[gr*TAG_W+REP_LO+:REP_N] == '0 &&
          !xb_acc_tag[gr*TAG_W+TAG_INJ]);
    end
  end

endmodule

bind sk_ecc_top sk_ecc_tag_chk #(
    .DATA_W(DATA_W),
    .ECC_T (ECC_T),
    .GF_M  (GF_M),
    .BANKS (BANKS),
    .ROWS  (ROWS),
    .PORTS (PORTS),
    .ID_W  (ID_W),
    .ADDR_W(ADDR_W)
) u_tag_chk (
    .clk         (clk),
    .rst_n       (top_rst_n),
    .xb_acc_valid(xb_acc_valid),
    .xb_acc_tag  (xb_acc_tag)
);
