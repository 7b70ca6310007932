# Synthesis and slow-corner static timing on ASAP7
SYN_WORK := $(abspath $(BUILD))/syn
# FLOW_HOME comes from the environment of the machine that has the flow

.PHONY: synth
synth:
	@test -n "$(FLOW_HOME)" -a -f "$(FLOW_HOME)/Makefile" || { echo "synth: FLOW_HOME does not point at the OpenROAD flow scripts" >&2; exit 1; }
	@mkdir -p $(SYN_WORK)
	$(MAKE) -C $(SYN_WORK) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(VT_ROOT)/syn/config.mk \
	  WORK_HOME=$(SYN_WORK) NUM_CORES=$$(nproc) TMPDIR=/tmp synth
	cd $(SYN_WORK) && $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(VT_ROOT)/syn/config.mk \
	  WORK_HOME=$(SYN_WORK) print-PLATFORM_DIR print-WC_LIB_FILES > $(SYN_WORK)/vars.txt
	SYN_WORK=$(SYN_WORK) sta -no_init -exit $(VT_ROOT)/syn/sta.tcl > $(SYN_WORK)/sta.rpt 2>&1
	$(PYTHON) $(VT_ROOT)/scripts/synth_report.py $(SYN_WORK)
