[options]
mode cover
depth 8

[engines]
smtbmc yices

[script]
read_slang old_pkg.sv old_seq_pkg.sv old_seq_rr.sv old_seq_sense.sv old_seq_table.sv old_seq_outbuf.sv old_seq_cpl.sv old_seq.sv grl_pkg.sv grl_seq_pkg.sv grl_seq_rr.sv grl_seq_sense.sv grl_seq_table.sv grl_seq_outbuf.sv grl_seq_cpl.sv grl_seq.sv grl_seq_equiv.sv --top grl_seq_equiv
prep -top grl_seq_equiv
memory_map
opt_clean
setundef -zero -init

[files]
old/rtl/common/old_pkg.sv
old/rtl/seq/old_seq_pkg.sv
old/rtl/seq/old_seq_rr.sv
old/rtl/seq/old_seq_sense.sv
old/rtl/seq/old_seq_table.sv
old/rtl/seq/old_seq_outbuf.sv
old/rtl/seq/old_seq_cpl.sv
old/rtl/seq/old_seq.sv
repo/rtl/common/grl_pkg.sv
repo/rtl/seq/grl_seq_pkg.sv
repo/rtl/seq/grl_seq_rr.sv
repo/rtl/seq/grl_seq_sense.sv
repo/rtl/seq/grl_seq_table.sv
repo/rtl/seq/grl_seq_outbuf.sv
repo/rtl/seq/grl_seq_cpl.sv
repo/rtl/seq/grl_seq.sv
repo/dv/equiv/grl_seq_equiv.sv
