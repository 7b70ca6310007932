# Synthesis, slow-corner static timing and unit layout on ASAP7
SYN_WORK := $(abspath $(BUILD))/syn
PNR_WORK := $(abspath $(BUILD))/pnr
# FLOW_HOME comes from the environment of the machine that has the flow

LAYOUT_UNITS := vt_axi vt_rsp vt_gtlb vt_nlc vt_arr vt_spa vt_fe vt_ctx vt_fnc vt_ptw vt_sda
PNR_UNITS ?= $(LAYOUT_UNITS)
PNR_CORES ?= 4
PNR_FLOW = $(MAKE) -j1 -C $(PNR_WORK) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(VT_ROOT)/syn/config.mk \
  WORK_HOME=$(PNR_WORK) TMPDIR=/tmp

.PHONY: synth synth-units pnr flow-home
flow-home:
	@test -n "$(FLOW_HOME)" -a -f "$(FLOW_HOME)/Makefile" || { echo "FLOW_HOME does not point at the OpenROAD flow scripts" >&2; exit 1; }

synth: flow-home
	@mkdir -p $(SYN_WORK)
	$(MAKE) -C $(SYN_WORK) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(VT_ROOT)/syn/config.mk \
	  WORK_HOME=$(SYN_WORK) NUM_CORES=$$(nproc) TMPDIR=/tmp synth
	cd $(SYN_WORK) && $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(VT_ROOT)/syn/config.mk \
	  WORK_HOME=$(SYN_WORK) print-PLATFORM_DIR print-WC_LIB_FILES > $(SYN_WORK)/vars.txt
	SYN_WORK=$(SYN_WORK) sta -no_init -exit $(VT_ROOT)/syn/sta.tcl > $(SYN_WORK)/sta.rpt 2>&1
	$(PYTHON) $(VT_ROOT)/scripts/synth_report.py $(SYN_WORK)

# every unit alone at full size
synth-units: $(addprefix synth-unit-,$(LAYOUT_UNITS))
	$(PYTHON) $(VT_ROOT)/scripts/layout_report.py --synth $(PNR_WORK) $(LAYOUT_UNITS:%=%.full)

synth-unit-%: flow-home
	@mkdir -p $(PNR_WORK)
	$(PNR_FLOW) VT_UNIT=$* VT_SIZE=full NUM_CORES=2 synth print-DESIGN_NICKNAME print-VERILOG_TOP_PARAMS \
	  > $(PNR_WORK)/$*.full.log 2>&1
	grep -E '^(DESIGN_NICKNAME|VERILOG_TOP_PARAMS):' $(PNR_WORK)/$*.full.log > $(PNR_WORK)/$*.full.vars

# slow-corner timing of one unit synthesized alone at full size
sta-unit-%: synth-unit-%
	$(PNR_FLOW) VT_UNIT=$* VT_SIZE=full print-WC_LIB_FILES > $(PNR_WORK)/$*.full.libs
	PNR_WORK=$(PNR_WORK) VT_UNIT=$* sta -no_init -exit $(VT_ROOT)/syn/sta_unit.tcl \
	  > $(PNR_WORK)/$*.full.sta.rpt 2>&1
	@grep -E '^worst slack' $(PNR_WORK)/$*.full.sta.rpt || { echo "no slack in $(PNR_WORK)/$*.full.sta.rpt"; exit 1; }

# units at their layout sizes, then the figures of every run
pnr: $(addprefix pnr-unit-,$(PNR_UNITS))
	$(PYTHON) $(VT_ROOT)/scripts/layout_report.py $(PNR_WORK) $(PNR_UNITS:%=%.chosen)

pnr-unit-%: flow-home
	@mkdir -p $(PNR_WORK)
	$(PNR_FLOW) VT_UNIT=$* NUM_CORES=$(PNR_CORES) finish print-DESIGN_NICKNAME print-VERILOG_TOP_PARAMS \
	  > $(PNR_WORK)/$*.chosen.log 2>&1
	grep -E '^(DESIGN_NICKNAME|VERILOG_TOP_PARAMS):' $(PNR_WORK)/$*.chosen.log > $(PNR_WORK)/$*.chosen.vars
