rtl/ct/grl_ct_sva.sv
rtl/bind/grl_ct_bind.sv
