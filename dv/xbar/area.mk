# crossbar unit bench: make test-xbar (both simulators), test-xbar-sim, test-xbar-verilator,
# and single runs test-xbar-sim-RUN, test-xbar-verilator-RUN with RUN = TEST.BUILD.SEED

XB_OUT   := $(BUILD)/xbar
XB_FILES  = +incdir+$(RTL)/include \
            $(addprefix $(RTL)/,sk_lowest.v sk_oldest.v sk_xbar_win.v sk_xbar_wrr.v sk_xbar.v) -f dv/xbar/tb.f
XB_SRC   := $(wildcard dv/xbar/*.sv dv/xbar/*.svh dv/xbar/tb.f) dv/checkers/sk_xbar_chk.sv \
            dv/checkers/sk_xbar_win_chk.sv $(wildcard $(RTL)/sk_xbar*.v \
            $(RTL)/sk_lowest.v $(RTL)/sk_oldest.v $(RTL)/include/*.vh)

# bench builds: rows are shrunk so that words collide
XB_ARGS_default := -GBANKS=16 -GROWS=256 -GPORTS=4
XB_ARGS_b4      := -GBANKS=4 -GROWS=256 -GPORTS=4
XB_ARGS_b32     := -GBANKS=32 -GROWS=128 -GPORTS=4
XB_ARGS_p1      := -GBANKS=16 -GROWS=256 -GPORTS=1
XB_ARGS_w128    := -GBANKS=16 -GROWS=256 -GPORTS=4 -GDATA_W=128
XB_ARGS_t3      := -GBANKS=16 -GROWS=256 -GPORTS=4 -GECC_T=3

XB_RUNS := random.default.1 random.default.2 reset.default.3 dead.default.1 share.default.1 \
           wrr.default.1 stop.default.1 hash.default.1 random.b4.4 random.b32.5 random.p1.6 \
           reset.w128.7 random.t3.8 dead.b4.2 dead.p1.3 share.p1.2 wrr.p1.2

xb_test  = $(word 1,$(subst ., ,$(1)))
xb_build = $(word 2,$(subst ., ,$(1)))
xb_seed  = $(word 3,$(subst ., ,$(1)))

XB_VL_FLAGS := --binary --timing --assert -j $(JOBS) --top-module tb_xbar -Wno-fatal -Wno-lint \
               -Wno-style --x-initial unique --x-assign unique

.SECONDEXPANSION:
.PHONY: test-xbar test-xbar-sim test-xbar-verilator
TEST_TARGETS += test-xbar

test-xbar: test-xbar-sim test-xbar-verilator

# leaf runs of the aggregate targets and of the whole suite
XB_SIM_LEAF := $(addprefix test-xbar-sim-,$(XB_RUNS))
XB_VL_LEAF  := $(addprefix test-xbar-verilator-,$(XB_RUNS))
LEAF_TESTS  += $(XB_SIM_LEAF) $(XB_VL_LEAF)

test-xbar-sim:
	@$(call run_leaves,$(XB_SIM_LEAF))

test-xbar-verilator:
	@$(call run_leaves,$(XB_VL_LEAF))

test-xbar-sim-%: SIM_RAND_MODULE = sk_xbar_win
test-xbar-sim-%:
	@mkdir -p $(XB_OUT)/sim
	@LOG_DIR=$(abspath $(XB_OUT))/sim dv/run_test.sh xbar-$* -- \
	  $(SIM) $(XB_FILES) --top tb_xbar $(XB_ARGS_$(call xb_build,$*)) \
	  $(SIM_RAND) --seed $(call xb_seed,$*) +TEST=$(call xb_test,$*) +SEED=$(call xb_seed,$*)

test-xbar-sim-%: SEED = $(call xb_seed,$*)

test-xbar-verilator-%: $(XB_OUT)/vl-$$(call xb_build,$$*)/Vtb
	@LOG_DIR=$(abspath $(XB_OUT))/verilator dv/run_test.sh xbar-vl-$* -- \
	  $< +TEST=$(call xb_test,$*) +SEED=$(call xb_seed,$*) +verilator+seed+$(call xb_seed,$*) \
	  +verilator+rand+reset+2

$(XB_OUT)/vl-%/Vtb: $(XB_SRC)
	@mkdir -p $(XB_OUT)/vl-$*
	verilator $(XB_VL_FLAGS) -Mdir $(XB_OUT)/vl-$* -o Vtb $(XB_ARGS_$*) $(XB_FILES) \
	  > $(XB_OUT)/vl-$*/build.log 2>&1 || { tail -n 40 $(XB_OUT)/vl-$*/build.log; exit 1; }
