rtl/common/grl_hs_sva.sv
rtl/common/grl_fifo_sva.sv
rtl/common/grl_apb_sva.sv
rtl/common/grl_axi_sva.sv
rtl/bind/grl_common_bind.sv
-f rtl/ct/sva.f
-f rtl/hif/sva.f
-f rtl/seq/sva.f
-f rtl/comb/sva.f
-f rtl/disp/sva.f
-f rtl/hdec/sva.f
-f rtl/sdec/sva.f
-f rtl/chk/sva.f
-f rtl/enc/sva.f
-f rtl/stats/sva.f
