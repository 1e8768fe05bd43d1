module sk_fifo #(
    parameter WIDTH = 8,
    parameter DEPTH = 16
) (
    input clk,
    input rst_n,

    input              fifo_push,
    input  [WIDTH-1:0] fifo_push_data,
    output             fifo_full,

    input              fifo_pop,
    output [WIDTH-1:0] fifo_pop_data,
    output             fifo_empty,

    output [$clog2(DEPTH+1)-1:0] fifo_count
);

  // the oldest entry sits in its own register, so the head leaves from a flop and the
  // read mux of the other entries is off the consumer's path
  localparam BUF_N = (DEPTH > 1) ? DEPTH - 1 : 1;
  localparam PTR_W = (BUF_N > 1) ? $clog2(BUF_N) : 1;
  localparam CNT_W = $clog2(DEPTH + 1);
  localparam integer LAST_IDX = BUF_N - 1;
  localparam [PTR_W-1:0] PTR_LAST = LAST_IDX[PTR_W-1:0];
  localparam [CNT_W-1:0] CNT_FULL = DEPTH;
  localparam [CNT_W-1:0] CNT_ONE = 1;

  reg [WIDTH-1:0] fifo_head_q;
  reg [WIDTH-1:0] fifo_mem_q[0:BUF_N-1];
  reg [PTR_W-1:0] fifo_wr_ptr_q;
  reg [PTR_W-1:0] fifo_rd_ptr_q;
  reg [CNT_W-1:0] fifo_count_q;
  reg fifo_full_q;
  reg fifo_empty_q;
  reg fifo_buf_empty_q;

  wire fifo_push_ok = fifo_push && !fifo_full_q;
  wire fifo_pop_ok = fifo_pop && !fifo_empty_q;
  wire fifo_buf_has = !fifo_buf_empty_q;
  wire fifo_head_take_push = fifo_push_ok && (fifo_empty_q || (fifo_pop_ok && !fifo_buf_has));
  wire fifo_buf_push = fifo_push_ok && !fifo_head_take_push;
  wire fifo_buf_pop = fifo_pop_ok && fifo_buf_has;

  // The head register, while it is free, and the free buffer entry at the write pointer take the
  // push data in every cycle, so a late push moves only pointers and flags.
  wire fifo_head_load = fifo_empty_q || fifo_pop_ok;
  wire fifo_buf_load = !fifo_full_q;

  reg [CNT_W-1:0] fifo_count_d;
  reg [WIDTH-1:0] fifo_buf_head;
  integer fifo_rd_idx;
  integer fifo_wr_idx;

  always @(*) begin
    fifo_count_d = fifo_count_q;
    if (fifo_push_ok && !fifo_pop_ok) begin
      fifo_count_d = fifo_count_q + CNT_ONE;
    end else if (fifo_pop_ok && !fifo_push_ok) begin
      fifo_count_d = fifo_count_q - CNT_ONE;
    end
  end

  // buffer read by entry compare, so the index never passes the last entry
  always @(*) begin
    fifo_buf_head = {WIDTH{1'b0}};
    for (fifo_rd_idx = 0; fifo_rd_idx < BUF_N; fifo_rd_idx = fifo_rd_idx + 1) begin
      if (fifo_rd_ptr_q == fifo_rd_idx[PTR_W-1:0]) begin
        fifo_buf_head = fifo_buf_head | fifo_mem_q[fifo_rd_idx];
      end
    end
  end

  // storage
  always @(posedge clk) begin
    if (fifo_head_load) begin
      fifo_head_q <= fifo_buf_has ? fifo_buf_head : fifo_push_data;
    end
    for (fifo_wr_idx = 0; fifo_wr_idx < BUF_N; fifo_wr_idx = fifo_wr_idx + 1) begin
      if (fifo_buf_load && fifo_wr_ptr_q == fifo_wr_idx[PTR_W-1:0]) begin
        fifo_mem_q[fifo_wr_idx] <= fifo_push_data;
      end
    end
  end

  // pointers and flags
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_wr_ptr_q    <= {PTR_W{1'b0}};
      fifo_rd_ptr_q    <= {PTR_W{1'b0}};
      fifo_count_q     <= {CNT_W{1'b0}};
      fifo_full_q      <= 1'b0;
      fifo_empty_q     <= 1'b1;
      fifo_buf_empty_q <= 1'b1;
    end else begin
      if (fifo_buf_push) begin
        fifo_wr_ptr_q <= (fifo_wr_ptr_q == PTR_LAST) ? {PTR_W{1'b0}} : fifo_wr_ptr_q + 1'b1;
      end
      if (fifo_buf_pop) begin
        fifo_rd_ptr_q <= (fifo_rd_ptr_q == PTR_LAST) ? {PTR_W{1'b0}} : fifo_rd_ptr_q + 1'b1;
      end
      fifo_count_q     <= fifo_count_d;
      fifo_full_q      <= fifo_count_d == CNT_FULL;
      fifo_empty_q     <= fifo_count_d == {CNT_W{1'b0}};
      fifo_buf_empty_q <= fifo_count_d <= CNT_ONE;
    end
  end

  assign fifo_full = fifo_full_q;
  assign fifo_empty = fifo_empty_q;
  assign fifo_pop_data = fifo_head_q;
  assign fifo_count = fifo_count_q;

endmodule
