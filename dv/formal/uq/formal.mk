FORMAL += uq

formal-uq:
	sby -f dv/formal/uq/knp_uq.sby -d $(BUILD)/formal-uq prove
	@grep -q 'DONE (PASS' $(BUILD)/formal-uq/prove/logfile.txt && echo "PASS formal-uq"
