+incdir+include
sk_bch_syn.v
sk_bch_loc.v
sk_bch_chien.v
sk_bch_satsum.v
sk_bch_enc.v
sk_bch_dec.v
sk_dec_cmp.v
sk_fifo.v
sk_sync3.v
sk_reset_sync.v
sk_clock_gate.v
sk_sram_1p.v
sk_rf_1r1w.v
sk_lowest.v
sk_oldest.v
sk_axi_addr.v
sk_axi_banks.v
sk_axi_rd.v
sk_axi_wr.v
sk_axi_port.v
sk_xbar_win.v
sk_xbar_wrr.v
sk_xbar.v
sk_bank.v
sk_pwr.v
sk_chirp.v
sk_scrub.v
sk_rob_skid.v
sk_rob.v
sk_inject.v
sk_rmw.v
sk_repair.v
sk_errlog_dec.v
sk_errlog.v
sk_regs_shadow.v
sk_regs.v
sk_ecc_top.v
