TESTS += test-cshift

CSHIFT_BUILD := $(BUILD)/ct/cshift

test-cshift:
	mkdir -p $(CSHIFT_BUILD)
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) --top-module grl_cshift_tb -Mdir $(CSHIFT_BUILD) -o grl_cshift_tb \
		rtl/common/grl_pkg.sv rtl/common/grl_cshift.sv dv/unit/cshift/grl_cshift_tb.sv >$(CSHIFT_BUILD)/build.log 2>&1 \
		|| { tail -n 30 $(CSHIFT_BUILD)/build.log; exit 1; }
	$(CSHIFT_BUILD)/grl_cshift_tb $(SIM_RUN_FLAGS) >$(CSHIFT_BUILD)/sim.log 2>&1; rc=$$?; cat $(CSHIFT_BUILD)/sim.log; \
		[ $$rc -eq 0 ] && grep -q '^TB PASS' $(CSHIFT_BUILD)/sim.log && ! grep -q '%Error\|ERROR' $(CSHIFT_BUILD)/sim.log
	@echo "PASS test-cshift"
