DEC_TB_MODEL := dv/model/knp_ref_pkg.sv
DEC_TB_RTL := rtl/dec/knp_dec_rvc.sv rtl/dec/knp_dec_inst.sv rtl/dec/knp_dec.sv

TESTS += dec_inst dec_group

.PHONY: build-dec_inst build-dec_group

build-dec_inst:
	mkdir -p $(BUILD)/dec_inst
	$(VSIM) --top-module knp_tb_dec_inst --Mdir $(BUILD)/dec_inst -o knp_tb_dec_inst \
		$(PKG_FILES) $(DEC_TB_MODEL) rtl/dec/knp_dec_rvc.sv rtl/dec/knp_dec_inst.sv \
		dv/unit/dec/knp_tb_dec_inst.sv

test-dec_inst: build-dec_inst
	$(BUILD)/dec_inst/knp_tb_dec_inst $(RUN_ARGS)

build-dec_group:
	mkdir -p $(BUILD)/dec_group
	$(VSIM) --top-module knp_tb_dec_group --Mdir $(BUILD)/dec_group -o knp_tb_dec_group \
		$(PKG_FILES) $(DEC_TB_MODEL) $(DEC_TB_RTL) dv/unit/dec/knp_tb_dec_group.sv

test-dec_group: build-dec_group
	$(BUILD)/dec_group/knp_tb_dec_group $(RUN_ARGS)
