# Layout and equivalence tool commands. The layout recipes in pnr/pnr.mk reach
# synthesis, the router and the equivalence checker only through these variables.

PNR_LIB_DIR = $(FLOW_HOME)/platforms/asap7/lib/NLDM
PNR_CORNER_LIBS_WC = SEQ_RVT_SS_nldm_220123.lib AO_RVT_SS_nldm_211120.lib.gz \
  INVBUF_RVT_SS_nldm_220122.lib.gz OA_RVT_SS_nldm_211120.lib.gz SIMPLE_RVT_SS_nldm_211120.lib.gz
PNR_LIBS = $(addprefix $(PNR_LIB_DIR)/asap7sc7p5t_,$(PNR_CORNER_LIBS_WC)) \
  $(PNR_LIB_DIR)/fakeregfile_64x64.lib
PNR_THREADS ?= 4

# Synthesis for layout: slow corner, macro library last as the first sets the
# time unit, registers kept in their own polarity for the equivalence proof
PNR_SYNTH_CMD = gatesyn --threads $(PNR_THREADS) --same-polarity \
  $(addprefix --lib ,$(PNR_LIBS)) \
  --dont-use '*x1p*_ASAP7*' --dont-use '*xp*_ASAP7*' --dont-use 'SDF*' --dont-use 'ICG*' \
  --tie-cells TIELOx1_ASAP7_75t_R L TIEHIx1_ASAP7_75t_R H
PNR_SYNTH_SDC = --sdc
PNR_SYNTH_STAGES = --stages
PNR_SYNTH_PARAM = -G
PNR_SYNTH_KEEP_UNITS = --hierarchical --keep-ports

# Gate-level simulation with the kit's cell models, whose timing checks are left out
PNR_GATE_SIM_OPTS = -nospecify

# Stock OpenROAD flow with the router in place of openroad
PNR_ROUTER = $(shell command -v laypnr)
PNR_FLOW_CMD = $(MAKE) -f $(FLOW_HOME)/Makefile OPENROAD_EXE=$(PNR_ROUTER)

# Equivalence: word-level reference of the RTL, then the proof from a job file
PNR_REF_CMD = gatesyn ref $(addprefix --lib ,$(PNR_LIBS))
PNR_EQ_CMD = eqcheck --config
export PNR_EQ_WALL_S ?= 3600

# Job file of one proof: TOP, then the libraries
PNR_EQ_JOB_CMD = tools/pnr_eq_job.sh

.PHONY: pnr-tools-check
pnr-tools-check:
	@for tool in gatesyn laypnr eqcheck; do \
	  command -v $$tool >/dev/null || { echo "missing tool: $$tool"; exit 1; }; \
	done
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }

# Egress units: the run table's register file is the 128-word macro, whose library
# comes after the others like the 64-word one
PNR_EGRESS_LIBS = $(PNR_LIBS) $(PNR_LIB_DIR)/fakeregfile_128x64.lib
PNR_EGRESS_SYNTH_CMD = $(PNR_SYNTH_CMD) --lib $(PNR_LIB_DIR)/fakeregfile_128x64.lib
PNR_EGRESS_REF_CMD = $(PNR_REF_CMD) --lib $(PNR_LIB_DIR)/fakeregfile_128x64.lib

# Gate-level run of the egress scheduler: the shipped build flat, synthesized as the
# egress units are
PNR_GATE_EGRESS_SYNTH_CMD = TMPDIR=$${TMPDIR:-/tmp} $(PNR_EGRESS_SYNTH_CMD)
