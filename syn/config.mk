export GRL_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
export GRL_BUILD ?= client
export GRL_FILES ?= rtl/$(GRL_BUILD).f
export GRL_SYNTH_PARAMS ?=

export PLATFORM = asap7
export DESIGN_NAME ?= grl_top
export DESIGN_NICKNAME = $(DESIGN_NAME)

# the build's file list is relative to the repository root, where the flow runs
export VERILOG_FILES = $(GRL_ROOT)/rtl/common/grl_ram_macro_1r1w.sv \
	$(GRL_ROOT)/rtl/common/grl_ram_macro_1rw.sv
export SYNTH_HDL_FRONTEND = slang
# the ram wrappers take every array past 4,096 bits to macros, and the other arrays
# (the 170x32 descriptor fifo among them) are built as flops rather than inferred memories
export SYNTH_SLANG_ARGS = -D GRL_RAM_MACROS -f $(GRL_FILES) --unroll-limit 100000 --no-implicit-memories \
	$(if $(GRL_LAYOUT),$(GRL_LAYOUT_$(DESIGN_NAME))) $(GRL_SYNTH_PARAMS)
export SYNTH_ARGS = -noabc
export SYNTH_HIERARCHICAL = 0
export SDC_FILE = $(GRL_ROOT)/syn/constraints.sdc

# platform macros behind the ram wrappers
GRL_MACROS = fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46 \
	fakeram7_2048x39 fakeram7_256x32 fakeram7_256x256
export ADDITIONAL_LEFS = $(foreach macro,$(GRL_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(GRL_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export ADDER_MAP_FILE :=

# a unit with more ports than pin slots on the edge of its die at 40% takes a lower utilization
export CORE_UTILIZATION = $(or $(GRL_UTILIZATION_$(DESIGN_NAME)),40)

# hold repair may buffer every port-fed flop (syn/hold_repair.tcl). The posterior array's run is
# mostly port-fed flops and macro pins, each needing several buffers, so its limit is the instance count
GRL_MAX_BUFFER_PERCENT_grl_sdec_ram = 100
export GRL_MAX_BUFFER_PERCENT ?= $(or $(GRL_MAX_BUFFER_PERCENT_$(DESIGN_NAME)),50)
export PRE_CTS_TCL = $(GRL_ROOT)/syn/hold_repair.tcl
export PRE_GLOBAL_ROUTE_TCL = $(GRL_ROOT)/syn/hold_repair.tcl

# the router moves wires after the last hold repair, which cost the checker's second run 7.2 ps
# on a register-to-macro path at the fast corner, so the repair leaves a margin
export HOLD_SLACK_MARGIN ?= 20
export PLACE_DENSITY = 0.5

# a whole build is synthesized in parts: the cores alone, then the rest with the
# cores as black boxes, then the netlists joined (scripts/synth.sh)
export SYNTH_BLACKBOXES ?=
export SYNTH_NETLIST_FILES ?=

# layout runs one unit at a time (make pnr), each with the settings below; units past
# about 40,000 cells are built at a reduced size, and a unit whose enterprise setting
# changes its logic is built at that setting

# the dispatcher has 127,884 cells at two streams and two soft cores (make pnr-synth), most of
# them in its column buffers, so it is also reduced in lanes (below)
GRL_LAYOUT_grl_disp = -G STREAMS=2 -G CORES=2

# the host interface takes the build's own parameter, which only the build's file list sets;
# there it has 98,421 cells (make pnr-synth)
GRL_LAYOUT_BUILD_grl_hif = enterprise

# the sequencer has 108,927 cells with 64 tags, and its test passes at 16 (make pnr-test)
GRL_LAYOUT_grl_seq = -G STREAMS=2
GRL_LAYOUT_PKG_grl_seq = TAGS=16 TAG_W=4

# statistics is built at the enterprise setting (two streams), the only one with the 16-region
# records of 15-sense groups, whole, because its counters are fixed in the unit
GRL_LAYOUT_grl_stats = -G STREAMS=2

# the checker and the decoders take their size from the lanes, and their tests pass at 64
# lanes (make pnr-test), where the flow's synthesis gives 15,444 cells for the checker, 32,726
# for the hard decoder and 104,613 for the soft decoder core; the core stays above 40,000
# cells, because its lane logic alone is 57,668 cells at 64 lanes, and at 32 lanes with one
# bank slice and 32 columns (POST_READ_COPIES=1 NB_MAX=32 COL_W=6 MSG_DEPTH=40), where its
# test passes, its edge-list copies and column sign arrays fall under the macro limit and it
# has 109,044 cells (358,196 with eight bank slices)
GRL_LAYOUT_PKG_grl_chk = Z_MAX=64 Z_HALF=32 SHIFT_W=6
GRL_LAYOUT_PKG_grl_hdec = Z_MAX=64 Z_HALF=32 SHIFT_W=6
GRL_LAYOUT_PKG_grl_sdec = Z_MAX=64 Z_HALF=32 SHIFT_W=6

# the encoder takes its size from the lanes, and its test passes at 64 lanes (make
# pnr-test), where the flow's synthesis gives 28,186 cells (57,128 at 128 lanes)
GRL_LAYOUT_PKG_grl_enc = Z_MAX=64 Z_HALF=32 SHIFT_W=6

# the combiner's beat is half of the larger circulant, so its lanes and its NAND beat are
# reduced together, and its test passes at 64 lanes (make pnr-test), where the flow's
# synthesis gives 20,968 cells
GRL_LAYOUT_PKG_grl_comb = Z_MAX=64 Z_HALF=32 SHIFT_W=6 NAND_BEAT_W=32
# the 15-sense merge exists only in the enterprise build, so the combiner is built with it
GRL_LAYOUT_grl_comb = -G WIDEST=1

# the dispatcher writes one half column to each output buffer word and sends each word as
# one bus beat, so its lanes and its bus width are reduced together, and its test passes at
# 64 lanes (make pnr-test), where the flow's synthesis gives 20,492 cells
GRL_LAYOUT_PKG_grl_disp = Z_MAX=64 Z_HALF=32 SHIFT_W=6 AXI_DATA_W=32

# the host interface's tag width is cut with its tags, because tags past TAGS would be admitted
# without a busy flag; its descriptor fifo (DESC_DEPTH of grl_hif_pkg, 167 bits a word) holds at
# most TAGS descriptors and was most of its cells, so it is cut with them, as are the
# AXI bursts in flight, and the encode queue follows TAGS; at TAG_W=3 every descriptor and
# completion field above the tag sits 3 bits lower than specified; its test passes here at the
# client setting (make pnr-test), and the flow's synthesis of the enterprise build gave 39,585
# cells with a 2-entry encode queue (71,504 at 16 tags with the full fifo)
GRL_LAYOUT_PKG_grl_hif = TAGS=8 TAG_W=3 DESC_DEPTH=4 AXI_OUTSTANDING=4
# the 16-entry tables at its ports bring it to 5,830 pins, past the 5,484 places on the edge of a
# die at 40% utilization, so it is placed at 35%
GRL_UTILIZATION_grl_hif = 35

# the soft decoder core is laid out one level down, each module at the core's 64-lane setting
# with the parameters the core passes there, and the paths between them are timed only through
# the port budgets; the flow's synthesis (make pnr-synth) gives 30,618 cells for the auxiliary
# units of the kernel slice, 22,309 for the layer slots and phase b control, 17,114 for the
# 64-lane kernel slice, 10,945 for the posterior shifter, 4,692 for the drain, 3,452 for issue
# with the column scoreboard, 2,457 for one bank's posterior array (8 macros), 1,999 for the
# check and change counts, 1,631 for the code copies (4 macros) and 711 for the bank control
SDEC_LAYOUT_PKG = Z_MAX=64 Z_HALF=32 SHIFT_W=6
GRL_LAYOUT_grl_sdec_copies = -G CORE=1
GRL_LAYOUT_grl_cshift = -G LANE_W=8
GRL_LAYOUT_grl_sdec_slots = -G MSG_SLICES=2
GRL_LAYOUT_grl_sdec_ram = -G WIDTH=512 -G DEPTH=80 -G SLICE_W=64 -G HOLD_READ=1
GRL_LAYOUT_PKG_grl_sdec_aux = $(SDEC_LAYOUT_PKG)
GRL_LAYOUT_PKG_grl_sdec_slots = $(SDEC_LAYOUT_PKG)
GRL_LAYOUT_PKG_grl_sdec_kernel = $(SDEC_LAYOUT_PKG)
GRL_LAYOUT_PKG_grl_cshift = $(SDEC_LAYOUT_PKG)
GRL_LAYOUT_PKG_grl_sdec_drain = $(SDEC_LAYOUT_PKG)
GRL_LAYOUT_PKG_grl_sdec_issue = $(SDEC_LAYOUT_PKG)
GRL_LAYOUT_PKG_grl_sdec_result = $(SDEC_LAYOUT_PKG)
GRL_LAYOUT_PKG_grl_sdec_copies = $(SDEC_LAYOUT_PKG)
GRL_LAYOUT_PKG_grl_sdec_banks = $(SDEC_LAYOUT_PKG)

# the kernel slice has 3,414 ports, and its die at 40% utilization has 3,096 pin slots on the
# pin layers, so the pin placer stops; at 25% it has about as many slots per port as the
# auxiliary units at 40% (3,679 ports on 4,160 slots)
GRL_UTILIZATION_grl_sdec_kernel = 25
# the posterior array's 5,700 hold buffers on its port-fed flops and macro pins do not fit
# beside its eight macros at 40%
GRL_UTILIZATION_grl_sdec_ram = 20

# the logic of grl_sdec and grl_sdec_core outside their submodules has no run of its own,
# because either module with its submodules is past 40,000 cells; the flow's synthesis with the
# submodules as black boxes (SYNTH_BLACKBOXES) counts 18,077 and 9,211 cells there, the rotation
# files, the bank array selects and the decode control among them
GRL_LAYOUT_PKG_grl_sdec_core = $(SDEC_LAYOUT_PKG)

# the core's unit test drives the second soft core of the enterprise build, where the flow's
# synthesis gives 104,234 cells (make pnr-synth)
GRL_LAYOUT_grl_sdec = -G CORE=1
