TESTS += test-hif

HIF_BUILD := $(BUILD)/hif
HIF_SVA_FILES := rtl/common/grl_hs_sva.sv rtl/common/grl_fifo_sva.sv rtl/common/grl_apb_sva.sv \
	rtl/common/grl_axi_sva.sv rtl/bind/grl_common_bind.sv -f rtl/hif/sva.f

# the simulator prints its own lines after $finish, so the verdict is repeated last
# the register bench runs the client and enterprise builds of the register block side by side
test-hif:
	mkdir -p $(HIF_BUILD)
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) -Mdir $(HIF_BUILD)/obj -Idv/unit/hif \
		-f rtl/common.f -f rtl/hif/hif.f $(HIF_SVA_FILES) \
		dv/unit/hif/grl_hif_tb.sv --top-module grl_hif_tb -o grl_hif_tb
	$(HIF_BUILD)/obj/grl_hif_tb $(SIM_RUN_FLAGS) +verilator+quiet >$(HIF_BUILD)/sim.log 2>&1; \
		status=$$?; cat $(HIF_BUILD)/sim.log; \
		[ $$status -eq 0 ] && grep -q '^PASS test-hif$$' $(HIF_BUILD)/sim.log
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) -Mdir $(HIF_BUILD)/regs -Idv/unit/hif \
		-f rtl/common.f -f rtl/hif/hif.f $(HIF_SVA_FILES) \
		dv/unit/hif/grl_hif_regs_tb.sv --top-module grl_hif_regs_tb -o grl_hif_regs_tb
	$(HIF_BUILD)/regs/grl_hif_regs_tb $(SIM_RUN_FLAGS) +verilator+quiet >$(HIF_BUILD)/regs.log 2>&1; \
		status=$$?; cat $(HIF_BUILD)/regs.log; \
		[ $$status -eq 0 ] && grep -q '^PASS test-hif-regs$$' $(HIF_BUILD)/regs.log
	@echo "PASS test-hif"
