# rmw engine unit bench: make test-rmw (both simulators), test-rmw-sim, test-rmw-verilator,
# and single runs test-rmw-sim-RUN, test-rmw-verilator-RUN with RUN = TEST.BUILD.SEED

RMW_OUT   := $(BUILD)/rmw
RMW_RTL    = +incdir+$(RTL)/include $(addprefix $(RTL)/,sk_bch_syn.v sk_bch_loc.v sk_bch_chien.v \
             sk_bch_satsum.v sk_bch_enc.v sk_bch_dec.v sk_rf_1r1w.v sk_lowest.v sk_oldest.v \
             sk_rmw.v)
RMW_FILES  = $(RMW_RTL) -f dv/rmw/tb.f
RMW_SRC   := $(wildcard dv/rmw/*.sv dv/rmw/*.svh dv/rmw/tb.f dv/model/sk_gf.svh) \
             dv/checkers/sk_rmw_chk.sv $(wildcard $(RTL)/sk_rmw*.v $(RTL)/sk_bch*.v \
             $(RTL)/sk_rf_1r1w.v $(RTL)/sk_lowest.v $(RTL)/sk_oldest.v \
             $(RTL)/include/*.vh)

# bench builds: few rows, so that the word set is small and words collide
RMW_ARGS_default := -GBANKS=16 -GROWS=64 -GPORTS=4
RMW_ARGS_b4      := -GBANKS=4 -GROWS=256 -GPORTS=4
RMW_ARGS_p1      := -GBANKS=16 -GROWS=64 -GPORTS=1
RMW_ARGS_w128    := -GBANKS=16 -GROWS=64 -GPORTS=4 -GDATA_W=128
RMW_ARGS_t3      := -GBANKS=16 -GROWS=64 -GPORTS=4 -GECC_T=3

RMW_RUNS := random.default.1 random.default.2 full.default.3 bar.default.4 parity.default.5 \
            slow.default.6 reset.default.16 random.b4.7 bar.b4.8 full.b4.9 reset.b4.17 \
            random.p1.10 bar.p1.11 random.w128.12 parity.w128.13 random.t3.14 full.t3.15 \
            repair.default.20 repload.default.21 repair.b4.22 repload.b4.23 repair.p1.24 \
            repair.w128.25 repair.t3.26 fault.default.27 fault.b4.28 fault.p1.29 fault.t3.30

# each Verilator build compiles the full decoder for a few minutes; a run may narrow the set
RMW_VL_BUILDS ?= default b4 p1 w128 t3
RMW_VL_RUNS    = $(foreach r,$(RMW_RUNS),$(if $(filter $(call rmw_build,$(r)),$(RMW_VL_BUILDS)),$(r)))

rmw_test  = $(word 1,$(subst ., ,$(1)))
rmw_build = $(word 2,$(subst ., ,$(1)))
rmw_seed  = $(word 3,$(subst ., ,$(1)))

RMW_VL_FLAGS := --binary --timing --assert -j $(JOBS) --top-module tb_rmw -Wno-fatal -Wno-lint \
                -Wno-style --x-initial unique --x-assign unique

.SECONDEXPANSION:
.PHONY: test-rmw test-rmw-sim test-rmw-verilator
TEST_TARGETS += test-rmw

test-rmw: test-rmw-sim test-rmw-verilator

# leaf runs of the aggregate targets and of the whole suite
RMW_SIM_LEAF  = $(addprefix test-rmw-sim-,$(RMW_RUNS))
RMW_VL_LEAF   = $(addprefix test-rmw-verilator-,$(RMW_VL_RUNS))
LEAF_TESTS   += $(RMW_SIM_LEAF) $(RMW_VL_LEAF)

test-rmw-sim:
	@$(call run_leaves,$(RMW_SIM_LEAF))

test-rmw-verilator:
	@$(call run_leaves,$(RMW_VL_LEAF))

test-rmw-sim-%: SIM_RAND_MODULE = sk_rmw
test-rmw-sim-%: SEED = $(call rmw_seed,$*)
test-rmw-sim-%:
	@mkdir -p $(RMW_OUT)/sim
	@LOG_DIR=$(abspath $(RMW_OUT))/sim dv/run_test.sh rmw-$* -- \
	  $(SIM) $(RMW_FILES) --top tb_rmw $(RMW_ARGS_$(call rmw_build,$*)) \
	  $(SIM_RAND) --seed $(call rmw_seed,$*) +TEST=$(call rmw_test,$*) +SEED=$(call rmw_seed,$*)

test-rmw-verilator-%: $(RMW_OUT)/vl-$$(call rmw_build,$$*)/Vtb
	@LOG_DIR=$(abspath $(RMW_OUT))/verilator dv/run_test.sh rmw-vl-$* -- \
	  $< +TEST=$(call rmw_test,$*) +SEED=$(call rmw_seed,$*) +verilator+seed+$(call rmw_seed,$*) \
	  +verilator+rand+reset+2

$(RMW_OUT)/vl-%/Vtb: $(RMW_SRC)
	@mkdir -p $(RMW_OUT)/vl-$*
	verilator $(RMW_VL_FLAGS) -Mdir $(RMW_OUT)/vl-$* -o Vtb $(RMW_ARGS_$*) $(RMW_FILES) \
	  > $(RMW_OUT)/vl-$*/build.log 2>&1 || { tail -n 40 $(RMW_OUT)/vl-$*/build.log; exit 1; }
