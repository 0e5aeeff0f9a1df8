rtl/ct/grl_ct_sva.sv
rtl/ct/grl_ct_flip_sva.sv
rtl/bind/grl_ct_bind.sv
rtl/bind/grl_ct_flip_bind.sv
