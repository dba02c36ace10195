# fi_eq: make test_eq from the repository root

.PHONY: test_eq

test_eq:
	bash dv/unit/eq/run_eq.sh
