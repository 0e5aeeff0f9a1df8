TESTS += test-enc enc-cycles

ENC_TB_BUILD := $(BUILD)/enc
ENC_TB_FILES := -f rtl/common.f rtl/chk/grl_chk_crc_net.sv -f rtl/enc/enc.f \
	rtl/common/grl_hs_sva.sv rtl/common/grl_fifo_sva.sv rtl/bind/grl_common_bind.sv \
	-f rtl/enc/sva.f dv/unit/enc/grl_enc_tb.sv
ENC_TB_VECTOR_DIR := $(ENC_TB_BUILD)/vectors$(if $(UNIT_SEED),-seed$(UNIT_SEED))
ENC_TB_VECTORS := $(ENC_TB_VECTOR_DIR)/jobs.hex

$(ENC_TB_VECTORS): dv/unit/enc/gen_vectors.py rtl/common/grl_pkg.sv $(wildcard dv/model/grl_model/*.py) $(wildcard dv/tests/cases/codes/*.json)
	mkdir -p $(ENC_TB_BUILD)
	$(PYTHON) dv/unit/enc/gen_vectors.py $(ENC_TB_VECTOR_DIR) $(if $(UNIT_SEED),--seed $(UNIT_SEED))

$(ENC_TB_BUILD)/sim: dv/unit/enc/grl_enc_tb.sv $(wildcard rtl/enc/*.sv rtl/common/*.sv rtl/chk/grl_chk_crc_net.sv rtl/bind/*.sv rtl/*/*.f rtl/*.f)
	mkdir -p $(ENC_TB_BUILD)
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) -Wno-MULTITOP --top-module grl_enc_tb -Mdir $(ENC_TB_BUILD)/obj \
		-o ../sim $(ENC_TB_FILES) > $(ENC_TB_BUILD)/build.log 2>&1 || (tail -n 40 $(ENC_TB_BUILD)/build.log; exit 1)

# both targets share one build, made under a lock
ENC_TB_MAKE = mkdir -p $(ENC_TB_BUILD) && flock $(ENC_TB_BUILD)/build.lock $(MAKE) -j2 --no-print-directory $(ENC_TB_BUILD)/sim $(ENC_TB_VECTORS)

# every encoded codeword is also checked against H built from the base matrix
test-enc:
	$(ENC_TB_MAKE)
	rm -rf $(ENC_TB_BUILD)/codewords && mkdir -p $(ENC_TB_BUILD)/codewords
	$(ENC_TB_BUILD)/sim $(SIM_RUN_FLAGS) +vectors=$(ENC_TB_VECTOR_DIR) \
		+dump=$(ENC_TB_BUILD)/codewords > $(ENC_TB_BUILD)/test.log 2>&1; \
		status=$$?; grep -v 'Verilog \$$finish' $(ENC_TB_BUILD)/test.log | tail -n 30; \
		test $$status -eq 0 && grep -qx PASS $(ENC_TB_BUILD)/test.log
	while read -r file code; do \
		$(PYTHON) dv/model/hc_check.py --code $(ENC_TB_VECTOR_DIR)/codes/$$code.json \
			$(ENC_TB_BUILD)/codewords/$$file || exit 1; \
	done < $(ENC_TB_VECTOR_DIR)/dumps.txt
	@echo "PASS test-enc"

enc-cycles:
	$(ENC_TB_MAKE)
	$(ENC_TB_BUILD)/sim $(SIM_RUN_FLAGS) +vectors=$(ENC_TB_VECTOR_DIR) \
		> $(ENC_TB_BUILD)/cycles.log 2>&1; \
		status=$$?; grep '^enc-cycles: ' $(ENC_TB_BUILD)/cycles.log || { tail -n 20 $(ENC_TB_BUILD)/cycles.log; exit 1; }; \
		test $$status -eq 0 && grep -qx PASS $(ENC_TB_BUILD)/cycles.log
	@echo "PASS enc-cycles"
