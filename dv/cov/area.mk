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

# Runs go by build. Each Verilator build is a stage, and its runs start in a sub-make of their
# own once it is built, so one build's runs go ahead while the next build compiles. Testbench
# builds compile COV_BUILDS at a time in COV_BUILD_ORDER, because one compile can take several GB,
# and the unit bench builds compile one at a time beside them, the default builds first. A stage
# runs its long runs first, then its top-level tests in list order.
# One make over every run cannot keep this order. It looks at each target once per pass over its
# prerequisites and waits for a job slot at every job that it starts, so it had started every
# build before it came back to the runs of the first one.
COV_BUILDS      ?= 1
COV_BUILD_ORDER := small full w128 t3 b4 b32 p1

# runs keyed by stage (tb-BUILD-GROUP, codec-BUILD, xbar-BUILD, rmw-BUILD), worked out once
cov_tb_key  = tb-$(1)-$(call tb_group,$(2))
COV_KEYED   = $(if $(COV_KEYED_),,$(eval COV_KEYED_ := \
                $(foreach t,$(COV_TOP_LONG),$(call cov_tb_key,$(call cov_long_build,$(t)),$(t)):cov-long-$(t)) \
                $(foreach t,$(COV_TOP_TESTS),$(call cov_tb_key,$(call tb_build,$(t)),$(t)):cov-top-$(t)) \
                $(foreach b,$(COV_CODEC_BUILDS),codec-$(b):cov-codec-$(b)) \
                $(foreach r,$(COV_XB_RUNS),xbar-$(call xb_build,$(r)):cov-xbar-$(r)) \
                $(foreach r,$(COV_RMW_RUNS),rmw-$(call rmw_build,$(r)):cov-rmw-$(r))))$(COV_KEYED_)
cov_keys       = $(sort $(foreach k,$(COV_KEYED),$(firstword $(subst :, ,$(k)))))
cov_tb_all     = $(filter tb-%,$(cov_keys))
COV_TB_KEYS    = $(foreach b,$(COV_BUILD_ORDER),$(filter tb-$(b)-%,$(cov_tb_all))) \
                 $(filter-out $(foreach b,$(COV_BUILD_ORDER),tb-$(b)-%),$(cov_tb_all))
cov_unit_all   = $(filter codec-% xbar-% rmw-%,$(cov_keys))
COV_UNIT_KEYS  = $(foreach u,codec xbar rmw,$(filter $(u)-default,$(cov_unit_all))) \
                 $(foreach u,codec xbar rmw,$(filter-out %-default,$(filter $(u)-%,$(cov_unit_all))))
COV_STAGES     = $(COV_TB_KEYS) $(COV_UNIT_KEYS)
cov_stage_runs = $(patsubst $(1):%,%,$(filter $(1):%,$(COV_KEYED)))
cov_vtb        = $(if $(filter tb-%,$(1)),$(TB_VL_DIR)-$(patsubst tb-%,%,$(1))/Vtb,$(COV_OUT)/$(1)/Vtb)
cov_back       = $(shell echo $(2) | tr ' ' '\n' | awk -v k=$(3) '{a[NR] = $$0} $$0 == "$(1)" {if (NR > k) print a[NR - k]; exit}')
cov_prev       = $(if $(filter tb-%,$(1)),$(call cov_back,$(1),$(COV_TB_KEYS),$(COV_BUILDS)),$(call cov_back,$(1),$(COV_UNIT_KEYS),1))
cov_dry_run    = $(findstring n,$(firstword -$(MAKEFLAGS)))

.SECONDEXPANSION:
.PHONY: coverage coverage-ci cov-runs cov-report cov-vectors

# every run goes ahead when one fails, then the merge and the check decide
coverage:
	@rm -rf $(COV_DAT)
	@mkdir -p $(COV_DAT)
	@fail=0; \
	$(MAKE) --no-print-directory -k -j$(COV_JOBS) VL_COVERAGE=1 cov-runs || fail=1; \
	$(MAKE) --no-print-directory cov-report || fail=1; \
	test $$fail -eq 0

.PRECIOUS: $(COV_OUT)/codec-%/Vtb $(COV_OUT)/xbar-%/Vtb $(COV_OUT)/rmw-%/Vtb $(BUILD)/tb/vlcov-%/Vtb

cov-runs: $$(addprefix cov-stage-,$$(COV_STAGES))

# A build's failure is ignored here so that the builds after it still compile, and its stage
# fails instead, naming the runs that did not run.
cov-build-%: | $$(addprefix cov-build-,$$(call cov_prev,$$*))
	-@$(MAKE) --no-print-directory $(call cov_vtb,$*)

cov-stage-%: cov-build-% $$(COV_NEEDS_VECTORS)
	$(if $(cov_dry_run),,@$(MAKE) --no-print-directory -q $(call cov_vtb,$*) || \
	  { echo "cov-stage-$*: no build; not run: $(call cov_stage_runs,$*)"; exit 1; })
	@echo "cov-stage-$*: $(words $(call cov_stage_runs,$*)) runs from $$(date +%T)"
	@$(MAKE) --no-print-directory $(call cov_stage_runs,$*)

# written once before the runs, because the codec runs and two top-level tests read them; a
# failure shows again in those runs. A run set without them, such as the CI subset, leaves them
# to the test runs, so that two makes never write the same files.
COV_VECTOR_TESTS  := vectors inj_model_decode
COV_NEEDS_VECTORS  = $(if $(strip $(COV_CODEC_BUILDS) $(filter $(COV_VECTOR_TESTS),$(COV_TOP_TESTS))),cov-vectors)

cov-vectors:
	-@$(MAKE) --no-print-directory vectors

# The CI subset: short top-level tests of the small build, chosen so that the line, branch and
# unit targets hold with a margin, with every corner-case test but hard_count_saturate. The repair
# tests hit every bin of the repair and spare-lookup covergroups that a top-level test hits.
# The saturation of REPAIR_DROPPED takes about 45,000 cycles (3 minutes in Verilator), so it runs
# here from the long list. One testbench build serves them all, and none needs the galois vectors.
# The unit benches run in make test.
COV_CI_TOP ?= exclusive apb_regs_small cfg_mismatch illegal decerr narrow random reset_traffic \
              scrub_wb_race rmw_corrected inj_on_error qch_wb_pending wrap_top inj_back_to_back \
              write_event_same_cycle exit_scrub qch_fill_request qch_withdraw inj_dev_lock \
              inj_dev_return inj_dev_draw hard_fault_repeat irq_spacing errlog_hard_overflow \
              repair_cmd_kinds repair_spares_exhaust repair_regs repair_retained repair_case14_two_faults \
              repair_pending_full repair_dropped_count cov_repair_auto cov_hard_two_lanes \
              repair_pick_lanes repair_pick_served patrol_regs repair_pick_spare_merge \
              repair_pick_bound dec_sources dec_permanent dec_selftest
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
	elif [ -z "$(cov_dry_run)" ]; then echo "cov-top-$*: no coverage file"; rc=1; fi; \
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
	elif [ -z "$(cov_dry_run)" ]; then echo "cov-long-$*: no coverage file"; rc=1; fi; \
	exit $$rc
