BTB_RTL := rtl/bpu/knp_btb_pkg.sv rtl/bpu/knp_btb_l0.sv rtl/bpu/knp_btb_l1.sv \
	rtl/bpu/knp_btb_train.sv rtl/bpu/knp_btb.sv

TESTS += btb

.PHONY: build-btb

build-btb:
	$(VSIM) --top-module tb_btb -Mdir $(BUILD)/btb -o tb_btb \
		$(PKG_FILES) $(LIB_FILES) $(BTB_RTL) dv/unit/btb/btb_model.sv dv/unit/btb/tb_btb.sv

test-btb: build-btb
	$(BUILD)/btb/tb_btb $(RUN_ARGS)
