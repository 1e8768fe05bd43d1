module sk_lowest #(
    parameter WIDTH = 4
) (
    input      [WIDTH-1:0] lowest_set,
    output reg [WIDTH-1:0] lowest_pick
);

  integer b;
  reg     seen;

  // lowest set bit, one-hot
  always @* begin
    seen = 1'b0;
    for (b = 0; b < WIDTH; b = b + 1) begin
      lowest_pick[b] = lowest_set[b] & ~seen;
      seen = seen | lowest_set[b];
    end
  end

endmodule
