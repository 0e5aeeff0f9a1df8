-f rtl/common.f
-f rtl/ct/ct.f
-f rtl/hif/hif.f
-f rtl/seq/seq.f
-f rtl/comb/comb.f
-f rtl/disp/disp.f
-f rtl/hdec/hdec.f
-f rtl/sdec/sdec.f
-f rtl/chk/chk.f
-f rtl/enc/enc.f
-f rtl/stats/stats.f
rtl/top/grl_top.sv
