# line, branch and functional coverage in Verilator: make coverage (every run below),
# coverage-ci (the subset that CI runs), cov-report (merge and summary of what has run)

COV_OUT    := $(BUILD)/cov
COV_DAT    := $(COV_OUT)/dat
COV_FLAGS  := --coverage-line --coverage-user
COV_JOBS   ?= 2
COV_REPORT := $(COV_OUT)/report.txt
COV_DIR    := dv/cov

# unit bench runs: codec builds, and the crossbar and RMW runs of their benches
COV_CODEC_BUILDS ?= $(CODEC_VL_BUILDS)
COV_XB_RUNS      ?= $(XB_RUNS)
COV_RMW_RUNS     ?= $(RMW_RUNS)

# top-level runs, one coverage file per test: what Verilator runs of the test list, the sweep-build
# runs whose bins no other build has (the error weight t + 1 = 4 at t = 3, banks 16 to 31 at 32
# banks), and the long runs named here from their own list
COV_TOP_LONG  ?= hard_count_saturate repair_dropped_saturate
COV_TOP_SWEEP ?= inj_stored_sweep_t3 inj_return_sweep_t3 cov_decode_b32
COV_TOP_TESTS ?= $(TB_VL_TESTS) $(COV_TOP_SWEEP)

# Order of the parallel runs: the long runs, the unit runs of the default builds, one test of the
# full build so that its compile overlaps the small build's tests, then the top-level tests build
# by build (small, full, the sweep builds), then the other unit runs. Make takes up a run whose
# build was still compiling when it came to it only after the rest of the list.
COV_BUILD_ORDER := small full w128 t3 b4 b32 p1
cov_is_default   = $(foreach r,$(1),$(if $(findstring .default.,$(r)),$(r)))
cov_by_build     = $(filter $(1),$(shell sed -e 's/\#.*//' $(TB_LIST) | awk 'NF {print $$2, $$1}' | \
                     awk 'BEGIN {n = split("$(COV_BUILD_ORDER)", o); for (i = 1; i <= n; i++) r[o[i]] = i} \
                     {print (($$1 in r) ? r[$$1] : 99), NR, $$2}' | sort -n -k1,1 -k2,2 | awk '{print $$3}'))
cov_full_first   = $(firstword $(foreach t,$(1),$(if $(filter full,$(call tb_build,$(t))),$(t))))
COV_TOP_ORDER    = $(call cov_full_first,$(COV_TOP_TESTS)) \
                   $(filter-out $(call cov_full_first,$(COV_TOP_TESTS)),$(call cov_by_build,$(COV_TOP_TESTS))) \
                   $(filter-out $(call cov_by_build,$(COV_TOP_TESTS)),$(COV_TOP_TESTS))
COV_LEAF = $(addprefix cov-long-,$(COV_TOP_LONG)) \
           $(addprefix cov-codec-,$(filter default,$(COV_CODEC_BUILDS))) \
           $(addprefix cov-xbar-,$(call cov_is_default,$(COV_XB_RUNS))) \
           $(addprefix cov-rmw-,$(call cov_is_default,$(COV_RMW_RUNS))) \
           $(addprefix cov-top-,$(COV_TOP_ORDER)) \
           $(addprefix cov-codec-,$(filter-out default,$(COV_CODEC_BUILDS))) \
           $(addprefix cov-xbar-,$(filter-out $(call cov_is_default,$(COV_XB_RUNS)),$(COV_XB_RUNS))) \
           $(addprefix cov-rmw-,$(filter-out $(call cov_is_default,$(COV_RMW_RUNS)),$(COV_RMW_RUNS)))

.SECONDEXPANSION:
.PHONY: coverage coverage-ci cov-runs cov-report

# every run goes ahead when one fails, then the merge and the check decide
coverage:
	@rm -rf $(COV_DAT)
	@mkdir -p $(COV_DAT)
	@fail=0; \
	$(MAKE) --no-print-directory -k -j$(COV_JOBS) VL_COVERAGE=1 cov-runs || fail=1; \
	$(MAKE) --no-print-directory cov-report || fail=1; \
	test $$fail -eq 0

.PRECIOUS: $(COV_OUT)/codec-%/Vtb $(COV_OUT)/xbar-%/Vtb $(COV_OUT)/rmw-%/Vtb $(BUILD)/tb/vlcov-%/Vtb

cov-runs: $$(COV_LEAF)

# The CI subset: short top-level tests of the small build, chosen so that the line, branch and
# unit targets hold with a margin, with every corner-case test but hard_count_saturate. The repair
# tests hit every bin of the repair and spare-lookup covergroups that a test hits, but an
# automatic repair with a clean copy read (repair_case15_lanes and repair_random in the full run).
# The saturation of REPAIR_DROPPED takes about 45,000 cycles (3 minutes in Verilator), so it runs
# here from the long list. One testbench build serves them all, and none needs the galois vectors.
# The unit benches run in make test.
COV_CI_TOP ?= exclusive apb_regs_small cfg_mismatch illegal decerr narrow random reset_traffic \
              scrub_wb_race rmw_corrected inj_on_error qch_wb_pending wrap_top inj_back_to_back \
              write_event_same_cycle exit_scrub qch_fill_request qch_withdraw inj_dev_lock \
              inj_dev_return inj_dev_draw hard_fault_repeat irq_spacing errlog_hard_overflow \
              repair_cmd_kinds repair_spares_exhaust repair_regs repair_retained repair_case14_two_faults \
              repair_pending_full repair_dropped_count cov_repair_auto cov_hard_two_lanes
COV_CI_LONG ?= repair_dropped_saturate
# every build elaborates the flop branch of the SRAM wrapper for the spare rows
COV_CI_NOT_BUILT :=
COV_CORNER_TESTS := $(shell sed -e 's/\#.*//' $(COV_DIR)/corners.list | awk 'NF == 2 {print $$2}')

coverage-ci:
	@$(MAKE) --no-print-directory coverage COV_CODEC_BUILDS= COV_XB_RUNS= COV_RMW_RUNS= \
	  COV_TOP_TESTS="$(COV_CI_TOP)" COV_TOP_LONG="$(COV_CI_LONG)" \
	  COV_REPORT_ARGS="--not-run '$(filter-out $(COV_CI_TOP) $(COV_CI_LONG),$(COV_CORNER_TESTS))' --bins-listed-only \
	    --not-built '$(COV_CI_NOT_BUILT)'"

cov-report:
	@ls $(COV_DAT)/*.dat > /dev/null 2>&1 || { echo "cov-report: no coverage files in $(COV_DAT)"; exit 1; }
	verilator_coverage --write $(COV_OUT)/merged.dat $(COV_DAT)/*.dat
	python3 $(COV_DIR)/cov_report.py --merged $(COV_OUT)/merged.dat --root . \
	  --filelist $(RTL)/sk_ecc.f --exclusions $(COV_DIR)/exclusions.tsv \
	  --answers $(COV_DIR)/unhit_bins.tsv --corners $(COV_DIR)/corners.list \
	  --unreached $(COV_DIR)/unreached.tsv \
	  --test-dir $(COV_DAT) --report $(COV_REPORT) $(COV_REPORT_ARGS)

# codec bench
$(COV_OUT)/codec-%/Vtb: $$(CODEC_RTL) $$(CODEC_TB)
	@mkdir -p $(@D)
	verilator --binary --timing --assert $(COV_FLAGS) -j $(JOBS) --top-module tb_codec -Wno-fatal \
	  -Wno-lint -Wno-style -Wno-TIMESCALEMOD --x-initial unique --x-assign unique \
	  $(call codec_params,$*) $(CODEC_SRC) -f dv/codec/codec.f --Mdir $(@D) -o Vtb \
	  > $(@D)/build.log 2>&1 || { tail -n 20 $(@D)/build.log; exit 1; }

cov-codec-%: $(COV_OUT)/codec-%/Vtb $$(call codec_vec,$$*)/directed.hex
	@mkdir -p $(COV_DAT)
	@LOG_DIR=$(abspath $(COV_OUT))/log dv/run_test.sh cov-codec-$* -- \
	  $< +vectors=$(call codec_vec,$*) +verilator+seed+$(SEED) +verilator+rand+reset+2 \
	  +verilator+coverage+file+$(COV_DAT)/codec-$*.dat

# crossbar bench
$(COV_OUT)/xbar-%/Vtb: $$(XB_SRC)
	@mkdir -p $(@D)
	verilator $(XB_VL_FLAGS) $(COV_FLAGS) -Mdir $(@D) -o Vtb $(XB_ARGS_$*) $(XB_FILES) \
	  > $(@D)/build.log 2>&1 || { tail -n 40 $(@D)/build.log; exit 1; }

cov-xbar-%: $(COV_OUT)/xbar-$$(call xb_build,$$*)/Vtb
	@mkdir -p $(COV_DAT)
	@LOG_DIR=$(abspath $(COV_OUT))/log dv/run_test.sh cov-xbar-$* -- \
	  $< +TEST=$(call xb_test,$*) +SEED=$(call xb_seed,$*) +verilator+seed+$(call xb_seed,$*) \
	  +verilator+rand+reset+2 +verilator+coverage+file+$(COV_DAT)/xbar-$*.dat

# rmw bench
$(COV_OUT)/rmw-%/Vtb: $$(RMW_SRC)
	@mkdir -p $(@D)
	verilator $(RMW_VL_FLAGS) $(COV_FLAGS) -Mdir $(@D) -o Vtb $(RMW_ARGS_$*) $(RMW_FILES) \
	  > $(@D)/build.log 2>&1 || { tail -n 40 $(@D)/build.log; exit 1; }

cov-rmw-%: $(COV_OUT)/rmw-$$(call rmw_build,$$*)/Vtb
	@mkdir -p $(COV_DAT)
	@LOG_DIR=$(abspath $(COV_OUT))/log dv/run_test.sh cov-rmw-$* -- \
	  $< +TEST=$(call rmw_test,$*) +SEED=$(call rmw_seed,$*) +verilator+seed+$(call rmw_seed,$*) \
	  +verilator+rand+reset+2 +verilator+coverage+file+$(COV_DAT)/rmw-$*.dat

# top-level tests through the testbench's own Verilator runs, built with VL_COVERAGE=1; the
# build is a prerequisite here, so that parallel runs of one build wait for a single compile
cov-top-%: $$(TB_VL_DIR)-$$(call tb_build,$$*)-$$(call tb_group,$$*)/Vtb
	@mkdir -p $(COV_DAT)
	@rm -f $(TB_OUT)/coverage/top-$*.dat
	@$(MAKE) --no-print-directory test-top-verilator-$*; rc=$$?; \
	if [ -f $(TB_OUT)/coverage/top-$*.dat ]; then cp $(TB_OUT)/coverage/top-$*.dat $(COV_DAT)/$*.dat; \
	else echo "cov-top-$*: no coverage file"; rc=1; fi; \
	exit $$rc

# long runs from their own list, each a leaf of the parallel runs; the build is a prerequisite
# here too, so that a long run never starts a second compile of a build
COV_LONG_LIST  := dv/tb/tests_long.list
COV_LONG_LIMIT ?= 7200
cov_long_build  = $(word 2,$(shell awk '$$1 == "$(1)" {print; exit}' $(COV_LONG_LIST)))

cov-long-%: $$(TB_VL_DIR)-$$(call cov_long_build,$$*)-$$(call tb_group,$$*)/Vtb
	@mkdir -p $(COV_DAT)
	@rm -f $(TB_OUT)/coverage/top-$*.dat
	@TEST_TIME_LIMIT=$(COV_LONG_LIMIT) $(MAKE) --no-print-directory test-top-verilator-$* \
	  TB_LIST=$(COV_LONG_LIST); rc=$$?; \
	if [ -f $(TB_OUT)/coverage/top-$*.dat ]; then cp $(TB_OUT)/coverage/top-$*.dat $(COV_DAT)/$*.dat; \
	else echo "cov-long-$*: no coverage file"; rc=1; fi; \
	exit $$rc
