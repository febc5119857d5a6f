TESTS += fakeram

FAKERAM_MODELS := $(sort $(wildcard dv/gate/fakeram/*.sv))
FAKERAM_SRC := rtl/lib/knp_ram_macro.sv $(FAKERAM_MODELS) dv/gate/tb_fakeram.sv

.PHONY: build-fakeram test-fakeram

build-fakeram:
	mkdir -p $(BUILD)/fakeram
	$(VSIM) --top-module tb_fakeram -Mdir $(BUILD)/fakeram -o tb_fakeram $(FAKERAM_SRC)

test-fakeram: build-fakeram
	$(BUILD)/fakeram/tb_fakeram $(RUN_ARGS)
