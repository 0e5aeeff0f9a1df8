TESTS += test-chk

CHK_TB_BUILD := $(BUILD)/combchk/chk
CHK_TB_FILES := -f rtl/common.f -f rtl/chk/chk.f \
	rtl/common/grl_hs_sva.sv rtl/common/grl_fifo_sva.sv rtl/bind/grl_common_bind.sv \
	-f rtl/chk/sva.f dv/unit/chk/grl_chk_tb.sv

test-chk:
	mkdir -p $(CHK_TB_BUILD)
	$(PYTHON) dv/unit/chk/gen_vectors.py $(CHK_TB_BUILD)/vectors $(if $(UNIT_SEED),--seed $(UNIT_SEED))
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) -Wno-MULTITOP -Mdir $(CHK_TB_BUILD) -o sim $(CHK_TB_FILES) \
		> $(CHK_TB_BUILD)/build.log 2>&1 || (cat $(CHK_TB_BUILD)/build.log; exit 1)
	$(CHK_TB_BUILD)/sim $(SIM_RUN_FLAGS) +verilator+quiet +vectors=$(CHK_TB_BUILD)/vectors > $(CHK_TB_BUILD)/sim.log 2>&1; \
		status=$$?; grep -v 'Verilog \$$finish' $(CHK_TB_BUILD)/sim.log; \
		test $$status -eq 0 && grep -qx 'PASS test-chk' $(CHK_TB_BUILD)/sim.log
