# the tests that each unit's mutants run against: make mutants runs every row of table.tsv
MUT_XBAR_RUNS := random.default.1 dead.default.1 share.default.1 stop.default.1 hash.default.1
MUT_TOP_RUNS  := random rmw_random flips apb_regs illegal

.PHONY: mut-codec mut-xbar mut-rmw mut-top
mut-codec: test-codec-poppy-default test-codec-fv-gf5
mut-xbar: $(addprefix test-xbar-poppy-,$(MUT_XBAR_RUNS))
mut-rmw: test-rmw-poppy
mut-top: $(addprefix test-top-poppy-,$(MUT_TOP_RUNS))
