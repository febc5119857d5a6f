TESTS += ftq_uq

FTQ_UQ_FILES := $(PKG_FILES) rtl/bpu/knp_perc_pkg.sv rtl/bpu/knp_ind_pkg.sv rtl/lib/knp_rf_1r1w.sv rtl/bpu/knp_ftq_meta.sv rtl/bpu/knp_ftq_hist.sv rtl/bpu/knp_ftq_start.sv \
	rtl/bpu/knp_ftq_ckpt.sv rtl/bpu/knp_ftq_redirect.sv rtl/bpu/knp_ftq_override.sv rtl/bpu/knp_ftq_commit.sv rtl/bpu/knp_ftq_state.sv rtl/bpu/knp_ftq_ptr.sv \
	rtl/bpu/knp_ftq.sv \
	rtl/uq/knp_uq.sv dv/formal/common/knp_stream_fv.sv dv/formal/ftquq/knp_ftq_uq_fv.sv dv/unit/ftquq/tb_ftq_uq.sv

.PHONY: build-ftq_uq test-ftq_uq

build-ftq_uq:
	mkdir -p $(BUILD)/ftq_uq
	$(VSIM) --top-module tb_ftq_uq --Mdir $(BUILD)/ftq_uq -o tb_ftq_uq $(FTQ_UQ_FILES)

test-ftq_uq: build-ftq_uq
	$(BUILD)/ftq_uq/tb_ftq_uq $(RUN_ARGS)
