-f rtl/common.f
rtl/ct/grl_code_table.sv
rtl/hif/grl_hif.sv
rtl/seq/grl_seq.sv
rtl/comb/grl_comb.sv
rtl/disp/grl_disp.sv
rtl/hdec/grl_hdec.sv
rtl/chk/grl_chk.sv
rtl/top/grl_top.sv
