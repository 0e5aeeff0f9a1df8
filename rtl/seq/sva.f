rtl/seq/grl_seq_sva.sv
rtl/bind/grl_seq_bind.sv
