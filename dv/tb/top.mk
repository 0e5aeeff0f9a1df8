TB_BUILD := $(BUILD)/tb
TB_SRC := dv/tb/grl_tb_pkg.sv dv/tb/grl_tb_axi_mem.sv dv/tb/grl_tb_nand.sv dv/tb/grl_tb_llr_mon.sv \
	dv/tb/grl_tb_top.sv
TB_DEPS := $(TB_SRC) $(wildcard dv/tb/*.svh) $(shell cat rtl/units.f rtl/common.f rtl/*/*.f 2>/dev/null | grep -v '^-' | sort -u)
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

# the first test of a build makes its simulator while the others wait on the lock
TB_SIM = mkdir -p $(TB_BUILD) && flock $(TB_BUILD)/$(1).lock $(MAKE) --no-print-directory $(TB_BUILD)/$(1)/Vgrl_tb_top

# test name, build, scenario
define TOP_TEST
TESTS += $(1)
.PHONY: $(1)
$(1):
	@$(call TB_SIM,$(2))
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
# one hard decode and one soft read, short enough for units at gate level (make gl-top)
$(eval $(call TOP_TEST,test-top-hard-soft-client,client,hard_soft))

# soft reads
$(eval $(call TOP_TEST,test-top-soft-client,client,soft))
$(eval $(call TOP_TEST,test-top-soft-enterprise,enterprise,soft))
$(eval $(call TOP_TEST,test-top-soft-start-client,client,soft_start))
$(eval $(call TOP_TEST,test-top-soft-start-enterprise,enterprise,soft_start))
$(eval $(call TOP_TEST,test-top-soft-tables-client,client,soft_tables))
$(eval $(call TOP_TEST,test-top-soft-tables-enterprise,enterprise,soft_tables))
$(eval $(call TOP_TEST,test-top-soft-miscorrect-client,client,soft_miscorrect))
$(eval $(call TOP_TEST,test-top-soft-miscorrect-enterprise,enterprise,soft_miscorrect))
$(eval $(call TOP_TEST,test-top-soft-nand-error-client,client,soft_nand_error))
$(eval $(call TOP_TEST,test-top-soft-nand-error-enterprise,enterprise,soft_nand_error))
$(eval $(call TOP_TEST,test-top-soft-abort-client,client,soft_abort))
$(eval $(call TOP_TEST,test-top-soft-abort-enterprise,enterprise,soft_abort))
$(eval $(call TOP_TEST,test-top-soft-flip-client,client,soft_flip))
$(eval $(call TOP_TEST,test-top-soft-flip-enterprise,enterprise,soft_flip))
$(eval $(call TOP_TEST,test-top-soft-reset-client,client,soft_reset))
$(eval $(call TOP_TEST,test-top-soft-reset-enterprise,enterprise,soft_reset))
$(eval $(call TOP_TEST,test-top-soft-mixed,enterprise,soft_mixed))
$(eval $(call TOP_TEST,test-top-nand-fault-client,client,nand_fault))
$(eval $(call TOP_TEST,test-top-nand-fault-enterprise,enterprise,nand_fault))
$(eval $(call TOP_TEST,sdec-top-cycles,client,sdec_cycles))
$(eval $(call TOP_TEST,sdec-top-cycles-enterprise,enterprise,sdec_cycles_enterprise))

# soft read corner cases on hand-made sense pages
$(eval $(call TOP_TEST,test-top-soft-erasure-client,client,soft_erasure))
$(eval $(call TOP_TEST,test-top-soft-erasure-enterprise,enterprise,soft_erasure))
$(eval $(call TOP_TEST,test-top-soft-saturated-client,client,soft_saturated))
$(eval $(call TOP_TEST,test-top-soft-saturated-enterprise,enterprise,soft_saturated))
$(eval $(call TOP_TEST,test-top-soft-conflict-client,client,soft_conflict))
$(eval $(call TOP_TEST,test-top-soft-conflict-enterprise,enterprise,soft_conflict))

# recovery of aged pages, the first 100 in CI and the whole set of 1,000 outside it
$(eval $(call TOP_TEST,test-top-uc3-client,client,uc3))
$(eval $(call TOP_TEST,test-top-uc3-enterprise,enterprise,uc3))
# a slice runs about four minutes on a loaded machine, so its wall-clock limit is raised
test-top-uc3-client test-top-uc3-enterprise: export SIM_TIMEOUT := 1200

UC3_SLICES := 0 1 2 3 4 5 6 7 8 9

define UC3_SET
.PHONY: uc3-$(1)
uc3-$(1): $(TB_BUILD)/$(1)/Vgrl_tb_top
	@for i in $(UC3_SLICES); do \
		GEN_ARGS="--uc3-first $$$$((i * 100)) --uc3-pages 100" SIM_TIMEOUT=7200 \
			$(TB_RUN) uc3-$(1)-$$$$i $(1) uc3 "$(PYTHON)" "$(TB_BUILD)" "$(SIM_RUN_FLAGS)" || true; \
	done
	@$(PYTHON) dv/tb/uc3.py collect $(1) $(foreach i,$(UC3_SLICES),$(TB_BUILD)/uc3-$(1)-$(i))
endef

$(eval $(call UC3_SET,client))
$(eval $(call UC3_SET,enterprise))

.PHONY: uc3-model
uc3-model:
	$(PYTHON) dv/tb/uc3.py model

# the same pages in the 15-sense flow of the enterprise build, one target a slice as for the
# harder set
$(eval $(call TOP_TEST,test-top-uc3-widest,enterprise,uc3_widest))
test-top-uc3-widest: export SIM_TIMEOUT := 1200

UC3_SET_WIDEST_RUNS := $(foreach i,$(UC3_SLICES),uc3-widest-$(i))

.PHONY: uc3-widest $(UC3_SET_WIDEST_RUNS)
$(UC3_SET_WIDEST_RUNS): uc3-widest-%: $(TB_BUILD)/enterprise/Vgrl_tb_top
	@GEN_ARGS="--uc3-first $$(($* * 100)) --uc3-pages 100" SIM_TIMEOUT=7200 \
		$(TB_RUN) $@ enterprise uc3_widest "$(PYTHON)" "$(TB_BUILD)" "$(SIM_RUN_FLAGS)" || true

uc3-widest: $(UC3_SET_WIDEST_RUNS)
	@$(PYTHON) dv/tb/uc3.py collect widest \
		$(foreach i,$(UC3_SLICES),$(TB_BUILD)/uc3-widest-$(i))

# harder aged pages that need the retries and the 7-sense read, a slice of every kind of page
# in CI and the whole set of 1,000 outside it
$(eval $(call TOP_TEST,test-top-uc3-stress-client,client,uc3_stress))
$(eval $(call TOP_TEST,test-top-uc3-stress-enterprise,enterprise,uc3_stress))
test-top-uc3-stress-client test-top-uc3-stress-enterprise: export SIM_TIMEOUT := 1200

define UC3_STRESS_SET
.PHONY: uc3-stress-$(1)
uc3-stress-$(1): $(TB_BUILD)/$(1)/Vgrl_tb_top
	@for i in $(UC3_SLICES); do \
		GEN_ARGS="--uc3-first $$$$((i * 100)) --uc3-pages 100" SIM_TIMEOUT=7200 \
			$(TB_RUN) uc3-stress-$(1)-$$$$i $(1) uc3_stress_set "$(PYTHON)" "$(TB_BUILD)" \
			"$(SIM_RUN_FLAGS)" || true; \
	done
	@$(PYTHON) dv/tb/uc3_stress.py collect $(1) \
		$(foreach i,$(UC3_SLICES),$(TB_BUILD)/uc3-stress-$(1)-$(i))
endef

$(eval $(call UC3_STRESS_SET,client))
$(eval $(call UC3_STRESS_SET,enterprise))

.PHONY: uc3-stress-model
uc3-stress-model:
	$(PYTHON) dv/tb/uc3_stress.py model

# the same pages in the 15-sense flow of the enterprise build. Each slice of the whole set is a
# target of its own, so make -j4 uc3-stress-widest runs four slices at a time.
$(eval $(call TOP_TEST,test-top-uc3-stress-widest,enterprise,uc3_stress_widest))
test-top-uc3-stress-widest: export SIM_TIMEOUT := 1200

UC3_WIDEST_RUNS := $(foreach i,$(UC3_SLICES),uc3-stress-widest-$(i))

.PHONY: uc3-stress-widest $(UC3_WIDEST_RUNS)
$(UC3_WIDEST_RUNS): uc3-stress-widest-%: $(TB_BUILD)/enterprise/Vgrl_tb_top
	@GEN_ARGS="--uc3-first $$(($* * 100)) --uc3-pages 100" SIM_TIMEOUT=7200 \
		$(TB_RUN) $@ enterprise uc3_stress_widest_set "$(PYTHON)" "$(TB_BUILD)" \
		"$(SIM_RUN_FLAGS)" || true

uc3-stress-widest: $(UC3_WIDEST_RUNS)
	@$(PYTHON) dv/tb/uc3_stress.py collect widest \
		$(foreach i,$(UC3_SLICES),$(TB_BUILD)/uc3-stress-widest-$(i))



# lint of the testbench's own files, apart from the design's lint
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

# encode tests: the simulation, then H c = 0 and the crc on every codeword it dumped
define ENC_TEST
TESTS += $(1)
.PHONY: $(1)
$(1):
	@$(call TB_SIM,$(2))
	@$(TB_RUN) $(1) $(2) $(3) "$(PYTHON)" "$(TB_BUILD)" "$(SIM_RUN_FLAGS)" | grep -v '^PASS '; \
		[ $$$${PIPESTATUS[0]} -eq 0 ] || exit 1; \
		$(PYTHON) dv/tb/sc_encode.py check $(TB_BUILD)/$(1) || { echo "FAIL $(1): codeword check"; exit 1; }; \
		echo "PASS $(1)"
endef

$(eval $(call ENC_TEST,test-top-enc-codes-client,client,enc_codes))
$(eval $(call ENC_TEST,test-top-enc-codes-enterprise,enterprise,enc_codes))
$(eval $(call ENC_TEST,enc-top-cycles,client,enc_cycles))
$(eval $(call ENC_TEST,test-top-enc-stall-client,client,enc_stall))
$(eval $(call ENC_TEST,test-top-enc-stall-enterprise,enterprise,enc_stall))
$(eval $(call ENC_TEST,test-top-enc-abort-client,client,enc_abort))
$(eval $(call ENC_TEST,test-top-enc-abort-enterprise,enterprise,enc_abort))
$(eval $(call ENC_TEST,test-top-enc-errors-client,client,enc_errors))
$(eval $(call ENC_TEST,test-top-enc-errors-enterprise,enterprise,enc_errors))
$(eval $(call ENC_TEST,test-top-enc-mixed-client,client,enc_mixed))
$(eval $(call ENC_TEST,test-top-enc-mixed-enterprise,enterprise,enc_mixed))
$(eval $(call ENC_TEST,test-top-enc-flip-client,client,enc_flip))
$(eval $(call ENC_TEST,test-top-enc-flip-enterprise,enterprise,enc_flip))
$(eval $(call ENC_TEST,test-top-enc-roundtrip-client,client,enc_roundtrip))
$(eval $(call ENC_TEST,test-top-enc-roundtrip-enterprise,enterprise,enc_roundtrip))
$(eval $(call ENC_TEST,test-top-enc-edge-client,client,enc_edge))
$(eval $(call ENC_TEST,test-top-enc-edge-enterprise,enterprise,enc_edge))
$(eval $(call ENC_TEST,test-top-enc-random-client,client,enc_random))
$(eval $(call ENC_TEST,test-top-enc-random-enterprise,enterprise,enc_random))

# nand channel time-out
$(eval $(call TOP_TEST,test-top-tmo-accept-client,client,tmo_accept))
$(eval $(call TOP_TEST,test-top-tmo-accept-enterprise,enterprise,tmo_accept))
$(eval $(call TOP_TEST,test-top-tmo-answer-client,client,tmo_answer))
$(eval $(call TOP_TEST,test-top-tmo-answer-enterprise,enterprise,tmo_answer))
$(eval $(call TOP_TEST,test-top-tmo-midpage-client,client,tmo_midpage))
$(eval $(call TOP_TEST,test-top-tmo-midpage-enterprise,enterprise,tmo_midpage))
$(eval $(call TOP_TEST,test-top-tmo-early-last-client,client,tmo_early_last))
$(eval $(call TOP_TEST,test-top-tmo-early-last-enterprise,enterprise,tmo_early_last))
$(eval $(call TOP_TEST,test-top-tmo-soft-client,client,tmo_soft))
$(eval $(call TOP_TEST,test-top-tmo-soft-enterprise,enterprise,tmo_soft))
$(eval $(call TOP_TEST,test-top-tmo-late-client,client,tmo_late))
$(eval $(call TOP_TEST,test-top-tmo-late-enterprise,enterprise,tmo_late))
$(eval $(call TOP_TEST,test-top-tmo-clear-client,client,tmo_clear))
$(eval $(call TOP_TEST,test-top-tmo-clear-enterprise,enterprise,tmo_clear))
$(eval $(call TOP_TEST,test-top-tmo-abort-client,client,tmo_abort))
$(eval $(call TOP_TEST,test-top-tmo-abort-enterprise,enterprise,tmo_abort))
$(eval $(call TOP_TEST,test-top-tmo-reset-client,client,tmo_reset))
$(eval $(call TOP_TEST,test-top-tmo-reset-enterprise,enterprise,tmo_reset))
$(eval $(call TOP_TEST,test-top-tmo-other-stream,enterprise,tmo_other_stream))

# statistics
$(eval $(call TOP_TEST,test-top-stats-client,client,stats))
$(eval $(call TOP_TEST,test-top-stats-enterprise,enterprise,stats))
$(eval $(call TOP_TEST,test-top-stats-live-client,client,stats_live))
$(eval $(call TOP_TEST,test-top-stats-live-enterprise,enterprise,stats_live))
$(eval $(call TOP_TEST,test-top-stats-reset-client,client,stats_reset))
$(eval $(call TOP_TEST,test-top-stats-reset-enterprise,enterprise,stats_reset))

# mixed interactions: every tag under a slow host, soft aborts beside flips and time-outs,
# statistics clears during traffic, rings at 4 KiB boundaries and both size limits, an abort
# storm, aborts behind a full completion ring, a time-out with a queue of jobs behind it, reset
# with the ring full and 57 tags in flight
$(eval $(call TOP_TEST,test-top-tags-full-client,client,tags_full))
$(eval $(call TOP_TEST,test-top-tags-full-enterprise,enterprise,tags_full))
$(eval $(call TOP_TEST,test-top-soft-abort-mix-client,client,soft_abort_mix))
$(eval $(call TOP_TEST,test-top-soft-abort-mix-enterprise,enterprise,soft_abort_mix))
$(eval $(call TOP_TEST,test-top-stats-clear-client,client,stats_clear))
$(eval $(call TOP_TEST,test-top-stats-clear-enterprise,enterprise,stats_clear))
$(eval $(call TOP_TEST,test-top-rings-edge-client,client,rings_edge))
$(eval $(call TOP_TEST,test-top-rings-edge-enterprise,enterprise,rings_edge))
$(eval $(call TOP_TEST,test-top-abort-storm-client,client,abort_storm))
$(eval $(call TOP_TEST,test-top-abort-storm-enterprise,enterprise,abort_storm))
$(eval $(call TOP_TEST,test-top-cq-full-abort-client,client,cq_full_abort))
$(eval $(call TOP_TEST,test-top-cq-full-abort-enterprise,enterprise,cq_full_abort))
$(eval $(call TOP_TEST,test-top-tmo-crowd-client,client,tmo_crowd))
$(eval $(call TOP_TEST,test-top-tmo-crowd-enterprise,enterprise,tmo_crowd))
$(eval $(call TOP_TEST,test-top-tags-reset-client,client,tags_reset))
$(eval $(call TOP_TEST,test-top-tags-reset-enterprise,enterprise,tags_reset))

# these run two to four minutes on a loaded machine, so their wall-clock limit is raised
MIX_TESTS := $(foreach t,tags-full soft-abort-mix stats-clear rings-edge abort-storm \
	cq-full-abort tmo-crowd tags-reset,test-top-$(t)-client test-top-$(t)-enterprise)
$(MIX_TESTS): export SIM_TIMEOUT := 1200

# register, reset, abort, time-out and flip rules where requests meet: refused writes and their
# side effects, resets against pending state, inside the quiet window and against the tables they
# keep, the count of ignored aborts, flips against live fetches, stalls the block causes itself,
# and a time-out meeting an error flag
$(eval $(call TOP_TEST,test-top-refusals-client,client,refusals))
$(eval $(call TOP_TEST,test-top-refusals-enterprise,enterprise,refusals))
$(eval $(call TOP_TEST,test-top-reset-edge-client,client,reset_edge))
$(eval $(call TOP_TEST,test-top-reset-edge-enterprise,enterprise,reset_edge))
$(eval $(call TOP_TEST,test-top-reset-keep-client,client,reset_keep))
$(eval $(call TOP_TEST,test-top-reset-keep-enterprise,enterprise,reset_keep))
$(eval $(call ENC_TEST,test-top-abort-count-client,client,abort_count))
$(eval $(call ENC_TEST,test-top-abort-count-enterprise,enterprise,abort_count))
$(eval $(call TOP_TEST,test-top-flip-live-client,client,flip_live))
$(eval $(call TOP_TEST,test-top-flip-live-enterprise,enterprise,flip_live))
# a flip pending across an SQ_SIZE write, and reset around a CT_DATA write of the idle bank
$(eval $(call ENC_TEST,test-top-flip-size-client,client,flip_size))
$(eval $(call ENC_TEST,test-top-flip-size-enterprise,enterprise,flip_size))
$(eval $(call TOP_TEST,test-top-reset-ct-client,client,reset_ct))
$(eval $(call TOP_TEST,test-top-reset-ct-enterprise,enterprise,reset_ct))
$(eval $(call TOP_TEST,test-top-tmo-masked-client,client,tmo_masked))
$(eval $(call TOP_TEST,test-top-tmo-masked-enterprise,enterprise,tmo_masked))
$(eval $(call ENC_TEST,test-top-tmo-meet-client,client,tmo_meet))
$(eval $(call ENC_TEST,test-top-tmo-meet-enterprise,enterprise,tmo_meet))

# these run up to three minutes on a loaded machine, so their wall-clock limit is raised
RULES_LONG_TESTS := $(foreach t,reset-edge abort-count,test-top-$(t)-client test-top-$(t)-enterprise)
$(RULES_LONG_TESTS): export SIM_TIMEOUT := 1200

# values the other tests leave at one setting: code record fields, a bank rewritten under the same
# code indices, soft settings at the edges of their range, write errors on every kind of payload,
# fatal errors with jobs in flight
$(eval $(call TOP_TEST,test-top-ct-fields-client,client,ct_fields))
$(eval $(call TOP_TEST,test-top-ct-fields-enterprise,enterprise,ct_fields))
# the decodes at hard limits of 20 and 255 take two to four minutes on a loaded machine, so the
# wall-clock limit is raised
test-top-ct-fields-client test-top-ct-fields-enterprise: export SIM_TIMEOUT := 1200
$(eval $(call ENC_TEST,test-top-ct-rewrite-client,client,ct_rewrite))
$(eval $(call ENC_TEST,test-top-ct-rewrite-enterprise,enterprise,ct_rewrite))
$(eval $(call TOP_TEST,test-top-flip-mixed-client,client,flip_mixed))
$(eval $(call TOP_TEST,test-top-flip-mixed-enterprise,enterprise,flip_mixed))
$(eval $(call TOP_TEST,test-top-soft-cfg-client,client,soft_cfg))
$(eval $(call TOP_TEST,test-top-soft-cfg-enterprise,enterprise,soft_cfg))
$(eval $(call TOP_TEST,test-top-write-errors-client,client,write_errors))
$(eval $(call TOP_TEST,test-top-write-errors-enterprise,enterprise,write_errors))
$(eval $(call TOP_TEST,test-top-fatal-edge-client,client,fatal_edge))
$(eval $(call TOP_TEST,test-top-fatal-edge-enterprise,enterprise,fatal_edge))
$(eval $(call TOP_TEST,test-top-stats-tmo-client,client,stats_tmo))
$(eval $(call TOP_TEST,test-top-stats-tmo-enterprise,enterprise,stats_tmo))
$(eval $(call TOP_TEST,test-top-hdec-bands-client,client,hdec_bands))
$(eval $(call TOP_TEST,test-top-hdec-bands-enterprise,enterprise,hdec_bands))
# host side: reserved descriptor bits, opcodes and the order of the admission checks, tags of
# refused descriptors and of jobs at their completion response, the fields of completions that
# end early, and fetches and completion writes stopped by CTRL.ENABLE and by a fatal error
$(eval $(call ENC_TEST,test-top-desc-fields-client,client,desc_fields))
$(eval $(call ENC_TEST,test-top-desc-fields-enterprise,enterprise,desc_fields))
$(eval $(call ENC_TEST,test-top-tag-reuse-client,client,tag_reuse))
$(eval $(call ENC_TEST,test-top-tag-reuse-enterprise,enterprise,tag_reuse))
$(eval $(call TOP_TEST,test-top-early-fields-client,client,early_fields))
$(eval $(call TOP_TEST,test-top-early-fields-enterprise,enterprise,early_fields))
$(eval $(call TOP_TEST,test-top-fetch-stop-client,client,fetch_stop))
$(eval $(call TOP_TEST,test-top-fetch-stop-enterprise,enterprise,fetch_stop))
# host side at its limits: 8 reads and 8 writes outstanding under a slow host memory, small rings
# wrapped under out-of-order completions, and a completion ring left full with read and encode
# jobs in flight or with a refused descriptor waiting at admission
$(eval $(call ENC_TEST,test-top-axi-limits-client,client,axi_limits))
$(eval $(call ENC_TEST,test-top-axi-limits-enterprise,enterprise,axi_limits))
$(eval $(call ENC_TEST,test-top-sq-wrap-client,client,sq_wrap))
$(eval $(call ENC_TEST,test-top-sq-wrap-enterprise,enterprise,sq_wrap))
$(eval $(call ENC_TEST,test-top-cq-full-client,client,cq_full))
$(eval $(call ENC_TEST,test-top-cq-full-enterprise,enterprise,cq_full))
$(eval $(call ENC_TEST,test-top-cq-full-encode-client,client,cq_full_encode))
$(eval $(call ENC_TEST,test-top-cq-full-encode-enterprise,enterprise,cq_full_encode))
$(eval $(call TOP_TEST,test-top-stall-refused-client,client,stall_refused))
$(eval $(call TOP_TEST,test-top-stall-refused-enterprise,enterprise,stall_refused))
# the recovery walk at the edges of the job flow: aborts against a sense on the port, the soft
# read's center, the wide threshold and the budgets of 7, 6 and 3, the soft wide flag, stop after
# default, and eight retries cut by the budget at every point
$(eval $(call TOP_TEST,test-top-walk-client,client,walk))
$(eval $(call TOP_TEST,test-top-walk-enterprise,enterprise,walk))
# aborts of jobs waiting to sense behind another job's request offered with ready held low
$(eval $(call TOP_TEST,test-top-walk-waiting-client,client,walk_waiting))
$(eval $(call TOP_TEST,test-top-walk-waiting-enterprise,enterprise,walk_waiting))
# a soft step written while a soft group's center sense is offered with ready held low
$(eval $(call TOP_TEST,test-top-walk-written-step-client,client,walk_written_step))
$(eval $(call TOP_TEST,test-top-walk-written-step-enterprise,enterprise,walk_written_step))
# the enterprise run takes three minutes on a loaded machine, so the wall-clock limit is raised
test-top-walk-client test-top-walk-enterprise: export SIM_TIMEOUT := 900

# the 15-sense soft read of the enterprise build: model-exact groups after hard steps and from
# the start, widths mixed on both streams, aborts, time-outs and NAND errors inside a group, table
# and step writes during a group, the statistics record of 15 senses then 7 or 3, release 1.0
# firmware, budgets of 17 to 14, saturated offsets; and the client build keeping release 1.0
$(eval $(call TOP_TEST,test-top-widest-read,enterprise,widest_read))
$(eval $(call TOP_TEST,test-top-widest-mixed,enterprise,widest_mixed))
$(eval $(call TOP_TEST,test-top-widest-abort,enterprise,widest_abort))
$(eval $(call TOP_TEST,test-top-widest-tmo,enterprise,widest_tmo))
$(eval $(call TOP_TEST,test-top-widest-nand-error,enterprise,widest_nand_error))
$(eval $(call TOP_TEST,test-top-widest-written,enterprise,widest_written))
$(eval $(call TOP_TEST,test-top-widest-written-held,enterprise,widest_written_held))
$(eval $(call TOP_TEST,test-top-widest-stats,enterprise,widest_stats))
$(eval $(call TOP_TEST,test-top-widest-release10,enterprise,widest_release10))
$(eval $(call TOP_TEST,test-top-widest-budgets,enterprise,widest_budgets))
$(eval $(call TOP_TEST,test-top-widest-saturate,enterprise,widest_saturate))
$(eval $(call TOP_TEST,test-top-widest-start-client,client,widest_client_start))
$(eval $(call TOP_TEST,test-top-widest-regs-client,client,widest_client_regs))
$(eval $(call TOP_TEST,test-top-widest-layout-client,client,widest_client_layout))

# codes with rows of 65, 79 and 74 edges flipped in from the idle bank: hard reads, encodes and
# start-at-soft reads of them, one queued behind another
$(eval $(call ENC_TEST,test-top-long-rows-client,client,long_rows))
$(eval $(call ENC_TEST,test-top-long-rows-enterprise,enterprise,long_rows))
