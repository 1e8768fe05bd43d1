[tasks]
prove
wide
cover
prove4 ports4
cover4 ports4

[options]
prove: mode prove
prove4: mode prove
wide: mode bmc
wide: depth 13
cover: mode cover
cover: depth 24
cover4: mode cover
cover4: depth 24

[engines]
prove: abc pdr
prove4: abc pdr
wide: abc bmc3
cover: smtbmc yices
cover4: smtbmc yices

[script]
prove: read_slang -G BANKS=2 -I include --top sk_repair_fv sk_oldest.v sk_repair.v sk_repair_shadow.sv sk_repair_fv.sv
wide: read_slang -G BANKS=4 -I include --top sk_repair_fv sk_oldest.v sk_repair.v sk_repair_shadow.sv sk_repair_fv.sv
cover: read_slang -G BANKS=2 -I include --top sk_repair_fv sk_oldest.v sk_repair.v sk_repair_shadow.sv sk_repair_fv.sv
ports4: read_slang -G BANKS=2 -G ROWS=4 -G PORTS=4 -I include --top sk_repair_fv sk_oldest.v sk_repair.v sk_repair_shadow.sv sk_repair_fv.sv
prep -top sk_repair_fv
async2sync
flatten
# the bit-level engines take no x, so out-of-range index bits become free values, which only
# adds behaviours
prove: techmap t:$shiftx
prove: setundef -anyseq
prove4: techmap t:$shiftx
prove4: setundef -anyseq
wide: techmap t:$shiftx
wide: setundef -anyseq

[files]
wide: include/sk_params.vh ${FV_INC}/pend4/sk_params.vh
~wide: include/sk_params.vh ${FV_INC}/pend3/sk_params.vh
include/sk_hash.vh ${FV_RTL}/include/sk_hash.vh
include/sk_spare.vh ${FV_RTL}/include/sk_spare.vh
include/sk_bch_stages.vh ${FV_RTL}/include/sk_bch_stages.vh
${FV_RTL}/sk_oldest.v
${FV_RTL}/sk_repair.v
${FV_DV}/sk_repair_shadow.sv
sk_repair_fv.sv
