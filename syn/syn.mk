SYN_WORK  := $(abspath $(BUILD))/syn
SYN_CORES ?= 4
SYN_TOP   ?= knp_ifu
ORFS = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(SYN_WORK) NUM_CORES=$(SYN_CORES) \
	KNP_UNIT=$(SYN_TOP)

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

# place and route, one unit at a time
PNR_WORK  := $(abspath $(BUILD))/pnr
PNR_CORES ?= 2
PNR_UNITS ?= knp_regs knp_align knp_dec knp_uq knp_ftq knp_bpu knp_itlb \
	knp_icache knp_btb knp_perc knp_ind knp_uc
PNR_FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(PNR_WORK) NUM_CORES=$(PNR_CORES)

.PHONY: pnr gate $(addprefix pnr-,$(PNR_UNITS))

# every unit runs, and the target fails if any one of them does
pnr: synth-flow-home
	@failed=; \
	for unit in $(PNR_UNITS); do \
	  $(MAKE) --no-print-directory pnr-$$unit || failed="$$failed $$unit"; \
	done; \
	$(MAKE) --no-print-directory gate || failed="$$failed gate"; \
	if [ -n "$$failed" ]; then echo "FAIL pnr:$$failed"; exit 1; fi; \
	echo "PASS pnr"

$(addprefix pnr-,$(PNR_UNITS)): pnr-%: synth-flow-home
	mkdir -p $(PNR_WORK)/logs
	TMPDIR=/tmp $(PNR_FLOW) KNP_UNIT=$* finish >$(PNR_WORK)/logs/$*.log 2>&1 || \
	  { echo "FAIL pnr $*: flow stopped, see $(PNR_WORK)/logs/$*.log"; exit 1; }
	TMPDIR=/tmp $(PNR_FLOW) KNP_UNIT=$* run RUN_SCRIPT=$(CURDIR)/syn/pnr_report.tcl \
	  RUN_LOG_NAME_STEM=knp_pnr >>$(PNR_WORK)/logs/$*.log 2>&1 || \
	  { echo "FAIL pnr $*: report stopped, see $(PNR_WORK)/logs/$*.log"; exit 1; }
	syn/pnr_figures $(PNR_WORK) $*

# the synthesized register block in Icarus, started from unknown state
GATE_NETLIST = $(PNR_WORK)/results/asap7/knp_regs/base/1_2_yosys.v
GATE_CELLS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
	$(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v

gate: synth-flow-home
	@command -v iverilog >/dev/null || { echo "FAIL regs_gate: iverilog not found"; exit 1; }
	mkdir -p $(PNR_WORK)/logs $(BUILD)/gate
	TMPDIR=/tmp $(PNR_FLOW) KNP_UNIT=knp_regs synth >$(PNR_WORK)/logs/knp_regs_synth.log 2>&1 || \
	  { echo "FAIL regs_gate: synthesis stopped, see $(PNR_WORK)/logs/knp_regs_synth.log"; exit 1; }
	iverilog -g2012 -s tb_regs_gate -o $(BUILD)/gate/tb_regs_gate \
	  dv/gate/tb_regs_gate.sv $(GATE_NETLIST) $(GATE_CELLS) 2>$(BUILD)/gate/iverilog.log || \
	  { echo "FAIL regs_gate: netlist does not build, see $(BUILD)/gate/iverilog.log"; exit 1; }
	vvp -n $(BUILD)/gate/tb_regs_gate | tee $(BUILD)/gate/regs_gate.log
	@grep -q '^PASS' $(BUILD)/gate/regs_gate.log && ! grep -q '^FAIL' $(BUILD)/gate/regs_gate.log
