BUILD     ?= build
export BUILD
$(shell mkdir -p $(BUILD))
VERILATOR ?= verilator
SEED      ?= 1
# jobs of one build, and checks that dv/run_tests runs at once
JOBS      ?= $(shell nproc)
TEST_JOBS ?= $(JOBS)
COVERAGE  ?= 1
SIM_OPT   ?= -O1

PKG_FILES := rtl/pkg/knp_pkg.sv rtl/pkg/knp_uop_pkg.sv
LIB_FILES := rtl/lib/knp_ram_sp.sv rtl/lib/knp_rf_1r1w.sv rtl/lib/knp_fifo.sv rtl/lib/knp_train_force.sv
RTL_F     := rtl/knp_ifu.f

# two-state simulation from random initial state with assertions on
# A unit binary is compiled in one job, because Verilator groups its output by the job count
# and a test that asked for another count would verilate and compile the binary again.
SIM_JOBS ?= 1
VSIM = $(VERILATOR) --binary --timing --assert -O2 -j $(SIM_JOBS) \
	--x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style \
	-CFLAGS $(SIM_OPT) -Irtl/pkg
RUN_ARGS := +verilator+rand+reset+2 +verilator+seed+$(SEED)

# every test binary carries line and user coverage, and each test writes its own data file
ifeq ($(COVERAGE),1)
VSIM += --coverage-line --coverage-user
RUN_ARGS += +verilator+coverage+file+$(BUILD)/data/$(firstword $(MAKECMDGOALS)).dat
$(shell mkdir -p $(BUILD)/data)
endif

TESTS :=

-include $(sort $(wildcard dv/unit/*/unit.mk))
-include dv/top/top.mk
-include dv/gate/gate.mk
FORMAL :=
-include $(sort $(wildcard dv/formal/*/formal.mk))
-include syn/syn.mk

# the top-level binary is built again when coverage or the c++ optimization is switched
$(shell echo $(COVERAGE) $(SIM_OPT) | cmp -s - $(BUILD)/sim.flags || echo $(COVERAGE) $(SIM_OPT) >$(BUILD)/sim.flags)
$(TOP_BUILD)/tb_top: $(BUILD)/sim.flags
$(TOP_BUILD)/tb_top: SIM_JOBS = $(JOBS)

# checks that run longest go first, so that they start at once
SLOW_CHECKS := mutants formal-ftquq formal-uq formal-uc formal-delivery formal-mshr
CHECKS := $(foreach c,$(SLOW_CHECKS),$(filter $(c),$(addprefix formal-,$(FORMAL)) mutants)) \
	$(filter-out $(SLOW_CHECKS),$(addprefix formal-,$(FORMAL))) lint elab
TEST_TARGETS := $(TESTS)

.PHONY: build test check coverage coverage-report formal lint elab mutants clean \
	$(addprefix test-,$(TESTS)) $(addprefix formal-,$(FORMAL))

# every test binary and program; dv/run_tests holds each test back until this has ended, so
# that tests sharing a binary never build it twice at once
# the top-level binary, the longest build, takes every job while the unit binaries take one each
UNIT_TESTS := $(filter-out $(TOP_TESTS),$(TESTS))

build:
	@mkdir -p $(BUILD)
	@$(MAKE) --no-print-directory $(TOP_BUILD)/tb_top >$(BUILD)/build_top.log 2>&1 & top=$$!; \
	$(MAKE) --no-print-directory -k -j $(JOBS) $(addprefix build-,$(UNIT_TESTS)) \
		>$(BUILD)/build_units.log 2>&1; wait $$top; \
	if $(MAKE) --no-print-directory -k -j $(JOBS) $(addprefix build-,$(TESTS)) >$(BUILD)/build.log 2>&1; \
	then echo "PASS build"; else tail -n 20 $(BUILD)/build.log; echo "FAIL build"; fi

test:
	@dv/run_tests --jobs $(TEST_JOBS) --prefix '' build $(addprefix test-,$(TEST_TARGETS))

# every check that ci runs, with one closing count
check:
	@dv/run_tests --jobs $(TEST_JOBS) --prefix '' build $(CHECKS) $(addprefix test-,$(TEST_TARGETS)) \
		--after coverage-report

# line and branch coverage of every test: the tests write their data, and the report merges it
coverage:
	@dv/run_tests --jobs $(TEST_JOBS) --prefix '' build $(addprefix test-,$(TEST_TARGETS)) \
		--after coverage-report

coverage-report:
	@dv/coverage/run $(TESTS)

LINT := $(VERILATOR) --lint-only -Wall rtl/lint/knp.vlt --top-module knp_ifu

lint:
	$(LINT) -f $(RTL_F)
	$(LINT) -DSYNTHESIS -f $(RTL_F) -f syn/knp_syn.f
	slang -q --top knp_ifu -f $(RTL_F)
	@echo PASS lint

mutants:
	JOBS=$(JOBS) dv/mutants/run

elab:
	@mkdir -p $(BUILD)/elab
	TMPDIR=/tmp yosys -q -l $(BUILD)/elab/yosys.log -p "script syn/elab.ys; tee -o $(BUILD)/elab/stat.txt stat"
	@echo PASS elab

formal:
	@dv/run_tests --jobs $(TEST_JOBS) --prefix '' $(filter formal-%,$(CHECKS))

clean:
	rm -rf $(BUILD)
