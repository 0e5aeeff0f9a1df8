TESTS += test-comb

COMB_TB_BUILD := $(BUILD)/combchk/comb
COMB_TB_FILES := -f rtl/common.f -f rtl/comb/comb.f \
	rtl/common/grl_hs_sva.sv rtl/common/grl_fifo_sva.sv rtl/bind/grl_common_bind.sv \
	-f rtl/comb/sva.f dv/unit/comb/grl_comb_tb.sv

test-comb:
	mkdir -p $(COMB_TB_BUILD)
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) -Wno-MULTITOP -Mdir $(COMB_TB_BUILD) -o sim $(COMB_TB_FILES) \
		> $(COMB_TB_BUILD)/build.log 2>&1 || (cat $(COMB_TB_BUILD)/build.log; exit 1)
	$(COMB_TB_BUILD)/sim $(SIM_RUN_FLAGS) +verilator+quiet > $(COMB_TB_BUILD)/sim.log 2>&1; \
		status=$$?; grep -v 'Verilog \$$finish' $(COMB_TB_BUILD)/sim.log; \
		test $$status -eq 0 && grep -qx 'PASS test-comb' $(COMB_TB_BUILD)/sim.log
