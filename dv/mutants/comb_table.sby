[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 40

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang grl_pkg.sv grl_fifo.sv grl_ram_1r1w.sv grl_popcount.sv grl_comb.sv grl_comb_table_check.sv grl_comb_table_formal.sv --top grl_comb_table_formal
prep -top grl_comb_table_formal

[files]
repo/rtl/common/grl_pkg.sv
repo/rtl/common/grl_fifo.sv
repo/rtl/common/grl_ram_1r1w.sv
repo/rtl/common/grl_popcount.sv
repo/rtl/comb/grl_comb.sv
repo/dv/mutants/grl_comb_table_check.sv
repo/dv/mutants/grl_comb_table_formal.sv
