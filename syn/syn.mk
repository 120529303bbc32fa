# Synthesis and layout through the OpenROAD flow, run outside the repository.
HRT_ROOT        := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
HRT_FLOW_WORK   ?= /tmp/hrt_flow
HRT_FLOW_CORES  ?= $(shell nproc)
HRT_RTL_FILES   := $(addprefix $(HRT_ROOT)/,$(shell cat $(HRT_ROOT)/rtl/hrt_pmc.f))

HRT_FLOW = $(MAKE) -C $(HRT_FLOW_WORK) -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(HRT_ROOT)/syn/config.mk \
	HRT_SYN_DIR=$(HRT_ROOT)/syn \
	HRT_VERILOG_FILES="$(HRT_RTL_FILES)" \
	WORK_HOME=$(HRT_FLOW_WORK) \
	NUM_CORES=$(HRT_FLOW_CORES)

.PHONY: synth pnr

synth:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	mkdir -p $(HRT_FLOW_WORK)
	TMPDIR=/tmp $(HRT_FLOW) synth
	$(HRT_ROOT)/scripts/synth_report.sh $(HRT_FLOW_WORK)

pnr:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	mkdir -p $(HRT_FLOW_WORK)
	TMPDIR=/tmp $(HRT_FLOW) finish
	$(HRT_ROOT)/scripts/pnr_report.sh $(HRT_FLOW_WORK)
