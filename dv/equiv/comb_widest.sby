[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang old_pkg.sv old_fifo.sv old_ram_1r1w.sv old_popcount.sv old_comb.sv grl_pkg.sv grl_fifo.sv grl_ram_1r1w.sv grl_popcount.sv grl_comb_pkg.sv grl_comb_intake.sv grl_comb_map.sv grl_comb_count.sv grl_comb.sv grl_comb_equiv.sv -G WIDEST=1 --top grl_comb_equiv
prep -top grl_comb_equiv
memory_map
opt_clean
setundef -zero -init

[files]
old_pkg.sv narrow/old_pkg.sv
old/rtl/common/old_fifo.sv
old/rtl/common/old_ram_1r1w.sv
old/rtl/common/old_popcount.sv
old/rtl/comb/old_comb.sv
grl_pkg.sv narrow/grl_pkg.sv
repo/rtl/common/grl_fifo.sv
repo/rtl/common/grl_ram_1r1w.sv
repo/rtl/common/grl_popcount.sv
repo/rtl/comb/grl_comb_pkg.sv
repo/rtl/comb/grl_comb_intake.sv
repo/rtl/comb/grl_comb_map.sv
repo/rtl/comb/grl_comb_count.sv
repo/rtl/comb/grl_comb.sv
repo/dv/equiv/grl_comb_equiv.sv
