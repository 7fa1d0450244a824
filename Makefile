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
ISA_LIST ?= $(TOP_DIR)/dv/isa/images.list

include $(TOP_DIR)/tools/tools.mk
include $(TOP_DIR)/model/model.mk
include $(TOP_DIR)/formal/formal.mk

.PHONY: all ci lint lint-verilator lint-slang elab test coverage mutants model formal synth synth-unit \
  pnr equiv gls clean

all: lint elab test

# Run every check in one make over JOBS job slots. Each proof takes one slot, and the test and
# mutant runners take one slot per job from make's job server, which they read through its
# named pipe (GNU make 4.4). The coverage holds the longest chain of the run, so its builds and
# runs take no slot and are held to memory and JOBS by the coverage runner, and the proofs run
# at a lower CPU priority. The coverage then takes the cores it needs first and the proofs the
# rest. CI_CHECKS picks the checks for a shorter run.
CI_CHECKS ?= coverage lint elab mutants test formal

ci:
	$(MAKE) -k -j$(JOBS) --jobserver-style=fifo FORMAL_NICE="nice -n 10" $(CI_CHECKS)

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
	@echo "elab: every tested core and slice count"
	cd $(TOP_DIR) && $(ELAB_SIZES_CMD)

test:
	@echo "test: unit and top-level tests"
	mkdir -p $(BUILD_DIR)/test
	cat $(TEST_LISTS) > $(BUILD_DIR)/test/all.list
	cd $(TOP_DIR) && status=0; \
	  SIM=$(SIM) dv/run_tests.sh $(BUILD_DIR)/test/all.list $(BUILD_DIR)/test $(JOBS) || status=1; \
	  echo "test: register header under the RISC-V compiler"; \
	  if riscv64-unknown-elf-gcc -std=c11 -march=rv64imac_zicsr -mabi=lp64 -O2 -Wall -Wextra \
	    -Wpedantic -Werror -ffreestanding -c dv/unit/ctrl/alp_regs_use.c \
	    -o $(BUILD_DIR)/test/alp_regs_use.o; then \
	    echo "PASS header_compile"; \
	  else \
	    echo "FAIL header_compile"; status=1; \
	  fi; \
	  if [ -n "$(ISA_LIST)" ]; then \
	    echo "test: ISA agreement images"; \
	    SIM=$(SIM) dv/isa/run_images.sh $(ISA_LIST) $(BUILD_DIR)/isa $(JOBS) || status=1; \
	  fi; \
	  exit $$status

COVERAGE_LIST ?= $(TOP_DIR)/dv/coverage/coverage.list
COVERAGE_ARGS ?=

coverage:
	@echo "coverage: line, branch and cover-point coverage of the RTL under Verilator"
	cd $(TOP_DIR) && python3 dv/coverage/run.py --list $(COVERAGE_LIST) --build $(BUILD_DIR)/coverage \
	  --jobs $(JOBS) $(COVERAGE_ARGS)

mutants:
	@echo "mutants: deliberate test bugs from dv/mutants/mutants.tsv, each applied to a copy"
	cd $(TOP_DIR) && SIM=$(SIM) python3 dv/mutants/run.py --build $(BUILD_DIR)/mutants --jobs $(JOBS) \
	  --lists $(TEST_LISTS)

# Synthesis at the slow corner
SYNTH_DIR = $(BUILD_DIR)/synth
SYNTH_UNITS ?= alp_core_front alp_xbar alp_l2_slice alp_walk_sched alp_mem_port alp_tag_engine \
  alp_shootdown alp_ctrl alp_inv_net
SYNTH_TOP_MODE ?= synth
SYNTH_DEFINES ?=
SYNTH_LIB_DIR ?= $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYNTH_LIBS = $(addprefix $(SYNTH_LIB_DIR)/,asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz)
SYNTH_MACRO_LIBS = $(SYNTH_LIB_DIR)/fakeram7_128x64.lib
SYNTH_ENV = SYNTH_LIBS="$(SYNTH_LIBS)" SYNTH_MACRO_LIBS="$(SYNTH_MACRO_LIBS)" SYNTH_THREADS=$(SYNTH_THREADS)
SYNTH_THREADS ?= 4
SYNTH_TOP_FIGURES = $(if $(filter synth,$(SYNTH_TOP_MODE)),$(SYNTH_DIR)/alp_top)

synth:
	@echo "synth: alp_top ($(SYNTH_TOP_MODE)) and $(words $(SYNTH_UNITS)) units at full size"
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME is not set"; exit 1; }
	mkdir -p $(SYNTH_DIR)
	@cd $(TOP_DIR) && status=0; \
	  $(SYNTH_ENV) $(SYNTH) alp_top $(SYNTH_DIR)/alp_top syn/alp_top.sdc $(RTL_LIST) $(SYNTH_TOP_MODE) \
	    $(SYNTH_DEFINES) || status=1; \
	  for unit in $(SYNTH_UNITS); do \
	    $(SYNTH_ENV) $(SYNTH) $$unit $(SYNTH_DIR)/$$unit syn/alp_unit.sdc $(RTL_LIST) synth \
	      $(SYNTH_DEFINES) || status=1; \
	  done; \
	  $(SYNTH_SUMMARY) --out $(SYNTH_DIR)/summary.txt $(SYNTH_TOP_FIGURES) \
	    $(addprefix $(SYNTH_DIR)/,$(SYNTH_UNITS)) || status=1; \
	  cat $(SYNTH_DIR)/summary.txt; \
	  exit $$status

# Whole top at the smallest tested configuration, synthesized and laid out like
# a unit. The gate-level wrapper packs the core ports of alp_top, and
# GLS_DEFINES set its configuration. Synthesis takes relative paths of a list
# from the folder above the list, so the list holds absolute ones.
PNR_TOP = alp_gls_top
TOP_LIST = $(SYNTH_DIR)/$(PNR_TOP).f
TOP_SOURCES = $(TOP_DIR)/dv/gls/alp_gls_pkg.sv $(TOP_DIR)/dv/gls/alp_gls_top.sv
write_top_list = sed 's|^|$(TOP_DIR)/|' $(RTL_LIST) >$(1) && printf '%s\n' $(TOP_SOURCES) >>$(1)
UNIT_IS_TOP = $(filter $(PNR_TOP),$(UNIT))
UNIT_LIST = $(if $(UNIT_IS_TOP),$(TOP_LIST),$(RTL_LIST))
UNIT_DEFINES = $(if $(UNIT_IS_TOP),$(GLS_DEFINES)) $(SYNTH_DEFINES)

synth-unit:
	@test -n "$(UNIT)" || { echo "synth-unit: name the module with UNIT="; exit 1; }
	@test -n "$(FLOW_HOME)" || { echo "synth-unit: FLOW_HOME is not set"; exit 1; }
	$(if $(UNIT_IS_TOP),mkdir -p $(SYNTH_DIR) && $(call write_top_list,$(TOP_LIST)))
	cd $(TOP_DIR) && \
	  $(SYNTH_ENV) $(SYNTH) $(UNIT) $(SYNTH_DIR)/$(UNIT) syn/alp_unit.sdc $(UNIT_LIST) synth $(UNIT_DEFINES) && \
	  $(SYNTH_SUMMARY) --out $(SYNTH_DIR)/$(UNIT)/summary.txt --paths 10 $(SYNTH_DIR)/$(UNIT) && \
	  cat $(SYNTH_DIR)/$(UNIT)/summary.txt

# Layout of each unit, and of the small top, from its synthesis netlist
PNR_DIR = $(BUILD_DIR)/pnr
PNR_UNITS ?= alp_ctrl alp_inv_net alp_mem_port alp_shootdown alp_tag_engine alp_xbar alp_l2_slice \
  alp_walk_sched alp_core_front $(PNR_TOP)
PNR_CORES ?= 4
PNR_TIMEOUT ?= 5400
LAYOUT_FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(TOP_DIR)/syn/layout/config.mk NUM_CORES=$(PNR_CORES) $(PNR_TOOL_VARS)

# Clear the old layout of a unit first, so that a unit whose synthesis fails has no results
# to report. Synthesize a unit again only when its netlist is missing or older than its
# sources. The second flow call names the copied netlist with -o so that the flow does not
# copy it again and redo every stage. The small top also reports its worst paths between
# units.
pnr:
	@echo "pnr: $(words $(PNR_UNITS)) layouts, one at a time"
	@test -n "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME is not set"; exit 1; }
	mkdir -p $(SYNTH_DIR) $(PNR_DIR)
	@cd $(TOP_DIR) && status=0; \
	  for unit in $(PNR_UNITS); do \
	    netlist=$(SYNTH_DIR)/$$unit/$$unit.v; \
	    work=$(PNR_DIR)/$$unit; \
	    results=$$work/results/asap7/$$unit/base; \
	    rm -rf $$work; \
	    sources="rtl syn/alp_unit.sdc tools/synth.tcl"; \
	    [ $$unit = $(PNR_TOP) ] && sources="$$sources dv/gls"; \
	    if [ ! -f $$netlist ] || [ -n "$$(find $$sources -newer $$netlist -print -quit)" ]; then \
	      $(MAKE) --no-print-directory synth-unit UNIT=$$unit > $(SYNTH_DIR)/$$unit.log 2>&1 || \
	        { echo "pnr: $$unit synthesis failed, see $(SYNTH_DIR)/$$unit.log"; status=1; continue; }; \
	    fi; \
	    mkdir -p $$work; \
	    echo "pnr: $$unit from $$netlist, log in $$work/flow.log"; \
	    start=$$(date +%s); \
	    flow="$(LAYOUT_FLOW) LAYOUT_UNIT=$$unit LAYOUT_NETLIST=$$netlist"; \
	    ( cd $$work && timeout $(PNR_TIMEOUT) $$flow synth && \
	      timeout $(PNR_TIMEOUT) $$flow -o $$results/1_2_yosys.v -o $$results/1_2_yosys.sdc finish ) \
	      > $$work/flow.log 2>&1 || \
	      { echo "pnr: $$unit flow failed"; tail -5 $$work/flow.log; status=1; }; \
	    echo "pnr: $$unit ended after $$(($$(date +%s) - start)) s" | tee -a $$work/flow.log; \
	    if [ $$unit = $(PNR_TOP) ] && [ -f $$results/6_final.odb ]; then \
	      ( cd $$work && $$flow run RUN_SCRIPT=$(TOP_DIR)/syn/layout/unit_paths.tcl RUN_LOG_NAME_STEM=unit_paths ) \
	        > $$work/unit_paths.log 2>&1 && grep '^unit paths: ' $$work/unit_paths.log || \
	        { echo "pnr: $$unit paths between units not reported, see $$work/unit_paths.log"; status=1; }; \
	    fi; \
	  done; \
	  python3 syn/layout/layout_report.py --out $(PNR_DIR)/summary.txt $(addprefix $(PNR_DIR)/,$(PNR_UNITS)) || \
	    status=1; \
	  exit $$status

# Equivalence of each routed netlist with its RTL, outside CI
# EQUIV_NETLIST and EQUIV_HINTS name one file or folder per unit, with % for
# the unit. The hints are those of the synthesis run that the layout started
# from. Set EQUIV_NETLIST=$(SYNTH_DIR)/%/%.v to prove synthesized netlists.
EQUIV_DIR = $(BUILD_DIR)/equiv
EQUIV_UNITS ?= $(or $(UNIT),$(SYNTH_UNITS) $(PNR_TOP))
EQUIV_NETLIST ?= $(PNR_DIR)/%/results/asap7/%/base/6_final.v
EQUIV_HINTS ?= $(dir $(PNR_DIR))synth/%/hints
# The small top is compared from reset, because without one the checker relates
# none of its registers. The units need no reset. The memory limit stops a run
# that would take the machine.
EQUIV_TOP_RESET ?= rst_ni=0
EQUIV_TOP_RESET_CYCLES ?= 2
EQUIV_RSS_GB ?= 16

equiv:
	@echo "equiv: $(words $(EQUIV_UNITS)) netlists against the RTL"
	@test -n "$(FLOW_HOME)" || { echo "equiv: FLOW_HOME is not set"; exit 1; }
	@mkdir -p $(EQUIV_DIR)
	@cd $(TOP_DIR) && status=0; : >$(EQUIV_DIR)/summary.txt; \
	  for unit in $(EQUIV_UNITS); do \
	    netlist=$$(echo '$(EQUIV_NETLIST)' | sed "s/%/$$unit/g"); \
	    hints=$$(echo '$(EQUIV_HINTS)' | sed "s/%/$$unit/g"); \
	    list=$(RTL_LIST); defines=; reset=; \
	    if [ $$unit = $(PNR_TOP) ]; then \
	      list=$(EQUIV_DIR)/$$unit.f; defines="$(GLS_DEFINES)"; reset="$(EQUIV_TOP_RESET)"; \
	      $(call write_top_list,$$list); \
	    fi; \
	    EQUIV_LIBS="$(SYNTH_LIBS) $(SYNTH_MACRO_LIBS)" EQUIV_DEFINES="$$defines" EQUIV_RESET="$$reset" \
	      EQUIV_RESET_CYCLES=$(EQUIV_TOP_RESET_CYCLES) EQUIV_RSS_GB=$(EQUIV_RSS_GB) $(EQUIV) $$unit $$netlist \
	      $(EQUIV_DIR)/$$unit $$list $$hints >$(EQUIV_DIR)/$$unit.txt 2>&1 || status=1; \
	    cat $(EQUIV_DIR)/$$unit.txt; \
	    grep -E '^equiv: (PASS|FAIL)' $(EQUIV_DIR)/$$unit.txt >>$(EQUIV_DIR)/summary.txt || \
	      { echo "equiv: FAIL $$unit: no verdict" >>$(EQUIV_DIR)/summary.txt; status=1; }; \
	  done; \
	  echo "equiv: summary"; cat $(EQUIV_DIR)/summary.txt; \
	  exit $$status

# Gate-level tests of the top at the smallest tested configuration, outside CI
# Each test of GLS_TESTS (name:seed[:plusarg...]) first runs on the RTL through
# the same harness wrapper. The synthesis list holds absolute paths, because
# relative ones are taken from the folder above the list.
GLS_DIR = $(BUILD_DIR)/gls
GLS_DEFINES ?= ALP_CORES=1 ALP_SLICES=1 ALP_WALKERS=4 ALP_DTLB=16
GLS_TESTS ?= short_paths:1 fence_random:4:+rounds=120
GLS_NETLIST = $(GLS_DIR)/synth/alp_gls_top.v
GLS_CELL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GLS_SIM_ARGS = +define+ALP_DUT=alp_gls_dut $(addprefix +define+,$(GLS_DEFINES))

gls:
	@echo "gls: $(words $(GLS_TESTS)) tests on the RTL and on the netlist ($(GLS_DEFINES))"
	@test -n "$(FLOW_HOME)" || { echo "gls: FLOW_HOME is not set"; exit 1; }
	mkdir -p $(GLS_DIR)
	$(call write_top_list,$(GLS_DIR)/synth.f)
	@cd $(TOP_DIR) && for entry in $(GLS_TESTS); do \
	  set -- $$(echo $$entry | tr ':' ' '); name=$$1; seed=$$2; shift 2; \
	  echo "gls: $$name on the RTL through the wrapper"; \
	  $(SIM) $(GLS_DIR)/rtl_$$name.log dv/gls/rtl.f tb_sys $$seed $(GLS_SIM_ARGS) +test=$$name "$$@" && \
	    grep -q "^PASS $$name\$$" $(GLS_DIR)/rtl_$$name.log && \
	    echo "gls: PASS $$name on the RTL" || \
	    { echo "gls: FAIL $$name on the RTL, see $(GLS_DIR)/rtl_$$name.log"; exit 1; }; \
	done
	cd $(TOP_DIR) && $(SYNTH_ENV) $(SYNTH) alp_gls_top $(GLS_DIR)/synth syn/alp_top.sdc $(GLS_DIR)/synth.f \
	  synth $(GLS_DEFINES)
	@cd $(TOP_DIR) && status=0; for entry in $(GLS_TESTS); do \
	  set -- $$(echo $$entry | tr ':' ' '); name=$$1; seed=$$2; shift 2; \
	  $(GLS) $(GLS_DIR)/gate_$$name.log dv/gls/gate.f $(GLS_NETLIST) $(GLS_CELL_DIR) tb_sys $$seed \
	    $(GLS_SIM_ARGS) +test=$$name "$$@" && grep -q "^PASS $$name\$$" $(GLS_DIR)/gate_$$name.log && \
	    echo "gls: PASS $$name on the netlist" || \
	    { echo "gls: FAIL $$name on the netlist, see $(GLS_DIR)/gate_$$name.log"; status=1; }; \
	done; exit $$status

clean:
	rm -rf $(BUILD_DIR)
