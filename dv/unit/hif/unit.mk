TESTS += test-hif

HIF_BUILD := $(BUILD)/hif

# the simulator prints its own lines after $finish, so the verdict is repeated last
test-hif:
	mkdir -p $(HIF_BUILD)
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) -Mdir $(HIF_BUILD)/obj -Idv/unit/hif \
		-f rtl/common.f -f rtl/hif/hif.f \
		rtl/common/grl_hs_sva.sv rtl/common/grl_fifo_sva.sv rtl/common/grl_apb_sva.sv \
		rtl/common/grl_axi_sva.sv rtl/bind/grl_common_bind.sv -f rtl/hif/sva.f \
		dv/unit/hif/grl_hif_tb.sv --top-module grl_hif_tb -o grl_hif_tb
	$(HIF_BUILD)/obj/grl_hif_tb $(SIM_RUN_FLAGS) +verilator+quiet >$(HIF_BUILD)/sim.log 2>&1; \
		status=$$?; cat $(HIF_BUILD)/sim.log; \
		[ $$status -eq 0 ] && grep -q '^PASS test-hif$$' $(HIF_BUILD)/sim.log
	@echo "PASS test-hif"
