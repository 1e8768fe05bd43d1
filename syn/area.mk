# whole-block synthesis and timing at the slow corner, default build and the reduced layout build
SYNTH_OUT := $(BUILD)/synth

.PHONY: synth synth-pnr4
synth:
	SYNTH="$(SYNTH)" tools/synth_top.sh $(SYNTH_OUT)/default $(RTL)/build/default.f syn/sk_ecc.sdc

# the reduced build keeps its units apart, so that the netlist that is laid out can be proved unit
# by unit against the rtl
SYNTH_UNITS   := sk_axi_port sk_rob sk_xbar sk_bank sk_pwr sk_scrub sk_bch_dec sk_inject sk_rmw sk_repair \
                 sk_errlog sk_regs
SYNTH_THREADS ?= 3

synth-pnr4:
	SYNTH="$(SYNTH)" SYNTH_THREADS=$(SYNTH_THREADS) SYNTH_KEEP="$(SYNTH_UNITS)" \
	  tools/synth_top.sh $(SYNTH_OUT)/pnr4 $(RTL)/build/pnr4.f syn/sk_ecc.sdc

.PHONY: synth-xbar
synth-xbar:
	tools/synth_xbar.sh $(SYNTH_OUT)/xbar

# layout of the reduced build with the open flow, the router in place of its openroad
PNR_OUT     := $(BUILD)/pnr
PNR_JOBS    ?= 3
PNR_NETLIST := $(SYNTH_OUT)/pnr4/sk_ecc_top.v
PNR_FLOW     = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(abspath syn/pnr/config.mk) WORK_HOME=$(abspath $(PNR_OUT)) \
  SYNTH_NETLIST_FILES=$(abspath $(PNR_NETLIST)) OPENROAD_EXE=$(shell command -v $(PNR)) \
  NUM_CORES=$(PNR_JOBS)

.PHONY: pnr pnr-layout pnr-report
pnr: synth-pnr4
	$(MAKE) --no-print-directory pnr-layout
	$(MAKE) --no-print-directory pnr-report

# layout from the netlist of the last synth-pnr4, without synthesizing again
pnr-layout:
	@test -f $(PNR_NETLIST) || { echo "no netlist $(PNR_NETLIST), run make synth-pnr4"; exit 1; }
	rm -rf $(PNR_OUT)
	mkdir -p $(PNR_OUT)
	cd $(PNR_OUT) && /usr/bin/time -f "layout %e s" $(PNR_FLOW) > flow.log 2>&1 || { tail -n 40 flow.log; exit 1; }
	@tail -n 1 $(PNR_OUT)/flow.log

pnr-report:
	python3 syn/pnr/pnr_report.py $(PNR_OUT) sk_ecc_pnr4

# equivalence of the reduced build: each unit module of the synthesized netlist against its rtl,
# and the top with its units as black boxes. The routed netlist is flat, so it is compared whole
# against the synthesized one.
EQ_OUT      := $(BUILD)/equiv
PNR_RESULTS := $(PNR_OUT)/results/asap7/sk_ecc_pnr4/base
EQ_RUN       = SYNTH="$(SYNTH)" EQUIV="$(EQUIV)" tools/equiv.sh

.PHONY: equiv-synth equiv-route
equiv-synth:
	$(EQ_RUN) units $(EQ_OUT)/synth $(RTL)/build/pnr4.f $(PNR_NETLIST) $(SYNTH_UNITS)

equiv-route:
	$(EQ_RUN) netlists $(EQ_OUT)/route $(PNR_NETLIST) $(PNR_RESULTS)/6_final.v
