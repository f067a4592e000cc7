# Layout of the unit harnesses: synthesis, the stock flow, equivalence, reports

PNR_UNITS ?= time_counter loop_filter
PNR_BUILD := $(BUILD)/pnr
PNR_CONFIG := $(abspath pnr/config.mk)
PNR_SDC := $(abspath pnr/dnd_unit.sdc)
NUM_CORES ?= 4

pnr_top = dnd_$(1)_pnr
pnr_work = $(abspath $(PNR_BUILD)/$(1))
pnr_results = $(call pnr_work,$(1))/results/asap7/$(1)/base
pnr_flow_args = DESIGN_CONFIG=$(PNR_CONFIG) WORK_HOME=$(call pnr_work,$(1)) \
  PNR_TOP=$(call pnr_top,$(1)) PNR_NAME=$(1) PNR_SDC=$(PNR_SDC) \
  SYNTH_NETLIST_FILES=$(call pnr_work,$(1))/synth/netlist.v NUM_CORES=$(NUM_CORES)

.PHONY: pnr pnr-report $(addprefix pnr-,$(PNR_UNITS))
.SECONDARY:

pnr: $(addprefix pnr-,$(PNR_UNITS))
	$(MAKE) pnr-report

pnr-report:
	$(PYTHON) pnr/pnr_report.py $(addprefix $(PNR_BUILD)/,$(PNR_UNITS))

$(addprefix pnr-,$(PNR_UNITS)): pnr-%: $(PNR_BUILD)/%/eq.pass

# Synthesis of one harness
$(PNR_BUILD)/%/synth/netlist.v: pnr/dnd_%_pnr.sv $(PNR_SDC) $(RTL_F) | pnr-tools-check
	rm -rf $(PNR_BUILD)/$*/synth
	mkdir -p $(PNR_BUILD)/$*/synth
	$(PNR_SYNTH_CMD) --top $(call pnr_top,$*) $(PNR_SYNTH_SDC) $(PNR_SDC) \
	  $(PNR_SYNTH_STAGES) $(PNR_BUILD)/$*/synth/stages -o $@.tmp \
	  -f $(RTL_F) pnr/dnd_$*_pnr.sv > $(PNR_BUILD)/$*/synth/synth.log 2>&1
	mv $@.tmp $@

# Place and route
# The netlist and SDC are placed where the flow's synthesis would leave them and
# named to make with -o, so the flow starts from them and never resynthesizes.
$(PNR_BUILD)/%/flow.done: $(PNR_BUILD)/%/synth/netlist.v pnr/config.mk pnr/reset_hold_off.tcl pnr/reset_release.tcl pnr/final_report.tcl
	rm -rf $(addprefix $(call pnr_work,$*)/,results logs reports objects) $@
	mkdir -p $(call pnr_results,$*)
	cp $(PNR_BUILD)/$*/synth/netlist.v $(call pnr_results,$*)/1_2_yosys.v
	cp $(PNR_SDC) $(call pnr_results,$*)/1_2_yosys.sdc
	$(PNR_FLOW_CMD) $(call pnr_flow_args,$*) \
	  -o $(call pnr_results,$*)/1_2_yosys.v -o $(call pnr_results,$*)/1_2_yosys.sdc finish \
	  > $(PNR_BUILD)/$*/flow.log 2>&1
	touch $@

# Equivalence of the routed netlist with its RTL
$(PNR_BUILD)/%/eq.pass: $(PNR_BUILD)/%/flow.done
	rm -rf $(PNR_BUILD)/$*/eq $@
	mkdir -p $(PNR_BUILD)/$*/eq/in
	cp -r $(PNR_BUILD)/$*/synth/stages $(PNR_BUILD)/$*/eq/in/stages
	cp $(call pnr_results,$*)/6_final.v $(PNR_BUILD)/$*/eq/in/net.v
	$(PNR_REF_CMD) --top $(call pnr_top,$*) -o $(PNR_BUILD)/$*/eq/in/ref.v \
	  -f $(RTL_F) pnr/dnd_$*_pnr.sv > $(PNR_BUILD)/$*/eq/ref.log 2>&1
	$(PNR_EQ_JOB_CMD) $(call pnr_top,$*) $(PNR_LIBS) > $(PNR_BUILD)/$*/eq/job.yaml
	cd $(PNR_BUILD)/$*/eq && $(PNR_EQ_CMD) job.yaml > run.log 2>&1 \
	  || { echo "equivalence of $* not proved, see $(PNR_BUILD)/$*/eq/run.log"; exit 1; }
	touch $@
