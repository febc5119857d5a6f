FORMAL += ras

.PHONY: formal-ras

formal-ras:
	rm -rf $(BUILD)/formal_ras $(BUILD)/formal_ras_cover
	mkdir -p $(BUILD)
	sby -f -d $(BUILD)/formal_ras dv/formal/ras/ras.sby prove
	sby -f -d $(BUILD)/formal_ras_cover dv/formal/ras/ras.sby cover
	grep -q '^PASS' $(BUILD)/formal_ras/status && grep -q '^PASS' $(BUILD)/formal_ras_cover/status && echo "PASS ras repair proof (abc pdr, unbounded) and cover"
