FORMAL += mshr

.PHONY: formal-mshr

formal-mshr:
	rm -rf $(BUILD)/formal_mshr
	mkdir -p $(BUILD)
	sby -f -d $(BUILD)/formal_mshr dv/formal/mshr/mshr.sby prove
	sby -f -d $(BUILD)/formal_mshr_cover dv/formal/mshr/mshr.sby cover
	grep -q '^PASS' $(BUILD)/formal_mshr/status && grep -q '^PASS' $(BUILD)/formal_mshr_cover/status && echo "PASS mshr proof (abc pdr, unbounded) and cover"
