rtl/chk/grl_chk_sva.sv
rtl/bind/grl_chk_bind.sv
