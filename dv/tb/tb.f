+incdir+dv/tb
+incdir+dv/model
+incdir+dv/tests
+incdir+rtl/include
dv/bfm/sk_axi_mst_bfm.sv
dv/bfm/sk_apb_mst_bfm.sv
dv/bfm/sk_qch_bfm.sv
dv/bfm/sk_safety_bfm.sv
dv/bfm/sk_chirp_bfm.sv
dv/model/sk_ecc_model.sv
dv/tb/tb_top.sv
