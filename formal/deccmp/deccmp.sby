[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 12
cover: mode cover
cover: depth 14
timeout 1200

[engines]
smtbmc yices

[script]
prove: read_slang -I include --top sk_dec_cmp_fv sk_dec_cmp.v sk_dec_cmp_fv.sv
cover: read_slang -D FV_COVER -I include --top sk_dec_cmp_fv sk_dec_cmp.v sk_dec_cmp_fv.sv
prep -top sk_dec_cmp_fv
async2sync
flatten

[files]
include/sk_params.vh @RTL@/include/sk_params.vh
include/sk_bch_stages.vh @RTL@/include/sk_bch_stages.vh
@RTL@/sk_dec_cmp.v
@FV@/sk_dec_cmp_fv.sv
