TESTS += regs

REGS_SRC := $(PKG_FILES) rtl/regs/knp_regs.sv dv/unit/regs/tb_regs.sv

.PHONY: build-regs

build-regs:
	mkdir -p $(BUILD)/regs
	$(VSIM) --top-module tb_regs -Mdir $(BUILD)/regs -o tb_regs $(REGS_SRC)

test-regs: build-regs
	$(BUILD)/regs/tb_regs $(RUN_ARGS)
