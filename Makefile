# Alappuzha-TLB build and test targets

TOP_DIR := $(abspath .)
BUILD_DIR ?= $(TOP_DIR)/build
RTL_LIST := $(TOP_DIR)/rtl/alp.f
# Simulation models of the RAM macros, never read by synthesis
MACRO_LIST := $(TOP_DIR)/rtl/macros.f
MACRO_MODELS := $(addprefix $(TOP_DIR)/,$(shell cat $(MACRO_LIST)))
RAM_MACROS := $(basename $(notdir $(MACRO_MODELS)))
TEST_LISTS ?= $(wildcard $(TOP_DIR)/dv/model/tests.list $(TOP_DIR)/dv/unit/*/tests.list $(TOP_DIR)/dv/tb/tests.list $(TOP_DIR)/dv/sys/tests.list $(TOP_DIR)/formal/sim/tests.list)
JOBS ?= $(shell nproc)

include $(TOP_DIR)/tools/tools.mk
include $(TOP_DIR)/model/model.mk
include $(TOP_DIR)/formal/formal.mk

.PHONY: all ci lint lint-verilator lint-slang elab test mutants model formal clean

all: lint elab test

ci: lint elab formal mutants test

lint: lint-verilator lint-slang

lint-verilator:
	@echo "lint: Verilator -Wall on the default build"
	verilator --lint-only -Wall --top-module alp_top $(TOP_DIR)/lint/verilator.vlt -f $(RTL_LIST) -f $(MACRO_LIST)

lint-slang:
	@echo "lint: slang on the default build"
	slang --top alp_top -Wextra -Werror -f $(RTL_LIST) -f $(MACRO_LIST)

elab:
	@echo "elab: no latch, loop, undriven or multiply driven net"
	cd $(TOP_DIR) && $(ELAB_CMD)

test:
	@echo "test: unit and top-level tests"
	mkdir -p $(BUILD_DIR)/test
	cat $(TEST_LISTS) > $(BUILD_DIR)/test/all.list
	cd $(TOP_DIR) && SIM=$(SIM) dv/run_tests.sh $(BUILD_DIR)/test/all.list $(BUILD_DIR)/test $(JOBS)

mutants:
	@echo "mutants: deliberate test bugs from dv/mutants/mutants.tsv, each applied to a copy"
	cd $(TOP_DIR) && SIM=$(SIM) python3 dv/mutants/run.py --build $(BUILD_DIR)/mutants --jobs $(JOBS) \
	  --lists $(TEST_LISTS)

clean:
	rm -rf $(BUILD_DIR)
