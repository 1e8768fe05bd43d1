# top-level testbench: make test-top, test-top-sim, test-top-verilator,
# test-top-sim-NAME, test-top-verilator-NAME (NAME from dv/tb/tests.list)

TB_LIST    := dv/tb/tests.list
TB_OUT     := $(BUILD)/tb
TB_SRC     := $(wildcard dv/tb/*.sv dv/tb/*.svh dv/bfm/*.sv dv/model/*.sv dv/model/*.svh dv/tests/*.svh)
TB_TABLES  := $(if $(wildcard $(RTL)/include/sk_bch_tables.vh),+define+SK_HAVE_TABLES)
TB_CHK     := $(wildcard dv/checkers/*.sv)
TB_RTL     ?= -F $(RTL)/build/default.f -F $(MODELS) $(TB_CHK)
TB_DEFS    ?=
TB_FILES    = $(TB_RTL) -f dv/tb/tb.f $(TB_TABLES) $(TB_DEFS)
TB_TESTS   := $(shell sed -e 's/\#.*//' $(TB_LIST) | awk 'NF {print $$1}')
TB_BUILDS  := $(shell sed -e 's/\#.*//' $(TB_LIST) | awk 'NF {print $$2}' | sort -u)

# each build is a separate Verilator compile of several minutes; a run may narrow the set
TB_VL_BUILDS ?= $(TB_BUILDS)
TB_VL_TESTS   = $(shell sed -e 's/\#.*//' $(TB_LIST) | awk 'NF && index(" $(TB_VL_BUILDS) ", " " $$2 " ") {print $$1}')

# builds of the testbench, ROWS shrunk where the full cube makes a test slow
TB_ARGS_full  :=
TB_ARGS_small := -GROWS=256
TB_ARGS_w128  := -GDATA_W=128 -GROWS=512
TB_ARGS_t3    := -GECC_T=3 -GROWS=256
TB_ARGS_b4    := -GBANKS=4 -GROWS=1024
TB_ARGS_b32   := -GBANKS=32 -GROWS=128
TB_ARGS_p1    := -GPORTS=1 -GROWS=256

tb_field = $(word $(2),$(shell awk '$$1 == "$(1)" {print; exit}' $(TB_LIST)))
tb_build = $(call tb_field,$(1),2)
tb_seed  = $(call tb_field,$(1),3)
tb_plus  = $(wordlist 4,99,$(shell awk '$$1 == "$(1)" {print; exit}' $(TB_LIST)))

TB_VL_FLAGS := --binary --timing --assert -j $(JOBS) --top-module tb -Wno-fatal -Wno-lint \
               -Wno-style -Wno-TIMESCALEMOD --x-initial unique --x-assign unique \
               --unroll-count 4 --unroll-stmts 64
TB_VL_RUN   := +verilator+rand+reset+2 +verilator+error+limit+1000

.PHONY: test-top test-top-sim test-top-verilator
TEST_TARGETS += test-top

test-top: test-top-sim test-top-verilator

# leaf runs of the aggregate targets and of the whole suite
TB_SIM_LEAF  = $(addprefix test-top-sim-,$(TB_TESTS))
TB_VL_LEAF   = $(addprefix test-top-verilator-,$(TB_VL_TESTS))
LEAF_TESTS  += $(TB_SIM_LEAF) $(TB_VL_LEAF)

test-top-sim:
	@$(call run_leaves,$(TB_SIM_LEAF))

test-top-verilator:
	@$(call run_leaves,$(TB_VL_LEAF))

test-top-sim-%:
	@mkdir -p $(TB_OUT)/sim
	@LOG_DIR=$(abspath $(TB_OUT))/sim dv/run_test.sh top-$* -- \
	  $(SIM) $(TB_FILES) --top tb $(TB_ARGS_$(call tb_build,$*)) \
	  $(SIM_RAND) --seed $(SEED) +TEST=$* +SEED=$(SEED) $(call tb_plus,$*)

test-top-sim-%: SEED = $(call tb_seed,$*)

.SECONDEXPANSION:
test-top-verilator-%: $(TB_OUT)/vl-$$(call tb_build,$$*)/Vtb
	@LOG_DIR=$(abspath $(TB_OUT))/verilator dv/run_test.sh top-vl-$* -- \
	  $< +TEST=$* +SEED=$(call tb_seed,$*) +verilator+seed+$(call tb_seed,$*) $(TB_VL_RUN) \
	  $(call tb_plus,$*)

# the galois vector files come from the codec's make target
test-top-sim-vectors test-top-verilator-vectors: vectors
test-top-sim-inj_model_decode test-top-verilator-inj_model_decode: vectors

$(TB_OUT)/vl-%/Vtb: $(TB_SRC) $(TB_CHK) $(wildcard $(RTL)/*.v $(RTL)/include/*.vh $(RTL)/build/*.f) $$(wildcard dv/models/*)
	@mkdir -p $(TB_OUT)/vl-$*
	verilator $(TB_VL_FLAGS) -Mdir $(TB_OUT)/vl-$* -o Vtb $(TB_ARGS_$*) $(TB_FILES) \
	  > $(TB_OUT)/vl-$*/build.log 2>&1 || { tail -n 40 $(TB_OUT)/vl-$*/build.log; exit 1; }

# the cube throughput run over a whole patrol pass at full size (about 1.05 M cycles) is too
# slow for the simulator of record, so it runs in Verilator, outside per-landing CI, from its
# own list
.PHONY: test-cube-long
test-cube-long:
	@$(MAKE) --no-print-directory test-top-verilator-throughput_cube TB_LIST=dv/tb/tests_long.list

# top-level tests on the synthesized netlist of the reduced build (make synth-pnr4), outside CI.
# The flops start unknown, but reset_state, which also runs from a random two-state start.
NL_NETLIST ?= $(BUILD)/synth/pnr4/sk_ecc_top.v
NL_CELLS   := $(sort $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*_RVT_*.v)) \
              $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
NL_MACROS  := dv/models/fakeram7_256x256.sv dv/models/fakeram7_256x32.sv \
              dv/models/fakeregfile_64x64.v
NL_FILES    = $(NL_NETLIST) $(addprefix -v ,$(NL_CELLS)) $(NL_MACROS) -f dv/tb/tb.f $(TB_TABLES) \
              +define+SK_NETLIST +define+SK_NO_BACKDOOR
NL_ARGS    := -GBANKS=4 -GROWS=256
NL_LEAF    := test-netlist-smoke test-netlist-random test-netlist-cfg_flip_netlist \
              test-netlist-reset_state_x test-netlist-reset_state

# name, seed and plusargs of each run, and the start state of its flops
NL_RUN_smoke            := smoke 1
NL_RUN_random           := random 1 +N=300
NL_RUN_cfg_flip_netlist := cfg_flip_netlist 42
NL_RUN_reset_state_x    := reset_state 73
NL_RUN_reset_state      := reset_state 73
NL_START_reset_state    = $(SIM_RAND)

.PHONY: test-netlist
test-netlist:
	@test -f $(NL_NETLIST) || { echo "no netlist $(NL_NETLIST), run make synth-pnr4"; exit 1; }
	@$(call run_leaves,$(NL_LEAF))

test-netlist-%: SEED = $(word 2,$(NL_RUN_$*))
test-netlist-%:
	@test -n "$(NL_RUN_$*)" || { echo "no netlist run $*"; exit 1; }
	@mkdir -p $(TB_OUT)/netlist
	@LOG_DIR=$(abspath $(TB_OUT))/netlist dv/run_test.sh netlist-$* -- \
	  $(SIM) $(NL_FILES) --top tb $(NL_ARGS) $(SIM_NETLIST_FLAGS) $(NL_START_$*) --seed $(SEED) \
	  +TEST=$(word 1,$(NL_RUN_$*)) +SEED=$(SEED) $(wordlist 3,9,$(NL_RUN_$*))
