BUILD     ?= build
VERILATOR ?= verilator
SEED      ?= 1
JOBS      ?= $(shell nproc)

PKG_FILES := rtl/pkg/knp_pkg.sv rtl/pkg/knp_uop_pkg.sv
LIB_FILES := rtl/lib/knp_ram_sp.sv rtl/lib/knp_fifo.sv
RTL_F     := rtl/knp_ifu.f

# two-state simulation from random initial state with assertions on
VSIM := $(VERILATOR) --binary --timing --assert -O2 -j $(JOBS) \
	--x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style \
	-CFLAGS -O1 -Irtl/pkg
RUN_ARGS := +verilator+rand+reset+2 +verilator+seed+$(SEED)

TESTS :=

-include $(sort $(wildcard dv/unit/*/unit.mk))
-include dv/top/top.mk
FORMAL :=
-include $(sort $(wildcard dv/formal/*/formal.mk))
-include syn/syn.mk

.PHONY: test formal lint elab clean $(addprefix test-,$(TESTS)) $(addprefix formal-,$(FORMAL))

test:
	@dv/run_tests $(TESTS)

formal:
	@dv/run_tests --prefix formal- $(FORMAL)

clean:
	rm -rf $(BUILD)
