`ifndef SK_TB_DEFS_SVH
`define SK_TB_DEFS_SVH
// every mismatch goes through tb.sk_fail so the test summary can count it
`define SK_ERR(args) tb.sk_fail($sformatf args)
`endif
