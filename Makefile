# Sakaraha-ECC build and test entry points
include tools/tools.mk

RTL    ?= rtl
BUILD  ?= build
SEED   ?= 1
JOBS   ?= $(shell nproc)
BUILDS := default w128 t3 b4 b32 p1 pnr4
MODELS := dv/models/models.f

.PHONY: all lint lint-verilator lint-slang test elab formal mutants venv clean
all: lint test elab

# python environment with galois, made here and nowhere else
VENV := $(CURDIR)/build/venv
venv: $(VENV)/.done
$(VENV)/.done:
	python3 -m venv $(VENV)
	$(VENV)/bin/pip install --no-cache-dir --quiet galois
	touch $@

lint: lint-verilator lint-slang

lint-verilator:
	@set -e; for b in $(BUILDS); do \
	  echo "lint verilator $$b"; \
	  verilator --lint-only -Wall --top-module sk_ecc_top -F $(RTL)/build/$$b.f -F $(MODELS); \
	done

lint-slang:
	@set -e; for b in $(BUILDS); do \
	  echo "lint slang $$b"; \
	  slang --quiet --top sk_ecc_top -F $(RTL)/build/$$b.f -F $(MODELS); \
	done

elab:
	@mkdir -p $(BUILD)/elab
	$(ELAB_LINT) --top sk_ecc_top $(ELAB_BLACKBOX) -F $(RTL)/build/default.f > $(BUILD)/elab/lint.log 2>&1 || { cat $(BUILD)/elab/lint.log; exit 1; }
	@tail -n 5 $(BUILD)/elab/lint.log

# every single test run, for a parallel make of the whole suite: each fragment adds its own
TEST_TARGETS :=
LEAF_TESTS =
# unit proofs beyond the codec: each formal fragment adds its own
FORMAL_TARGETS :=
include $(wildcard dv/*/area.mk) $(wildcard model/area.mk) $(wildcard syn/area.mk) \
        $(wildcard formal/*/area.mk)

test: $(TEST_TARGETS)

formal:
	@$(call run_leaves,formal-codec $(FORMAL_TARGETS))

# recipe of an aggregate target: every leaf of the list runs, then the counts decide
run_leaves = pass=0; fail=0; \
  for t in $(1); do \
    if $(MAKE) --no-print-directory $$t; then pass=$$((pass+1)); else fail=$$((fail+1)); fi; \
  done; \
  echo "$@: $$pass passed, $$fail failed"; \
  test $$fail -eq 0

.PHONY: print-leaf-tests print-formal-targets
print-leaf-tests:
	@echo $(LEAF_TESTS)

print-formal-targets:
	@echo $(FORMAL_TARGETS)

mutants:
	dv/mutants/mutants.py run --jobs $(JOBS) --long "$(MUT_LONG)"

clean:
	rm -rf $(BUILD)
