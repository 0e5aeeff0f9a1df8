rtl/enc/grl_enc_pkg.sv
rtl/enc/grl_enc_copies.sv
rtl/enc/grl_enc_parity.sv
rtl/enc/grl_enc.sv
