TESTS += test-hdec hdec-cycles

HDEC_TB_BUILD := $(BUILD)/model/hdec
HDEC_TB_FILES := -f rtl/common.f -f rtl/hdec/hdec.f \
	rtl/common/grl_hs_sva.sv rtl/common/grl_fifo_sva.sv rtl/bind/grl_common_bind.sv \
	-f rtl/hdec/sva.f dv/unit/hdec/grl_hdec_tb.sv
HDEC_TB_VECTOR_DIR := $(HDEC_TB_BUILD)/vectors$(if $(UNIT_SEED),-seed$(UNIT_SEED))
HDEC_TB_VECTORS := $(HDEC_TB_VECTOR_DIR)/cases.txt

$(HDEC_TB_VECTORS): dv/unit/hdec/gen_vectors.py $(wildcard dv/model/grl_model/*.py) $(wildcard dv/tests/cases/codes/*.json)
	mkdir -p $(HDEC_TB_BUILD)
	$(PYTHON) dv/unit/hdec/gen_vectors.py --out $(HDEC_TB_VECTOR_DIR) $(if $(UNIT_SEED),--seed $(UNIT_SEED))

$(HDEC_TB_BUILD)/sim: dv/unit/hdec/grl_hdec_tb.sv $(wildcard rtl/hdec/*.sv rtl/common/*.sv rtl/bind/*.sv rtl/*/*.f rtl/*.f)
	mkdir -p $(HDEC_TB_BUILD)
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) -Wno-MULTITOP --top-module grl_hdec_tb -Mdir $(HDEC_TB_BUILD)/obj \
		-o ../sim $(HDEC_TB_FILES) > $(HDEC_TB_BUILD)/build.log 2>&1 || (tail -n 40 $(HDEC_TB_BUILD)/build.log; exit 1)

# both targets share one build, so it is made under a lock, vectors beside the simulator
HDEC_TB_MAKE = mkdir -p $(HDEC_TB_BUILD) && flock $(HDEC_TB_BUILD)/build.lock $(MAKE) -j2 --no-print-directory $(HDEC_TB_BUILD)/sim $(HDEC_TB_VECTORS)

test-hdec:
	$(HDEC_TB_MAKE)
	$(HDEC_TB_BUILD)/sim $(SIM_RUN_FLAGS) +vectors=$(HDEC_TB_VECTOR_DIR) +seed=$(or $(UNIT_SEED),1) \
		+failures=$(BUILD)/model/hdec_failures.txt > $(HDEC_TB_BUILD)/test.log 2>&1; \
		status=$$?; grep -v 'Verilog \$$finish' $(HDEC_TB_BUILD)/test.log | tail -n 30; \
		test $$status -eq 0 && grep -qx PASS $(HDEC_TB_BUILD)/test.log
	@echo "PASS test-hdec"

hdec-cycles:
	$(HDEC_TB_MAKE)
	$(HDEC_TB_BUILD)/sim $(SIM_RUN_FLAGS) +vectors=$(HDEC_TB_VECTOR_DIR) +seed=$(or $(UNIT_SEED),1) +cases=cycles.txt +cycles \
		> $(HDEC_TB_BUILD)/cycles.log 2>&1; \
		status=$$?; grep -v 'Verilog \$$finish' $(HDEC_TB_BUILD)/cycles.log | tail -n 10; \
		test $$status -eq 0 && grep -qx PASS $(HDEC_TB_BUILD)/cycles.log
	@echo "PASS hdec-cycles"
