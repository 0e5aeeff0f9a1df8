rtl/disp/grl_disp_sva.sv
rtl/disp/grl_disp_load_sva.sv
rtl/disp/grl_disp_obuf_sva.sv
rtl/bind/grl_disp_bind.sv
rtl/disp/grl_disp_obuf_own_sva.sv
rtl/bind/grl_disp_obuf_own_bind.sv
