module sk_bch_satsum #(
    parameter COUNT = 32
) (
    input  wire [3*COUNT-1:0] sum_in,
    output wire [        2:0] sum_out
);

  localparam LEAVES = (COUNT <= 1) ? 1 : (1 << $clog2(COUNT));
  localparam [2:0] SATURATE = 3'd4;

  // heap of saturating adders, node i adds nodes 2i+1 and 2i+2
  wire [3*(2*LEAVES-1)-1:0] sum_node;

  genvar leaf;
  genvar node;
  generate
    for (leaf = 0; leaf < LEAVES; leaf = leaf + 1) begin : g_leaf
      if (leaf < COUNT) begin : g_used
        assign sum_node[3*(LEAVES-1+leaf)+:3] = sum_in[3*leaf+:3];
      end else begin : g_pad
        assign sum_node[3*(LEAVES-1+leaf)+:3] = 3'd0;
      end
    end
    for (node = 0; node < LEAVES - 1; node = node + 1) begin : g_node
      wire [3:0] sum_pair;
      assign sum_pair = {1'b0, sum_node[3*(2*node+1)+:3]} + {1'b0, sum_node[3*(2*node+2)+:3]};
      assign sum_node[3*node+:3] = (sum_pair > {1'b0, SATURATE}) ? SATURATE : sum_pair[2:0];
    end
  endgenerate

  assign sum_out = sum_node[2:0];

endmodule
