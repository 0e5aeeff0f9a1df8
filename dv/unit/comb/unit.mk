TESTS += test-comb

COMB_TB_BUILD := $(BUILD)/combchk/comb
COMB_TB_FILES := -Idv/unit/comb -f rtl/common.f -f rtl/comb/comb.f \
	rtl/common/grl_hs_sva.sv rtl/common/grl_fifo_sva.sv rtl/bind/grl_common_bind.sv \
	-f rtl/comb/sva.f dv/unit/comb/grl_comb_tb.sv

test-comb:
	mkdir -p $(COMB_TB_BUILD)
	$(PYTHON) dv/unit/comb/gen_vectors.py --out $(COMB_TB_BUILD)/vectors $(if $(UNIT_SEED),--seed $(UNIT_SEED))
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) -Wno-MULTITOP -Mdir $(COMB_TB_BUILD) -o sim $(COMB_TB_FILES) \
		> $(COMB_TB_BUILD)/build.log 2>&1 || (cat $(COMB_TB_BUILD)/build.log; exit 1)
	$(COMB_TB_BUILD)/sim $(SIM_RUN_FLAGS) +verilator+quiet +vectors=$(COMB_TB_BUILD)/vectors/soft.txt \
		> $(COMB_TB_BUILD)/sim.log 2>&1; \
		status=$$?; grep -v 'Verilog \$$finish' $(COMB_TB_BUILD)/sim.log; \
		test $$status -eq 0 && grep -qx 'PASS test-comb' $(COMB_TB_BUILD)/sim.log

TESTS += test-comb-regs

COMB_REGS_BUILD := $(BUILD)/combchk/comb_regs
COMB_REGS_FILES := rtl/common/grl_pkg.sv rtl/hif/grl_hif_pkg.sv rtl/hif/grl_hif_regs.sv \
	dv/unit/comb/grl_comb_regs_tb.sv

test-comb-regs:
	mkdir -p $(COMB_REGS_BUILD)
	$(PYTHON) dv/unit/comb/gen_vectors.py --out $(COMB_REGS_BUILD)/vectors $(if $(UNIT_SEED),--seed $(UNIT_SEED))
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) --top-module grl_comb_regs_tb -Mdir $(COMB_REGS_BUILD) -o sim \
		$(COMB_REGS_FILES) > $(COMB_REGS_BUILD)/build.log 2>&1 || (cat $(COMB_REGS_BUILD)/build.log; exit 1)
	$(COMB_REGS_BUILD)/sim $(SIM_RUN_FLAGS) +verilator+quiet +regs=$(COMB_REGS_BUILD)/vectors/regs.txt \
		> $(COMB_REGS_BUILD)/sim.log 2>&1; \
		status=$$?; grep -v 'Verilog \$$finish' $(COMB_REGS_BUILD)/sim.log; \
		test $$status -eq 0 && grep -qx 'PASS test-comb-regs' $(COMB_REGS_BUILD)/sim.log
