[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 16

[engines]
smtbmc yices

[script]
read_slang -D FV_HELP -I include --top sk_rob_fv sk_rob.v sk_rob_skid.v sk_rf_1r1w.v sk_rob_fv.sv
prep -top sk_rob_fv
async2sync
flatten

[files]
include/sk_params.vh ${FV_PARAMS}
include/sk_bch_stages.vh ${FV_STAGES}
${FV_RTL}/sk_rob.v
${FV_RTL}/sk_rob_skid.v
${FV_RTL}/sk_rf_1r1w.v
sk_rob_fv.sv
