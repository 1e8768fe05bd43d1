formal/codec/sk_bch_fv.sv
dv/codec/sk_bch_fv_chk.sv
dv/codec/tb_codec_fv.sv
