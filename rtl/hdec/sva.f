rtl/hdec/grl_hdec_sva.sv
rtl/bind/grl_hdec_bind.sv
