# cell search and ssb: make test_ssb from the repository root

.PHONY: test_ssb

test_ssb:
	bash dv/unit/ssb/run_ssb.sh
