TESTS += uc

UC_SRC := $(PKG_FILES) rtl/pkg/knp_uc_pkg.sv $(LIB_FILES) $(wildcard rtl/uc/*.sv) dv/formal/uc/knp_uc_inval_check.sv dv/formal/uc/knp_uc_inval_inv.sv \
	dv/unit/uc/knp_uc_tb_pkg.sv dv/unit/uc/tb_uc.sv

.PHONY: build-uc

build-uc:
	mkdir -p $(BUILD)/uc
	$(VSIM) --top-module tb_uc -Mdir $(BUILD)/uc -o tb_uc $(UC_SRC)

test-uc: build-uc
	$(BUILD)/uc/tb_uc $(RUN_ARGS)
