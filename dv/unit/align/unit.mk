TESTS += align

ALIGN_RTL := rtl/align/knp_align_pkg.sv rtl/align/knp_align_scan.sv rtl/align/knp_align.sv
ALIGN_TB := dv/unit/align/knp_align_model_pkg.sv dv/unit/align/knp_align_stim_pkg.sv \
	dv/unit/align/knp_align_tb.sv

.PHONY: build-align test-align

build-align:
	$(VSIM) --top-module knp_align_tb -Mdir $(BUILD)/align -o knp_align_tb \
		$(PKG_FILES) $(ALIGN_RTL) $(ALIGN_TB)

test-align: build-align
	$(BUILD)/align/knp_align_tb $(RUN_ARGS)
