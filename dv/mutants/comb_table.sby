[tasks]
prove
cover
prove_widest prove

[options]
prove: mode prove
cover: mode cover
cover: depth 40

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
~prove_widest: read_slang grl_pkg.sv grl_fifo.sv grl_ram_1r1w.sv grl_popcount.sv grl_comb_pkg.sv grl_comb_intake.sv grl_comb_map.sv grl_comb_count.sv grl_comb.sv grl_comb_table_check.sv grl_comb_table_formal.sv --top grl_comb_table_formal
prove_widest: read_slang grl_pkg.sv grl_fifo.sv grl_ram_1r1w.sv grl_popcount.sv grl_comb_pkg.sv grl_comb_intake.sv grl_comb_map.sv grl_comb_count.sv grl_comb.sv grl_comb_table_check.sv grl_comb_table_formal.sv --top grl_comb_table_formal -G WIDEST=1
prep -top grl_comb_table_formal

[files]
repo/rtl/common/grl_pkg.sv
repo/rtl/common/grl_fifo.sv
repo/rtl/common/grl_ram_1r1w.sv
repo/rtl/common/grl_popcount.sv
repo/rtl/comb/grl_comb_pkg.sv
repo/rtl/comb/grl_comb_intake.sv
repo/rtl/comb/grl_comb_map.sv
repo/rtl/comb/grl_comb_count.sv
repo/rtl/comb/grl_comb.sv
repo/dv/mutants/grl_comb_table_check.sv
repo/dv/mutants/grl_comb_table_formal.sv
