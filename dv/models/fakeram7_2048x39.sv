module fakeram7_2048x39 (
    output reg [38:0] rd_out,
    input      [10:0] addr_in,
    input             we_in,
    input      [38:0] wd_in,
    input             clk,
    input             ce_in
);

  localparam BITS = 39;
  localparam RAND_W = (BITS + 31) / 32 * 32;
  localparam WORDS = 2048;

  reg [BITS-1:0] mem[0:WORDS-1];

  /* verilator lint_off UNUSEDSIGNAL */
  // rows come as integers, random words are cut to width
  // power-up content: +sram_init=random (default), zero or x
  initial begin : init_array
    integer row;
    integer part;
    string mode;
    logic [RAND_W-1:0] noise;
    if (!$value$plusargs("sram_init=%s", mode)) mode = "random";
    for (row = 0; row < WORDS; row = row + 1) begin
      if (mode == "zero") begin
        mem[row] = {BITS{1'b0}};
      end else if (mode == "x") begin
        mem[row] = {BITS{1'bx}};
      end else begin
        for (part = 0; part < RAND_W; part = part + 32) begin
          noise[part+:32] = $urandom;
        end
        mem[row] = noise[BITS-1:0];
      end
    end
  end

  always @(posedge clk) begin
    if (ce_in === 1'bx || (ce_in === 1'b1 && (^addr_in === 1'bx || we_in === 1'bx))) begin
      $error("%m: unknown ce_in, we_in or addr_in at a clock edge");
    end else if (ce_in) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
      end else begin
        rd_out <= mem[addr_in];
      end
    end
  end

  // backdoor, physical bit positions of this macro
  task automatic bd_peek(input integer row, output logic [BITS-1:0] word);
    word = mem[row];
  endtask

  task automatic bd_poke(input integer row, input logic [BITS-1:0] word);
    mem[row] = word;
  endtask

  /* verilator lint_on UNUSEDSIGNAL */

endmodule
