[tasks]
own
budget
timed
total
cover
cover_timed

[options]
own: mode prove
budget: mode prove
timed: mode prove
total: mode prove
own: depth 4
budget: depth 4
timed: depth 12
total: depth 2
cover: mode cover
cover: depth 24
cover_timed: mode cover
cover_timed: depth 24

[engines]
own: smtbmc yices
own: abc pdr
budget: smtbmc yices
budget: abc pdr
timed: smtbmc yices
total: smtbmc yices
cover: smtbmc yices
cover_timed: smtbmc yices

[script]
own: read_slang grl_pkg.sv grl_seq_pkg.sv grl_seq_rr.sv grl_seq_sense.sv grl_seq_table.sv grl_seq_outbuf.sv grl_seq_cpl.sv grl_seq.sv grl_seq_job_formal.sv --top grl_seq_job_formal
budget: read_slang grl_pkg.sv grl_seq_pkg.sv grl_seq_rr.sv grl_seq_sense.sv grl_seq_table.sv grl_seq_outbuf.sv grl_seq_cpl.sv grl_seq.sv grl_seq_job_formal.sv --top grl_seq_job_formal
cover: read_slang grl_pkg.sv grl_seq_pkg.sv grl_seq_rr.sv grl_seq_sense.sv grl_seq_table.sv grl_seq_outbuf.sv grl_seq_cpl.sv grl_seq.sv grl_seq_job_formal.sv --top grl_seq_job_formal
timed: read_slang grl_pkg.sv grl_seq_pkg.sv grl_seq_rr.sv grl_seq_sense.sv grl_seq_table.sv grl_seq_outbuf.sv grl_seq_cpl.sv grl_seq.sv grl_seq_job_formal.sv --top grl_seq_job_formal -G TIMED=1
cover_timed: read_slang grl_pkg.sv grl_seq_pkg.sv grl_seq_rr.sv grl_seq_sense.sv grl_seq_table.sv grl_seq_outbuf.sv grl_seq_cpl.sv grl_seq.sv grl_seq_job_formal.sv --top grl_seq_job_formal -G TIMED=1
total: read_slang grl_pkg.sv grl_seq_pkg.sv grl_seq_rr.sv grl_seq_sense.sv grl_seq_table.sv grl_seq_outbuf.sv grl_seq_cpl.sv grl_seq.sv grl_seq_job_formal.sv --top grl_seq_job_formal -G TOTAL=1
prep -top grl_seq_job_formal
own: chformal -assert -remove c:*senses_within_budget*
# the invariants are proved by the three tasks above and only slow the others down
total: chformal -assert -remove c:*g_invariants*
cover: chformal -assert -remove c:*g_invariants*
cover_timed: chformal -assert -remove c:*g_invariants* c:*g_waits* c:*g_gaps* c:*_wait_kept*

[files]
grl_pkg.sv gen/grl_pkg_tags2.sv
repo/rtl/seq/grl_seq_pkg.sv
repo/rtl/seq/grl_seq_rr.sv
repo/rtl/seq/grl_seq_sense.sv
repo/rtl/seq/grl_seq_table.sv
repo/rtl/seq/grl_seq_outbuf.sv
repo/rtl/seq/grl_seq_cpl.sv
repo/rtl/seq/grl_seq.sv
repo/dv/formal/grl_seq_job_formal.sv
