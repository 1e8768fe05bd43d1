`include "sk_tb_defs.svh"
module sk_apb_mst_bfm (
    input  logic        clk,
    input  logic        rst_n,
    output logic        psel,
    output logic        penable,
    output logic        pwrite,
    output logic [11:0] paddr,
    output logic [31:0] pwdata,
    output logic [ 3:0] pstrb,
    output logic [ 2:0] pprot,
    input  logic [31:0] prdata,
    input  logic        pready,
    input  logic        pslverr
);

  // access cycles with PREADY low before an access is given up
  localparam int WAIT_LIMIT = 64;

  // wait states of the last access
  int last_waits;

  // The block leaves reset on the third rising edge after rst_n rises. An access still open when
  // it does completes in the second cycle after that edge, every other in its first access cycle.
  logic [2:0] block_up_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) block_up_q <= '0;
    else block_up_q <= {block_up_q[1:0], 1'b1};
  end
  wire block_up = block_up_q[2];

  initial begin
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = '0;
    pwdata  = '0;
    pstrb   = '0;
    pprot   = '0;
    last_waits = 0;
  end

  // one transfer, setup then access until pready
  task automatic xfer(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                      input logic [3:0] strb, input logic [2:0] prot, output logic [31:0] rdata,
                      output logic slverr);
    int n;
    @(posedge clk);
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= write;
    paddr   <= addr;
    pwdata  <= write ? wdata : 32'h0;
    pstrb   <= write ? strb : 4'h0;
    pprot   <= prot;
    @(posedge clk);
    penable <= 1'b1;
    n = 0;
    do begin
      @(posedge clk);
      n++;
    end while (pready !== 1'b1 && n <= WAIT_LIMIT);
    rdata  = prdata;
    slverr = pslverr;
    psel    <= 1'b0;
    penable <= 1'b0;
    last_waits = n - 1;
    if (pready !== 1'b1)
      `SK_ERR(("apb: access at 0x%03h given up after %0d wait states", addr, WAIT_LIMIT));
  endtask

  task automatic write(input logic [11:0] addr, input logic [31:0] data, output logic slverr,
                       input logic [3:0] strb = 4'hf, input logic [2:0] prot = 3'b001);
    logic [31:0] unused;
    xfer(1'b1, addr, data, strb, prot, unused, slverr);
  endtask

  // writes back to back, each setup phase in the cycle after the access phase before it, so
  // their access cycles are two apart
  task automatic write_run(input logic [11:0] addr[$], input logic [31:0] data[$]);
    @(posedge clk);
    foreach (addr[i]) begin
      psel    <= 1'b1;
      penable <= 1'b0;
      pwrite  <= 1'b1;
      paddr   <= addr[i];
      pwdata  <= data[i];
      pstrb   <= 4'hf;
      pprot   <= 3'b001;
      @(posedge clk);
      penable <= 1'b1;
      @(posedge clk);
      if (pready !== 1'b1) `SK_ERR(("apb: write run access at 0x%03h not ready", addr[i]));
    end
    psel    <= 1'b0;
    penable <= 1'b0;
  endtask

  task automatic read(input logic [11:0] addr, output logic [31:0] data, output logic slverr,
                      input logic [2:0] prot = 3'b001);
    xfer(1'b0, addr, 32'h0, 4'h0, prot, data, slverr);
  endtask

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) psel && penable |-> !$isunknown(
      {pready, pslverr}
  ))
  else `SK_ERR(("apb: unknown pready or pslverr"));
  a_ready_first :
  assert property (@(posedge clk) disable iff (!rst_n) block_up && psel && !penable |=> pready)
  else `SK_ERR(("apb: pready low in the first access cycle of an access set up after reset"));
  a_ready_reset :
  assert property (@(posedge clk) !block_up && psel ##1 block_up |-> !pready ##1 (pready || !rst_n))
  else `SK_ERR(("apb: an access open as reset ended missed the second cycle after it"));
  a_rdata_known :
  assert property (@(posedge clk) disable iff (!rst_n)
    psel && penable && pready && !pwrite |-> !$isunknown(
      prdata
  ))
  else `SK_ERR(("apb: unknown prdata"));
  a_setup :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !penable |=> psel && penable)
  else `SK_ERR(("apb: setup not followed by access"));

  always @(posedge clk) begin
    if (tb.armed && !rst_n && (pready !== 1'b0 || pslverr !== 1'b0))
      `SK_ERR(("apb: pready or pslverr not low in reset"));
  end

endmodule
