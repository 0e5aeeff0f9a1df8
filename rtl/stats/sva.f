rtl/stats/grl_stats_sva.sv
rtl/bind/grl_stats_bind.sv
