[tasks]
lock
resp
cover

[options]
lock: mode prove
resp: mode prove
resp: depth 4
cover: mode cover
cover: depth 20

[engines]
lock: abc pdr
resp: smtbmc yices
cover: smtbmc yices

[script]
lock: read_verilog -defer -formal -sv -I include sk_lowest.v sk_oldest.v sk_rmw.v sk_bch_enc.v sk_rf_1r1w.v sk_rmw_fv.sv
resp: read_verilog -defer -formal -sv -D FV_RESP -D FV_HELP -I include sk_lowest.v sk_oldest.v sk_rmw.v sk_bch_enc.v sk_rf_1r1w.v sk_rmw_fv.sv
cover: read_verilog -defer -formal -sv -D FV_RESP -I include sk_lowest.v sk_oldest.v sk_rmw.v sk_bch_enc.v sk_rf_1r1w.v sk_rmw_fv.sv
hierarchy -top sk_rmw_fv -chparam DATA_W 16 -chparam GF_M 5 -chparam ECC_T 2 -chparam BANKS 2 -chparam ROWS 8 -chparam PORTS 1
proc
flatten
connect -set fv_src_ok u_dut.src_ok
connect -set fv_src_pick u_dut.src_pick
connect -set fv_s2_valid u_dut.s2_valid_q
connect -set fv_s2_idx u_dut.s2_idx_q
connect -set fv_s2_poison u_dut.s2_poison_q
resp: connect -set fv_ent_kind u_dut.ent_kind_q
resp: connect -set fv_ent_tag u_dut.ent_tag_q
resp: connect -set fv_ent_port u_dut.ent_port_q
prep -top sk_rmw_fv
async2sync

[files]
include/sk_params.vh ${FV_PARAMS}
include/sk_hash.vh ${FV_RTL}/include/sk_hash.vh
include/sk_bch.vh ${FV_RTL}/include/sk_bch.vh
include/sk_bch_stages.vh ${FV_RTL}/include/sk_bch_stages.vh
include/sk_bch_tables.vh ${FV_RTL}/include/sk_bch_tables.vh
${FV_RTL}/sk_lowest.v
${FV_RTL}/sk_oldest.v
${FV_RTL}/sk_rmw.v
${FV_RTL}/sk_bch_enc.v
${FV_RTL}/sk_rf_1r1w.v
sk_rmw_fv.sv
