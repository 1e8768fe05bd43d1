// formal stand-in for the bank clock gate: the clock passes always, which the harness shows
// equal to the gate by asserting that no access reaches a macro while its enable is low
module sk_clock_gate (
    input  clk,
    /* verilator lint_off UNUSEDSIGNAL */
    input  en,
    input  test_en,
    /* verilator lint_on UNUSEDSIGNAL */
    output gclk
);

  assign gclk = clk;

endmodule
