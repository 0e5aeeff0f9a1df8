TESTS += test-sdec test-sdec-b test-sdec-rows sdec-cycles

SDEC_TB_BUILD := $(BUILD)/model/sdec
SDEC_TB_RTL := -f rtl/sdec/sdec.f -f rtl/sdec/sva.f
SDEC_TB_FILES := -Idv/unit/sdec -f rtl/common.f rtl/common/grl_hs_sva.sv rtl/common/grl_fifo_sva.sv \
	rtl/bind/grl_common_bind.sv $(SDEC_TB_RTL) dv/unit/sdec/grl_sdec_tb.sv
SDEC_TB_DEPS := dv/unit/sdec/gen_vectors.py dv/model/gen_codes.py $(wildcard dv/model/grl_model/*.py) $(wildcard dv/tests/cases/codes/*.json)

# the halves, the cycle run and the long rows take UNIT_SEED and the three seeds after it
SDEC_TB_SEED := $(or $(UNIT_SEED),2026)
SDEC_TB_SUFFIX := $(if $(UNIT_SEED),-seed$(UNIT_SEED))

# 2,000 random codewords in two halves that run side by side, the directed cases with the first
$(SDEC_TB_BUILD)/vectors-a$(SDEC_TB_SUFFIX)/cases.txt: $(SDEC_TB_DEPS)
	$(PYTHON) dv/unit/sdec/gen_vectors.py --out $(@D) --seed $(SDEC_TB_SEED) --codewords 1000

$(SDEC_TB_BUILD)/vectors-b$(SDEC_TB_SUFFIX)/cases.txt: $(SDEC_TB_DEPS)
	$(PYTHON) dv/unit/sdec/gen_vectors.py --out $(@D) --seed $$(($(SDEC_TB_SEED) + 1)) --codewords 1000 --no-directed

# codewords of the codes with rows of 79 and 65 edges
$(SDEC_TB_BUILD)/vectors-rows$(SDEC_TB_SUFFIX)/cases.txt: $(SDEC_TB_DEPS)
	$(PYTHON) dv/unit/sdec/gen_vectors.py --out $(@D) --seed $$(($(SDEC_TB_SEED) + 3)) --codewords 240 --long-rows

$(SDEC_TB_BUILD)/vectors-cycles$(SDEC_TB_SUFFIX)/cycles.txt: $(SDEC_TB_DEPS)
	$(PYTHON) dv/unit/sdec/gen_vectors.py --out $(@D) --seed $$(($(SDEC_TB_SEED) + 2)) --cycles-only

$(SDEC_TB_BUILD)/sim: dv/unit/sdec/grl_sdec_tb.sv $(wildcard dv/unit/sdec/*.svh) $(wildcard rtl/sdec/*.sv rtl/common/*.sv rtl/bind/*.sv rtl/*/*.f rtl/*.f)
	mkdir -p $(SDEC_TB_BUILD)
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) -Wno-MULTITOP --top-module grl_sdec_tb -Mdir $(SDEC_TB_BUILD)/obj \
		-o ../sim $(SDEC_TB_FILES) > $(SDEC_TB_BUILD)/build.log 2>&1 || (tail -n 40 $(SDEC_TB_BUILD)/build.log; exit 1)

# the targets share one simulator built under a lock, and each writes its own vectors
SDEC_TB_SIM = mkdir -p $(SDEC_TB_BUILD) && flock $(SDEC_TB_BUILD)/build.lock $(MAKE) --no-print-directory $(SDEC_TB_BUILD)/sim

define SDEC_TB_RUN
	$(SDEC_TB_SIM)
	$(MAKE) --no-print-directory $(SDEC_TB_BUILD)/vectors-$(1)$(SDEC_TB_SUFFIX)/cases.txt
	$(SDEC_TB_BUILD)/sim $(SIM_RUN_FLAGS) +vectors=$(SDEC_TB_BUILD)/vectors-$(1)$(SDEC_TB_SUFFIX) +seed=$(or $(UNIT_SEED),1) \
		+failures=$(SDEC_TB_BUILD)/failures-$(1).txt > $(SDEC_TB_BUILD)/test-$(1).log 2>&1; \
		status=$$?; grep -v 'Verilog \$$finish' $(SDEC_TB_BUILD)/test-$(1).log | tail -n 40; \
		test $$status -eq 0 && grep -qx PASS $(SDEC_TB_BUILD)/test-$(1).log
endef

test-sdec:
	$(call SDEC_TB_RUN,a)
	@echo "PASS test-sdec"

test-sdec-b:
	$(call SDEC_TB_RUN,b)
	@echo "PASS test-sdec-b"

test-sdec-rows:
	$(call SDEC_TB_RUN,rows)
	@echo "PASS test-sdec-rows"

sdec-cycles:
	$(SDEC_TB_SIM)
	$(MAKE) --no-print-directory $(SDEC_TB_BUILD)/vectors-cycles$(SDEC_TB_SUFFIX)/cycles.txt
	$(SDEC_TB_BUILD)/sim $(SIM_RUN_FLAGS) +vectors=$(SDEC_TB_BUILD)/vectors-cycles$(SDEC_TB_SUFFIX) +seed=$(or $(UNIT_SEED),1) \
		+cases=cycles.txt +cycles \
		> $(SDEC_TB_BUILD)/cycles.log 2>&1; \
		status=$$?; grep -v 'Verilog \$$finish' $(SDEC_TB_BUILD)/cycles.log | tail -n 10; \
		test $$status -eq 0 && grep -qx PASS $(SDEC_TB_BUILD)/cycles.log
	@echo "PASS sdec-cycles"
