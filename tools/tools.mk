# Tool commands

TOOLS_DIR := $(dir $(lastword $(MAKEFILE_LIST)))

# Simulation
SIM_RUN ?= $(TOOLS_DIR)sim.sh

# Synthesis lint of one top: $(1) top, $(2) list flag, $(3) file list
ELAB_CHECK = gatesyn lint --top $(1) --rules chip --no-latches -I $(RTL_DIR) $(2) $(3)

# Synthesis of one top
SYNTH_RUN ?= $(TOOLS_DIR)synth.sh

# Tool versions
TOOL_VERSIONS = gatesyn --version && poppy --version && eqcheck --version && laypnr -version < /dev/null
