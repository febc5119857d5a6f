SYN_WORK  := $(abspath $(BUILD))/syn
SYN_CORES ?= $(JOBS)
SYN_TOP   ?= knp_ifu
ORFS = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(SYN_WORK) NUM_CORES=$(SYN_CORES) \
	KNP_UNIT=$(SYN_TOP)

.PHONY: synth synth-flow-home synth-budgets

synth-flow-home:
	@test -n "$(FLOW_HOME)" || { echo "FAIL synth: FLOW_HOME is not set"; exit 1; }
	@test -f "$(FLOW_HOME)/Makefile" || { echo "FAIL synth: no flow in $(FLOW_HOME)"; exit 1; }

# synthesis and slow-corner timing of the full-size design, or of one unit
# at full size with SYN_TOP (make synth SYN_TOP=knp_icache)
# The flow rebuilds a netlist's database when the SDC changes but not when
# the budget table that the SDC reads does, so a unit's database older than
# the table is removed first.
BUDGET_TABLE = syn/knp_budgets.tcl
stale-budgets = for db in $(1)/1_synth.odb $(1)/1_synth.sdc; do \
	  if [ -f $$db ] && [ $(BUDGET_TABLE) -nt $$db ]; then rm -f $(1)/1_synth.odb $(1)/1_synth.sdc; fi; \
	done

synth: synth-flow-home
	mkdir -p $(SYN_WORK)
	@if [ "$(SYN_TOP)" != knp_ifu ]; then \
	  $(call stale-budgets,$(SYN_WORK)/results/asap7/$(SYN_TOP)/base); \
	fi
	TMPDIR=/tmp $(ORFS) synth
	TMPDIR=/tmp $(ORFS) run RUN_SCRIPT=$(CURDIR)/syn/timing.tcl RUN_LOG_NAME_STEM=knp_synth_timing
	syn/figures $(SYN_WORK)/reports/asap7/$(SYN_TOP)/base/knp_synth_timing.rpt

# unit port budgets from the joined timing of the last make synth of knp_ifu
BUDGET_RESULTS = $(SYN_WORK)/results/asap7/knp_ifu/base
BUDGET_REPORTS = $(SYN_WORK)/reports/asap7/knp_ifu/base
BUDGET_FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(SYN_WORK) NUM_CORES=$(SYN_CORES) KNP_UNIT=knp_ifu

synth-budgets: synth-flow-home
	@for file in 1_synth.odb 1_synth.sdc 1_2_yosys.v 1_1_yosys_canonicalize.rtlil; do \
	  test -f $(BUDGET_RESULTS)/$$file || \
	    { echo "FAIL synth-budgets: no $$file in $(BUDGET_RESULTS), run make synth first"; exit 1; }; \
	done
	mkdir -p $(BUDGET_REPORTS)
	rm -f $(BUDGET_REPORTS)/knp_budget_ports.txt $(BUDGET_REPORTS)/knp_budget_paths.txt
	syn/budgets ports $(BUDGET_RESULTS) >$(BUDGET_REPORTS)/knp_budget_ports.txt
	TMPDIR=/tmp KNP_BUDGET_PORTS=$(BUDGET_REPORTS)/knp_budget_ports.txt \
	  KNP_BUDGET_PATHS=$(BUDGET_REPORTS)/knp_budget_paths.txt \
	  $(BUDGET_FLOW) run RUN_SCRIPT=$(CURDIR)/syn/budget_paths.tcl RUN_LOG_NAME_STEM=knp_budgets
	syn/budgets table $(BUDGET_REPORTS)/knp_budget_ports.txt $(BUDGET_REPORTS)/knp_budget_paths.txt \
	  $(BUDGET_RESULTS)/1_synth.sdc >syn/knp_budgets.tcl.tmp
	mv syn/knp_budgets.tcl.tmp syn/knp_budgets.tcl

# place and route, one unit at a time
PNR_WORK  := $(abspath $(BUILD))/pnr
PNR_CORES ?= $(JOBS)
PNR_UNITS ?= knp_regs knp_align knp_dec knp_uq knp_ftq knp_bpu knp_itlb \
	knp_icache knp_btb knp_perc knp_ind knp_uc
PNR_FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(PNR_WORK) NUM_CORES=$(PNR_CORES)

.PHONY: pnr gate gate-fakeram gate-top gate-top-netlist gate-top-reset gate-top-flat gate-top-smoke gate-align \
	$(addprefix pnr-,$(PNR_UNITS)) $(addprefix pnr-stopped-,$(PNR_UNITS))

# every unit runs, and the target fails if any one of them does
pnr: synth-flow-home
	@failed=; \
	for unit in $(PNR_UNITS); do \
	  $(MAKE) --no-print-directory pnr-$$unit || failed="$$failed $$unit"; \
	done; \
	$(MAKE) --no-print-directory gate || failed="$$failed gate"; \
	$(MAKE) --no-print-directory gate-top || failed="$$failed gate-top"; \
	if [ -n "$$failed" ]; then echo "FAIL pnr:$$failed"; exit 1; fi; \
	echo "PASS pnr"

$(addprefix pnr-,$(PNR_UNITS)): pnr-%: synth-flow-home
	mkdir -p $(PNR_WORK)/logs
	@$(call stale-budgets,$(PNR_WORK)/results/asap7/$*/base)
	TMPDIR=/tmp $(PNR_FLOW) KNP_UNIT=$* finish >$(PNR_WORK)/logs/$*.log 2>&1 || \
	  { echo "FAIL pnr $*: flow stopped, see $(PNR_WORK)/logs/$*.log"; exit 1; }
	TMPDIR=/tmp $(PNR_FLOW) KNP_UNIT=$* run RUN_SCRIPT=$(CURDIR)/syn/pnr_report.tcl \
	  RUN_LOG_NAME_STEM=knp_pnr >>$(PNR_WORK)/logs/$*.log 2>&1 || \
	  { echo "FAIL pnr $*: report stopped, see $(PNR_WORK)/logs/$*.log"; exit 1; }
	syn/pnr_figures $(PNR_WORK) $*

# slack and cells of a layout that was stopped, read from the database of
# PNR_STAGE (make pnr-stopped-knp_itlb PNR_STAGE=5_1_grt)
PNR_STAGE ?= 5_1_grt

$(addprefix pnr-stopped-,$(PNR_UNITS)): pnr-stopped-%: synth-flow-home
	@test -f $(PNR_WORK)/results/asap7/$*/base/$(PNR_STAGE).odb || \
	  { echo "FAIL pnr-stopped $*: no database $(PNR_STAGE).odb"; exit 1; }
	mkdir -p $(PNR_WORK)/logs
	TMPDIR=/tmp KNP_STAGE=$(PNR_STAGE) $(PNR_FLOW) KNP_UNIT=$* run \
	  RUN_SCRIPT=$(CURDIR)/syn/pnr_stopped.tcl RUN_LOG_NAME_STEM=knp_pnr_stopped \
	  >$(PNR_WORK)/logs/$*_stopped.log 2>&1 || \
	  { echo "FAIL pnr-stopped $*: report stopped, see $(PNR_WORK)/logs/$*_stopped.log"; exit 1; }
	cat $(PNR_WORK)/reports/asap7/$*/base/knp_pnr_stopped.rpt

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

# Verilator runs netlists on cell models that Yosys builds from the liberty
# files, because they simulate faster than the platform's UDP models. Icarus
# keeps the UDP models for their handling of x.
GATE_LIBERTY = $(sort $(wildcard $(FLOW_HOME)/platforms/asap7/lib/NLDM/asap7sc7p5t_*_RVT_SS_nldm_[0-9]*.lib*))
GATE_CELL_MODELS = $(abspath $(BUILD))/gate/asap7_cells.v
GATE_VSIM = $(VERILATOR) --binary --timing --assert -O1 -j $(JOBS) --x-assign unique --x-initial unique \
	-Wno-fatal -Wno-lint -Wno-style -CFLAGS -O1 -Irtl/pkg -DKNP_NETLIST
GATE_PKG_FILES = $(filter %_pkg.sv,$(shell cat $(RTL_F)))

$(GATE_CELL_MODELS):
	@test -n "$(GATE_LIBERTY)" || { echo "FAIL gate: no ASAP7 liberty files in $(FLOW_HOME)"; exit 1; }
	mkdir -p $(@D)
	TMPDIR=/tmp yosys -q -l $(@D)/asap7_cells.log \
	  -p "read_liberty -ignore_miss_func $(GATE_LIBERTY); write_verilog -noattr $@.tmp"
	mv $@.tmp $@

# the knp_align netlist of a gate-level build under its own unit test, a small
# check of the cell models and the netlist build before the full design
GATE_ALIGN_NETLIST = $(PNR_WORK)/results/asap7/knp_align/base/1_2_yosys.v

gate-align: synth-flow-home $(GATE_CELL_MODELS)
	mkdir -p $(PNR_WORK)/logs $(BUILD)/gate/align
	TMPDIR=/tmp $(PNR_FLOW) KNP_UNIT=knp_align synth >$(PNR_WORK)/logs/knp_align_synth.log 2>&1 || \
	  { echo "FAIL align_gate: synthesis stopped, see $(PNR_WORK)/logs/knp_align_synth.log"; exit 1; }
	$(GATE_VSIM) --top-module knp_align_tb -Mdir $(BUILD)/gate/align -o knp_align_tb \
	  $(PKG_FILES) rtl/align/knp_align_pkg.sv $(GATE_ALIGN_NETLIST) $(GATE_CELL_MODELS) \
	  $(ALIGN_TB) >$(BUILD)/gate/align/build.log 2>&1 || \
	  { echo "FAIL align_gate: netlist does not build, see $(BUILD)/gate/align/build.log"; exit 1; }
	$(BUILD)/gate/align/knp_align_tb $(RUN_ARGS)

# the knp_ifu netlist of make synth: from unknown state through reset in
# Icarus, then top_smoke in Verilator
GATE_TOP_NETLIST ?= $(SYN_WORK)/results/asap7/knp_ifu/base/1_2_yosys.v
GATE_TOP_WORK = $(BUILD)/gate/top
GATE_TOP_TEST = top_smoke
GATE_TOP_PROG = $(PROG_BUILD)/$(GATE_TOP_TEST)

gate-top:
	@failed=; \
	$(MAKE) --no-print-directory gate-fakeram || failed="$$failed fakeram"; \
	$(MAKE) --no-print-directory gate-top-reset || failed="$$failed reset"; \
	$(MAKE) --no-print-directory gate-top-smoke || failed="$$failed $(GATE_TOP_TEST)"; \
	if [ -n "$$failed" ]; then echo "FAIL gate_top:$$failed"; exit 1; fi; \
	echo "PASS gate_top"

# the ram models in Icarus, where a word never written must read as x
gate-fakeram:
	@command -v iverilog >/dev/null || { echo "FAIL fakeram: iverilog not found"; exit 1; }
	mkdir -p $(BUILD)/gate
	iverilog -g2012 -s tb_fakeram -o $(BUILD)/gate/tb_fakeram $(FAKERAM_SRC) \
	  2>$(BUILD)/gate/fakeram_iverilog.log || \
	  { echo "FAIL fakeram: models do not build, see $(BUILD)/gate/fakeram_iverilog.log"; exit 1; }
	vvp -n $(BUILD)/gate/tb_fakeram | tee $(BUILD)/gate/fakeram.log
	@grep -q '^PASS' $(BUILD)/gate/fakeram.log && ! grep -q '^FAIL' $(BUILD)/gate/fakeram.log

gate-top-netlist: synth-flow-home
	@test -f "$(GATE_TOP_NETLIST)" || \
	  { echo "FAIL gate_top: no netlist at $(GATE_TOP_NETLIST), run make synth first"; exit 1; }

gate-top-reset: gate-top-netlist
	@command -v iverilog >/dev/null || { echo "FAIL ifu_gate: iverilog not found"; exit 1; }
	mkdir -p $(GATE_TOP_WORK)
	iverilog -g2012 -s tb_ifu_gate -o $(GATE_TOP_WORK)/tb_ifu_gate dv/gate/tb_ifu_gate.sv \
	  $(GATE_TOP_NETLIST) $(GATE_CELLS) $(FAKERAM_MODELS) 2>$(GATE_TOP_WORK)/iverilog.log || \
	  { echo "FAIL ifu_gate: netlist does not build, see $(GATE_TOP_WORK)/iverilog.log"; exit 1; }
	@! grep 'expects .* bit' $(GATE_TOP_WORK)/iverilog.log || \
	  { echo "FAIL ifu_gate: port widths of the testbench differ from the netlist"; exit 1; }
	vvp -n $(GATE_TOP_WORK)/tb_ifu_gate | tee $(GATE_TOP_WORK)/ifu_gate.log
	@grep -q '^PASS' $(GATE_TOP_WORK)/ifu_gate.log && ! grep -q '^FAIL' $(GATE_TOP_WORK)/ifu_gate.log

# Verilator inlines the cell instances of a netlist one at a time, which
# takes most of its time on the whole design. Yosys therefore flattens the
# cell models into the unit modules first, a part of the netlist at a time
# to bound its memory. The unit modules and the RAM macros are kept. The
# netlist lists its modules by name, so a part may hold a module without
# its parent; the top attribute of knp_ifu is removed, or flatten would drop
# every module of the part that knp_ifu does not reach.
GATE_TOP_FLAT = $(GATE_TOP_WORK)/knp_ifu_flat.v
GATE_TOP_PARTS = $(GATE_TOP_WORK)/parts
GATE_TOP_PART_BYTES = 20000000
GATE_TOP_FLATTEN = read_verilog -sv syn/knp_fakeram_stubs.sv; read_verilog $(GATE_CELL_MODELS); \
	read_verilog $$part; setattr -mod -unset top; proc; flatten; opt_clean -purge; select knp_*; \
	write_verilog -noattr -selected $${part%.v}_flat.v

# Verilator's preprocessor takes at most 40,000 tokens a line, and the
# netlist connects wide ports in one concatenation a line, so long lines are
# broken after each comma between escaped names.
gate-top-flat: gate-top-netlist $(GATE_CELL_MODELS)
	rm -rf $(GATE_TOP_FLAT) $(GATE_TOP_PARTS)
	mkdir -p $(GATE_TOP_PARTS)
	awk -v part=$(GATE_TOP_PARTS)/part -v limit=$(GATE_TOP_PART_BYTES) \
	  '{ print > (part n+0 ".v"); size += length($$0) + 1 } \
	  /^endmodule/ && size > limit { close(part n+0 ".v"); n++; size = 0 }' $(GATE_TOP_NETLIST)
	for part in $(GATE_TOP_PARTS)/part*[0-9].v; do \
	  TMPDIR=/tmp yosys -q -l $${part%.v}.log -p "$(GATE_TOP_FLATTEN)" >/dev/null || exit 1; \
	done
	cat $(GATE_TOP_PARTS)/part*_flat.v | sed -e '/^.\{10000\}/s/ , / ,\n/g' >$(GATE_TOP_FLAT).tmp
	rm -rf $(GATE_TOP_PARTS)
	mv $(GATE_TOP_FLAT).tmp $(GATE_TOP_FLAT)

# verilated apart from the c++ build, so that the two never hold memory at
# once. Without DFG the verilation takes 1.2 GB less, and -O0 builds its
# larger c++ in a quarter of the time of -O1.
GATE_TOP_VSIM = $(VERILATOR) --cc --exe --main --timing --assert -O1 -fno-dfg -j $(JOBS) \
	--x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style -CFLAGS -O0 \
	-Irtl/pkg -DKNP_NETLIST

gate-top-smoke: gate-top-netlist $(GATE_TOP_PROG)/image.hex $(GATE_TOP_PROG)/trace.txt \
		$(GATE_TOP_PROG)/symbols.args
	mkdir -p $(GATE_TOP_WORK)
	$(MAKE) --no-print-directory gate-top-flat >$(GATE_TOP_WORK)/flatten.log 2>&1 || \
	  { echo "FAIL $(GATE_TOP_TEST) on the netlist: cells not flattened, see $(GATE_TOP_WORK)/flatten.log"; exit 1; }
	$(GATE_TOP_VSIM) --top-module tb_top -Mdir $(GATE_TOP_WORK) -o tb_top $(GATE_PKG_FILES) \
	  $(GATE_TOP_FLAT) $(FAKERAM_MODELS) $(TOP_TB_FILES) >$(GATE_TOP_WORK)/build.log 2>&1 && \
	$(MAKE) --no-print-directory -C $(GATE_TOP_WORK) -f Vtb_top.mk -j $(JOBS) \
	  >>$(GATE_TOP_WORK)/build.log 2>&1 || \
	  { echo "FAIL $(GATE_TOP_TEST) on the netlist: does not build, see $(GATE_TOP_WORK)/build.log"; exit 1; }
	$(GATE_TOP_WORK)/tb_top $(RUN_ARGS) +image=$(GATE_TOP_PROG)/image.hex +trace=$(GATE_TOP_PROG)/trace.txt \
	  +csr=$(GATE_TOP_PROG)/csr.txt $$(cat $(GATE_TOP_PROG)/symbols.args) $(ARGS_$(GATE_TOP_TEST)) \
	  | tee $(GATE_TOP_WORK)/$(GATE_TOP_TEST).log
	@grep -q '^PASS' $(GATE_TOP_WORK)/$(GATE_TOP_TEST).log && ! grep -q '^FAIL' $(GATE_TOP_WORK)/$(GATE_TOP_TEST).log
