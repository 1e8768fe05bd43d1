[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 20

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
prove: read_slang -I include --top sk_chirp_fv sk_chirp.v sk_chirp_shadow.sv sk_chirp_fv.sv
cover: read_slang -D FV_COVER -I include --top sk_chirp_fv sk_chirp.v sk_chirp_shadow.sv sk_chirp_fv.sv
prep -top sk_chirp_fv
async2sync
flatten

[files]
include/sk_params.vh @RTL@/include/sk_params.vh
include/sk_bch_stages.vh @RTL@/include/sk_bch_stages.vh
@RTL@/sk_chirp.v
@DV@/sk_chirp_shadow.sv
@FV@/sk_chirp_fv.sv
