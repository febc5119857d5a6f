ICACHE_RTL := $(PKG_FILES) $(LIB_FILES) rtl/icache/knp_icache_mshr.sv rtl/icache/knp_icache_pf.sv \
	rtl/icache/knp_icache_data.sv rtl/icache/knp_pmp.sv rtl/icache/knp_itlb.sv \
	rtl/icache/knp_icache_pkg.sv rtl/icache/knp_icache_queue.sv \
	rtl/icache/knp_icache_assembly.sv rtl/icache/knp_icache.sv
ICACHE_TB := dv/unit/icache/tb_icache.sv

TESTS += icache icache_stream icache_edge

.PHONY: build-icache build-icache_stream build-icache_edge test-icache test-icache_stream \
	test-icache_edge

build-icache:
	$(VSIM) --top-module tb_icache --Mdir $(BUILD)/icache -o tb_icache $(ICACHE_RTL) $(ICACHE_TB)

build-icache_stream:
	$(VSIM) --top-module tb_icache --Mdir $(BUILD)/icache_stream -o tb_icache -DSTREAM \
		$(ICACHE_RTL) $(ICACHE_TB)

build-icache_edge:
	$(VSIM) --top-module tb_icache_edge --Mdir $(BUILD)/icache_edge -o tb_icache_edge \
		$(ICACHE_RTL) dv/unit/icache/tb_icache_edge.sv

test-icache: build-icache
	$(BUILD)/icache/tb_icache $(RUN_ARGS)

test-icache_stream: build-icache_stream
	$(BUILD)/icache_stream/tb_icache $(RUN_ARGS)

test-icache_edge: build-icache_edge
	$(BUILD)/icache_edge/tb_icache_edge $(RUN_ARGS)

# first block after a flush that squashed blocks waiting on misses and fills
ICACHE_REDIRECT_TB := dv/unit/icache/tb_icache_redirect.sv

TESTS += icache_redirect

.PHONY: build-icache_redirect test-icache_redirect

build-icache_redirect:
	$(VSIM) --top-module tb_icache_redirect --Mdir $(BUILD)/icache_redirect -o tb_icache_redirect \
		$(ICACHE_RTL) $(ICACHE_REDIRECT_TB)

test-icache_redirect: build-icache_redirect
	$(BUILD)/icache_redirect/tb_icache_redirect $(RUN_ARGS)
