BUILD     ?= build
export BUILD
$(shell mkdir -p $(BUILD))
VERILATOR ?= verilator
SEED      ?= 1
JOBS      ?= $(shell nproc)

PKG_FILES := rtl/pkg/knp_pkg.sv rtl/pkg/knp_uop_pkg.sv
LIB_FILES := rtl/lib/knp_ram_sp.sv rtl/lib/knp_fifo.sv rtl/lib/knp_train_force.sv
RTL_F     := rtl/knp_ifu.f

# two-state simulation from random initial state with assertions on
VSIM := $(VERILATOR) --binary --timing --assert -O2 -j $(JOBS) \
	--x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style \
	-CFLAGS -O1 -Irtl/pkg
RUN_ARGS := +verilator+rand+reset+2 +verilator+seed+$(SEED)

# coverage builds, one data file per test target
ifneq ($(COVERAGE),)
VSIM += --coverage-line --coverage-user
RUN_ARGS += +verilator+coverage+file+$(BUILD)/data/$(firstword $(MAKECMDGOALS)).dat
endif

TESTS :=

-include $(sort $(wildcard dv/unit/*/unit.mk))
-include dv/top/top.mk
-include dv/gate/gate.mk
FORMAL :=
-include $(sort $(wildcard dv/formal/*/formal.mk))
-include syn/syn.mk

.PHONY: test check coverage formal lint elab mutants clean $(addprefix test-,$(TESTS)) $(addprefix formal-,$(FORMAL))

test:
	@mkdir -p $(BUILD)
	-@$(MAKE) --no-print-directory -k -j 4 JOBS=2 $(addprefix build-,$(TESTS)) >$(BUILD)/build.log 2>&1
	@dv/run_tests --jobs 4 $(TESTS)

# every check that ci runs, with one closing count
# builds first, so that tests sharing a binary never build it twice at once
check:
	@mkdir -p $(BUILD)
	-@$(MAKE) --no-print-directory -k -j 4 JOBS=2 $(addprefix build-,$(TESTS)) >$(BUILD)/build.log 2>&1
	@dv/run_tests --jobs 4 --prefix '' lint elab $(addprefix test-,$(TESTS)) \
		$(addprefix formal-,$(FORMAL)) mutants coverage

# line and branch coverage of every test, built apart from the test binaries
# make flags are cleared so that the sub-makes take the coverage build folder
coverage:
	@MAKEFLAGS= BUILD=$(BUILD)/coverage SEED=$(SEED) VERILATOR=$(VERILATOR) \
		dv/coverage/run $(TESTS)

LINT := $(VERILATOR) --lint-only -Wall rtl/lint/knp.vlt --top-module knp_ifu

lint:
	$(LINT) -f $(RTL_F)
	$(LINT) -DSYNTHESIS -f $(RTL_F) -f syn/knp_syn.f
	slang -q --top knp_ifu -f $(RTL_F)
	@echo PASS lint

mutants:
	dv/mutants/run

elab:
	@mkdir -p $(BUILD)/elab
	TMPDIR=/tmp yosys -q -l $(BUILD)/elab/yosys.log -s syn/elab.ys
	@echo PASS elab

formal:
	@dv/run_tests --jobs 2 --prefix formal- $(FORMAL)

clean:
	rm -rf $(BUILD)
