rtl/disp/grl_disp_pkg.sv
rtl/disp/grl_disp_load.sv
rtl/disp/grl_disp_bank.sv
rtl/disp/grl_disp_drain.sv
rtl/disp/grl_disp_obuf.sv
rtl/disp/grl_disp.sv
