ROOT      ?= $(abspath ../../..)
BUILD_DIR ?= $(ROOT)/build/unit/config
CC        ?= cc
VERILATOR ?= verilator
JOBS      ?= 4
SEED      ?= 1
VERILATOR_FLAGS ?=
SIM_ARGS  ?=
SHELL     := /bin/bash

TABLE_TOOL = $(BUILD_DIR)/hrt_regs_table
TABLE      = $(BUILD_DIR)/hrt_regs_table.txt
SIM        = $(BUILD_DIR)/obj/Vtb_hrt_config
SOURCES    = $(addprefix $(ROOT)/,$(shell cat files.f))

.PHONY: test table lint clean

test: $(SIM) $(TABLE)
	set -o pipefail; $(SIM) +table=$(TABLE) +verilator+seed+$(SEED) +verilator+rand+reset+2 $(SIM_ARGS) \
	  | tee $(BUILD_DIR)/test.log

table: $(TABLE)

$(TABLE_TOOL): hrt_regs_table.c $(ROOT)/sw/include/hrt_regs.h
	mkdir -p $(BUILD_DIR)
	$(CC) -std=c99 -O2 -Wall -Wextra -Werror -I$(ROOT)/sw/include $< -o $@

$(TABLE): $(TABLE_TOOL)
	$(TABLE_TOOL) $@

$(SIM): $(SOURCES) files.f
	mkdir -p $(BUILD_DIR)
	$(VERILATOR) --binary -j $(JOBS) --assert --timing -Wall -Wno-fatal $(VERILATOR_FLAGS) -CFLAGS -O1 \
	  --x-assign unique --x-initial unique \
	  --top-module tb_hrt_config -Mdir $(BUILD_DIR)/obj $(SOURCES) > $(BUILD_DIR)/build.log 2>&1 \
	  || (tail -40 $(BUILD_DIR)/build.log; exit 1)

lint:
	$(VERILATOR) --lint-only -Wall --top-module hrt_config $(addprefix $(ROOT)/,rtl/lint/verilator.vlt \
	  rtl/hrt_pkg.sv rtl/hrt_config_pkg.sv rtl/hrt_config_shadow.sv rtl/hrt_config_active.sv \
	  rtl/hrt_config_regs.sv rtl/hrt_config_check.sv rtl/hrt_config_port.sv rtl/hrt_config.sv) \
	  -Wno-UNUSEDPARAM
	$(VERILATOR) --lint-only -Wall --top-module hrt_sequencer \
	  $(addprefix $(ROOT)/,rtl/lint/verilator.vlt rtl/hrt_pkg.sv rtl/hrt_sequencer.sv) -Wno-UNUSEDPARAM
	slang $(addprefix $(ROOT)/,rtl/hrt_pkg.sv rtl/hrt_config_pkg.sv rtl/hrt_config_shadow.sv \
	  rtl/hrt_config_active.sv rtl/hrt_config_regs.sv rtl/hrt_config_check.sv \
	  rtl/hrt_config_port.sv rtl/hrt_config.sv rtl/hrt_sequencer.sv)

clean:
	rm -rf $(BUILD_DIR)
