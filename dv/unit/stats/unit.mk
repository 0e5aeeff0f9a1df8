TESTS += test-stats

STATS_TB_BUILD := $(BUILD)/stats

# one simulator per stream count, vectors from the model beside it
$(STATS_TB_BUILD)/%/sim: dv/unit/stats/grl_stats_tb.sv $(wildcard rtl/stats/*.sv rtl/common/*.sv rtl/bind/grl_stats_bind.sv rtl/bind/grl_common_bind.sv)
	mkdir -p $(@D)
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) --top-module grl_stats_tb -GSTREAMS=$* -Mdir $(@D)/obj -o ../sim \
		-f rtl/common.f -f rtl/stats/stats.f rtl/common/grl_fifo_sva.sv rtl/bind/grl_common_bind.sv \
		-f rtl/stats/sva.f dv/unit/stats/grl_stats_tb.sv \
		> $(@D)/build.log 2>&1 || (tail -n 40 $(@D)/build.log; exit 1)

STATS_TB_VECTORS := vectors$(if $(UNIT_SEED),-seed$(UNIT_SEED)).txt

$(STATS_TB_BUILD)/%/$(STATS_TB_VECTORS): dv/unit/stats/gen_vectors.py dv/model/grl_model/stats.py
	$(PYTHON) dv/unit/stats/gen_vectors.py --streams $* --out $@ $(if $(UNIT_SEED),--seed $(UNIT_SEED))

test-stats: $(STATS_TB_BUILD)/1/sim $(STATS_TB_BUILD)/2/sim $(STATS_TB_BUILD)/1/$(STATS_TB_VECTORS) $(STATS_TB_BUILD)/2/$(STATS_TB_VECTORS)
	@for streams in 1 2; do \
		$(STATS_TB_BUILD)/$$streams/sim $(SIM_RUN_FLAGS) +vectors=$(STATS_TB_BUILD)/$$streams/$(STATS_TB_VECTORS) \
			> $(STATS_TB_BUILD)/$$streams/test.log 2>&1; status=$$?; \
		grep -v 'Verilog \$$finish\|^- ' $(STATS_TB_BUILD)/$$streams/test.log | tail -n 12; \
		test $$status -eq 0 && grep -qx PASS $(STATS_TB_BUILD)/$$streams/test.log || exit 1; \
	done
	@echo "PASS test-stats"

# the register words of every record width, expected values written from the register map
TESTS += test-stats-review

STATS_REVIEW_BUILD := $(BUILD)/stats_review

test-stats-review:
	mkdir -p $(STATS_REVIEW_BUILD)
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) --top-module grl_stats_review_tb -Mdir $(STATS_REVIEW_BUILD)/obj -o ../sim \
		-f rtl/common.f -f rtl/stats/stats.f rtl/common/grl_fifo_sva.sv rtl/bind/grl_common_bind.sv \
		-f rtl/stats/sva.f dv/unit/stats/grl_stats_review_tb.sv \
		> $(STATS_REVIEW_BUILD)/build.log 2>&1 || (tail -n 40 $(STATS_REVIEW_BUILD)/build.log; exit 1)
	$(STATS_REVIEW_BUILD)/sim $(SIM_RUN_FLAGS) > $(STATS_REVIEW_BUILD)/test.log 2>&1; status=$$?; \
		grep -v '^- ' $(STATS_REVIEW_BUILD)/test.log; \
		test $$status -eq 0 && grep -qx 'PASS test-stats-review' $(STATS_REVIEW_BUILD)/test.log
