FORMAL += ftquq

.PHONY: formal-ftquq

formal-ftquq:
	rm -rf $(BUILD)/formal_ftquq $(BUILD)/formal_ftquq_cover
	mkdir -p $(BUILD)
	sby -f -d $(BUILD)/formal_ftquq dv/formal/ftquq/ftquq.sby prove
	sby -f -d $(BUILD)/formal_ftquq_cover dv/formal/ftquq/ftquq.sby cover
	grep -q '^PASS' $(BUILD)/formal_ftquq/status && grep -q '^PASS' $(BUILD)/formal_ftquq_cover/status && \
		echo "PASS ftq and queue delivery proof (k-induction, unbounded) and cover"

FORMAL += delivery

.PHONY: formal-delivery

formal-delivery:
	rm -rf $(BUILD)/formal_delivery
	mkdir -p $(BUILD)
	sby -f -d $(BUILD)/formal_delivery dv/formal/ftquq/ftquq.sby delivery
	grep -q '^PASS' $(BUILD)/formal_delivery/status && \
		echo "PASS ftq and queue delivery step bound (k-induction, unbounded)"
