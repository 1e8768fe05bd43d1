module sk_sync3 #(
    parameter RESET_VALUE = 1'b0
) (
    input      clk,
    input      rst_n,
    input      sync_in,
    output reg sync_out
);

  // asynchronous input, three flops before first use
  reg meta_q;
  reg hold_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meta_q   <= RESET_VALUE;
      hold_q   <= RESET_VALUE;
      sync_out <= RESET_VALUE;
    end else begin
      meta_q   <= sync_in;
      hold_q   <= meta_q;
      sync_out <= hold_q;
    end
  end

endmodule
