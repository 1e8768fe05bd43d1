# the tests that each unit's mutants run against: make mutants runs every row of table.tsv

# targets whose rows run a proof before their tests or start with a long top-level test; the run
# starts them right after the proof rows
MUT_LONG := mut-repair mut-bank-spare mut-top
MUT_XBAR_RUNS := random.default.1 dead.default.1 share.default.1 stop.default.1 hash.default.1 \
  wrr.default.1
MUT_TOP_RUNS  := random rmw_random flips flip_fold apb_regs illegal bursts

.PHONY: mut-codec mut-xbar mut-rmw mut-top mut-scrub mut-pwr mut-inject mut-errlog mut-qactive \
  mut-regs mut-codec-t3 mut-skid mut-row-flip
MUT_SCRUB_RUNS  := patrol_basic patrol_poison patrol_correct patrol_uncorrectable patrol_stop \
  exit_scrub scrub_wb_race qch_patrol_error
MUT_PWR_RUNS    := qch_accept_exit qch_deny_rmw qch_withdraw qch_reset_held qch_wb_pending \
  qch_fill_request qch_exit_request exit_partial qch_deny qch_reset_stopped
MUT_INJECT_RUNS := inj_dev_lock inj_dev_return inj_dev_stored inj_dev_addr inj_dev_draw inj_locked \
  inj_nth inj_every
MUT_ERRLOG_RUNS := errlog_hard errlog_hard_overflow errlog_irq_spacing errlog_counters \
  hard_fault_repeat irq_spacing partial_bad
mut-codec: test-codec-sim-default test-codec-fv-gf5
# the t = 3 locator branch is built only at t = 3
mut-codec-t3: test-codec-sim-t3 test-codec-fv-gf6
mut-xbar: $(addprefix test-xbar-sim-,$(MUT_XBAR_RUNS))
MUT_RMW_RUNS  := random.default.1 full.default.3 bar.default.4 parity.default.5 reset.default.16
mut-rmw: $(addprefix test-rmw-sim-,$(MUT_RMW_RUNS))
mut-top: $(addprefix test-top-sim-,$(MUT_TOP_RUNS))
mut-scrub: $(addprefix test-top-sim-,$(MUT_SCRUB_RUNS))
mut-pwr: $(addprefix test-top-sim-,$(MUT_PWR_RUNS))
mut-inject: $(addprefix test-top-sim-,$(MUT_INJECT_RUNS))
mut-errlog: $(addprefix test-top-sim-,$(MUT_ERRLOG_RUNS))
MUT_REGS_RUNS   := apb_regs cfg_mismatch qch_regs patrol_regs
mut-regs: $(addprefix test-top-sim-,$(MUT_REGS_RUNS))
# a fast beat meets a full-path write only with stored errors in the read stream
mut-skid: test-top-sim-random_flips
mut-row-flip: test-top-sim-inj_dev_addr

# unit proofs: a row's test may name a proof, which kills its mutant with a counterexample
.PHONY: mut-formal-rob mut-formal-rmw
mut-formal-rob: formal-rob
mut-formal-rmw: formal-rmw
MUT_QACTIVE_RUNS := qactive_ar_queue qactive_aw_queue qactive_w_wait qch_queued \
  qch_word_behind_full_encoder
mut-qactive: $(addprefix test-top-sim-,$(MUT_QACTIVE_RUNS))

# Equivalent mutants. The target proves the mutated copy equal to rtl/ with eqy, at parameters
# where the line is elaborated, and the runner counts the row as equivalent only when it passes.
MUT_EQUIV_OUT = $(BUILD)/mut-equiv
.PHONY: mut-equiv-sram-pad
mut-equiv-sram-pad:
	@mkdir -p $(MUT_EQUIV_OUT)
	@sed -e 's|@MACROS@|$(CURDIR)/syn/sk_macros_bb.v|' -e 's|@GOLD@|$(CURDIR)/rtl/sk_sram_1p.v|' \
	  -e 's|@GATE@|$(abspath $(RTL))/sk_sram_1p.v|' dv/mutants/sram_pad.eqy >$(MUT_EQUIV_OUT)/sram_pad.eqy
	@LOG_DIR=$(abspath $(MUT_EQUIV_OUT)) dv/run_test.sh mut-equiv-sram-pad -- \
	  eqy -f -d $(MUT_EQUIV_OUT)/sram_pad $(MUT_EQUIV_OUT)/sram_pad.eqy

# spare-row repair: the repair unit against its tests and proof, the bank's spares against the
# repair tests that read through them
MUT_REPAIR_RUNS := repair_stuck_auto repair_cmd_kinds repair_spares_exhaust repair_regs \
  repair_random repair_case14_two_faults repair_case15_lanes
MUT_BANK_SPARE_RUNS := repair_stuck_auto repair_cmd_kinds repair_reset repair_retained \
  repair_case19_addr_fault repair_case21_remap_flip
.PHONY: mut-repair mut-bank-spare mut-formal-bank mut-formal-repair
mut-repair: formal-repair $(addprefix test-top-sim-,$(MUT_REPAIR_RUNS))
mut-bank-spare: formal-bank $(addprefix test-top-sim-,$(MUT_BANK_SPARE_RUNS))
mut-formal-bank: formal-bank
mut-formal-repair: formal-repair

# chirp window: its proof decides every output, so it kills every mutant that changes one
.PHONY: mut-formal-chirp
mut-formal-chirp: formal-chirp

# duplicated decoder: the comparator against its proof and the decoder tests, the decoder-fault
# log against the decoder tests
.PHONY: mut-deccmp mut-errlog-dec
MUT_DECCMP_RUNS    := dec_self_port dec_valid_hold
MUT_ERRLOG_DEC_RUNS := dec_self_port dec_self_twice nl_dec
mut-deccmp: formal-deccmp $(addprefix test-top-sim-,$(MUT_DECCMP_RUNS))
mut-errlog-dec: $(addprefix test-top-sim-,$(MUT_ERRLOG_DEC_RUNS))

# the scrubber's chirp alignment: the patrol tests first, then the chirp tests with alignment on
.PHONY: mut-scrub-align
MUT_SCRUB_ALIGN_RUNS := patrol_late_urgent patrol_late patrol_starve patrol_stop chirp_window_phases \
  chirp_retain_ramp chirp_lag_default chirp_patrol_toggle chirp_stuck_high
mut-scrub-align: $(addprefix test-top-sim-,$(MUT_SCRUB_ALIGN_RUNS))
