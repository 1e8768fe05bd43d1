# top-level testbench: make test-top, test-top-sim, test-top-verilator,
# test-top-sim-NAME, test-top-verilator-NAME (NAME from dv/tb/tests.list)

TB_LIST    := dv/tb/tests.list
TB_OUT     := $(BUILD)/tb
TB_SRC     := $(wildcard dv/tb/*.sv dv/tb/*.svh dv/bfm/*.sv dv/model/*.sv dv/model/*.svh dv/tests/*.svh)
TB_TABLES  := $(if $(wildcard $(RTL)/include/sk_bch_tables.vh),+define+SK_HAVE_TABLES)
TB_CHK     := $(wildcard dv/checkers/*.sv)
# the model's bank-access monitor is bound into the RTL, so netlist runs leave it out
TB_MON     := dv/model/sk_model_mon.sv
TB_RTL     ?= -F $(RTL)/build/default.f -F $(MODELS) $(TB_CHK) $(TB_MON)
TB_DEFS    ?=
TB_FILES    = $(TB_RTL) -f dv/tb/tb.f $(TB_TABLES) $(TB_DEFS)
TB_TESTS   := $(shell sed -e 's/\#.*//' $(TB_LIST) | awk 'NF {print $$1}')
TB_BUILDS  := $(shell sed -e 's/\#.*//' $(TB_LIST) | awk 'NF {print $$2}' | sort -u)

# Verilator runs every test of the builds in TB_VL_WHOLE and the random, repair random, patrol
# repair, decoder random and chirp random tests of each other build
TB_VL_BUILDS ?= $(TB_BUILDS)
TB_VL_WHOLE  ?= full small
TB_VL_TESTS   = $(shell sed -e 's/\#.*//' $(TB_LIST) | awk 'NF && index(" $(TB_VL_BUILDS) ", " " $$2 " ") && \
                  (index(" $(TB_VL_WHOLE) ", " " $$2 " ") || $$1 == "random_" $$2 || \
                   $$1 == "repair_random_" $$2 || $$1 == "repair_patrol_" $$2 || \
                   $$1 == "random_dec_" $$2 || $$1 == "random_chirp_" $$2) {print $$1}')

# Test groups. A test file dv/tests/sk_tests_NAME.svh holds its tests in the class sk_tests_NAME
# (which extends sk_tb_steps) and maps test names to them in its task t_dispatch_NAME. A Verilator
# build (folder vl-BUILD-GROUP) compiles the files of one group, whose includes and dispatch make
# writes into sk_tb_group.svh there. A line of dv/tb/groups.list names a group and its files by
# NAME, and a file not named there is in the group "all". A test is in the group of the file whose
# dispatch names it, its name without the build suffix, or "random" for random_*. A test file uses
# the steps of sk_tb_tasks.svh and the model, never another test file. The simulator of record
# compiles every file.
TB_GROUP_LIST := dv/tb/groups.list
TB_TEST_FILES := $(patsubst dv/tests/sk_tests_%.svh,%,$(wildcard dv/tests/sk_tests_*.svh))
TB_GROUPED    := $(shell sed -e 's/\#.*//' $(TB_GROUP_LIST) | awk 'NF > 1 {for (i = 2; i <= NF; i++) print $$i}')
tb_group_files = $(if $(filter all,$(1)),$(filter-out $(TB_GROUPED),$(TB_TEST_FILES)),$(shell \
                   sed -e 's/\#.*//' $(TB_GROUP_LIST) | awk '$$1 == "$(1)" {for (i = 2; i <= NF; i++) print $$i}'))
tb_file_group  = $(if $(1),$(or $(shell sed -e 's/\#.*//' $(TB_GROUP_LIST) | \
                   awk '{for (i = 2; i <= NF; i++) if ($$i == "$(1)") {print $$1; exit}}'),all))
tb_base        = $(patsubst %_p1,%,$(patsubst %_b32,%,$(patsubst %_b4,%,$(patsubst %_w128,%,$(patsubst %_t3,%,$(1))))))
tb_test_file   = $(patsubst dv/tests/sk_tests_%.svh,%,$(firstword $(shell \
                   for n in $(1) $(call tb_base,$(1)) $(if $(filter random_%,$(1)),random); do \
                     grep -lE '"'$$n'"[,:]' dv/tests/sk_tests_*.svh && break; \
                   done)))
tb_group       = $(or $(call tb_file_group,$(call tb_test_file,$(1))),no-group-for-$(1))

# includes and dispatch of the files $(1) into $(2), replaced only when it changes
define tb_group_svh
{ for f in $(1); do echo '`include "sk_tests_'$$f'.svh"'; done; \
  echo; echo 'task automatic dispatch_files(input string name, inout bit found);'; \
  for f in $(1); do echo "  sk_tests_$$f tests_$$f = new();"; done; \
  for f in $(1); do echo "  if (!found) tests_$$f.t_dispatch_$$f(name, found);"; done; \
  echo 'endtask'; } > $(2).$$$$ && \
{ cmp -s $(2).$$$$ $(2) && rm -f $(2).$$$$ || mv -f $(2).$$$$ $(2); }
endef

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

# the test and model coroutines are large, and the compiler takes several times longer on them
# at its usual optimization level (-Os) than at TB_VL_OPT
TB_VL_OPT   ?= -O1
TB_VL_FLAGS := --binary --timing --assert -j $(JOBS) --top-module tb -Wno-fatal -Wno-lint \
               -Wno-style -Wno-TIMESCALEMOD --x-initial unique --x-assign unique \
               --unroll-count 4 --unroll-stmts 64 -MAKEFLAGS "OPT_FAST=$(TB_VL_OPT) OPT_SLOW=-O0"
TB_VL_RUN   := +verilator+rand+reset+2 +verilator+error+limit+1000

# VL_COVERAGE=1 builds with line and user coverage into vlcov-* folders, and every run writes
# its data to $(TB_OUT)/coverage/top-NAME.dat
VL_COVERAGE ?=
TB_VL_DIR    = $(TB_OUT)/vl$(if $(filter 1,$(VL_COVERAGE)),cov)
TB_VL_COV    = $(if $(filter 1,$(VL_COVERAGE)),--coverage-line --coverage-user)
tb_vl_covrun = $(if $(filter 1,$(VL_COVERAGE)),+verilator+coverage+file+$(abspath $(TB_OUT))/coverage/top-$(1).dat)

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
	@$(call tb_group_svh,$(TB_TEST_FILES),$(TB_OUT)/sim/sk_tb_group.svh)
	@LOG_DIR=$(abspath $(TB_OUT))/sim dv/run_test.sh top-$* -- \
	  $(SIM) +incdir+$(TB_OUT)/sim $(TB_FILES) --top tb $(TB_ARGS_$(call tb_build,$*)) \
	  $(SIM_RAND) --seed $(SEED) +TEST=$* +SEED=$(SEED) $(call tb_plus,$*)

test-top-sim-%: SEED = $(call tb_seed,$*)

.SECONDEXPANSION:
test-top-verilator-%: $(TB_VL_DIR)-$$(call tb_build,$$*)-$$(call tb_group,$$*)/Vtb
	@mkdir -p $(TB_OUT)/coverage
	@LOG_DIR=$(abspath $(TB_OUT))/verilator dv/run_test.sh top-vl-$* -- \
	  $< +TEST=$* +SEED=$(call tb_seed,$*) +verilator+seed+$(call tb_seed,$*) $(TB_VL_RUN) \
	  $(call tb_vl_covrun,$*) $(call tb_plus,$*)

# the galois vector files come from the codec's make target
test-top-sim-vectors test-top-verilator-vectors: vectors
test-top-sim-inj_model_decode test-top-verilator-inj_model_decode: vectors

# a build folder is named vl-BUILD-GROUP
$(TB_VL_DIR)-%/Vtb: $(TB_SRC) $(TB_CHK) $(TB_GROUP_LIST) $(wildcard $(RTL)/*.v $(RTL)/include/*.vh $(RTL)/build/*.f) $$(wildcard dv/models/*)
	@mkdir -p $(@D)
	@$(call tb_group_svh,$(call tb_group_files,$(word 2,$(subst -, ,$*))),$(@D)/sk_tb_group.svh)
	@test -s $(@D)/sk_tb_group.svh && grep -q include $(@D)/sk_tb_group.svh || \
	  { echo "tb: group $(word 2,$(subst -, ,$*)) has no test file"; exit 1; }
	@echo "verilator $* $$(date +%T)"
	@start=$$(date +%s); \
	verilator $(TB_VL_FLAGS) $(TB_VL_COV) -Mdir $(@D) -o Vtb $(TB_ARGS_$(word 1,$(subst -, ,$*))) \
	  +incdir+$(@D) $(TB_FILES) > $(@D)/build.log 2>&1 || { tail -n 40 $(@D)/build.log; exit 1; }; \
	echo "verilator $* built in $$(( $$(date +%s) - start )) s" | tee $(@D)/build.time

# the cube throughput run over a whole patrol pass at full size (about 1.05 M cycles) is too
# slow for the simulator of record, so it runs in Verilator, outside per-landing CI, from its
# own list
# the same load at the small build in the simulator of record takes about half an hour, longer
# than the rest of the suite, so it runs from the long list too
.PHONY: test-cube-small test-cube-long
test-cube-small:
	@$(MAKE) --no-print-directory test-top-sim-throughput_cube_small

test-cube-long:
	@TEST_TIME_LIMIT=36000 $(MAKE) --no-print-directory test-top-verilator-throughput_cube \
	  TB_LIST=dv/tb/tests_long.list

# the cube load with chirps at full size, an aligned pass at period 16 (about 2.1 M cycles), in
# Verilator from the long list
.PHONY: test-chirp-cube-long
test-chirp-cube-long:
	@TEST_TIME_LIMIT=36000 $(MAKE) --no-print-directory test-top-verilator-chirp_cube \
	  TB_LIST=dv/tb/tests_long.list
# top-level tests on the synthesized netlist of the reduced build (make synth-pnr4), outside CI.
# The flops start unknown, but reset_state, which also runs from a random two-state start.
NL_NETLIST ?= $(BUILD)/synth/pnr4/sk_ecc_top.v
NL_CELLS   := $(sort $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*_RVT_*.v)) \
              $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
NL_MACROS  := dv/models/fakeram7_256x256.sv dv/models/fakeram7_256x32.sv \
              dv/models/fakeregfile_64x64.v
NL_FILES    = $(NL_NETLIST) $(addprefix -v ,$(NL_CELLS)) $(NL_MACROS) +incdir+$(TB_OUT)/netlist \
              -f dv/tb/tb.f $(TB_TABLES) +define+SK_NETLIST +define+SK_NO_BACKDOOR
# test files of the netlist runs; the others name rtl signals
NL_GROUP   := axi regs reset nl_repair nl_dec nl_chirp
NL_ARGS    := -GBANKS=4 -GROWS=256
NL_LEAF    := test-netlist-smoke test-netlist-random test-netlist-cfg_flip_netlist \
              test-netlist-reset_state_x test-netlist-reset_state test-netlist-nl_repair \
              test-netlist-nl_dec test-netlist-nl_chirp

# name, seed and plusargs of each run, and the start state of its flops
NL_RUN_smoke            := smoke 1
NL_RUN_random           := random 1 +N=300
NL_RUN_cfg_flip_netlist := cfg_flip_netlist 42
NL_RUN_reset_state_x    := reset_state 73
NL_RUN_reset_state      := reset_state 73
NL_RUN_nl_repair        := nl_repair 331
NL_RUN_nl_dec           := nl_dec 333
NL_RUN_nl_chirp         := nl_chirp 335
NL_START_reset_state    = $(SIM_RAND)

.PHONY: test-netlist
test-netlist:
	@test -f $(NL_NETLIST) || { echo "no netlist $(NL_NETLIST), run make synth-pnr4"; exit 1; }
	@$(call run_leaves,$(NL_LEAF))

test-netlist-%: SEED = $(word 2,$(NL_RUN_$*))
test-netlist-%:
	@test -n "$(NL_RUN_$*)" || { echo "no netlist run $*"; exit 1; }
	@mkdir -p $(TB_OUT)/netlist
	@$(call tb_group_svh,$(NL_GROUP),$(TB_OUT)/netlist/sk_tb_group.svh)
	@LOG_DIR=$(abspath $(TB_OUT))/netlist dv/run_test.sh netlist-$* -- \
	  $(SIM) $(NL_FILES) --top tb $(NL_ARGS) $(SIM_NETLIST_FLAGS) $(NL_START_$*) --seed $(SEED) \
	  +TEST=$(word 1,$(NL_RUN_$*)) +SEED=$(SEED) $(wordlist 3,9,$(NL_RUN_$*))

# A netlist run on the RTL of the reduced build, with the same test files and likewise without the
# bank-access monitor, checkers and backdoor, for runs that name no netlist flop. The RTL starts
# from a random two-state start, as in the top-level runs.
NL_RTL_FILES = -F $(RTL)/sk_ecc.f -F $(MODELS) +incdir+$(TB_OUT)/netlist-rtl -f dv/tb/tb.f \
               $(TB_TABLES) +define+SK_NO_BACKDOOR

test-netlist-rtl-%: SEED = $(word 2,$(NL_RUN_$*))
test-netlist-rtl-%:
	@test -n "$(NL_RUN_$*)" || { echo "no netlist run $*"; exit 1; }
	@mkdir -p $(TB_OUT)/netlist-rtl
	@$(call tb_group_svh,$(NL_GROUP),$(TB_OUT)/netlist-rtl/sk_tb_group.svh)
	@LOG_DIR=$(abspath $(TB_OUT))/netlist-rtl dv/run_test.sh netlist-rtl-$* -- \
	  $(SIM) $(NL_RTL_FILES) --top tb $(NL_ARGS) $(or $(NL_START_$*),$(SIM_RAND)) --seed $(SEED) \
	  +TEST=$(word 1,$(NL_RUN_$*)) +SEED=$(SEED) $(wordlist 3,9,$(NL_RUN_$*))
