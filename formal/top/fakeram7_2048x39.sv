// formal stand-in for the macro: the harness build has at most FV_SRAM_ROWS rows, and the
// wrapper ties the address bits above them to zero
module fakeram7_2048x39 (
    output reg [38:0] rd_out,
    input      [10:0] addr_in,
    input             we_in,
    input      [38:0] wd_in,
    input             clk,
    input             ce_in
);

`ifndef FV_SRAM_ROWS
`define FV_SRAM_ROWS 8
`endif
  localparam ROWS = `FV_SRAM_ROWS;
  localparam AW = $clog2(ROWS);

  reg [38:0] mem[0:ROWS-1];

  always @(posedge clk) begin
    if (ce_in) begin
      if (we_in) mem[addr_in[AW-1:0]] <= wd_in;
      else rd_out <= mem[addr_in[AW-1:0]];
    end
  end

  always @* assert (!ce_in || addr_in[10:AW] == '0);

endmodule
