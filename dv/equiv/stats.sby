[options]
mode bmc
depth 18

[engines]
abc bmc3

[script]
read_slang old_pkg.sv old_fifo.sv old_stats_stream.sv old_stats.sv grl_pkg.sv grl_fifo.sv grl_stats_stream.sv grl_stats.sv grl_stats_equiv.sv --top grl_stats_equiv
prep -top grl_stats_equiv
memory_map
opt_clean
setundef -zero -init

[files]
old/rtl/common/old_pkg.sv
old/rtl/common/old_fifo.sv
old/rtl/stats/old_stats_stream.sv
old/rtl/stats/old_stats.sv
repo/rtl/common/grl_pkg.sv
repo/rtl/common/grl_fifo.sv
repo/rtl/stats/grl_stats_stream.sv
repo/rtl/stats/grl_stats.sv
repo/dv/equiv/grl_stats_equiv.sv
