SYN_WORK  := $(abspath $(BUILD))/syn
SYN_CORES ?= 4
SYN_TOP   ?= knp_ifu
ORFS = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(SYN_WORK) NUM_CORES=$(SYN_CORES) \
	DESIGN_NAME=$(SYN_TOP) DESIGN_NICKNAME=$(SYN_TOP)

.PHONY: synth synth-flow-home

synth-flow-home:
	@test -n "$(FLOW_HOME)" || { echo "FAIL synth: FLOW_HOME is not set"; exit 1; }
	@test -f "$(FLOW_HOME)/Makefile" || { echo "FAIL synth: no flow in $(FLOW_HOME)"; exit 1; }

# synthesis and slow-corner timing of the full-size design, or of one unit
# at full size with SYN_TOP (make synth SYN_TOP=knp_icache)
synth: synth-flow-home
	mkdir -p $(SYN_WORK)
	TMPDIR=/tmp $(ORFS) synth
	TMPDIR=/tmp $(ORFS) run RUN_SCRIPT=$(CURDIR)/syn/timing.tcl RUN_LOG_NAME_STEM=knp_synth_timing
	syn/figures $(SYN_WORK)/reports/asap7/$(SYN_TOP)/base/knp_synth_timing.rpt
