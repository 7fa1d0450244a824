# Alappuzha-TLB build and test targets

TOP_DIR := $(abspath .)
BUILD_DIR ?= $(TOP_DIR)/build
RTL_LIST := $(TOP_DIR)/rtl/alp.f
TEST_LIST ?= $(TOP_DIR)/dv/tests.list
JOBS ?= $(shell nproc)

include $(TOP_DIR)/tools/tools.mk
include $(TOP_DIR)/model/model.mk

.PHONY: all ci lint lint-verilator lint-slang elab test model clean

all: lint elab test

ci: lint elab test

lint: lint-verilator lint-slang

lint-verilator:
	@echo "lint: Verilator -Wall on the default build"
	verilator --lint-only -Wall --top-module alp_top $(TOP_DIR)/lint/verilator.vlt -f $(RTL_LIST)

lint-slang:
	@echo "lint: slang on the default build"
	slang --top alp_top -Weverything -Wno-unused-but-set-variable -f $(RTL_LIST)

elab:
	@echo "elab: no latch, loop, undriven or multiply driven net"
	cd $(TOP_DIR) && $(ELAB_CMD)

test:
	@echo "test: unit and top-level tests"
	cd $(TOP_DIR) && SIM=$(SIM) dv/run_tests.sh $(TEST_LIST) $(BUILD_DIR)/test $(JOBS)

clean:
	rm -rf $(BUILD_DIR)
