# Synthesis and layout through the OpenROAD flow, run outside the repository.
HRT_ROOT        := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
UNIT            ?= hrt_pmc
HRT_FLOW_WORK   ?= /tmp/hrt_flow_$(UNIT)
HRT_FLOW_CORES  ?= 4
HRT_MAX_CELLS   ?= 40000
HRT_RTL_FILES   := $(addprefix $(HRT_ROOT)/,$(shell cat $(HRT_ROOT)/rtl/hrt_pmc.f))
HRT_SLICE_FILES := $(if $(filter hrt_pmc,$(UNIT)),,$(wildcard $(HRT_ROOT)/syn/slices/*.sv))

HRT_FLOW = $(MAKE) -C $(HRT_FLOW_WORK) -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(HRT_ROOT)/syn/config.mk \
	HRT_SYN_DIR=$(HRT_ROOT)/syn \
	HRT_UNIT=$(UNIT) \
	HRT_VERILOG_FILES="$(HRT_RTL_FILES) $(HRT_SLICE_FILES)" \
	WORK_HOME=$(HRT_FLOW_WORK) \
	NUM_CORES=$(HRT_FLOW_CORES)

HRT_REPORTS = $(HRT_FLOW_WORK)/reports/asap7/$(UNIT)/base

.PHONY: synth pnr flow-check

flow-check:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	@case "$(HRT_FLOW_WORK)" in $(HRT_ROOT)*) echo "flow work folder inside the repository"; exit 1;; esac
	mkdir -p $(HRT_FLOW_WORK)

synth: flow-check
	TMPDIR=/tmp $(HRT_FLOW) synth
	$(HRT_ROOT)/scripts/synth_report.sh $(HRT_FLOW_WORK) $(UNIT)

# A run above the cell limit stops after synthesis.
pnr: flow-check
	TMPDIR=/tmp $(HRT_FLOW) synth
	@cells=$$(awk '/cells$$/ { n = $$1 } END { print n + 0 }' $(HRT_REPORTS)/synth_stat.txt); \
	  echo "$(UNIT): $$cells cells"; \
	  test "$$cells" -gt 0 -a "$$cells" -le $(HRT_MAX_CELLS) \
	    || { echo "$(UNIT): $$cells cells, layout limit is $(HRT_MAX_CELLS)"; exit 1; }
	sizes=$$($(HRT_ROOT)/syn/die_area.sh $(HRT_FLOW_WORK) $(UNIT)) && \
	  eval 'TMPDIR=/tmp $(HRT_FLOW)' "$$sizes" finish
	$(HRT_ROOT)/scripts/pnr_report.sh $(HRT_FLOW_WORK) $(UNIT)
