# fi_fft: make test_fft from the repository root

.PHONY: test_fft

test_fft:
	bash dv/unit/fft/run_fft.sh
