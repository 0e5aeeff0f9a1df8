[tasks]
bmc
cover

[options]
# bounded check, 13 cycles from reset, time enough for one job of one sense: a result, not a proof
bmc: mode bmc
bmc: depth 13
cover: mode cover
cover: depth 14

[engines]
bmc: smtbmc yices
cover: smtbmc yices

[script]
read_slang grl_pkg.sv grl_seq_pkg.sv grl_seq_rr.sv grl_seq_sense.sv grl_seq_table.sv grl_seq_outbuf.sv grl_seq_cpl.sv grl_seq.sv grl_seq_job_formal.sv --top grl_seq_job_formal
prep -top grl_seq_job_formal
# the table entries of the tags not in use take free values; abc pdr did not decide the
# properties in 15 minutes even so, hence the bounded check
cutpoint c:*u_table.state_q?* c:*u_table.state_q?0?.* %d c:*u_table.state_q?1?.* %d

[files]
repo/rtl/common/grl_pkg.sv
repo/rtl/seq/grl_seq_pkg.sv
repo/rtl/seq/grl_seq_rr.sv
repo/rtl/seq/grl_seq_sense.sv
repo/rtl/seq/grl_seq_table.sv
repo/rtl/seq/grl_seq_outbuf.sv
repo/rtl/seq/grl_seq_cpl.sv
repo/rtl/seq/grl_seq.sv
repo/dv/formal/grl_seq_job_formal.sv
