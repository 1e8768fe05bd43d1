+incdir+rtl/include
+incdir+dv/xbar
rtl/sk_xbar_win.v
rtl/sk_xbar_wrr.v
rtl/sk_xbar.v
dv/checkers/sk_xbar_win_chk.sv
dv/checkers/sk_xbar_chk.sv
dv/xbar/tb_xbar_hash.sv
dv/xbar/tb_xbar.sv
