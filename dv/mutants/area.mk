# the tests that each unit's mutants run against: make mutants runs every row of table.tsv
MUT_XBAR_RUNS := random.default.1 dead.default.1 share.default.1 stop.default.1 hash.default.1
MUT_TOP_RUNS  := random rmw_random flips flip_fold apb_regs illegal bursts

.PHONY: mut-codec mut-xbar mut-rmw mut-top
mut-codec: test-codec-sim-default test-codec-fv-gf5
mut-xbar: $(addprefix test-xbar-sim-,$(MUT_XBAR_RUNS))
MUT_RMW_RUNS  := random.default.1 full.default.3 bar.default.4 parity.default.5 reset.default.16
mut-rmw: $(addprefix test-rmw-sim-,$(MUT_RMW_RUNS))
mut-top: $(addprefix test-top-sim-,$(MUT_TOP_RUNS))
