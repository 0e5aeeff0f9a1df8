rtl/seq/grl_seq_pkg.sv
rtl/seq/grl_seq_rr.sv
rtl/seq/grl_seq_table.sv
rtl/seq/grl_seq_sense.sv
rtl/seq/grl_seq_outbuf.sv
rtl/seq/grl_seq_cpl.sv
rtl/seq/grl_seq.sv
