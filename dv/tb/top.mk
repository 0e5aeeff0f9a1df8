TB_BUILD := $(BUILD)/tb
TB_SRC := dv/tb/grl_tb_pkg.sv dv/tb/grl_tb_axi_mem.sv dv/tb/grl_tb_nand.sv dv/tb/grl_tb_top.sv
TB_DEPS := $(TB_SRC) dv/tb/grl_tb_fw.svh $(shell cat rtl/units.f rtl/common.f rtl/*/*.f 2>/dev/null | grep -v '^-' | sort -u)
TB_GEN := $(PYTHON) dv/tb/gen_top.py
TB_RUN := dv/tb/run_top.sh

# one simulator binary per build, shared by every top-level test
$(TB_BUILD)/client/Vgrl_tb_top: $(TB_DEPS)
	@mkdir -p $(@D)
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) -Idv/tb -f rtl/client.f -f rtl/sva.f $(TB_SRC) \
		--top-module grl_tb_top -GENTERPRISE=0 -Mdir $(@D) -o Vgrl_tb_top > $(@D)/build.log 2>&1 \
		|| { tail -40 $(@D)/build.log; exit 1; }

$(TB_BUILD)/enterprise/Vgrl_tb_top: $(TB_DEPS)
	@mkdir -p $(@D)
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) -Idv/tb -f rtl/enterprise.f -f rtl/sva.f $(TB_SRC) \
		--top-module grl_tb_top -GENTERPRISE=1 -Mdir $(@D) -o Vgrl_tb_top > $(@D)/build.log 2>&1 \
		|| { tail -40 $(@D)/build.log; exit 1; }

tb-build: $(TB_BUILD)/client/Vgrl_tb_top $(TB_BUILD)/enterprise/Vgrl_tb_top

TEST_PREBUILD += tb-build

# test name, build, scenario
define TOP_TEST
TESTS += $(1)
.PHONY: $(1)
$(1): $(TB_BUILD)/$(2)/Vgrl_tb_top
	@$(TB_RUN) $(1) $(2) $(3) "$(PYTHON)" "$(TB_BUILD)" "$(SIM_RUN_FLAGS)"
endef

$(eval $(call TOP_TEST,test-top-traffic-client,client,traffic))
$(eval $(call TOP_TEST,test-top-traffic-enterprise,enterprise,traffic))
$(eval $(call TOP_TEST,test-top-retry-client,client,retry))
$(eval $(call TOP_TEST,test-top-retry-enterprise,enterprise,retry))
$(eval $(call TOP_TEST,test-top-plant-client,client,plant))
$(eval $(call TOP_TEST,test-top-plant-enterprise,enterprise,plant))
$(eval $(call TOP_TEST,test-top-miscorrect,client,miscorrect))
$(eval $(call TOP_TEST,test-top-regs-client,client,regs))
$(eval $(call TOP_TEST,test-top-regs-enterprise,enterprise,regs))
$(eval $(call TOP_TEST,test-top-rings,client,rings))
$(eval $(call TOP_TEST,test-top-tags,enterprise,tags))
$(eval $(call TOP_TEST,test-top-desc-client,client,desc))
$(eval $(call TOP_TEST,test-top-desc-enterprise,enterprise,desc))
$(eval $(call TOP_TEST,test-top-abort-client,client,abort))
$(eval $(call TOP_TEST,test-top-abort-enterprise,enterprise,abort))
$(eval $(call TOP_TEST,test-top-nand-error-client,client,nand_error))
$(eval $(call TOP_TEST,test-top-nand-error-enterprise,enterprise,nand_error))
$(eval $(call TOP_TEST,test-top-axi-errors,client,axi_errors))
$(eval $(call TOP_TEST,test-top-fatal,client,fatal))
$(eval $(call TOP_TEST,test-top-reset-client,client,reset))
$(eval $(call TOP_TEST,test-top-reset-enterprise,enterprise,reset))
$(eval $(call TOP_TEST,test-top-flip-client,client,flip))
$(eval $(call TOP_TEST,test-top-flip-enterprise,enterprise,flip))
$(eval $(call TOP_TEST,hdec-top-cycles,client,hdec_cycles))



# lint of the testbench's own files; the design has its own lint
tb-lint:
	@mkdir -p $(TB_BUILD)
	@for e in 0 1; do \
		f=$$([ $$e = 1 ] && echo rtl/enterprise.f || echo rtl/client.f); \
		$(VERILATOR) --lint-only -Wall -Wno-fatal --timing -Irtl/common -Idv/tb dv/tb/lint.vlt -f $$f \
			$(TB_SRC) --top-module grl_tb_top -GENTERPRISE=$$e > $(TB_BUILD)/lint.log 2>&1 \
			|| { tail -20 $(TB_BUILD)/lint.log; exit 1; }; \
		if grep -A2 -e 'dv/tb/' -e '^%Error' $(TB_BUILD)/lint.log; then exit 1; fi; \
		slang -Irtl/common -Idv/tb -f $$f rtl/common/grl_hs_sva.sv $(TB_SRC) --top grl_tb_top \
			-G ENTERPRISE=$$e > $(TB_BUILD)/slang.log 2>&1 || { cat $(TB_BUILD)/slang.log; exit 1; }; \
	done; echo "tb lint clean"

.PHONY: tb-build tb-lint
