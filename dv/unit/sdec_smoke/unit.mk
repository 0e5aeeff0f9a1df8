TESTS += test-sdec-smoke

SDEC_SMOKE_DIR := $(BUILD)/sdec/smoke

# the C++ is built at -O0: this test is short, and compiling the 512-lane datapath dominates
test-sdec-smoke:
	mkdir -p $(SDEC_SMOKE_DIR)
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) -CFLAGS -O0 --top-module grl_sdec_smoke_tb -Mdir $(SDEC_SMOKE_DIR) \
		-f rtl/common.f -f rtl/sdec/sdec.f rtl/common/grl_hs_sva.sv -f rtl/sdec/sva.f \
		dv/unit/sdec_smoke/grl_sdec_smoke_tb.sv -o grl_sdec_smoke_tb > $(SDEC_SMOKE_DIR)/build.log 2>&1 \
		|| (tail -n 40 $(SDEC_SMOKE_DIR)/build.log; exit 1)
	$(SDEC_SMOKE_DIR)/grl_sdec_smoke_tb $(SIM_RUN_FLAGS) > $(SDEC_SMOKE_DIR)/test.log 2>&1; \
		status=$$?; grep -v 'Verilog \$$finish\|^- ' $(SDEC_SMOKE_DIR)/test.log | tail -n 40; \
		test $$status -eq 0 && grep -qx 'PASS test-sdec-smoke' $(SDEC_SMOKE_DIR)/test.log
	@echo "PASS test-sdec-smoke"
