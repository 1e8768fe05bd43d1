module fakeregfile_64x64 (
    input rclk,
    input ren_in,
    input [5:0] raddr_in,
    output reg [63:0] rdata_out,

    input wclk,
    input wen_in,
    input [5:0] waddr_in,
    input [63:0] wdata_in,
    input [63:0] wmask_in
);

  localparam WORDS = 64;

  reg [63:0] mem[0:WORDS-1];

  // write, bit mask active high
  always @(posedge wclk) begin
    if (wen_in === 1'b1) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end else if (wen_in !== 1'b0) begin
      mem[waddr_in] <= {64{1'bx}};
    end
  end

  // synchronous read, output held while ren_in is low
  always @(posedge rclk) begin
    if (ren_in === 1'b1) begin
      if (wen_in === 1'b1 && raddr_in == waddr_in) begin
        rdata_out <= {64{1'bx}};
      end else begin
        rdata_out <= mem[raddr_in];
      end
    end else if (ren_in !== 1'b0) begin
      rdata_out <= {64{1'bx}};
    end
  end

  // testbench access
  task flip;
    input [5:0] addr;
    input [63:0] mask;
    begin
      mem[addr] = mem[addr] ^ mask;
    end
  endtask

  task peek;
    input [5:0] addr;
    output [63:0] word;
    begin
      word = mem[addr];
    end
  endtask

  task poke;
    input [5:0] addr;
    input [63:0] word;
    begin
      mem[addr] = word;
    end
  endtask

endmodule
