rtl/enc/grl_enc_sva.sv
rtl/bind/grl_enc_bind.sv
