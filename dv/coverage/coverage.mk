# Line, branch and cover coverage of the RTL, measured with Verilator over
# every run of test-verilator, and the chip testbench's covergroups.

.PHONY: coverage

coverage: test-check-names verilator-skipped $(VERILATOR_RUN_TARGETS)
	@dv/coverage/report.py --results $(VERILATOR_RESULTS) \
	  --exclusions dv/coverage/exclusions.tsv \
	  --known-failing "$(KNOWN_FAILING) $(KNOWN_FAILING_VERILATOR)" \
	  --skipped "$(filter $(VERILATOR_SKIP),$(HDL_TESTS))" \
	  $(VERILATOR_RUNS)
