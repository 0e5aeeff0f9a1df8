rtl/comb/grl_comb_pkg.sv
rtl/comb/grl_comb_intake.sv
rtl/comb/grl_comb_map.sv
rtl/comb/grl_comb_count.sv
rtl/comb/grl_comb.sv
