TESTS += test-ct

CT_BUILD := $(BUILD)/ct/ct
CT_TB_FILES := -Idv/unit/ct -f rtl/common.f -f rtl/ct/ct.f rtl/common/grl_hs_sva.sv -f rtl/ct/sva.f \
	dv/unit/ct/grl_ct_tb.sv

test-ct:
	mkdir -p $(CT_BUILD)
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) --top-module grl_ct_tb -Mdir $(CT_BUILD) -o grl_ct_tb $(CT_TB_FILES) \
		>$(CT_BUILD)/build.log 2>&1 || { tail -n 30 $(CT_BUILD)/build.log; exit 1; }
	$(CT_BUILD)/grl_ct_tb $(SIM_RUN_FLAGS) >$(CT_BUILD)/sim.log 2>&1; rc=$$?; cat $(CT_BUILD)/sim.log; \
		[ $$rc -eq 0 ] && grep -q '^TB PASS' $(CT_BUILD)/sim.log && ! grep -q '%Error\|ERROR' $(CT_BUILD)/sim.log
	@echo "PASS test-ct"

TESTS += test-bus-sva

BUS_SVA_BUILD := $(BUILD)/ct/bus_sva
BUS_SVA_FAULTS := 1:w_last_matches_aw_len 2:aw_within_page 3:aw_valid_held 4:b_only_ \
	5:reads_outstanding_limit 6:r_last_matches_ar_len 7:aw_incr_full_beats \
	8:req_payload_stable 9:error_only_with_ready 10:req_access_after_setup

# legal traffic must pass, and each injected fault must stop the run on the named assertion
test-bus-sva:
	mkdir -p $(BUS_SVA_BUILD)
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) --top-module grl_bus_sva_tb -Mdir $(BUS_SVA_BUILD) -o grl_bus_sva_tb \
		rtl/common/grl_pkg.sv rtl/common/grl_axi_sva.sv rtl/common/grl_apb_sva.sv \
		dv/unit/ct/grl_bus_sva_tb.sv >$(BUS_SVA_BUILD)/build.log 2>&1 \
		|| { tail -n 30 $(BUS_SVA_BUILD)/build.log; exit 1; }
	$(BUS_SVA_BUILD)/grl_bus_sva_tb $(SIM_RUN_FLAGS) +fault=0 >$(BUS_SVA_BUILD)/fault0.log 2>&1; rc=$$?; \
		cat $(BUS_SVA_BUILD)/fault0.log; [ $$rc -eq 0 ] && grep -q '^TB PASS' $(BUS_SVA_BUILD)/fault0.log
	for pair in $(BUS_SVA_FAULTS); do \
		fault=$${pair%%:*}; name=$${pair#*:}; log=$(BUS_SVA_BUILD)/fault$$fault.log; \
		$(BUS_SVA_BUILD)/grl_bus_sva_tb $(SIM_RUN_FLAGS) +fault=$$fault >$$log 2>&1 && \
			{ echo "fault $$fault: run passed, expected $$name to fail"; exit 1; }; \
		grep -m1 'Assertion failed' $$log | grep -q "\.$$name" || \
			{ echo "fault $$fault: expected $$name"; grep -m1 'Assertion failed\|Error' $$log; exit 1; }; \
		echo "fault $$fault: caught by $$name"; \
	done
	@echo "PASS test-bus-sva"
