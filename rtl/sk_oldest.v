module sk_oldest #(
    parameter WIDTH = 4
) (
    input      [      WIDTH-1:0] age_set,
    // bit i*WIDTH+j: member i came before member j
    input      [WIDTH*WIDTH-1:0] age_older,
    output reg [      WIDTH-1:0] age_oldest
);

  integer a;
  integer b;

  // a member is oldest when no other member of the set came before it
  always @* begin
    for (a = 0; a < WIDTH; a = a + 1) begin
      age_oldest[a] = age_set[a];
      for (b = 0; b < WIDTH; b = b + 1) begin
        if (b != a && age_set[b] && age_older[b*WIDTH+a]) age_oldest[a] = 1'b0;
      end
    end
  end

endmodule
