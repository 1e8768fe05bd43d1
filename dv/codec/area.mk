# codec unit: make tables, vectors, test-codec, test-codec-full, codec-full-galois, formal-codec,
# synth-codec

CODEC_OUT  := $(BUILD)/codec
VEC_OUT    := $(CURDIR)/build/vectors
CODEC_GEN  := dv/gen/sk_bch_model.py dv/gen/gen_tables.py dv/gen/gen_vectors.py
CODEC_RTL  := $(wildcard $(RTL)/sk_bch_*.v) $(RTL)/include/sk_bch.vh $(RTL)/include/sk_bch_stages.vh \
              $(RTL)/include/sk_bch_tables.vh
CODEC_TB   := dv/codec/codec.f dv/codec/tb_codec.sv dv/codec/sk_bch_dec_chk.sv
CODEC_SRC   = +incdir+$(RTL)/include $(addprefix $(RTL)/,sk_bch_enc.v sk_bch_syn.v sk_bch_loc.v \
              sk_bch_chien.v sk_bch_satsum.v sk_bch_dec.v)

# builds: field degree, t, data and fold widths, vector folder
CODEC_BUILDS      := default t3 w128 f12 gf5 gf6
CODEC_VL_BUILDS   := default t3 w128
codec_cfg_default := 9 2 256 17
codec_cfg_t3      := 9 3 256 17
codec_cfg_w128    := 9 2 128 18
codec_cfg_f12     := 9 2 256 12
codec_cfg_gf5     := 5 2 16 4
codec_cfg_gf6     := 6 3 16 4
codec_word     = $(word $(2),$(codec_cfg_$(1)))
codec_vec      = $(VEC_OUT)/m$(call codec_word,$(1),1)_t$(call codec_word,$(1),2)_d$(call codec_word,$(1),3)_f$(call codec_word,$(1),4)
codec_params   = -GGF_M=$(call codec_word,$(1),1) -GECC_T=$(call codec_word,$(1),2) \
                 -GDATA_W=$(call codec_word,$(1),3) -GFOLD_W=$(call codec_word,$(1),4)
codec_genargs  = --gf-m $(call codec_word,$(1),1) --ecc-t $(call codec_word,$(1),2) \
                 --data-w $(call codec_word,$(1),3) --fold-w $(call codec_word,$(1),4)

CODEC_VEC_FILES := $(foreach b,$(CODEC_BUILDS),$(call codec_vec,$(b))/directed.hex)

# leaf runs of the aggregate targets below and of the whole suite
CODEC_SIM_LEAF := $(foreach b,$(CODEC_BUILDS),test-codec-sim-$(b))
CODEC_VL_LEAF  := $(foreach b,$(CODEC_VL_BUILDS),test-codec-verilator-$(b))
CODEC_FV_LEAF  := test-codec-fv-gf5 test-codec-fv-gf6
CODEC_FULL_LEAF := $(foreach b,$(CODEC_BUILDS),test-codec-full-$(b))
LEAF_TESTS     += codec-table-check $(CODEC_SIM_LEAF) $(CODEC_VL_LEAF) $(CODEC_FV_LEAF) \
                  $(CODEC_FULL_LEAF)

# full sweep: every single and double upset, weights 3 to t+1 sampled, 150 rows checked by galois'
# own decoder as in the other files
CODEC_FULL_CROSS := 150

.PHONY: tables vectors codec-table-check test-codec test-codec-sim test-codec-verilator \
        formal-codec synth-codec
TEST_TARGETS += test-codec

tables: $(VENV)/.done
	$(VENV)/bin/python dv/gen/gen_tables.py $(RTL)/include/sk_bch_tables.vh

# the search runs again at every build and must give the committed table
codec-table-check: $(VENV)/.done
	$(VENV)/bin/python dv/gen/gen_tables.py --check $(RTL)/include/sk_bch_tables.vh

vectors: codec-table-check $(CODEC_VEC_FILES)

define CODEC_BUILD_RULES
$(call codec_vec,$(1))/directed.hex: $(CODEC_GEN) $(RTL)/include/sk_bch_tables.vh | $$(VENV)/.done
	$$(VENV)/bin/python dv/gen/gen_vectors.py $(call codec_genargs,$(1)) --out $(call codec_vec,$(1))

$(call codec_vec,$(1))/full.hex: $(CODEC_GEN) $(RTL)/include/sk_bch_tables.vh | $$(VENV)/.done
	$$(VENV)/bin/python dv/gen/gen_vectors.py $(call codec_genargs,$(1)) --full \
	  --cross-check $$(CODEC_FULL_CROSS) --out $(call codec_vec,$(1))

.PHONY: test-codec-full-$(1)
test-codec-full-$(1): $(call codec_vec,$(1))/directed.hex $(call codec_vec,$(1))/full.hex
	@mkdir -p $(CODEC_OUT)
	@LOG_DIR=$(abspath $(CODEC_OUT))/sim dv/run_test.sh codec-full-$(1) -- \
	  $$(SIM) $$(CODEC_SRC) -f dv/codec/codec.f --top tb_codec $(call codec_params,$(1)) \
	  $$(SIM_RAND) --seed $$(SEED) +vectors=$(call codec_vec,$(1)) +sweep=full

# every row of the full sweep decoded again by galois' own decoder, outside CI
.PHONY: codec-full-galois-$(1)
codec-full-galois-$(1): | $$(VENV)/.done
	$$(VENV)/bin/python dv/gen/gen_vectors.py $(call codec_genargs,$(1)) --full --cross-check 0 \
	  --out $(call codec_vec,$(1))

.PHONY: test-codec-sim-$(1) test-codec-verilator-$(1)
test-codec-sim-$(1): $(call codec_vec,$(1))/directed.hex
	@mkdir -p $(CODEC_OUT)
	@LOG_DIR=$(abspath $(CODEC_OUT))/sim dv/run_test.sh codec-$(1) -- \
	  $$(SIM) $$(CODEC_SRC) -f dv/codec/codec.f --top tb_codec $(call codec_params,$(1)) \
	  $$(SIM_RAND) --seed $$(SEED) +vectors=$(call codec_vec,$(1))

$(CODEC_OUT)/vl-$(1)/Vtb: $(CODEC_RTL) $(CODEC_TB)
	@mkdir -p $(CODEC_OUT)/vl-$(1)
	verilator --binary --timing --assert -j $$(JOBS) --top-module tb_codec -Wno-fatal -Wno-lint \
	  -Wno-style -Wno-TIMESCALEMOD --x-initial unique --x-assign unique $(call codec_params,$(1)) \
	  $$(CODEC_SRC) -f dv/codec/codec.f --Mdir $(CODEC_OUT)/vl-$(1) -o Vtb > $(CODEC_OUT)/vl-$(1)/build.log 2>&1 \
	  || { tail -n 20 $(CODEC_OUT)/vl-$(1)/build.log; exit 1; }

test-codec-verilator-$(1): $(CODEC_OUT)/vl-$(1)/Vtb $(call codec_vec,$(1))/directed.hex
	@LOG_DIR=$(abspath $(CODEC_OUT))/verilator dv/run_test.sh codec-vl-$(1) -- \
	  $(CODEC_OUT)/vl-$(1)/Vtb +vectors=$(call codec_vec,$(1)) +verilator+seed+$$(SEED) \
	  +verilator+rand+reset+2
endef
$(foreach b,$(CODEC_BUILDS),$(eval $(call CODEC_BUILD_RULES,$(b))))

test-codec-sim test-codec-verilator: SIM_RAND_MODULE = sk_bch_dec
test-codec-sim-%: SIM_RAND_MODULE = sk_bch_dec
test-codec-full-%: SIM_RAND_MODULE = sk_bch_dec

test-codec: codec-table-check test-codec-sim test-codec-verilator test-codec-fv test-codec-full

# the proof's properties as concurrent assertions, on random words in the simulator
.PHONY: test-codec-fv test-codec-fv-gf5 test-codec-fv-gf6
test-codec-fv-gf5 test-codec-fv-gf6: SIM_RAND_MODULE = sk_bch_dec
test-codec-fv-gf5 test-codec-fv-gf6: test-codec-fv-%:
	@mkdir -p $(CODEC_OUT)
	@LOG_DIR=$(abspath $(CODEC_OUT))/sim dv/run_test.sh codec-fv-$* -- \
	  $(SIM) $(CODEC_SRC) -f dv/codec/codec_fv.f --top tb_codec_fv $(call codec_params,$*) \
	  $(SIM_RAND) --seed $(SEED)

test-codec-fv:
	@$(call run_leaves,$(CODEC_FV_LEAF))

test-codec-sim:
	@$(call run_leaves,$(CODEC_SIM_LEAF))

test-codec-verilator:
	@$(call run_leaves,$(CODEC_VL_LEAF))

.PHONY: test-codec-full codec-full-galois
test-codec-full:
	@$(call run_leaves,$(CODEC_FULL_LEAF))

codec-full-galois:
	@$(call run_leaves,$(foreach b,$(CODEC_BUILDS),codec-full-galois-$(b)))

# the encoded-word lemma by a bdd collapse, then bounded proofs of depth DEC_LAT + 1 that assume it
CODEC_FV_SRC := $(RTL)/sk_bch_enc.v $(RTL)/sk_bch_syn.v formal/codec/sk_bch_lemma_fv.sv
codec_slang_params = -G GF_M=$(call codec_word,$(1),1) -G ECC_T=$(call codec_word,$(1),2) \
                     -G DATA_W=$(call codec_word,$(1),3) -G FOLD_W=$(call codec_word,$(1),4)

formal-codec:
	@mkdir -p $(CODEC_OUT)/formal
	@pass=0; fail=0; \
	for b in gf5 gf6; do \
	  if yosys -q -l $(CODEC_OUT)/formal/lemma-$$b.log -p "read_slang -I $(RTL)/include \
	       $$($(MAKE) --no-print-directory -s codec-slang-params-$$b) --top sk_bch_lemma_fv $(CODEC_FV_SRC); \
	       hierarchy -top sk_bch_lemma_fv; proc; flatten; opt; techmap; opt; \
	       abc -script +strash;collapse;strash; opt; sat -verify -prove fv_bad 0" > /dev/null 2>&1; then \
	    pass=$$((pass+1)); echo "formal-codec lemma $$b: pass"; \
	  else fail=$$((fail+1)); echo "formal-codec lemma $$b: FAIL"; tail -n 5 $(CODEC_OUT)/formal/lemma-$$b.log; fi; \
	done; \
	for t in t2_gf5 t3_gf6; do \
	  if (cd formal/codec && sby -f -d $(abspath $(CODEC_OUT))/formal/$$t codec.sby $$t) \
	     > $(CODEC_OUT)/formal/$$t.log 2>&1 \
	     && grep -q "DONE (PASS" $(CODEC_OUT)/formal/$$t.log; then \
	    pass=$$((pass+1)); echo "formal-codec $$t: pass"; \
	  else fail=$$((fail+1)); echo "formal-codec $$t: FAIL, later tasks not run"; tail -n 5 $(CODEC_OUT)/formal/$$t.log; break; fi; \
	done; \
	echo "formal-codec: $$pass passed, $$fail failed"; \
	test $$fail -eq 0

.PHONY: codec-slang-params-gf5 codec-slang-params-gf6
codec-slang-params-gf5 codec-slang-params-gf6: codec-slang-params-%:
	@echo "$(call codec_slang_params,$*)"

synth-codec:
	@mkdir -p $(CODEC_OUT)/synth
	tools/synth_codec.sh $(CODEC_OUT)/synth
