[tasks]
own own_client: own_proof
budget budget_client: budget_proof
timed timed_client: timed_proof
total total_client: total_proof
cover cover_client: cover_run
cover_timed cover_timed_client: cover_timed_run

[options]
own_proof: mode prove
budget_proof: mode prove
timed_proof: mode prove
total_proof: mode prove
own_proof: depth 4
budget_proof: depth 4
timed_proof: depth 12
total_proof: depth 2
cover_run: mode cover
cover_run: depth 24
cover_timed_run: mode cover
cover_timed_run: depth 24

[engines]
own_proof: smtbmc yices
own_proof: abc pdr
budget_proof: smtbmc yices
budget_proof: abc pdr
timed_proof: smtbmc yices
total_proof: smtbmc yices
cover_run: smtbmc yices
cover_timed_run: smtbmc yices

[script]
# the tasks without a suffix prove the enterprise build, those with _client the client build
own: read_slang grl_pkg.sv grl_seq_pkg.sv grl_seq_rr.sv grl_seq_sense.sv grl_seq_table.sv grl_seq_outbuf.sv grl_seq_cpl.sv grl_seq.sv grl_seq_job_formal.sv --top grl_seq_job_formal
budget: read_slang grl_pkg.sv grl_seq_pkg.sv grl_seq_rr.sv grl_seq_sense.sv grl_seq_table.sv grl_seq_outbuf.sv grl_seq_cpl.sv grl_seq.sv grl_seq_job_formal.sv --top grl_seq_job_formal
cover: read_slang grl_pkg.sv grl_seq_pkg.sv grl_seq_rr.sv grl_seq_sense.sv grl_seq_table.sv grl_seq_outbuf.sv grl_seq_cpl.sv grl_seq.sv grl_seq_job_formal.sv --top grl_seq_job_formal
timed: read_slang grl_pkg.sv grl_seq_pkg.sv grl_seq_rr.sv grl_seq_sense.sv grl_seq_table.sv grl_seq_outbuf.sv grl_seq_cpl.sv grl_seq.sv grl_seq_job_formal.sv --top grl_seq_job_formal -G TIMED=1
cover_timed: read_slang grl_pkg.sv grl_seq_pkg.sv grl_seq_rr.sv grl_seq_sense.sv grl_seq_table.sv grl_seq_outbuf.sv grl_seq_cpl.sv grl_seq.sv grl_seq_job_formal.sv --top grl_seq_job_formal -G TIMED=1
total: read_slang grl_pkg.sv grl_seq_pkg.sv grl_seq_rr.sv grl_seq_sense.sv grl_seq_table.sv grl_seq_outbuf.sv grl_seq_cpl.sv grl_seq.sv grl_seq_job_formal.sv --top grl_seq_job_formal -G TOTAL=1
own_client: read_slang grl_pkg.sv grl_seq_pkg.sv grl_seq_rr.sv grl_seq_sense.sv grl_seq_table.sv grl_seq_outbuf.sv grl_seq_cpl.sv grl_seq.sv grl_seq_job_formal.sv --top grl_seq_job_formal -G STREAMS=1
budget_client: read_slang grl_pkg.sv grl_seq_pkg.sv grl_seq_rr.sv grl_seq_sense.sv grl_seq_table.sv grl_seq_outbuf.sv grl_seq_cpl.sv grl_seq.sv grl_seq_job_formal.sv --top grl_seq_job_formal -G STREAMS=1
cover_client: read_slang grl_pkg.sv grl_seq_pkg.sv grl_seq_rr.sv grl_seq_sense.sv grl_seq_table.sv grl_seq_outbuf.sv grl_seq_cpl.sv grl_seq.sv grl_seq_job_formal.sv --top grl_seq_job_formal -G STREAMS=1
timed_client: read_slang grl_pkg.sv grl_seq_pkg.sv grl_seq_rr.sv grl_seq_sense.sv grl_seq_table.sv grl_seq_outbuf.sv grl_seq_cpl.sv grl_seq.sv grl_seq_job_formal.sv --top grl_seq_job_formal -G STREAMS=1 -G TIMED=1
cover_timed_client: read_slang grl_pkg.sv grl_seq_pkg.sv grl_seq_rr.sv grl_seq_sense.sv grl_seq_table.sv grl_seq_outbuf.sv grl_seq_cpl.sv grl_seq.sv grl_seq_job_formal.sv --top grl_seq_job_formal -G STREAMS=1 -G TIMED=1
total_client: read_slang grl_pkg.sv grl_seq_pkg.sv grl_seq_rr.sv grl_seq_sense.sv grl_seq_table.sv grl_seq_outbuf.sv grl_seq_cpl.sv grl_seq.sv grl_seq_job_formal.sv --top grl_seq_job_formal -G STREAMS=1 -G TOTAL=1
prep -top grl_seq_job_formal
own_proof: chformal -assert -remove c:*senses_within_budget*
# the invariants are proved by the three tasks above and only slow the others down
total_proof: chformal -assert -remove c:*g_invariants*
cover_run: chformal -assert -remove c:*g_invariants*
cover_timed_run: chformal -assert -remove c:*g_invariants* c:*g_waits* c:*g_gaps* c:*_wait_kept*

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
