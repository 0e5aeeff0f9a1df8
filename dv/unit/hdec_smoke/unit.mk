TESTS += test-hdec-smoke

HDEC_SMOKE_DIR := $(BUILD)/hdec/smoke

# the C++ is built at -O0: this test is short, and compiling the 1,024-lane datapath dominates
test-hdec-smoke:
	mkdir -p $(HDEC_SMOKE_DIR)
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) -CFLAGS -O0 --top-module grl_hdec_smoke_tb -Mdir $(HDEC_SMOKE_DIR) \
		-f rtl/common.f -f rtl/hdec/hdec.f rtl/common/grl_hs_sva.sv -f rtl/hdec/sva.f \
		dv/unit/hdec_smoke/grl_hdec_smoke_tb.sv -o grl_hdec_smoke_tb > $(HDEC_SMOKE_DIR)/build.log 2>&1 \
		|| (tail -n 40 $(HDEC_SMOKE_DIR)/build.log; exit 1)
	$(HDEC_SMOKE_DIR)/grl_hdec_smoke_tb $(SIM_RUN_FLAGS) > $(HDEC_SMOKE_DIR)/test.log 2>&1; \
		status=$$?; grep -v 'Verilog \$$finish\|^- ' $(HDEC_SMOKE_DIR)/test.log | tail -n 30; \
		test $$status -eq 0 && grep -qx 'PASS test-hdec-smoke' $(HDEC_SMOKE_DIR)/test.log
	@echo "PASS test-hdec-smoke"
