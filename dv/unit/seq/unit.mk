TESTS += test-seq test-seq-grid

SEQ_BUILD := $(BUILD)/seq
SEQ_FILES := -Idv/unit/seq -f rtl/common.f -f rtl/seq/seq.f rtl/common/grl_hs_sva.sv -f rtl/seq/sva.f \
	dv/unit/seq/grl_seq_tb_env.sv dv/unit/seq/grl_seq_tb.sv

# one binary runs the client build (one stream) and the enterprise build (two streams) side by
# side, and loops over the 64 tags stay loops to keep the c++ small
test-seq:
	@mkdir -p $(SEQ_BUILD)
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) --unroll-count 4 --top-module grl_seq_tb \
		-Mdir $(SEQ_BUILD) -o sim $(SEQ_FILES) >$(SEQ_BUILD)/build.log 2>&1 \
		|| { tail -n 40 $(SEQ_BUILD)/build.log; exit 1; }
	@rc=0; $(SEQ_BUILD)/sim $(SIM_RUN_FLAGS) >$(SEQ_BUILD)/sim.log 2>&1 || rc=$$?; \
		cat $(SEQ_BUILD)/sim.log; \
		if [ $$rc -ne 0 ] || ! grep -q '^TB PASS$$' $(SEQ_BUILD)/sim.log \
			|| grep -q '%Error\|ERROR\|Assertion failed' $(SEQ_BUILD)/sim.log; then \
			echo "FAIL test-seq"; exit 1; fi
	@echo "PASS test-seq"

# the width-choice grid alone (+seq_grid): every job of the plan in both builds, each sense
# request and completion then replayed with seqmodel. It builds its own simulator from the same
# files, so that test-seq and the gate-level and mutant runs that name it stay as they are.
SEQ_GRID_BUILD := $(BUILD)/seq-grid

test-seq-grid:
	@mkdir -p $(SEQ_GRID_BUILD)
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) --unroll-count 4 --top-module grl_seq_tb \
		-Mdir $(SEQ_GRID_BUILD) -o sim $(SEQ_FILES) >$(SEQ_GRID_BUILD)/build.log 2>&1 \
		|| { tail -n 40 $(SEQ_GRID_BUILD)/build.log; exit 1; }
	$(PYTHON) dv/unit/seq/grid_check.py plan $(SEQ_GRID_BUILD)
	@rm -f $(SEQ_GRID_BUILD)/jobs.*.txt $(SEQ_GRID_BUILD)/expect.*.txt
	@rc=0; $(SEQ_GRID_BUILD)/sim $(SIM_RUN_FLAGS) +seq_grid=$(SEQ_GRID_BUILD)/plan.txt \
		+seq_dump=$(SEQ_GRID_BUILD)/jobs >$(SEQ_GRID_BUILD)/sim.log 2>&1 || rc=$$?; \
		cat $(SEQ_GRID_BUILD)/sim.log; \
		if [ $$rc -ne 0 ] || ! grep -q '^TB PASS$$' $(SEQ_GRID_BUILD)/sim.log \
			|| grep -q '%Error\|ERROR\|Assertion failed' $(SEQ_GRID_BUILD)/sim.log; then \
			echo "FAIL test-seq-grid"; exit 1; fi
	$(PYTHON) dv/unit/seq/grid_check.py check $(SEQ_GRID_BUILD) || { echo "FAIL test-seq-grid"; exit 1; }
	@echo "PASS test-seq-grid"
