rtl/comb/grl_comb.sv
