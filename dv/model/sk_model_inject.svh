// injection window 0x080 to 0x0fc
function automatic void inj_apb_xfer(input logic [11:0] a);
  void'(a);
endfunction
