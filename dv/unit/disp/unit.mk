TESTS += test-disp

DISP_BUILD := $(BUILD)/disp
DISP_FILES := -Idv/unit/disp -f rtl/common.f -f rtl/disp/disp.f \
	rtl/common/grl_hs_sva.sv rtl/common/grl_fifo_sva.sv rtl/bind/grl_common_bind.sv \
	-f rtl/disp/sva.f dv/unit/disp/grl_disp_tb_env.sv dv/unit/disp/grl_disp_tb.sv

test-disp:
	mkdir -p $(DISP_BUILD)
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) -Wno-MULTITOP -Mdir $(DISP_BUILD) -o sim $(DISP_FILES) \
		> $(DISP_BUILD)/build.log 2>&1 || (tail -n 40 $(DISP_BUILD)/build.log; exit 1)
	$(DISP_BUILD)/sim $(SIM_RUN_FLAGS) > $(DISP_BUILD)/sim.log 2>&1; status=$$?; \
		grep -v 'Verilog \$$finish' $(DISP_BUILD)/sim.log; \
		test $$status -eq 0 && grep -qx 'PASS test-disp' $(DISP_BUILD)/sim.log
	@echo "PASS test-disp"
