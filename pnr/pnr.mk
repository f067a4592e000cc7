# Layout of the unit harnesses: synthesis, the stock flow, equivalence, reports

# Units of the default build, then the units whose RTL or parameters differ in another
# shipped build, named UNIT_BUILD. DRIFT_EN changes the holdover memory and the build
# register, and REGEN_EN the build register alone (noregen leaves the regenerator out).
# Every other unit is the same in all three builds. Besides wiring, dnd_top holds only
# the reset synchronizer.
PNR_UNITS ?= time_counter tick_gen ingress_port merge_queue servo phase_detector \
  outlier_gate loop_filter holdover source_select regenerator regs \
  holdover_nodrift regs_nodrift regs_noregen reset_sync
PNR_BUILD := $(BUILD)/pnr
PNR_CONFIG := $(abspath pnr/config.mk)
PNR_SDC := $(abspath pnr/dnd_unit.sdc)
NUM_CORES ?= 4

# Harness and top parameters of a layout
# A UNIT_BUILD layout synthesizes the harness of UNIT with the top parameters of that
# build, PARAMS_BUILD of the Makefile.
pnr_build = $(filter $(SHIPPED_BUILDS),$(lastword $(subst _, ,$(1))))
pnr_unit = $(patsubst %_$(call pnr_build,$(1)),%,$(1))
pnr_top = dnd_$(call pnr_unit,$(1))_pnr
pnr_harness = pnr/harness/$(call pnr_top,$(1)).sv
pnr_params = $(addprefix $(PNR_SYNTH_PARAM) ,$(PARAMS_$(call pnr_build,$(1))))

pnr_work = $(abspath $(PNR_BUILD)/$(1))
pnr_results = $(call pnr_work,$(1))/results/asap7/$(1)/base
pnr_flow_args = DESIGN_CONFIG=$(PNR_CONFIG) WORK_HOME=$(call pnr_work,$(1)) \
  PNR_TOP=$(call pnr_top,$(1)) PNR_NAME=$(1) PNR_SDC=$(PNR_SDC) \
  SYNTH_NETLIST_FILES=$(call pnr_work,$(1))/synth/netlist.v NUM_CORES=$(NUM_CORES) \
  $(PNR_FLOW_VARS_$(1))

# Flow settings of one unit
# The reset synchronizer drives its output straight from a flop and an inverter, and
# detailed routing left that path 0.5 ps short of hold at BC after a repair that met
# it. Its hold repair keeps 20 ps in hand.
PNR_FLOW_VARS_reset_sync = HOLD_SLACK_MARGIN=20

.PHONY: pnr pnr-report $(addprefix pnr-,$(PNR_UNITS))
.SECONDARY:
.SECONDEXPANSION:

# Every unit is taken as far as it goes before the report, which fails on any miss
pnr:
	status=0; $(MAKE) -k $(addprefix pnr-,$(PNR_UNITS) $(PNR_EGRESS_UNITS)) || status=1; \
	$(MAKE) pnr-report || status=1; exit $$status

pnr-report:
	$(PYTHON) pnr/pnr_report.py $(addprefix $(PNR_BUILD)/,$(PNR_UNITS) $(PNR_EGRESS_UNITS))

$(addprefix pnr-,$(PNR_UNITS)): pnr-%: $(PNR_BUILD)/%/eq.pass

# Synthesis of one harness, again whenever any RTL file changes
$(PNR_BUILD)/%/synth/netlist.v: $$(call pnr_harness,$$*) $(PNR_SDC) $(RTL_F) $(RTL_SOURCES) | pnr-tools-check
	rm -rf $(PNR_BUILD)/$*/synth
	mkdir -p $(PNR_BUILD)/$*/synth
	$(PNR_SYNTH_CMD) --top $(call pnr_top,$*) $(call pnr_params,$*) $(PNR_SYNTH_SDC) $(PNR_SDC) \
	  $(PNR_SYNTH_STAGES) $(PNR_BUILD)/$*/synth/stages -o $@.tmp \
	  -f $(RTL_F) $(call pnr_harness,$*) > $(PNR_BUILD)/$*/synth/synth.log 2>&1
	mv $@.tmp $@

# Place and route
# The netlist and SDC are placed where the flow's synthesis would leave them and
# named to make with -o, so the flow starts from them and never resynthesizes. The
# flow runs serially, because its make rules race under a job server.
$(PNR_BUILD)/%/flow.done: $(PNR_BUILD)/%/synth/netlist.v pnr/config.mk pnr/reset_hold_off.tcl pnr/reset_release.tcl pnr/final_report.tcl
	rm -rf $(addprefix $(call pnr_work,$*)/,results logs reports objects) $@
	mkdir -p $(call pnr_results,$*)
	cp $(PNR_BUILD)/$*/synth/netlist.v $(call pnr_results,$*)/1_2_yosys.v
	cp $(PNR_SDC) $(call pnr_results,$*)/1_2_yosys.sdc
	$(PNR_FLOW_CMD) -j1 $(call pnr_flow_args,$*) \
	  -o $(call pnr_results,$*)/1_2_yosys.v -o $(call pnr_results,$*)/1_2_yosys.sdc finish \
	  > $(PNR_BUILD)/$*/flow.log 2>&1
	touch $@

# Equivalence of the routed netlist with its RTL
$(PNR_BUILD)/%/eq.pass: $(PNR_BUILD)/%/flow.done
	rm -rf $(PNR_BUILD)/$*/eq $@
	mkdir -p $(PNR_BUILD)/$*/eq/in
	cp -r $(PNR_BUILD)/$*/synth/stages $(PNR_BUILD)/$*/eq/in/stages
	cp $(call pnr_results,$*)/6_final.v $(PNR_BUILD)/$*/eq/in/net.v
	$(PNR_REF_CMD) --top $(call pnr_top,$*) $(call pnr_params,$*) -o $(PNR_BUILD)/$*/eq/in/ref.v \
	  -f $(RTL_F) $(call pnr_harness,$*) > $(PNR_BUILD)/$*/eq/ref.log 2>&1
	$(PNR_EQ_JOB_CMD) $(call pnr_top,$*) $(PNR_LIBS) > $(PNR_BUILD)/$*/eq/job.yaml
	cd $(PNR_BUILD)/$*/eq && $(PNR_EQ_CMD) job.yaml > run.log 2>&1 \
	  || { echo "equivalence of $* not proved, see $(PNR_BUILD)/$*/eq/run.log"; exit 1; }
	touch $@

# Egress scheduler units of the shipped build
# The eight ports are the same RTL and differ only in which change-time compare they
# read, so one port engine, commit unit, selector and list RAM stand for all eight. The
# list RAM layout holds the two register-file macros of one port. dnd_egress_top adds
# only wiring, the reset synchronizer (laid out as reset_sync) and the reset gating of
# the grant and gate outputs.
PNR_EGRESS_UNITS ?= egress_time egress_remainder egress_commit egress_port egress_selector \
  egress_regs egress_list_ram
PNR_EGRESS_NETLISTS := $(foreach unit,$(PNR_EGRESS_UNITS),$(PNR_BUILD)/$(unit)/synth/netlist.v)
PNR_EGRESS_PROOFS := $(foreach unit,$(PNR_EGRESS_UNITS),$(PNR_BUILD)/$(unit)/eq.pass)

# The list RAM is two macros and about a hundred cells. Its core is sized for room
# around the macros, which egress_list_ram_macros.tcl places with their pins inward.
PNR_FLOW_VARS_egress_list_ram = CORE_UTILIZATION=20 \
  MACRO_PLACEMENT_TCL=$(abspath pnr/egress_list_ram_macros.tcl)
$(PNR_BUILD)/egress_list_ram/flow.done: pnr/egress_list_ram_macros.tcl

# The remainder unit brings out all 24 client ports, 2,234 pins on 1,700 cells, so its
# die is set by the pins and not by the cells
PNR_FLOW_VARS_egress_remainder = CORE_UTILIZATION=10

.PHONY: pnr-egress pnr-egress-report $(addprefix pnr-,$(PNR_EGRESS_UNITS))

pnr-egress:
	status=0; $(MAKE) -k $(addprefix pnr-,$(PNR_EGRESS_UNITS)) || status=1; \
	$(MAKE) pnr-egress-report || status=1; exit $$status

pnr-egress-report:
	$(PYTHON) pnr/pnr_report.py $(addprefix $(PNR_BUILD)/,$(PNR_EGRESS_UNITS))

$(addprefix pnr-,$(PNR_EGRESS_UNITS)): pnr-%: $(PNR_BUILD)/%/eq.pass

$(PNR_EGRESS_NETLISTS): $(PNR_BUILD)/%/synth/netlist.v: $$(call pnr_harness,$$*) $(PNR_SDC) $(EGRESS_F) $(RTL_SOURCES) | pnr-tools-check
	rm -rf $(PNR_BUILD)/$*/synth
	mkdir -p $(PNR_BUILD)/$*/synth
	$(PNR_EGRESS_SYNTH_CMD) --top $(call pnr_top,$*) $(PNR_SYNTH_SDC) $(PNR_SDC) \
	  $(PNR_SYNTH_STAGES) $(PNR_BUILD)/$*/synth/stages -o $@.tmp \
	  -f $(EGRESS_F) $(call pnr_harness,$*) > $(PNR_BUILD)/$*/synth/synth.log 2>&1
	mv $@.tmp $@

$(PNR_EGRESS_PROOFS): $(PNR_BUILD)/%/eq.pass: $(PNR_BUILD)/%/flow.done
	rm -rf $(PNR_BUILD)/$*/eq $@
	mkdir -p $(PNR_BUILD)/$*/eq/in
	cp -r $(PNR_BUILD)/$*/synth/stages $(PNR_BUILD)/$*/eq/in/stages
	cp $(call pnr_results,$*)/6_final.v $(PNR_BUILD)/$*/eq/in/net.v
	$(PNR_EGRESS_REF_CMD) --top $(call pnr_top,$*) -o $(PNR_BUILD)/$*/eq/in/ref.v \
	  -f $(EGRESS_F) $(call pnr_harness,$*) > $(PNR_BUILD)/$*/eq/ref.log 2>&1
	$(PNR_EQ_JOB_CMD) $(call pnr_top,$*) $(PNR_EGRESS_LIBS) > $(PNR_BUILD)/$*/eq/job.yaml
	cd $(PNR_BUILD)/$*/eq && $(PNR_EQ_CMD) job.yaml > run.log 2>&1 \
	  || { echo "equivalence of $* not proved, see $(PNR_BUILD)/$*/eq/run.log"; exit 1; }
	touch $@

# Gate-level smoke run of the default build
# Synthesis keeps the units and their ports, so that the stand-in dnd_top can drive
# the interface instances that the testbench's trace reads inside the block.
PNR_GATE := $(PNR_BUILD)/gate
PNR_TOP_SDC ?= syn/dnd.sdc
PNR_CELL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
PNR_CELL_MODELS = $(sort $(wildcard $(PNR_CELL_DIR)/*RVT*.v)) $(PNR_CELL_DIR)/empty.v
PNR_GATE_TIMEOUT ?= 14400

.PHONY: pnr-gate

pnr-gate: $(PNR_GATE)/netlist.v
	$(PYTHON) pnr/make_shim.py $< $(PNR_GATE)/dnd_top_shim.sv
	rm -rf $(PNR_GATE)/top $(PNR_GATE)/runs
	mkdir -p $(PNR_GATE)/top
	{ grep -E '_pkg\.sv$$|^rtl/if/' $(RTL_F); \
	  printf '%s\n' $(PNR_CELL_MODELS) $< pnr/gate/dnd_gate_known_chk.sv $(PNR_GATE)/dnd_top_shim.sv; \
	  grep -v -E '^-f rtl/|^dv/checkers/' dv/top/tb.f; } > $(PNR_GATE)/top/tb.f
	grep -E '^smoke[[:space:]]+[0-9]+[[:space:]]+@check_trace$$' dv/top/tests.txt > $(PNR_GATE)/top/tests.txt
	$(PYTHON) dv/scripts/run_tests.py $(PNR_GATE)/top --sim="$(SIM_CMD) $(PNR_GATE_SIM_OPTS)" \
	  --random-init="$(SIM_RANDOM_INIT)" --param="$(SIM_PARAM)" \
	  --build $(PNR_GATE)/runs --jobs 1 --timeout $(PNR_GATE_TIMEOUT)

$(PNR_GATE)/netlist.v: $(RTL_F) $(PNR_TOP_SDC) | pnr-tools-check
	mkdir -p $(PNR_GATE)
	$(PNR_SYNTH_CMD) $(PNR_SYNTH_KEEP_UNITS) --top dnd_top $(PNR_SYNTH_SDC) $(PNR_TOP_SDC) \
	  -o $@.tmp -f $(RTL_F) > $(PNR_GATE)/synth.log 2>&1
	sed 's/^module dnd_top(/module dnd_top_netlist(/' $@.tmp > $@
	rm $@.tmp

# Gate-level run of the egress scheduler
# The shipped build is synthesized flat at the slow corner, with its register files left
# as macros that the simulation models of dv/models stand in for. The testbench reads
# only the ports, so a stand-in dnd_egress_top around the netlist takes the RTL's place,
# and the port checker and the known-output check bind to it. The checkers of the inner
# units have nothing to bind to and are left out.
PNR_GATE_EGRESS := $(PNR_BUILD)/gate_egress
PNR_GATE_EGRESS_SDC ?= syn/dnd_egress.sdc
PNR_GATE_EGRESS_TEST ?= e3_lane_loss_drop
PNR_GATE_EGRESS_SUITE := dv/egress/egress_top
PNR_GATE_EGRESS_SOURCES := $(shell cat $(EGRESS_F))

.PHONY: pnr-gate-egress

pnr-gate-egress: $(PNR_GATE_EGRESS)/netlist.v
	$(PYTHON) pnr/make_egress_shim.py $< $(PNR_GATE_EGRESS)/dnd_egress_top_shim.sv
	rm -rf $(PNR_GATE_EGRESS)/egress_top $(PNR_GATE_EGRESS)/runs
	mkdir -p $(PNR_GATE_EGRESS)/egress_top
	{ grep -E '_pkg\.sv$$' $(EGRESS_F); \
	  printf '%s\n' $(PNR_CELL_MODELS) $< pnr/gate/dnd_gate_known_chk.sv \
	    pnr/gate/dnd_egress_gate_known_bind.sv $(PNR_GATE_EGRESS)/dnd_egress_top_shim.sv; \
	  grep -v -E '^-f rtl/|^dv/egress/checkers/' $(PNR_GATE_EGRESS_SUITE)/tb.f; \
	  grep -E '^dv/egress/checkers/dnd_egress_top_' $(PNR_GATE_EGRESS_SUITE)/tb.f; \
	} > $(PNR_GATE_EGRESS)/egress_top/tb.f
	grep -E '^$(PNR_GATE_EGRESS_TEST)[[:space:]]+[0-9]+[[:space:]]*$$' \
	  $(PNR_GATE_EGRESS_SUITE)/tests.txt > $(PNR_GATE_EGRESS)/egress_top/tests.txt
	$(PYTHON) dv/scripts/run_tests.py $(PNR_GATE_EGRESS)/egress_top \
	  --sim="$(SIM_CMD) $(PNR_GATE_SIM_OPTS)" --random-init="$(SIM_RANDOM_INIT)" \
	  --param="$(SIM_PARAM)" --build $(PNR_GATE_EGRESS)/runs --jobs 1 --timeout $(PNR_GATE_TIMEOUT)

$(PNR_GATE_EGRESS)/netlist.v: $(EGRESS_F) $(PNR_GATE_EGRESS_SOURCES) $(PNR_GATE_EGRESS_SDC) | pnr-tools-check
	mkdir -p $(PNR_GATE_EGRESS)
	$(PNR_GATE_EGRESS_SYNTH_CMD) --top dnd_egress_top $(PNR_SYNTH_SDC) $(PNR_GATE_EGRESS_SDC) \
	  -o $@.tmp -f $(EGRESS_F) > $(PNR_GATE_EGRESS)/synth.log 2>&1
	sed 's/^module dnd_egress_top(/module dnd_egress_top_netlist(/' $@.tmp > $@
	rm $@.tmp
