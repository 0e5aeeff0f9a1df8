# the posterior writes and the fifo at depth 2; the layer limit also at depth 6, the smallest
# at which a finished layer waits for a slot, checked there to a depth of 20 cycles
[tasks]
fifo prove check0
layers prove check1
layers_deep bmc check1deep
squash prove check2
writes prove check3
cover_fifo cover check0
cover_layers cover check1
cover_layers_deep cover check1deep
cover_squash cover check2
cover_writes cover check3

[options]
prove: mode prove
bmc: mode bmc
bmc: depth 20
cover: mode cover
cover: depth 24

[engines]
prove: abc pdr
bmc: smtbmc yices
cover: smtbmc yices

[script]
check0: read_slang grl_pkg.sv grl_sdec_pkg.sv grl_keep_reg.sv grl_ram_1r1w.sv grl_sdec_ram.sv grl_sdec_slots.sv grl_sdec_slots_formal.sv --top grl_sdec_slots_formal -G CHECK=0
check1: read_slang grl_pkg.sv grl_sdec_pkg.sv grl_keep_reg.sv grl_ram_1r1w.sv grl_sdec_ram.sv grl_sdec_slots.sv grl_sdec_slots_formal.sv --top grl_sdec_slots_formal -G CHECK=1
check1deep: read_slang grl_pkg.sv grl_sdec_pkg.sv grl_keep_reg.sv grl_ram_1r1w.sv grl_sdec_ram.sv grl_sdec_slots.sv grl_sdec_slots_formal.sv --top grl_sdec_slots_formal -G CHECK=1 -G FIFO_DEPTH=6
check2: read_slang grl_pkg.sv grl_sdec_pkg.sv grl_keep_reg.sv grl_ram_1r1w.sv grl_sdec_ram.sv grl_sdec_slots.sv grl_sdec_slots_formal.sv --top grl_sdec_slots_formal -G CHECK=2
check3: read_slang grl_pkg.sv grl_sdec_pkg.sv grl_keep_reg.sv grl_ram_1r1w.sv grl_sdec_ram.sv grl_sdec_slots.sv grl_sdec_slots_formal.sv --top grl_sdec_slots_formal -G CHECK=3
prep -top grl_sdec_slots_formal

[files]
repo/rtl/common/grl_pkg.sv
repo/rtl/sdec/grl_sdec_pkg.sv
repo/rtl/common/grl_keep_reg.sv
repo/rtl/common/grl_ram_1r1w.sv
repo/rtl/sdec/grl_sdec_ram.sv
repo/rtl/sdec/grl_sdec_slots.sv
repo/dv/formal/grl_sdec_slots_formal.sv
