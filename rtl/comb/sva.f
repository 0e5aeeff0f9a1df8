rtl/comb/grl_comb_sva.sv
rtl/bind/grl_comb_bind.sv
