[tasks]
bmc
cover
single
deep

[options]
bmc: mode bmc
bmc: depth 12
cover: mode cover
cover: depth 34
single: mode bmc
single: depth 36
deep: mode bmc
deep: depth 28
bmc: timeout 1500
cover: timeout 3600
single: timeout 1500
deep: timeout 3600
# the trace converter fails on the free inputs of unnamed out-of-range reads, so these runs
# report a counterexample by its frame and output only
single: aigsmt none
deep: aigsmt none

[engines]
bmc: smtbmc yices
cover: smtbmc yices
single: abc bmc3
deep: abc bmc3

[script]
bmc: read_slang -I include --top sk_ecc_fv sk_bch_syn.v sk_bch_loc.v sk_bch_chien.v sk_bch_satsum.v sk_bch_enc.v sk_bch_dec.v sk_dec_cmp.v sk_fifo.v sk_sync3.v sk_reset_sync.v sk_sram_1p.v sk_rf_1r1w.v sk_lowest.v sk_oldest.v sk_axi_addr.v sk_axi_banks.v sk_axi_rd.v sk_axi_wr.v sk_axi_port.v sk_xbar_win.v sk_xbar_wrr.v sk_xbar.v sk_bank.v sk_pwr.v sk_chirp.v sk_scrub.v sk_rob_skid.v sk_rob.v sk_inject.v sk_rmw.v sk_repair.v sk_errlog_dec.v sk_errlog.v sk_regs_shadow.v sk_regs.v sk_ecc_top.v fakeram7_2048x39.sv fakeregfile_64x64.sv sk_clock_gate.sv sk_ecc_fv.sv
cover: read_slang -D FV_ONE_EACH -I include --top sk_ecc_fv sk_bch_syn.v sk_bch_loc.v sk_bch_chien.v sk_bch_satsum.v sk_bch_enc.v sk_bch_dec.v sk_dec_cmp.v sk_fifo.v sk_sync3.v sk_reset_sync.v sk_sram_1p.v sk_rf_1r1w.v sk_lowest.v sk_oldest.v sk_axi_addr.v sk_axi_banks.v sk_axi_rd.v sk_axi_wr.v sk_axi_port.v sk_xbar_win.v sk_xbar_wrr.v sk_xbar.v sk_bank.v sk_pwr.v sk_chirp.v sk_scrub.v sk_rob_skid.v sk_rob.v sk_inject.v sk_rmw.v sk_repair.v sk_errlog_dec.v sk_errlog.v sk_regs_shadow.v sk_regs.v sk_ecc_top.v fakeram7_2048x39.sv fakeregfile_64x64.sv sk_clock_gate.sv sk_ecc_fv.sv
single: read_slang -D FV_ONE_EACH -I include --top sk_ecc_fv sk_bch_syn.v sk_bch_loc.v sk_bch_chien.v sk_bch_satsum.v sk_bch_enc.v sk_bch_dec.v sk_dec_cmp.v sk_fifo.v sk_sync3.v sk_reset_sync.v sk_sram_1p.v sk_rf_1r1w.v sk_lowest.v sk_oldest.v sk_axi_addr.v sk_axi_banks.v sk_axi_rd.v sk_axi_wr.v sk_axi_port.v sk_xbar_win.v sk_xbar_wrr.v sk_xbar.v sk_bank.v sk_pwr.v sk_chirp.v sk_scrub.v sk_rob_skid.v sk_rob.v sk_inject.v sk_rmw.v sk_repair.v sk_errlog_dec.v sk_errlog.v sk_regs_shadow.v sk_regs.v sk_ecc_top.v fakeram7_2048x39.sv fakeregfile_64x64.sv sk_clock_gate.sv sk_ecc_fv.sv
deep: read_slang -D FV_AFTER_FILL -I include --top sk_ecc_fv sk_bch_syn.v sk_bch_loc.v sk_bch_chien.v sk_bch_satsum.v sk_bch_enc.v sk_bch_dec.v sk_dec_cmp.v sk_fifo.v sk_sync3.v sk_reset_sync.v sk_sram_1p.v sk_rf_1r1w.v sk_lowest.v sk_oldest.v sk_axi_addr.v sk_axi_banks.v sk_axi_rd.v sk_axi_wr.v sk_axi_port.v sk_xbar_win.v sk_xbar_wrr.v sk_xbar.v sk_bank.v sk_pwr.v sk_chirp.v sk_scrub.v sk_rob_skid.v sk_rob.v sk_inject.v sk_rmw.v sk_repair.v sk_errlog_dec.v sk_errlog.v sk_regs_shadow.v sk_regs.v sk_ecc_top.v fakeram7_2048x39.sv fakeregfile_64x64.sv sk_clock_gate.sv sk_ecc_fv.sv
prep -top sk_ecc_fv
async2sync
flatten
# the bit-level engine takes no x, so out-of-range shift bits become free values, which only
# adds behaviours
deep: techmap t:$shiftx
deep: setundef -anyseq
single: techmap t:$shiftx
single: setundef -anyseq

[files]
include/sk_bch.vh @RTL@/include/sk_bch.vh
include/sk_bch_stages.vh @RTL@/include/sk_bch_stages.vh
include/sk_bch_tables.vh @RTL@/include/sk_bch_tables.vh
include/sk_hash.vh @RTL@/include/sk_hash.vh
include/sk_params.vh @RTL@/include/sk_params.vh
include/sk_regs_map.vh @RTL@/include/sk_regs_map.vh
include/sk_spare.vh @RTL@/include/sk_spare.vh
@RTL@/sk_bch_syn.v
@RTL@/sk_bch_loc.v
@RTL@/sk_bch_chien.v
@RTL@/sk_bch_satsum.v
@RTL@/sk_bch_enc.v
@RTL@/sk_bch_dec.v
@RTL@/sk_dec_cmp.v
@RTL@/sk_fifo.v
@RTL@/sk_sync3.v
@RTL@/sk_reset_sync.v
@RTL@/sk_sram_1p.v
@RTL@/sk_rf_1r1w.v
@RTL@/sk_lowest.v
@RTL@/sk_oldest.v
@RTL@/sk_axi_addr.v
@RTL@/sk_axi_banks.v
@RTL@/sk_axi_rd.v
@RTL@/sk_axi_wr.v
@RTL@/sk_axi_port.v
@RTL@/sk_xbar_win.v
@RTL@/sk_xbar_wrr.v
@RTL@/sk_xbar.v
@RTL@/sk_bank.v
@RTL@/sk_pwr.v
@RTL@/sk_chirp.v
@RTL@/sk_scrub.v
@RTL@/sk_rob_skid.v
@RTL@/sk_rob.v
@RTL@/sk_inject.v
@RTL@/sk_rmw.v
@RTL@/sk_repair.v
@RTL@/sk_errlog_dec.v
@RTL@/sk_errlog.v
@RTL@/sk_regs_shadow.v
@RTL@/sk_regs.v
@RTL@/sk_ecc_top.v
@FV@/fakeram7_2048x39.sv
@FV@/fakeregfile_64x64.sv
@FV@/sk_clock_gate.sv
@FV@/sk_ecc_fv.sv
