[tasks]
t2_gf5
t3_gf6

[options]
mode bmc
# one word enters at step 0 and leaves at step DEC_LAT, depth DEC_LAT + 1
depth 9

[engines]
smtbmc bitwuzla

[script]
t2_gf5: read_slang -D FORMAL -I include -G GF_M=5 -G ECC_T=2 -G DATA_W=16 -G FOLD_W=4 --top sk_bch_fv sk_bch_enc.v sk_bch_syn.v sk_bch_loc.v sk_bch_chien.v sk_bch_satsum.v sk_bch_dec.v sk_bch_fv.sv
t3_gf6: read_slang -D FORMAL -I include -G GF_M=6 -G ECC_T=3 -G DATA_W=16 -G FOLD_W=4 --top sk_bch_fv sk_bch_enc.v sk_bch_syn.v sk_bch_loc.v sk_bch_chien.v sk_bch_satsum.v sk_bch_dec.v sk_bch_fv.sv
prep -top sk_bch_fv
async2sync
flatten

[files]
include/sk_bch.vh ../../rtl/include/sk_bch.vh
include/sk_bch_stages.vh ../../rtl/include/sk_bch_stages.vh
include/sk_bch_tables.vh ../../rtl/include/sk_bch_tables.vh
../../rtl/sk_bch_enc.v
../../rtl/sk_bch_syn.v
../../rtl/sk_bch_loc.v
../../rtl/sk_bch_chien.v
../../rtl/sk_bch_satsum.v
../../rtl/sk_bch_dec.v
sk_bch_fv.sv
