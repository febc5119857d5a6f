TESTS += uq

UQ_SRC := $(PKG_FILES) rtl/uq/knp_uq.sv dv/formal/common/knp_stream_fv.sv \
	dv/formal/uq/knp_uq_fv.sv dv/unit/uq/tb_uq.sv

.PHONY: build-uq

build-uq:
	mkdir -p $(BUILD)/uq
	$(VSIM) --top-module tb_uq -Mdir $(BUILD)/uq -o tb_uq $(UQ_SRC)

test-uq: build-uq
	$(BUILD)/uq/tb_uq $(RUN_ARGS)
