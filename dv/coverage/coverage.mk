# line and branch coverage of the RTL: make coverage from the repository root

.PHONY: coverage

coverage:
	bash dv/coverage/run_coverage.sh
