# csd_tstore AXI channel proof, run from the repository root
TSTORE_FORMAL_BUILD := build/formal_csd_tstore
FORMAL_TARGETS += formal-csd_tstore

.PHONY: formal-csd_tstore
formal-csd_tstore:
	@rm -rf $(TSTORE_FORMAL_BUILD)
	@mkdir -p $(TSTORE_FORMAL_BUILD)
	@status=0; \
	(cd formal/csd_tstore && TMPDIR=/tmp sby -f --prefix $(CURDIR)/$(TSTORE_FORMAL_BUILD)/run csd_tstore_axi.sby) \
	  > $(TSTORE_FORMAL_BUILD)/sby.log 2>&1 || status=1; \
	grep -q 'DONE (PASS' $(TSTORE_FORMAL_BUILD)/run_bmc/logfile.txt 2> /dev/null || status=1; \
	echo "bmc: $$(grep -h 'DONE' $(TSTORE_FORMAL_BUILD)/run_bmc/logfile.txt 2> /dev/null | tail -1)"; \
	if [ $$status -eq 0 ]; then echo "PASS formal-csd_tstore"; else tail -20 $(TSTORE_FORMAL_BUILD)/sby.log; echo "FAIL formal-csd_tstore"; exit 1; fi
