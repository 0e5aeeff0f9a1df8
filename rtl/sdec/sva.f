rtl/sdec/grl_sdec_sva.sv
rtl/bind/grl_sdec_bind.sv
