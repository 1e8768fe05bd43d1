+incdir+rtl/include
rtl/sk_bch_enc.v
rtl/sk_bch_syn.v
rtl/sk_bch_loc.v
rtl/sk_bch_chien.v
rtl/sk_bch_satsum.v
rtl/sk_bch_dec.v
formal/codec/sk_bch_fv.sv
dv/codec/sk_bch_fv_chk.sv
dv/codec/tb_codec_fv.sv
