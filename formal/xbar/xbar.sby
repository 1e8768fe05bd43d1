[tasks]
win helpers
win8
xbar helpers

[options]
win: mode prove
win: depth 4
win8: mode bmc
win8: depth 9
xbar: mode prove
xbar: depth 4
timeout 1200

[engines]
smtbmc yices

[script]
win: read_slang -D FV_HELPERS -I include --top sk_xbar_win_fv sk_oldest.v sk_xbar_win.v sk_xbar_win_fv.sv
win8: read_slang -I include --top sk_xbar_win_fv sk_oldest.v sk_xbar_win.v sk_xbar_win_fv.sv
xbar: read_slang -D FV_HELPERS -I include --top sk_xbar_fv sk_lowest.v sk_xbar_wrr.v sk_xbar.v sk_xbar_fv.sv
win: prep -top sk_xbar_win_fv
win8: prep -top sk_xbar_win_fv
xbar: prep -top sk_xbar_fv
async2sync
flatten

[files]
win: include/sk_params.vh @RTL@/include/sk_params_win4.vh
~win: include/sk_params.vh @RTL@/include/sk_params.vh
include/sk_hash.vh @RTL@/include/sk_hash.vh
include/sk_bch_stages.vh @RTL@/include/sk_bch_stages.vh
@RTL@/sk_oldest.v
@RTL@/sk_xbar_win.v
@RTL@/sk_lowest.v
@RTL@/sk_xbar_wrr.v
@RTL@/sk_xbar.v
@FV@/sk_xbar_win_fv.sv
@FV@/sk_xbar_fv.sv
