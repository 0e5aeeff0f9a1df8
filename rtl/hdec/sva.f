rtl/hdec/grl_hdec_sva.sv
rtl/hdec/grl_hdec_own_sva.sv
rtl/bind/grl_hdec_bind.sv
rtl/bind/grl_hdec_own_bind.sv
