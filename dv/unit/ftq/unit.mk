TESTS += ftq_random ftq_directed

FTQ_BTB_FILES := rtl/bpu/knp_btb_pkg.sv \
	$(filter-out rtl/bpu/knp_btb_pkg.sv,$(sort $(wildcard rtl/bpu/knp_btb*.sv)))
FTQ_FILES := $(PKG_FILES) $(LIB_FILES) $(FTQ_BTB_FILES) rtl/bpu/knp_perc_pkg.sv rtl/bpu/knp_ind_pkg.sv \
	rtl/bpu/knp_bpu_pkg.sv rtl/bpu/knp_ind_table.sv rtl/bpu/knp_ras.sv rtl/bpu/knp_ind.sv \
	rtl/bpu/knp_bpu_s2.sv rtl/bpu/knp_bpu_repair.sv rtl/bpu/knp_bpu.sv rtl/bpu/knp_ftq_meta.sv rtl/bpu/knp_ftq_hist.sv rtl/bpu/knp_ftq_start.sv \
	rtl/bpu/knp_ftq_ckpt.sv rtl/bpu/knp_ftq_redirect.sv rtl/bpu/knp_ftq_override.sv rtl/bpu/knp_ftq_commit.sv rtl/bpu/knp_ftq_state.sv rtl/bpu/knp_ftq_ptr.sv \
	rtl/bpu/knp_ftq.sv \
	dv/unit/ftq/tb_ftq.sv

.PHONY: build-ftq_random build-ftq_directed test-ftq_random test-ftq_directed

build-ftq_random build-ftq_directed: build-%:
	$(VSIM) --top-module tb_ftq -Idv/unit/ftq --Mdir $(BUILD)/$* -o tb_ftq $(FTQ_FILES)

test-ftq_random test-ftq_directed: test-%: build-%
	$(BUILD)/$*/tb_ftq $(RUN_ARGS) +test=$*
