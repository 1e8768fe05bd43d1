module sk_clock_gate (
    input  clk,
    input  en,
    input  test_en,
    output gclk
);

  // Behavioural latch and AND. Synthesis maps the module to the kit's integrated clock gate
  // (ICGx1_ASAP7_75t_R), and the elaboration lint black-boxes it by module name.
  reg en_latch;

  /* verilator lint_off LATCH */
  // transparent while clk is low, the intended enable latch
  always @(*) begin
    if (!clk) begin
      en_latch = en || test_en;
    end
  end
  /* verilator lint_on LATCH */

  assign gclk = clk && en_latch;

endmodule
