FORMAL += uq

formal-uq:
	rm -rf $(BUILD)/formal-uq
	mkdir -p $(BUILD)
	sby dv/formal/uq/knp_uq.sby -d $(BUILD)/formal-uq prove
	grep -q PASS $(BUILD)/formal-uq/status
	@echo "PASS formal-uq"
