IND_RTL := rtl/bpu/knp_ind_pkg.sv rtl/bpu/knp_ras.sv rtl/bpu/knp_ind_table.sv rtl/bpu/knp_ind.sv

TESTS += ind

.PHONY: build-ind test-ind

build-ind:
	$(VSIM) --top-module tb_ind -Mdir $(BUILD)/ind -o tb_ind \
		$(PKG_FILES) $(LIB_FILES) $(IND_RTL) dv/unit/ind/ind_model.sv dv/unit/ind/tb_ind.sv

test-ind: build-ind
	$(BUILD)/ind/tb_ind $(RUN_ARGS)
