.PHONY: formal

formal:
	bash dv/formal/run_formal.sh
