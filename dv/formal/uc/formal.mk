FORMAL += uc

.PHONY: formal-uc

formal-uc:
	rm -rf $(BUILD)/formal_uc $(BUILD)/formal_uc_cover
	mkdir -p $(BUILD)
	sby -f -d $(BUILD)/formal_uc dv/formal/uc/uc.sby prove
	sby -f -d $(BUILD)/formal_uc_cover dv/formal/uc/uc.sby cover
	grep -q '^PASS' $(BUILD)/formal_uc/status && grep -q '^PASS' $(BUILD)/formal_uc_cover/status && \
		echo "PASS uc invalidation proof (k-induction, unbounded) and cover"
