module sk_rob_skid #(
    parameter WIDTH = 8,
    parameter DEPTH = 8
) (
    clk,
    rst_n,
    skid_push,
    skid_push_data,
    skid_pop,
    skid_valid,
    skid_data
);

  localparam CNT_W = $clog2(DEPTH + 1);

  input clk;
  input rst_n;

  input skid_push;
  input [WIDTH-1:0] skid_push_data;
  input skid_pop;
  output skid_valid;
  output [WIDTH-1:0] skid_data;

  // one-hot pointers, so the read is an and-or over exactly DEPTH entries
  reg [WIDTH-1:0] skid_mem_q[0:DEPTH-1];
  reg [DEPTH-1:0] skid_wr_q;
  reg [DEPTH-1:0] skid_rd_q;
  reg [CNT_W-1:0] skid_count_q;
  reg [WIDTH-1:0] skid_data_mux;
  integer i;

  assign skid_valid = |skid_count_q;
  assign skid_data  = skid_data_mux;

  always @(*) begin
    skid_data_mux = {WIDTH{1'b0}};
    for (i = 0; i < DEPTH; i = i + 1) begin
      skid_data_mux = skid_data_mux | ({WIDTH{skid_rd_q[i]}} & skid_mem_q[i]);
    end
  end

  // pointers and occupancy
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skid_wr_q    <= {{(DEPTH - 1) {1'b0}}, 1'b1};
      skid_rd_q    <= {{(DEPTH - 1) {1'b0}}, 1'b1};
      skid_count_q <= {CNT_W{1'b0}};
    end else begin
      if (skid_push) begin
        skid_wr_q <= {skid_wr_q[DEPTH-2:0], skid_wr_q[DEPTH-1]};
      end
      if (skid_pop) begin
        skid_rd_q <= {skid_rd_q[DEPTH-2:0], skid_rd_q[DEPTH-1]};
      end
      if (skid_push && !skid_pop) begin
        skid_count_q <= skid_count_q + 1'b1;
      end else if (skid_pop && !skid_push) begin
        skid_count_q <= skid_count_q - 1'b1;
      end
    end
  end

  // entries
  always @(posedge clk) begin
    for (i = 0; i < DEPTH; i = i + 1) begin
      if (skid_push && skid_wr_q[i]) begin
        skid_mem_q[i] <= skid_push_data;
      end
    end
  end

endmodule
