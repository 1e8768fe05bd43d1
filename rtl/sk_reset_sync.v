module sk_reset_sync #(
    parameter STAGES = 3
) (
    input  clk,
    input  rst_n,
    output rst_sync_n
);

  // asserts at once, releases after STAGES rising edges
  /* verilator lint_off SYNCASYNCNET */
  // the last stage is the synchronized reset of the block, by design
  reg [STAGES-1:0] release_q;
  /* verilator lint_on SYNCASYNCNET */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_q <= {STAGES{1'b0}};
    end else begin
      release_q <= {release_q[STAGES-2:0], 1'b1};
    end
  end

  assign rst_sync_n = release_q[STAGES-1];

endmodule
