# stock openroad flow layout, one unit at a time, outside ci; for example make pnr PNR_UNIT=grl_stats
PNR_UNITS ?= grl_stats grl_chk grl_code_table grl_enc grl_seq grl_comb grl_disp grl_hif \
	grl_hdec grl_sdec
PNR_UNIT ?= $(PNR_UNITS)

# the soft decoder core's runs, one level down (syn/config.mk), for example
# make pnr-synth PNR_UNIT='$(SDEC_PNR_UNITS)'
SDEC_PNR_UNITS = grl_sdec_aux grl_sdec_slots grl_sdec_kernel grl_cshift grl_sdec_drain \
	grl_sdec_issue grl_sdec_ram grl_sdec_result grl_sdec_copies grl_sdec_banks

.PHONY: pnr pnr-report
pnr:
	@status=0; \
	for unit in $(PNR_UNIT); do scripts/pnr.sh $$unit || status=1; done; \
	$(PYTHON) scripts/pnr_report.py $(PNR_UNIT) || status=1; \
	exit $$status

# figures of the finished runs, into the layout table of the readme
pnr-report:
	$(PYTHON) scripts/pnr_report.py --readme README.md $(PNR_UNIT)

# the top whose parameters the netlists of the gl-reset and gl-top runs take
GL_BUILD ?= client

# every unit's reset comes through the top's synchronizer, so it runs with the units
GL_RESET_UNITS = $(if $(filter command line,$(origin PNR_UNIT)),$(PNR_UNIT),$(PNR_UNITS) grl_reset_sync)

# each unit's netlist from unknown values through reset: the routed one where the unit was laid
# out here, else the flow's synthesis, and the top's control outputs each unit drives
.PHONY: gl-reset gl-reset-planted
gl-reset:
	$(PYTHON) scripts/gl_reset.py $(GL_RESET_UNITS) --build $(GL_BUILD)

# a deliberate test bug: a copy of the netlist with one flop's reset tied off, which must fail
GL_RESET_PLANTED ?= grl_hif
gl-reset-planted:
	$(PYTHON) scripts/gl_reset.py --planted --build $(GL_BUILD) \
		$(if $(filter command line,$(origin PNR_UNIT)),$(PNR_UNIT),$(GL_RESET_PLANTED))

# the unit's own test at its layout sizes
.PHONY: pnr-test
pnr-test:
	@status=0; for unit in $(PNR_UNIT); do scripts/pnr_test.sh $$unit || status=1; done; exit $$status

# the flow's synthesis alone at the layout setting, into build/pnr-synth/<module>, with the cell count
.PHONY: pnr-synth
pnr-synth:
	@status=0; for unit in $(PNR_UNIT); do PNR_STOP=synth scripts/pnr.sh $$unit || status=1; done; exit $$status

# the unit's own test at its layout sizes on its netlist, by default the routed one
# (PNR_NETLIST names another netlist of the flow, for one unit); a soft core submodule laid out
# alone (grl_sdec_aux) runs in the core's test with the rest of the core in rtl
GL_NETLIST_ARG = $(if $(PNR_NETLIST),--netlist $(PNR_NETLIST))

.PHONY: gl-test gl-test-planted
gl-test:
	@status=0; for unit in $(PNR_UNIT); do $(PYTHON) scripts/gl_test.py $$unit $(GL_NETLIST_ARG) || status=1; done; \
	exit $$status

# a deliberate test bug: a copy of the netlist with one gate swapped, the first of a listed type or
# the instance GL_INSTANCE, which the unit test must fail
gl-test-planted:
	@status=0; for unit in $(PNR_UNIT); do $(PYTHON) scripts/gl_test.py $$unit --planted $(GL_NETLIST_ARG) \
		$(if $(GL_INSTANCE),--instance $(GL_INSTANCE)) || status=1; done; exit $$status

# a top-level test with the listed units replaced by their full-size netlists of make
# synth-unit-<module>, each made again when a source is newer: the client build's test of one hard
# decode and one soft read, or with GL_BUILD=enterprise the 15-sense read (GL_TEST picks another).
# The units of GL_ROUTED take their routed netlist instead, which is refused unless the layout is
# at the top's build and parameters without package sizes and is newer than the unit's sources
GL_UNITS ?= grl_seq grl_chk grl_hif
GL_ROUTED ?=
GL_PLANTED ?= $(firstword $(GL_UNITS))
GL_TOP_ARGS = --build $(GL_BUILD) $(if $(GL_TEST),--test $(GL_TEST)) $(if $(GL_ROUTED),--routed $(GL_ROUTED))

.PHONY: gl-top gl-top-planted
gl-top:
	$(PYTHON) scripts/gl_top.py $(GL_UNITS) $(GL_TOP_ARGS)

# a deliberate test bug: a copy of one unit's netlist with one gate swapped, the first of a listed
# type or the instance GL_INSTANCE, which the test must fail
gl-top-planted:
	$(PYTHON) scripts/gl_top.py $(GL_UNITS) $(GL_TOP_ARGS) --planted $(GL_PLANTED) \
		$(if $(GL_INSTANCE),--instance $(GL_INSTANCE))
