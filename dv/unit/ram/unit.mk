TESTS += test-ram-plain test-ram-macros-reads test-ram-macros

RAM_BUILD := $(BUILD)/ram
RAM_MACRO_MODELS := $(sort $(wildcard dv/tb/macros/*.sv))
RAM_TB_FILES := rtl/common/grl_ram_1r1w.sv rtl/common/grl_ram_1rw.sv \
	dv/unit/ram/grl_ram_tb_1r1w.sv dv/unit/ram/grl_ram_tb_1rw.sv dv/unit/ram/grl_ram_tb.sv
RAM_MACRO_FILES := rtl/common/grl_ram_macro_1r1w.sv rtl/common/grl_ram_macro_1rw.sv $(RAM_MACRO_MODELS)

$(RAM_BUILD)/plain/sim: $(RAM_TB_FILES)
	mkdir -p $(@D)
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) --top-module grl_ram_tb -Mdir $(@D)/obj -o ../sim \
		$(RAM_TB_FILES) > $(@D)/build.log 2>&1 || (tail -n 40 $(@D)/build.log; exit 1)

$(RAM_BUILD)/macros/sim: $(RAM_TB_FILES) $(RAM_MACRO_FILES)
	mkdir -p $(@D)
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) -DGRL_RAM_MACROS --top-module grl_ram_tb -Mdir $(@D)/obj -o ../sim \
		$(RAM_MACRO_FILES) $(RAM_TB_FILES) > $(@D)/build.log 2>&1 || (tail -n 40 $(@D)/build.log; exit 1)

# every ram shape of both builds must be in the testbench's list
RAM_SHAPE_CHECK = $(PYTHON) dv/unit/ram/ram_shapes.py --build-dir $(RAM_BUILD)/$@ --testbench dv/unit/ram/grl_ram_tb.sv

# target, simulator and plusargs, the two macro targets sharing one simulator built under a lock
define RAM_RUN
	mkdir -p $(RAM_BUILD) && flock $(RAM_BUILD)/$(2).lock $(MAKE) --no-print-directory $(RAM_BUILD)/$(2)/sim
	$(RAM_BUILD)/$(2)/sim $(SIM_RUN_FLAGS) +seed=$(or $(UNIT_SEED),1) $(3) > $(RAM_BUILD)/$(1).log 2>&1; \
		status=$$?; grep -v 'Verilog \$$finish' $(RAM_BUILD)/$(1).log | tail -n 40; \
		test $$status -eq 0 && grep -qx PASS $(RAM_BUILD)/$(1).log
endef

# the plain arrays, defined and undefined read data checked by HOLD_READ
test-ram-plain:
	$(call RAM_RUN,test-ram-plain,plain,+collide +hold)
	@echo "PASS test-ram-plain"

# reads the macro views define, a read of the word written in the same cycle is not issued
test-ram-macros-reads:
	$(RAM_SHAPE_CHECK)
	$(call RAM_RUN,test-ram-macros-reads,macros,)
	@echo "PASS test-ram-macros-reads"

# the checks of test-ram-plain, same-cycle reads of the written word and held read data included
test-ram-macros:
	$(RAM_SHAPE_CHECK)
	$(call RAM_RUN,test-ram-macros,macros,+collide +hold)
	@echo "PASS test-ram-macros"

# the soft decoder testbench on the tiled rams, with test-sdec's generator and seed cut to 200 random
# codewords and the directed cases, outside ci because its simulator build alone takes about four minutes
.PHONY: test-sdec-macros
SDEC_MACROS_BUILD := $(BUILD)/ram/sdec-macros

$(SDEC_MACROS_BUILD)/sim: dv/unit/sdec/grl_sdec_tb.sv $(wildcard dv/unit/sdec/*.svh) $(RAM_MACRO_FILES) \
		$(wildcard rtl/sdec/*.sv rtl/common/*.sv rtl/bind/*.sv rtl/*/*.f rtl/*.f)
	mkdir -p $(@D)
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) -DGRL_RAM_MACROS -Wno-MULTITOP --top-module grl_sdec_tb \
		-Mdir $(@D)/obj -o ../sim $(RAM_MACRO_FILES) $(SDEC_TB_FILES) \
		> $(@D)/build.log 2>&1 || (tail -n 40 $(@D)/build.log; exit 1)

$(SDEC_MACROS_BUILD)/vectors/cases.txt: dv/unit/sdec/gen_vectors.py $(wildcard dv/model/grl_model/*.py) \
		$(wildcard dv/tests/cases/codes/*.json)
	$(PYTHON) dv/unit/sdec/gen_vectors.py --out $(SDEC_MACROS_BUILD)/vectors --seed 2026 --codewords 200

test-sdec-macros:
	$(MAKE) --no-print-directory $(SDEC_MACROS_BUILD)/sim $(SDEC_MACROS_BUILD)/vectors/cases.txt
	$(SDEC_MACROS_BUILD)/sim $(SIM_RUN_FLAGS) +vectors=$(SDEC_MACROS_BUILD)/vectors +seed=1 \
		+failures=$(SDEC_MACROS_BUILD)/failures.txt > $(SDEC_MACROS_BUILD)/test.log 2>&1; \
		status=$$?; grep -v 'Verilog \$$finish' $(SDEC_MACROS_BUILD)/test.log | tail -n 40; \
		test $$status -eq 0 && grep -qx PASS $(SDEC_MACROS_BUILD)/test.log
	@echo "PASS test-sdec-macros"

# top-level scenarios on the tiled rams, each build with its own simulator; outside ci, as each
# simulator build takes about six minutes
.PHONY: test-top-macros-client test-top-macros-enterprise

RAM_TOP_BUILD := $(BUILD)/ram/top-macros
RAM_TOP_SCENARIOS := soft traffic

$(RAM_TOP_BUILD)/%/Vgrl_tb_top: $(RAM_MACRO_FILES) $(wildcard dv/tb/*.sv dv/tb/*.svh rtl/*.f rtl/*/*.f rtl/*/*.sv)
	@mkdir -p $(@D)
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) -DGRL_RAM_MACROS -Idv/tb -f rtl/$*.f -f rtl/sva.f $(RAM_MACRO_FILES) \
		$(TB_SRC) --top-module grl_tb_top -GENTERPRISE=$(if $(filter enterprise,$*),1,0) -Mdir $(@D) \
		-o Vgrl_tb_top > $(@D)/build.log 2>&1 || { tail -40 $(@D)/build.log; exit 1; }

test-top-macros-client test-top-macros-enterprise:
	$(MAKE) --no-print-directory $(RAM_TOP_BUILD)/$(@:test-top-macros-%=%)/Vgrl_tb_top
	status=0; for scenario in $(RAM_TOP_SCENARIOS); do \
		$(TB_RUN) $@-$$scenario $(@:test-top-macros-%=%) $$scenario "$(PYTHON)" "$(RAM_TOP_BUILD)" \
			"$(SIM_RUN_FLAGS)" || status=1; \
	done; exit $$status
	@echo "PASS $@"
