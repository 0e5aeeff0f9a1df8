rtl/seq/grl_seq_sva.sv
rtl/seq/grl_seq_rr_sva.sv
rtl/bind/grl_seq_bind.sv
rtl/seq/grl_seq_job_sva.sv
rtl/bind/grl_seq_job_bind.sv
