# team tools: every command line that names them lives here
SIM            ?= poppy sim
SIM_RAND_MODULE ?= sk_ecc_top
SIM_RAND        = --two-state=random:$(SEED) --two-state-module $(SIM_RAND_MODULE)
SYNTH          ?= gatesyn
EQUIV        ?= eqcheck
PNR            ?= laypnr
ELAB_LINT       = $(SYNTH) lint --rules chip --no-latches
ASAP7_LIB_DIR  ?= $(FLOW_HOME)/platforms/asap7/lib
ELAB_BLACKBOX  ?= --blackbox sk_clock_gate --empty-blackboxes --ours syn/sk_macros_bb.v
SIM_NETLIST_FLAGS ?= -nospecify
