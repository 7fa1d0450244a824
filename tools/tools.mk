# Tool bindings for the make targets

# Simulation of unit and top-level tests
SIM := $(TOP_DIR)/tools/sim_run.sh

# Elaboration check of the whole design, RAM macros kept as black boxes
ELAB_CMD = gatesyn lint --top alp_top --rules chip --no-latches \
  $(addprefix --ours ,$(MACRO_MODELS)) $(addprefix --blackbox ,$(RAM_MACROS)) -f $(RTL_LIST)

# The same at every tested core and slice count, through the gate-level wrapper, which
# also refuses a read that can pass the end of an array
ELAB_SIZES_CMD = $(TOP_DIR)/tools/elab_sizes.sh $(BUILD_DIR)/elab $(MACRO_LIST) $(RTL_LIST) \
  dv/gls/alp_gls_pkg.sv dv/gls/alp_gls_top.sv

TOOLS_VERSIONS = poppy --version; gatesyn --version; laypnr -version; eqcheck --version

# Synthesis of the top and of each unit, and the summary of their reports
SYNTH := $(TOP_DIR)/tools/synth_run.sh
SYNTH_SUMMARY := python3 $(TOP_DIR)/tools/synth_summary.py

# Layout of each unit
include $(TOP_DIR)/tools/pnr.mk

# Equivalence of a netlist against the RTL
EQUIV := $(TOP_DIR)/tools/equiv_run.sh

# Gate-level simulation of one test on the platform's cell models
GLS := $(TOP_DIR)/tools/gls_run.sh
