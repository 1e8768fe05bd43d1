[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 24

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -I include --top sk_bank_fv sk_bank.v sk_bch_enc.v sk_sram_1p.v sk_clock_gate.sv sk_bank_fv.sv
prep -top sk_bank_fv
async2sync
flatten

[files]
include/sk_params.vh ${FV_RTL}/include/sk_params.vh
include/sk_spare.vh ${FV_RTL}/include/sk_spare.vh
include/sk_hash.vh ${FV_RTL}/include/sk_hash.vh
include/sk_bch.vh ${FV_RTL}/include/sk_bch.vh
include/sk_bch_stages.vh ${FV_RTL}/include/sk_bch_stages.vh
include/sk_bch_tables.vh ${FV_RTL}/include/sk_bch_tables.vh
${FV_RTL}/sk_bank.v
${FV_RTL}/sk_bch_enc.v
${FV_RTL}/sk_sram_1p.v
../top/sk_clock_gate.sv
sk_bank_fv.sv
