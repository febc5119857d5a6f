TESTS += dec_smoke

DEC_SMOKE_DIR := $(BUILD)/dec_smoke
DEC_SMOKE_SRC := $(PKG_FILES) rtl/dec/knp_dec_rvc.sv rtl/dec/knp_dec_inst.sv rtl/dec/knp_dec.sv \
	dv/unit/dec_smoke/knp_dec_smoke_tb.sv

.PHONY: build-dec_smoke
build-dec_smoke:
	python3 dv/unit/dec_smoke/gen_cases.py $(DEC_SMOKE_DIR) $(SEED)
	$(VSIM) --top-module knp_dec_smoke_tb -Mdir $(DEC_SMOKE_DIR)/obj -o ../sim $(DEC_SMOKE_SRC)

test-dec_smoke: build-dec_smoke
	$(DEC_SMOKE_DIR)/sim $(RUN_ARGS) +cases=$(DEC_SMOKE_DIR)
