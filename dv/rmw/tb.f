+incdir+dv/model
+incdir+dv/rmw
dv/checkers/sk_rmw_chk.sv
dv/rmw/tb_rmw.sv
