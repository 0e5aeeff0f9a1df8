TESTS += test-comb test-comb-widest test-comb-gapless test-comb-gapless-widest

# one folder a target: targets that run side by side never share vectors or a simulator
COMB_TB_BUILD := $(BUILD)/combchk/comb
COMB_WIDEST_BUILD := $(BUILD)/combchk/comb_widest
COMB_GAPLESS_BUILD := $(BUILD)/combchk/comb_gapless
COMB_GAPLESS_WIDEST_BUILD := $(BUILD)/combchk/comb_gapless_widest
COMB_CYCLES_BUILD := $(BUILD)/combchk/comb_cycles
COMB_TB_FILES := -Idv/unit/comb -f rtl/common.f -f rtl/comb/comb.f \
	rtl/common/grl_hs_sva.sv rtl/common/grl_fifo_sva.sv rtl/bind/grl_common_bind.sv \
	-f rtl/comb/sva.f dv/unit/comb/grl_comb_tb.sv

# vectors and simulator of one build: directory, WIDEST
define comb_tb_build
	mkdir -p $(1)
	$(PYTHON) dv/unit/comb/gen_vectors.py --out $(1)/vectors $(if $(UNIT_SEED),--seed $(UNIT_SEED))
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) -Wno-MULTITOP --top-module grl_comb_tb -GWIDEST=$(2) \
		-Mdir $(1) -o sim $(COMB_TB_FILES) > $(1)/build.log 2>&1 || (cat $(1)/build.log; exit 1)
endef

# run of one build: directory, test name, extra plusargs
define comb_tb_run
	$(1)/sim $(SIM_RUN_FLAGS) +verilator+quiet +vectors=$(1)/vectors/soft.txt \
		+widest=$(1)/vectors/widest.txt +cycles=$(1)/vectors/cycles.txt +test=$(2) $(3) \
		> $(1)/$(2).log 2>&1; \
		status=$$?; grep -v 'Verilog \$$finish' $(1)/$(2).log; \
		test $$status -eq 0 && grep -qx 'PASS $(2)' $(1)/$(2).log
endef

test-comb:
	$(call comb_tb_build,$(COMB_TB_BUILD),0)
	$(call comb_tb_run,$(COMB_TB_BUILD),test-comb,)

test-comb-widest:
	$(call comb_tb_build,$(COMB_WIDEST_BUILD),1)
	$(call comb_tb_run,$(COMB_WIDEST_BUILD),test-comb-widest,)

# pages with no idle cycle between them
test-comb-gapless:
	$(call comb_tb_build,$(COMB_GAPLESS_BUILD),0)
	$(call comb_tb_run,$(COMB_GAPLESS_BUILD),test-comb-gapless,+mode=gapless)

test-comb-gapless-widest:
	$(call comb_tb_build,$(COMB_GAPLESS_WIDEST_BUILD),1)
	$(call comb_tb_run,$(COMB_GAPLESS_WIDEST_BUILD),test-comb-gapless-widest,+mode=gapless)

# the 15-sense throughput figure alone, also measured inside test-comb-widest
comb-cycles:
	$(call comb_tb_build,$(COMB_CYCLES_BUILD),1)
	$(call comb_tb_run,$(COMB_CYCLES_BUILD),comb-cycles,+mode=cycles)

TESTS += test-comb-regs

COMB_REGS_BUILD := $(BUILD)/combchk/comb_regs
COMB_REGS_FILES := rtl/common/grl_pkg.sv rtl/hif/grl_hif_pkg.sv rtl/hif/grl_hif_tables.sv rtl/hif/grl_hif_regs.sv \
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
