+incdir+dv/xbar
dv/checkers/sk_xbar_win_chk.sv
dv/checkers/sk_xbar_chk.sv
dv/xbar/tb_xbar_hash.sv
dv/xbar/tb_xbar.sv
