// synthesis view of the clock-gate wrapper, read in place of rtl/sk_clock_gate.v
module sk_clock_gate (
    input  clk,
    input  en,
    input  test_en,
    output gclk
);

  ICGx1_ASAP7_75t_R u_icg (
      .CLK (clk),
      .ENA (en),
      .SE  (test_en),
      .GCLK(gclk)
  );

endmodule
