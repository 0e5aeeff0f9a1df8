rtl/common/grl_hs_sva.sv
rtl/common/grl_fifo_sva.sv
rtl/bind/grl_common_bind.sv
