# Tool commands for the Makefile. Every command line of the team's simulator and
# synthesis tools is kept here, so a change of tools touches this folder alone.

# Simulator: compiles and runs in one call, exits 1 on $error or a failed assertion
SIM_CMD := poppy sim
SIM_RANDOM_INIT := --two-state=random:{seed} --two-state-module {module}
SIM_PARAM := -G{name}={value}

# Synthesis lint for make elab: refuses latches, combinational loops, undriven and
# multiply driven nets under the hand-written-RTL rule set
ELAB_CMD = gatesyn lint --top dnd_top --rules chip --no-latches --portable
# The egress build's register files are macros, read from their simulation models as
# trusted files
ELAB_EGRESS_CMD = gatesyn lint --top dnd_egress_top --rules chip --no-latches --portable \
  --ours dv/models/fakeregfile_64x64.sv --ours dv/models/fakeregfile_128x64.sv
ELAB_PARAM = -G

# A line of this form in a simulator log means the sources did not build
SIM_BUILD_ERROR_RE := ^[^ :]+:[0-9]+: error:

# Synthesis of one build: TOP FILE_LIST SDC OUT_DIR LIB_DIR THREADS RESET [NAME=VALUE ..].
# abc writes its scratch files below TMPDIR.
SYN_CMD = TMPDIR=$${TMPDIR:-/tmp} gatesyn tools/synth.tcl
SYN_LIB_DIR ?= $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYN_THREADS ?= 4

.PHONY: tools-check
tools-check:
	@for tool in poppy gatesyn; do \
	  command -v $$tool >/dev/null || { echo "missing tool: $$tool"; exit 1; }; \
	done
include tools/pnr.mk
