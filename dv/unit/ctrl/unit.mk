CTRL_BUILD := build/ctrl
CTRL_SRC := dv/unit/ctrl/ctrl_if.sv dv/unit/ctrl/ctrl_tb_pkg.sv dv/unit/ctrl/tb_ctrl.sv
CTRL_SVA := dv/sva/fi_ctrl_sva.sv dv/sva/fi_ctrl_pages_sva.sv dv/sva/fi_ctrl_jobs_sva.sv dv/sva/fi_ctrl_dispatch_sva.sv \
	dv/sva/fi_ctrl_meas_sva.sv dv/sva/fi_ctrl_epoch_sva.sv dv/sva/fi_ctrl_place_sva.sv dv/sva/fi_ctrl_bind.sv \
	dv/sva/fi_ctrl_jobs_formal_sva.sv dv/sva/fi_ctrl_dispatch_formal_sva.sv dv/sva/fi_ctrl_reader_sva.sv
CTRL_DEPS := $(CTRL_SRC) $(CTRL_SVA) $(wildcard dv/unit/ctrl/*.svh) $(wildcard rtl/ctrl/*.v rtl/ctrl/*.vh) \
	rtl/include/fi_defs.vh

.PHONY: test_ctrl

$(CTRL_BUILD)/Vtb_ctrl: $(CTRL_DEPS)
	mkdir -p $(CTRL_BUILD)
	$(VERILATOR) --binary --timing --assert --build-jobs 4 -Wno-fatal -Wno-lint -Wno-style \
		--top-module tb_ctrl -Mdir $(CTRL_BUILD) -o Vtb_ctrl \
		+incdir+rtl/include +incdir+dv/unit/ctrl -f rtl/lib/lib.f -f rtl/ctrl/ctrl.f \
		-f rtl/lib/macros/macros.f $(CTRL_SVA) $(CTRL_SRC) > $(CTRL_BUILD)/build.log 2>&1 \
		|| (tail -40 $(CTRL_BUILD)/build.log; exit 1)

test_ctrl: $(CTRL_BUILD)/Vtb_ctrl
	timeout 300 $(CTRL_BUILD)/Vtb_ctrl +verilator+rand+reset+2 +verilator+seed+7 \
		> $(CTRL_BUILD)/run.log 2>&1; status=$$?; \
	grep -E "FAIL|Assertion|Error" $(CTRL_BUILD)/run.log | head -40; \
	line=$$(grep -E '^ctrl: [0-9]+ passed, [0-9]+ failed' $(CTRL_BUILD)/run.log | tail -n 1); \
	if [ -z "$$line" ]; then echo "ctrl: 0 passed, 1 failed"; exit 1; fi; \
	echo "$$line"; \
	if [ $$status -ne 0 ] || ! echo "$$line" | grep -q ' 0 failed$$'; then exit 1; fi
