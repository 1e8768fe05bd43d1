dv/codec/sk_bch_dec_chk.sv
dv/codec/tb_codec.sv
