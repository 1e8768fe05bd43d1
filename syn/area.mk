# whole-block synthesis and timing at the slow corner, default build and the reduced layout build
SYNTH_OUT := $(BUILD)/synth

.PHONY: synth synth-pnr4
synth:
	SYNTH="$(SYNTH)" tools/synth_top.sh $(SYNTH_OUT)/default $(RTL)/build/default.f syn/sk_ecc.sdc

synth-pnr4:
	SYNTH="$(SYNTH)" tools/synth_top.sh $(SYNTH_OUT)/pnr4 $(RTL)/build/pnr4.f syn/sk_ecc.sdc

.PHONY: synth-xbar
synth-xbar:
	tools/synth_xbar.sh $(SYNTH_OUT)/xbar
